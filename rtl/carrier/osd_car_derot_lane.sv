// =============================================================================
// osd_car_derot_lane.sv : derotation of one symbol by its sub-block phase
// =============================================================================

module osd_car_derot_lane
  import osd_pkg::*;
  import osd_car_pkg::*;
(
    input  logic             clk,
    input  logic [SYM_W-1:0] z_re,
    input  logic [SYM_W-1:0] z_im,
    input  logic [COS_W-1:0] cosine,
    input  logic [COS_W-1:0] sine,
    output logic [SYM_W-1:0] u_re,
    output logic [SYM_W-1:0] u_im
);

  localparam int DPROD_W = SYM_W + COS_W;

  // ---------------------------------------------------------------------------
  // Products, rounding and saturation
  // ---------------------------------------------------------------------------
  logic signed [DPROD_W-1:0] dp_rc;
  logic signed [DPROD_W-1:0] dp_is;
  logic signed [DPROD_W-1:0] dp_ic;
  logic signed [DPROD_W-1:0] dp_rs;
  logic        [  SYM_W-1:0] limit_re;
  logic        [  SYM_W-1:0] limit_im;

  // u = z (cos - j sin)
  always_ff @(posedge clk) begin
    dp_rc <= $signed(z_re) * $signed(cosine);
    dp_is <= $signed(z_im) * $signed(sine);
    dp_ic <= $signed(z_im) * $signed(cosine);
    dp_rs <= $signed(z_re) * $signed(sine);
  end

  always_ff @(posedge clk) begin
    limit_re <= sym_limit(LIMIT_W'(dp_rc) + LIMIT_W'(dp_is), 1'b1);
    limit_im <= sym_limit(LIMIT_W'(dp_ic) - LIMIT_W'(dp_rs), 1'b1);
    u_re     <= limit_re;
    u_im     <= limit_im;
  end

endmodule
