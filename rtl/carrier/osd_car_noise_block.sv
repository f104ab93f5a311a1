// =============================================================================
// osd_car_noise_block.sv : residual power of one sub-block
// =============================================================================

module osd_car_noise_block
  import osd_pkg::*;
  import osd_car_pkg::*;
(
    input  logic                           clk,
    input  logic [SUB_SYMS-1:0][SYM_W-1:0] z_re,
    input  logic [SUB_SYMS-1:0][SYM_W-1:0] z_im,
    input  logic [SUB_SYMS-1:0][      1:0] known,
    input  logic                           keep,
    output logic [ 2*SYM_W-3:0]            residual
);

  localparam int CORR_W = SYM_W + 3;
  localparam int SQ_W = 2 * SYM_W + 3;
  localparam int EB_W = SQ_W - 6 + 1;

  // ---------------------------------------------------------------------------
  // Correlation and symbol powers
  // ---------------------------------------------------------------------------
  logic signed [CORR_W-1:0] blk_re;
  logic signed [CORR_W-1:0] blk_im;
  logic signed [ SYM_W-1:0] sym_re  [SUB_SYMS];
  logic signed [ SYM_W-1:0] sym_im  [SUB_SYMS];
  logic signed [  SQ_W-1:0] pow_rr  [SUB_SYMS];
  logic signed [  SQ_W-1:0] pow_ii  [SUB_SYMS];
  logic signed [  SQ_W-1:0] pow_pair[       2];

  osd_car_known_block u_known (
      .clk   (clk),
      .z_re  (z_re),
      .z_im  (z_im),
      .known (known),
      .blk_re(blk_re),
      .blk_im(blk_im)
  );

  always_comb begin
    for (int k = 0; k < SUB_SYMS; k++) begin
      sym_re[k] = z_re[k];
      sym_im[k] = z_im[k];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SUB_SYMS; k++) begin
      pow_rr[k] <= SQ_W'(sym_re[k] * sym_re[k]);
      pow_ii[k] <= SQ_W'(sym_im[k] * sym_im[k]);
    end
    for (int i = 0; i < 2; i++) begin
      pow_pair[i] <= pow_rr[2*i] + pow_ii[2*i] + pow_rr[2*i+1] + pow_ii[2*i+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Sum |z|^2 - |sum z conj(p)|^2 / 4
  // ---------------------------------------------------------------------------
  logic signed [SQ_W-1:0] blk_rr;
  logic signed [SQ_W-1:0] blk_ii;
  logic signed [SQ_W-1:0] blk_pow;
  logic signed [SQ_W-1:0] blk_sum;

  always_ff @(posedge clk) begin
    blk_rr  <= SQ_W'(blk_re * blk_re);
    blk_ii  <= SQ_W'(blk_im * blk_im);
    blk_pow <= pow_pair[0] + pow_pair[1];
  end

  // z conj(p) carries a factor sqrt(2), so the square is divided by 8
  assign blk_sum = blk_pow - ((blk_rr + blk_ii) >>> 3);

  always_ff @(posedge clk) begin
    residual <= keep ? EB_W'(blk_sum >>> 6) : '0;
  end

endmodule
