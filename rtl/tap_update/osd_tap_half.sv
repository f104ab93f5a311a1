// =============================================================================
// osd_tap_half.sv : half-symbol decision and the handover's buffer
// =============================================================================

module osd_tap_half #(
    parameter int P = 64
) (
    input  logic                                 clk,
    input  logic                                 rst,
           osd_sym_if.snk                        eq,
    input  logic                                 hov_valid,
    input  logic                                 trial_start,
    input  logic                                 trial_load,
    input  logic          [osd_pkg::EPOCH_W-1:0] epoch,
    output logic                                 decided,
    output logic signed   [                 1:0] decided_shift,
    output logic                                 hov_select,
    output logic                                 half_minus
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Half-symbol decision
  // ---------------------------------------------------------------------------
  // Each half of the replay runs on its own trial load, so an output counts
  // only with the epoch of the load for its shift.
  logic        [EPOCH_W-1:0]                        trial_epoch_q;
  logic                                             trial_current;
  logic signed [        1:0][P-1:0][1:0][SYM_W-1:0] trial_y;

  always_ff @(posedge clk) begin
    if (trial_load) begin
      trial_epoch_q <= epoch + EPOCH_W'(1);
    end
  end

  assign trial_current = eq.sb.shift == '0 ? eq.sb.epoch == trial_epoch_q
                                           : eq.sb.epoch == trial_epoch_q + EPOCH_W'(1);

  always_comb begin
    for (int l = 0; l < P; l++) begin
      trial_y[0][l][0] = eq.x_re[l];
      trial_y[0][l][1] = eq.x_im[l];
      trial_y[1][l][0] = eq.y_re[l];
      trial_y[1][l][1] = eq.y_im[l];
    end
  end

  osd_tap_trial #(
      .P(P)
  ) u_trial (
      .clk        (clk),
      .rst        (rst),
      .clear      (trial_load),
      .eq_valid   (eq.valid),
      .eq_trial   (eq.sb.trial),
      .eq_current (trial_current),
      .eq_snapshot(eq.sb.cycle[0]),
      .eq_shift   (eq.sb.shift),
      .eq_y       (trial_y),
      .decided    (decided),
      .shift      (decided_shift)
  );

  // ---------------------------------------------------------------------------
  // Half of the handover
  // ---------------------------------------------------------------------------
  // The buffer is chosen HOV_SEED_LAT - 1 cycles after hov.valid, SEL_LEAD
  // cycles before window cycle 0 reaches the equalizer's window stage. A
  // decision is taken by the rule of the equalizer, pending for TRIAL_HOLD
  // cycles, so the buffer and the applied shift always agree.
  localparam int SEL_CYCLE = HOV_SEED_LAT - 1;
  localparam int SEL_LEAD = LAT_TIMING + 2 - SEL_CYCLE;
  localparam int DEC_AGE_MAX = TRIAL_HOLD - 2 - SEL_LEAD;
  localparam int AGE_W = $clog2(TRIAL_HOLD + 1);

  logic [SEL_CYCLE-1:0] hov_pipe_q;
  logic                 dec_valid_q;
  logic                 dec_minus_q;
  logic [    AGE_W-1:0] dec_age_q;

  assign hov_select = hov_pipe_q[SEL_CYCLE-1];
  assign half_minus = decided ? decided_shift != '0
                    : dec_valid_q && dec_minus_q && dec_age_q <= AGE_W'(DEC_AGE_MAX);

  always_ff @(posedge clk) begin
    if (rst) begin
      hov_pipe_q  <= '0;
      dec_valid_q <= 1'b0;
      dec_minus_q <= 1'b0;
      dec_age_q   <= '0;
    end else begin
      hov_pipe_q <= {hov_pipe_q[SEL_CYCLE-2:0], hov_valid};
      if (dec_age_q != '1) begin
        dec_age_q <= dec_age_q + AGE_W'(1);
      end
      if (decided) begin
        dec_valid_q <= 1'b1;
        dec_minus_q <= decided_shift != '0;
        dec_age_q   <= '0;
      end
      if (trial_start || hov_select) begin
        dec_valid_q <= 1'b0;
      end
    end
  end

endmodule
