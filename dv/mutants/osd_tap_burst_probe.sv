// =============================================================================
// osd_tap_burst_probe.sv : re-seed state probe for the M18 proof
// =============================================================================

module osd_tap_burst_probe (
    input logic in_burst,
    input logic dc_valid
);

  // Kept so that the proof can match this net in both designs
  (* keep *) logic dc_valid_in_burst;

  assign dc_valid_in_burst = in_burst && dc_valid;

endmodule

bind osd_tap_update osd_tap_burst_probe u_burst_probe (
    .in_burst(in_burst_q),
    .dc_valid(dc_valid_q)
);
