// =============================================================================
// osd_freq_sva.sv : NCO timeline, latency and event assertions
// =============================================================================

module osd_freq_sva
  import osd_pkg::*;
(
    input logic    clk,
    input logic    rst,
    input logic    eq_valid,
    input osd_sb_t eq_sb,
    input logic    out_valid,
    input osd_sb_t out_sb,
    input logic    rot_step_valid,
    input logic    evt_frq_valid
);

  logic [LAT_NCO:0] settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= '0;
    end else begin
      settled <= {settled[LAT_NCO-1:0], 1'b1};
    end
  end

  // estimate applied exactly from window cycle T_NCO_VALID of every window
  a_step_by_deadline :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_sb.active && out_sb.cycle == CYC_W'(T_NCO_VALID) |-> rot_step_valid);

  a_step_not_early :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_sb.active && out_sb.cycle == CYC_W'(T_NCO_VALID - 1) |-> !rot_step_valid);

  // trial cycles stop at the NCO
  a_no_trial_out :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> !out_sb.trial);

  // a new window starts from the prior
  a_step_cleared :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_sb.active && out_sb.first |-> !rot_step_valid);

  // fixed latency, sideband unchanged
  a_valid_latency :
  assert property (@(posedge clk) disable iff (rst) settled[LAT_NCO] |-> out_valid == $past(
      eq_valid && !eq_sb.trial, LAT_NCO
  ));

  a_sb_latency :
  assert property (@(posedge clk) disable iff (rst)
    settled[LAT_NCO] && out_valid |-> out_sb == $past(
      eq_sb, LAT_NCO
  ));

  // one estimate per window
  a_event_pulse :
  assert property (@(posedge clk) disable iff (rst) evt_frq_valid |=> !evt_frq_valid);

endmodule
