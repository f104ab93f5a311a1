// =============================================================================
// osd_timing_sva.sv : timing unit deadline, latency and tracking checks
// =============================================================================

// P is kept so the checker binds with the parameter list of its unit
/* verilator lint_off UNUSEDPARAM */
module osd_timing_sva #(
    parameter int P = 64
) (
    input logic                                      clk,
    input logic                                      rst,
    input logic                                      acq_start,
    input logic                                      acq_ctx,
    input logic                                      clk_valid,
    input logic                                      pmd_valid,
    input logic                                      pmd_ctx,
    input logic             [osd_pkg::PMD_TAU_W-1:0] pmd_tau,
    input logic signed      [  osd_pkg::JONES_W-1:0] pmd_p1,
    input logic signed      [  osd_pkg::JONES_W-1:0] pmd_p2,
    input logic signed      [  osd_pkg::JONES_W-1:0] pmd_p3,
    input logic                                      pmd_weak,
    input logic                                      pmd_pass,
    input logic                                      clk_cordic_busy,
    input logic                                      dly_valid,
    input osd_pkg::osd_sb_t                          dly_sb,
    input logic                                      hov_valid,
    input logic                                      out_valid,
    input osd_pkg::osd_sb_t                          out_sb,
    input logic signed      [                  18:0] track_offset,
    input logic signed      [                  18:0] track_centre
);
  /* verilator lint_on UNUSEDPARAM */
  import osd_pkg::*;

  localparam int DONE_WITHIN = T_CLK_DONE - T_JOB_START;
  localparam int TRACK_SPAN = 1 << 15;  // half a sample
  localparam int TWO_SAMPLES = 1 << 17;

  // Cycles since reset
  // Data in the pipeline at a reset is dropped, so the output follows the
  // input only once the pipeline has filled again.
  logic [LAT_TIMING-1:0] settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= '0;
    end else begin
      settled <= {settled[LAT_TIMING-2:0], 1'b1};
    end
  end

  // Phase is delivered by t0 + 40
  a_clock_deadline :
  assert property (@(posedge clk) disable iff (rst) acq_start |-> ##[1:DONE_WITHIN] clk_valid);

  // One job at a time, starts are far apart at legal spacing
  a_no_overlap :
  assert property (@(posedge clk) disable iff (rst) acq_start |=> !acq_start [* DONE_WITHIN]);

  // ---------------------------------------------------------------------------
  // First-order PMD result
  // ---------------------------------------------------------------------------
  localparam int TAU_HALF = 1 << (PMD_TAU_FRAC - 1);
  localparam int UNIT = 1 << JONES_FRAC;
  localparam int PMD_AFTER_START = T_PMD_DONE - T_JOB_START;
  localparam int RESET_AGE_W = 8;

  logic [RESET_AGE_W-1:0] reset_age;

  osd_reset_age #(
      .AGE_W(RESET_AGE_W)
  ) u_reset_age (
      .clk(clk),
      .rst(rst),
      .age(reset_age)
  );

  // Starts are at least 39 cycles apart (a_no_overlap), so every start has
  // its clock result, and a later start does not stop the estimate
  a_pmd_deadline :
  assert property (@(posedge clk) disable iff (rst) acq_start |-> ##PMD_AFTER_START pmd_valid);

  // a result needs its start after the last reset
  a_pmd_after_start :
  assert property (@(posedge clk) disable iff (rst)
    pmd_valid |-> reset_age >= RESET_AGE_W'(PMD_AFTER_START) && $past(
      acq_start, PMD_AFTER_START
  ));

  a_pmd_ctx :
  assert property (@(posedge clk) disable iff (rst)
    pmd_valid && reset_age >= RESET_AGE_W'(PMD_AFTER_START) |-> pmd_ctx == $past(
      acq_ctx, PMD_AFTER_START
  ));

  a_pmd_pulse :
  assert property (@(posedge clk) disable iff (rst) pmd_valid |=> !pmd_valid);

  a_pmd_range :
  assert property (@(posedge clk) disable iff (rst) pmd_valid |-> pmd_tau <= PMD_TAU_W'(TAU_HALF));

  a_pmd_fallback :
  assert property (@(posedge clk) disable iff (rst)
    pmd_valid && pmd_weak |-> pmd_tau == '0 && pmd_p1 == JONES_W'(UNIT) && pmd_p2 == '0 && pmd_p3 == '0);

  // A reset drops the estimate in progress
  a_pmd_reset :
  assert property (@(posedge clk) rst |=> !pmd_valid [* PMD_AFTER_START]);

  // The determinant keeps its CORDIC input to itself
  a_pmd_cordic_shared :
  assert property (@(posedge clk) disable iff (rst) pmd_pass |-> !clk_cordic_busy);

  // Idle in reset and while the pipeline refills
  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> !out_valid);

  a_idle_after_reset :
  assert property (@(posedge clk) disable iff (rst) !settled[LAT_TIMING-1] |-> !out_valid);

  // Fixed latency with the sideband. A snapshot cycle leaves as the first
  // half of the replay, and the second half takes the place of guard cycles.
  osd_sb_t dly_sb_seen;

  assign dly_sb_seen = dly_sb.trial ? '0 : dly_sb;

  a_valid_latency :
  assert property (@(posedge clk) disable iff (rst)
    settled[LAT_TIMING-1] && !out_sb.trial |-> out_valid == $past(
      dly_valid, LAT_TIMING
  ));

  a_sideband_latency :
  assert property (@(posedge clk) disable iff (rst)
    settled[LAT_TIMING-1] && !out_sb.trial |-> out_sb == $past(
      dly_sb_seen, LAT_TIMING
  ));

  // ---------------------------------------------------------------------------
  // Trial replay
  // ---------------------------------------------------------------------------
  // Both snapshots at shift 0, then both again at shift h
  a_replay_order :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_sb.trial && out_sb.cycle == '0 && out_sb.shift == '0 ##1
    out_valid && out_sb.trial && out_sb.cycle == CYC_W'(1) && out_sb.shift == '0 |=>
      out_valid && out_sb.trial && out_sb.cycle == '0 && out_sb.shift != '0 ##1
      out_valid && out_sb.trial && out_sb.cycle == CYC_W'(1) && out_sb.shift == $past(
      out_sb.shift
  ));

  // The shift 0 half is the interpolated snapshot itself
  a_replay_from_snapshot :
  assert property (@(posedge clk) disable iff (rst)
    settled[LAT_TIMING-1] && out_sb.trial && out_sb.shift == '0 |-> $past(
      dly_valid && dly_sb.trial, LAT_TIMING
  ) && $past(
      dly_sb.cycle, LAT_TIMING
  ) == out_sb.cycle);

  a_replay_not_active :
  assert property (@(posedge clk) disable iff (rst) out_sb.trial |-> !out_sb.active);

  // The cycle a replay takes the place of is never a window cycle
  a_replay_off_window :
  assert property (@(posedge clk) disable iff (rst)
    settled[LAT_TIMING-1] && out_sb.trial |-> !$past(
      dly_sb.active, LAT_TIMING
  ));

  // Handover comes with window cycle 0
  a_handover_first :
  assert property (@(posedge clk) disable iff (rst) hov_valid |-> dly_sb.first && dly_sb.active);

  // The handover offset o = 2 tau lies in [0, 2) samples
  a_handover_offset :
  assert property (@(posedge clk) disable iff (rst)
    hov_valid |-> !track_centre[18] && track_centre < 19'(TWO_SAMPLES));

  // Tracking never takes the offset more than half a sample from the handover
  // offset, so the symbol numbering is fixed for the whole burst
  a_track_span :
  assert property (@(posedge clk) disable iff (rst)
    track_offset - track_centre <= 19'(TRACK_SPAN) && track_centre - track_offset <= 19'(TRACK_SPAN));

endmodule
