// =============================================================================
// osd_car_quad_block.sv : derotated preamble correlation of one sub-block
// =============================================================================

module osd_car_quad_block
  import osd_pkg::*;
  import osd_car_pkg::*;
(
    input  logic                                  clk,
    input  logic        [SUB_SYMS-1:0][SYM_W-1:0] z_re,
    input  logic        [SUB_SYMS-1:0][SYM_W-1:0] z_im,
    input  logic        [SUB_SYMS-1:0][      1:0] known,
    input  logic signed [   COS_W-1:0]            cosine,
    input  logic signed [   COS_W-1:0]            sine,
    input  logic                                  keep,
    output logic        [   SYM_W+4:0]            rot_re,
    output logic        [   SYM_W+4:0]            rot_im
);

  localparam int CORR_W = SYM_W + 3;
  localparam int PROD_W = CORR_W + COS_W;
  localparam int AB_W = CORR_W + 2;

  logic signed [CORR_W-1:0] blk_re;
  logic signed [CORR_W-1:0] blk_im;

  osd_car_known_block u_known (
      .clk   (clk),
      .z_re  (z_re),
      .z_im  (z_im),
      .known (known),
      .blk_re(blk_re),
      .blk_im(blk_im)
  );

  // ---------------------------------------------------------------------------
  // Derotation by the carrier phase of the sub-block
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] prod_rc;
  logic signed [PROD_W-1:0] prod_is;
  logic signed [PROD_W-1:0] prod_ic;
  logic signed [PROD_W-1:0] prod_rs;

  always_ff @(posedge clk) begin
    prod_rc <= blk_re * cosine;
    prod_is <= blk_im * sine;
    prod_ic <= blk_im * cosine;
    prod_rs <= blk_re * sine;
  end

  always_ff @(posedge clk) begin
    if (keep) begin
      rot_re <= AB_W'((prod_rc + prod_is) >>> COS_FRAC);
      rot_im <= AB_W'((prod_ic - prod_rs) >>> COS_FRAC);
    end else begin
      rot_re <= '0;
      rot_im <= '0;
    end
  end

endmodule
