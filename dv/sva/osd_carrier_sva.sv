// =============================================================================
// osd_carrier_sva.sv : carrier recovery checker
// =============================================================================

module osd_carrier_sva
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input logic                              clk,
    input logic                              rst,
    input logic                              in_valid,
    input osd_sb_t                           in_sb,
    input logic                              out_valid,
    input osd_sb_t                           out_sb,
    input logic    [     P-1:0]              out_sym_valid,
    input logic    [     P-1:0]              out_pilot,
    input logic                              out_beat_first,
    input logic                              out_beat_last,
    input logic                              evt_sync_done,
    input logic                              evt_sync_ok,
    input logic                              evt_noise_valid,
    input logic                              evt_locked,
    input logic    [       1:0]              evt_skew,
    input logic                              ffb_valid,
    input logic    [FREQ_W-1:0]              ffb_delta,
    input logic                              sync_done,
    input logic                              quad_done,
    input logic                              vv_phase_valid,
    input logic    [   P/4-1:0][PHASE_W-1:0] vv_phase_x,
    input logic    [   P/4-1:0][PHASE_W-1:0] vv_phase_y
);

  localparam int NB = P / 4;
  localparam logic signed [PHASE_W-1:0] MAX_STEP = PHASE_W'(2 ** (PHASE_W - 3));  // an eighth of a turn

  // cycles since reset, saturating past the pipeline depth, and the input
  // delayed by the unit latency
  logic    [            5:0] settled;
  logic    [LAT_CARRIER-1:0] valid_line;
  osd_sb_t                   sb_line    [LAT_CARRIER];

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= '0;
    end else if (settled != 6'd63) begin
      settled <= settled + 6'd1;
    end
    valid_line <= {valid_line[LAT_CARRIER-2:0], in_valid};
    sb_line[0] <= in_sb;
    for (int i = 1; i < LAT_CARRIER; i++) begin
      sb_line[i] <= sb_line[i-1];
    end
  end

  function automatic logic small_step(logic [PHASE_W-1:0] later, logic [PHASE_W-1:0] earlier);
    logic signed [PHASE_W-1:0] step;
    step = later - earlier;
    return (step >= -MAX_STEP) && (step < MAX_STEP);
  endfunction

  // ---------------------------------------------------------------------------
  // Fixed latency and sideband
  // ---------------------------------------------------------------------------
  a_latency_valid :
  assert property (@(posedge clk) disable iff (rst)
    (settled > 6'(LAT_CARRIER)) |-> (out_valid == valid_line[LAT_CARRIER-1]));

  a_latency_sb :
  assert property (@(posedge clk) disable iff (rst)
    (settled > 6'(LAT_CARRIER)) && out_valid |-> (out_sb == sb_line[LAT_CARRIER-1]));

  // ---------------------------------------------------------------------------
  // Phase continuity across sub-blocks, lanes and cycles
  // ---------------------------------------------------------------------------
  for (genvar b = 1; b < NB; b++) begin : g_sub
    a_step_x :
    assert property (@(posedge clk) disable iff (rst) vv_phase_valid |-> small_step(
        vv_phase_x[b], vv_phase_x[b-1]
    ));

    a_step_y :
    assert property (@(posedge clk) disable iff (rst) vv_phase_valid |-> small_step(
        vv_phase_y[b], vv_phase_y[b-1]
    ));
  end

  // the cycle before a reset is not a neighbour
  a_cycle_step_x :
  assert property (@(posedge clk) disable iff (rst) settled != '0 && vv_phase_valid && $past(
      vv_phase_valid
  ) |-> small_step(
      vv_phase_x[0], $past(vv_phase_x[NB-1])
  ));

  a_cycle_step_y :
  assert property (@(posedge clk) disable iff (rst) settled != '0 && vv_phase_valid && $past(
      vv_phase_valid
  ) |-> small_step(
      vv_phase_y[0], $past(vv_phase_y[NB-1])
  ));

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  a_pilot_in_payload :
  assert property (@(posedge clk) disable iff (rst)
    out_valid |-> ((out_pilot & ~out_sym_valid) == '0));

  a_first_has_symbols :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_beat_first |-> (out_sym_valid != '0));

  a_last_has_symbols :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_beat_last |-> (out_sym_valid != '0));

  a_one_first :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_beat_first |=> !out_beat_first);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  a_sync_pulse :
  assert property (@(posedge clk) disable iff (rst) evt_sync_done |=> !evt_sync_done);

  a_noise_pulse :
  assert property (@(posedge clk) disable iff (rst) evt_noise_valid |=> !evt_noise_valid);

  a_decision_pulse :
  assert property (@(posedge clk) disable iff (rst) sync_done |=> !sync_done);

  a_locked_needs_sync :
  assert property (@(posedge clk) disable iff (rst) evt_locked |-> evt_sync_ok);

  a_skew_one_side :
  assert property (@(posedge clk) disable iff (rst) evt_skew != 2'b11);

  // ---------------------------------------------------------------------------
  // Quadrant decided before the first payload beat
  // ---------------------------------------------------------------------------
  logic quad_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      quad_seen <= 1'b0;
    end else if (out_valid && out_sb.active && out_sb.first) begin
      quad_seen <= 1'b0;
    end else if (quad_done) begin
      quad_seen <= 1'b1;
    end
  end

  a_quadrant_before_payload :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_beat_first |-> quad_seen || quad_done);

  a_ffb_known :
  assert property (@(posedge clk) disable iff (rst) ffb_valid |-> !$isunknown(ffb_delta));

endmodule
