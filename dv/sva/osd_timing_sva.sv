// =============================================================================
// osd_timing_sva.sv : clock estimate deadline and main-path latency checks
// =============================================================================

// P is kept so the checker binds with the parameter list of its unit
/* verilator lint_off UNUSEDPARAM */
module osd_timing_sva #(
    parameter int P = 64
) (
    input logic             clk,
    input logic             rst,
    input logic             acq_start,
    input logic             clk_valid,
    input logic             dly_valid,
    input osd_pkg::osd_sb_t dly_sb,
    input logic             hov_valid,
    input logic             out_valid,
    input osd_pkg::osd_sb_t out_sb
);
  /* verilator lint_on UNUSEDPARAM */
  import osd_pkg::*;

  localparam int DONE_WITHIN = T_CLK_DONE - T_JOB_START;

  // Phase is delivered by t0 + 40
  a_clock_deadline :
  assert property (@(posedge clk) disable iff (rst) acq_start |-> ##[1:DONE_WITHIN] clk_valid);

  // One job at a time, starts are far apart at legal spacing
  a_no_overlap :
  assert property (@(posedge clk) disable iff (rst) acq_start |=> !acq_start [* DONE_WITHIN]);

  // Fixed latency with the sideband
  a_valid_latency :
  assert property (@(posedge clk) disable iff (rst) out_valid == $past(dly_valid, LAT_TIMING));

  a_sideband_latency :
  assert property (@(posedge clk) disable iff (rst) out_sb == $past(dly_sb, LAT_TIMING));

  // Handover comes with window cycle 0
  a_handover_first :
  assert property (@(posedge clk) disable iff (rst) hov_valid |-> dly_sb.first && dly_sb.active);

endmodule
