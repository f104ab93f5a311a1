// =============================================================================
// osd_timing_farrow.sv : burst gain and cubic interpolation of the main path
// =============================================================================

module osd_timing_farrow #(
    parameter int P = 64
) (
    input  logic                                                           clk,
    input  logic                                                           rst,
    input  logic        [                3:0][2*P-1:0][ osd_pkg::FE_W-1:0] in_lanes,
    input  logic                                                           hov_valid,
    input  logic        [osd_pkg::GAIN_W-1:0]                              hov_gain,
    input  logic                                                           trial_valid,
    input  logic        [osd_pkg::GAIN_W-1:0]                              trial_gain,
    input  logic signed [               18:0]                              offset,
    output logic        [                3:0][2*P-1:0][osd_pkg::SMP_W-1:0] out_lanes
);
  import osd_pkg::*;

  localparam int NS = 2 * P;
  localparam int BACK = 3;  // window samples from the previous cycle
  localparam int AHEAD = 5;  // window samples from the next cycle
  localparam int WIN = NS + BACK + AHEAD;
  localparam int OFF_MIN = -2;
  localparam int OFF_SPAN = 6;
  localparam int TAP_SPAN = OFF_SPAN + 3;
  localparam int GROUP = 16;  // lanes on one copy of the weights and gain
  localparam int COPIES = 4 * NS / GROUP;

  // ---------------------------------------------------------------------------
  // Interpolation weights, three cycles from the offset
  // ---------------------------------------------------------------------------
  // The tag carries the tap select, whole - OFF_MIN, so that the lanes take
  // it straight from a register copy.
  logic signed [COPIES-1:0][3:0][15:0] coef;
  logic        [COPIES-1:0][2:0]       select;

  osd_lagrange_coef #(
      .MU_W  (16),
      .TAG_W (3),
      .COPIES(COPIES)
  ) u_coef (
      .clk    (clk),
      .mu     (offset[15:0]),
      .tag_in (offset[18:16] - 3'(OFF_MIN)),
      .coef   (coef),
      .tag_out(select)
  );

  // ---------------------------------------------------------------------------
  // Burst gain
  // ---------------------------------------------------------------------------
  // The gain of a burst applies from its window cycle 0, which is on the input
  // in the cycle of the handover. A trial cycle takes its own gain and leaves
  // the burst gain as it was. The gain of the input cycle is held in one
  // copy per lane group, like the weights.
  logic [GAIN_W-1:0]                        gain;
  logic [GAIN_W-1:0]                        gain_next;
  logic [COPIES-1:0][GAIN_W-1:0]            in_gain;
  logic [       3:0][    NS-1:0][SMP_W-1:0] gained;

  always_ff @(posedge clk) begin
    if (rst) begin
      gain <= GAIN_W'(1 << GAIN_FRAC);
    end else if (hov_valid) begin
      gain <= hov_gain;
    end
  end

  always_comb begin
    if (trial_valid) begin
      gain_next = trial_gain;
    end else if (hov_valid) begin
      gain_next = hov_gain;
    end else begin
      gain_next = gain;
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_gain
    (* keep *)
    always_ff @(posedge clk) begin
      if (rst) begin
        in_gain[c] <= GAIN_W'(1 << GAIN_FRAC);
      end else begin
        in_gain[c] <= gain_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window across the cycle boundary
  // ---------------------------------------------------------------------------
  logic [3:0][  NS-1:0][SMP_W-1:0] hold;
  logic [3:0][BACK-1:0][SMP_W-1:0] tail;

  always_ff @(posedge clk) begin
    hold <= gained;
    for (int l = 0; l < 4; l++) begin
      tail[l] <= hold[l][NS-1-:BACK];
    end
  end

  // ---------------------------------------------------------------------------
  // Sample lanes
  // ---------------------------------------------------------------------------
  // Output m is the input at position m + offset, base sample m + whole and
  // taps at base - 1 to base + 2. whole runs from -2 to 3.
  for (genvar l = 0; l < 4; l++) begin : g_lane
    logic [WIN-1:0][SMP_W-1:0] window;

    assign window = {gained[l][AHEAD-1:0], hold[l], tail[l]};

    for (genvar m = 0; m < NS; m++) begin : g_out
      osd_timing_farrow_lane #(
          .SPAN(OFF_SPAN)
      ) u_lane (
          .clk       (clk),
          .in_sample (in_lanes[l][m]),
          .gain      (in_gain[(l*NS+m)/GROUP]),
          .gained    (gained[l][m]),
          .window    (window[m+TAP_SPAN-1:m]),
          .coef      (coef[(l*NS+m)/GROUP]),
          .select    (select[(l*NS+m)/GROUP]),
          .out_sample(out_lanes[l][m])
      );
    end
  end

endmodule
