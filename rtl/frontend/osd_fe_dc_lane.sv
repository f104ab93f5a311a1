// =============================================================================
// osd_fe_dc_lane.sv : DC removal of one sample
// =============================================================================

module osd_fe_dc_lane (
    input  logic                             clk,
    input  logic signed [   osd_pkg::FE_W:0] dc,
    input  logic        [osd_pkg::ADC_W-1:0] adc,
    output logic        [ osd_pkg::FE_W-1:0] sample
);
  import osd_pkg::*;
  import osd_fe_pkg::*;

  always_ff @(posedge clk) begin
    sample <= fe_clip(FE_WIDE_W'((FE_W + 2)'($signed(adc)) * 4 - (FE_W + 2)'(dc)));
  end

endmodule
