// =============================================================================
// osd_stokes_lane.sv : Stokes vector and moment products of one sample
// =============================================================================

module osd_stokes_lane
  import osd_pkg::*;
#(
    parameter  int STOKES_W   = 16,
    parameter  int PROD_SHIFT = 7,
    localparam int PROD_W     = 2 * STOKES_W - PROD_SHIFT
) (
    input  logic                            clk,
    input  logic [  FE_W-1:0]               x_re,
    input  logic [  FE_W-1:0]               x_im,
    input  logic [  FE_W-1:0]               y_re,
    input  logic [  FE_W-1:0]               y_im,
    output logic [STOKES_W:0]               stokes_0,
    output logic [       2:0][STOKES_W-1:0] stokes,
    output logic [       5:0][  PROD_W-1:0] moment
);

  localparam int POW_W = 2 * FE_W + 2;

  // ---------------------------------------------------------------------------
  // Field products
  // ---------------------------------------------------------------------------
  logic signed [POW_W-1:0] xr_sq, xi_sq, yr_sq, yi_sq;
  logic signed [POW_W-1:0] xr_yr, xi_yi, xr_yi, xi_yr;

  always_ff @(posedge clk) begin
    xr_sq <= POW_W'($signed(x_re) * $signed(x_re));
    xi_sq <= POW_W'($signed(x_im) * $signed(x_im));
    yr_sq <= POW_W'($signed(y_re) * $signed(y_re));
    yi_sq <= POW_W'($signed(y_im) * $signed(y_im));
    xr_yr <= POW_W'($signed(x_re) * $signed(y_re));
    xi_yi <= POW_W'($signed(x_im) * $signed(y_im));
    xr_yi <= POW_W'($signed(x_re) * $signed(y_im));
    xi_yr <= POW_W'($signed(x_im) * $signed(y_re));
  end

  // ---------------------------------------------------------------------------
  // Stokes vector, truncated to 16 bits
  // ---------------------------------------------------------------------------
  // s0 = |x|^2 + |y|^2, s1 = |x|^2 - |y|^2, s2 = 2 Re(x conj(y)),
  // s3 = -2 Im(x conj(y)), all in units of 32 front-end LSB^2.
  localparam logic signed [POW_W-1:0] S2_MAX = POW_W'((1 << (STOKES_W - 1 + 4)) - 16);

  logic signed [POW_W-1:0] power_x, power_y, cross_re, cross_im;
  logic [STOKES_W-1:0] s0;
  logic signed [STOKES_W-1:0] s1, s2, s3;

  assign power_x  = xr_sq + xi_sq;
  assign power_y  = yr_sq + yi_sq;
  assign cross_re = xr_yr + xi_yi;
  assign cross_im = xr_yi - xi_yr;

  // s2 saturates only when all four fields sit at the negative full scale
  always_ff @(posedge clk) begin
    s0 <= STOKES_W'((power_x + power_y) >>> 5);
    s1 <= STOKES_W'((power_x - power_y) >>> 5);
    s2 <= (cross_re > S2_MAX) ? STOKES_W'(16'sh7FFF) : STOKES_W'(cross_re >>> 4);
    s3 <= STOKES_W'(cross_im >>> 4);
  end

  // ---------------------------------------------------------------------------
  // Second-moment products
  // ---------------------------------------------------------------------------
  // Products are floored by 2^PROD_SHIFT to keep every tree and accumulator
  // adder within 32 bits at 2P lanes. The parent returns the floor bias.
  function automatic logic [PROD_W-1:0] product(logic signed [STOKES_W-1:0] a,
                                                logic signed [STOKES_W-1:0] b);
    logic signed [2*STOKES_W-1:0] full;
    full = a * b;
    return PROD_W'(full >>> PROD_SHIFT);
  endfunction

  always_ff @(posedge clk) begin
    moment[0] <= product(s1, s1);
    moment[1] <= product(s2, s2);
    moment[2] <= product(s3, s3);
    moment[3] <= product(s1, s2);
    moment[4] <= product(s1, s3);
    moment[5] <= product(s2, s3);
    stokes_0  <= {1'b0, s0};
    stokes[0] <= s1;
    stokes[1] <= s2;
    stokes[2] <= s3;
  end

endmodule
