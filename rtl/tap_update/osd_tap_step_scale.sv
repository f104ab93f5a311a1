// =============================================================================
// osd_tap_step_scale.sv : step scale from the burst's PDL estimate
// =============================================================================

module osd_tap_step_scale (
    input  logic               clk,
    input  logic               rst,
    input  logic signed [15:0] pdl,
    input  logic               hov_valid,
    input  logic               handover_load,
    output logic        [ 8:0] scale,
    output logic        [ 8:0] scale_cma
);

  // ---------------------------------------------------------------------------
  // Step scale from the burst's PDL estimate
  // ---------------------------------------------------------------------------
  // The index is the estimate rounded to 1/8 dB and held to 0 to 4 dB. A CMA
  // loop through the payload runs at three quarters of the scale.
  logic signed [16:0] pdl_round;
  logic        [ 5:0] pdl_index;
  logic        [ 8:0] pdl_scale;
  logic        [ 8:0] scale_next_q;
  logic        [ 8:0] scale_cma_next_q;
  logic signed [15:0] hov_pdl_q;

  assign pdl_round = (17'(hov_pdl_q) + 17'sd16) >>> 5;
  assign pdl_index = (pdl_round < 0) ? 6'd0 : (pdl_round > 17'sd32) ? 6'd32 : pdl_round[5:0];

  osd_tap_scale_table u_scale_table (
      .index(pdl_index),
      .scale(pdl_scale)
  );

  always_ff @(posedge clk) begin
    hov_pdl_q <= pdl;
    if (hov_valid) begin
      scale_next_q     <= pdl_scale;
      scale_cma_next_q <= pdl_scale - (pdl_scale >> 2);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      scale     <= 9'd256;
      scale_cma <= 9'd192;
    end else if (handover_load) begin
      scale     <= scale_next_q;
      scale_cma <= scale_cma_next_q;
    end
  end

endmodule
