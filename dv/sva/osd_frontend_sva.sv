// =============================================================================
// osd_frontend_sva.sv : front-end latency and burst gain checks
// =============================================================================

// P is kept so the checker binds with the parameter list of its unit
/* verilator lint_off UNUSEDPARAM */
module osd_frontend_sva #(
    parameter int P = 64
) (
    input logic             clk,
    input logic             rst,
    input logic             live_valid,
    input logic             pwr_valid,
    input osd_pkg::osd_sb_t live_sb,
    input logic             agc_start,
    input logic             agc_done
);
  /* verilator lint_on UNUSEDPARAM */
  import osd_pkg::*;

  localparam int DONE_WITHIN = T_AGC_DONE - T_JOB_START;

  // Power and samples appear together
  a_power_aligned :
  assert property (@(posedge clk) disable iff (rst) pwr_valid == live_valid);

  // Live bus carries no burst sideband
  a_sideband_idle :
  assert property (@(posedge clk) disable iff (rst) live_sb == '0);

  // Valid stays high once the pipeline has filled
  a_valid_holds :
  assert property (@(posedge clk) disable iff (rst) live_valid |=> live_valid);

  // Gain is delivered by t0 + 16 for a start with live cycle t0 + 2
  a_gain_deadline :
  assert property (@(posedge clk) disable iff (rst) agc_start |-> ##[1:DONE_WITHIN] agc_done);

endmodule
