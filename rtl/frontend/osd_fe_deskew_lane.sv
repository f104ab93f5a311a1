// =============================================================================
// osd_fe_deskew_lane.sv : four-tap interpolator of one sample
// =============================================================================

module osd_fe_deskew_lane #(
    parameter int COEF_FRAC = 14
) (
    input  logic                                               clk,
    input  logic signed [              3:0][             15:0] coef,
    input  logic                                               back,
    input  logic        [              4:0][osd_pkg::FE_W-1:0] window,
    output logic        [osd_pkg::FE_W-1:0]                    sample
);
  import osd_pkg::*;
  import osd_fe_pkg::*;

  localparam int PROD_W = FE_W + 16;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // A negative delay takes the taps one sample back. The rounding constant
  // rides on the first product.
  logic signed [PROD_W-1:0] product[4];

  for (genvar j = 0; j < 4; j++) begin : g_tap
    logic signed [FE_W-1:0] tap_in;
    assign tap_in = back ? $signed(window[j]) : $signed(window[j+1]);
    always_ff @(posedge clk) begin
      if (j == 0) begin
        product[j] <= $signed(coef[j]) * tap_in + PROD_W'(1 <<< (COEF_FRAC - 1));
      end else begin
        product[j] <= $signed(coef[j]) * tap_in;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum and saturation
  // ---------------------------------------------------------------------------
  logic signed [FE_WIDE_W-1:0] total;
  logic signed [FE_WIDE_W-1:0] scaled;

  assign total  = FE_WIDE_W'(product[0]) + FE_WIDE_W'(product[1])
                + (FE_WIDE_W'(product[2]) + FE_WIDE_W'(product[3]));
  assign scaled = total >>> COEF_FRAC;

  always_ff @(posedge clk) begin
    sample <= fe_clip(scaled);
  end

endmodule
