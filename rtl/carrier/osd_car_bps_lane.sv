// =============================================================================
// osd_car_bps_lane.sv : squared distances of one symbol, all test phases
// =============================================================================

module osd_car_bps_lane
  import osd_pkg::*;
  import osd_car_pkg::*;
  import osd_car_tables_pkg::*;
(
    input  logic                                 clk,
    input  logic [      SYM_W-1:0]               z_re,
    input  logic [      SYM_W-1:0]               z_im,
    input  logic                                 dense,
    output logic [TEST_PHASES-1:0][SQUARE_W-1:0] sq_re,
    output logic [TEST_PHASES-1:0][SQUARE_W-1:0] sq_im
);

  localparam int K = TEST_PHASES;
  localparam int ROT_W = SYM_W + 1;
  localparam int GAP_W = SYM_W + 1;
  localparam int PROD_W = SYM_W + TEST_FRAC;
  localparam int DIST_MAX = 2 ** DIST_W - 1;

  // ===========================================================================
  // Test rotations
  // ===========================================================================
  // Test phases k and K - k share their four products, because the cosine of
  // one is the sine of the other. Each product is a sum of shifted operands
  // over the signed digits of its constant.
  function automatic logic signed [PROD_W-1:0] times(logic signed [SYM_W-1:0] value, int k);
    logic signed [PROD_W-1:0] wide;
    logic signed [PROD_W-1:0] sum;
    wide = PROD_W'(value);
    sum  = '0;
    for (int i = 0; i <= TEST_FRAC; i++) begin
      if (TEST_PLUS[k][i]) begin
        sum = sum + (wide <<< i);
      end
      if (TEST_MINUS[k][i]) begin
        sum = sum - (wide <<< i);
      end
    end
    return sum;
  endfunction

  function automatic logic signed [ROT_W-1:0] round_rot(
      logic signed [PROD_W-1:0] left, logic signed [PROD_W-1:0] right, logic subtract);
    logic signed [PROD_W:0] sum;
    sum = subtract ? (PROD_W + 1)'(left) - (PROD_W + 1)'(right)
        : (PROD_W + 1)'(left) + (PROD_W + 1)'(right);
    return ROT_W'((sum + (PROD_W + 1)'(2 ** (TEST_FRAC - 1))) >>> TEST_FRAC);
  endfunction

  // The input is held one cycle, so that the offsets meet the symbol class
  // three cycles after the symbol.
  logic signed [ SYM_W-1:0] hold_re;
  logic signed [ SYM_W-1:0] hold_im;
  logic signed [ SYM_W-1:0] plain_re;
  logic signed [ SYM_W-1:0] plain_im;
  logic signed [PROD_W-1:0] prod_rc  [1:K/2];
  logic signed [PROD_W-1:0] prod_is  [1:K/2];
  logic signed [PROD_W-1:0] prod_ic  [1:K/2];
  logic signed [PROD_W-1:0] prod_rs  [1:K/2];
  logic signed [ ROT_W-1:0] rot_re   [    K];
  logic signed [ ROT_W-1:0] rot_im   [    K];

  always_ff @(posedge clk) begin
    hold_re  <= z_re;
    hold_im  <= z_im;
    plain_re <= hold_re;
    plain_im <= hold_im;
    for (int k = 1; k <= K / 2; k++) begin
      prod_rc[k] <= times(hold_re, k);
      prod_is[k] <= times(hold_im, K - k);
      prod_ic[k] <= times(hold_im, k);
      prod_rs[k] <= times(hold_re, K - k);
    end
  end

  // r = z (C_k - j S_k), and for K - k the same products with C and S exchanged
  always_ff @(posedge clk) begin
    rot_re[0] <= ROT_W'(plain_re);
    rot_im[0] <= ROT_W'(plain_im);
    for (int k = 1; k <= K / 2; k++) begin
      rot_re[k] <= round_rot(prod_rc[k], prod_is[k], 1'b0);
      rot_im[k] <= round_rot(prod_ic[k], prod_rs[k], 1'b1);
    end
    for (int k = 1; k < K / 2; k++) begin
      rot_re[K-k] <= round_rot(prod_rs[k], prod_ic[k], 1'b0);
      rot_im[K-k] <= round_rot(prod_is[k], prod_rc[k], 1'b1);
    end
  end

  // ===========================================================================
  // Offsets from the nearest level
  // ===========================================================================
  // abs(r) - level is formed as (r xor sign) + (sign - level), one adder.
  // The 16QAM level is picked on r itself, -QAM_EDGE < r < QAM_EDGE being the
  // inner level.
  function automatic logic signed [GAP_W-1:0] offset(logic signed [ROT_W-1:0] value, logic qam);
    logic                    sign;
    logic signed [GAP_W-1:0] folded;
    int                      level;
    sign   = value[ROT_W-1];
    folded = GAP_W'(value ^ {ROT_W{sign}});
    if (!qam) begin
      level = QPSK_AMP;
    end else if (value > -ROT_W'(QAM_EDGE) && value < ROT_W'(QAM_EDGE)) begin
      level = QAM_INNER;
    end else begin
      level = QAM_OUTER;
    end
    return folded + GAP_W'(int'(sign) - level);
  endfunction

  // An offset beyond the distance limit is kept as a flag beside its low
  // bits.
  function automatic logic outside(logic signed [GAP_W-1:0] value);
    return value > GAP_W'(DIST_MAX) || value < -GAP_W'(DIST_MAX);
  endfunction

  logic signed [GAP_W-1:0] gap_re [K];
  logic signed [GAP_W-1:0] gap_im [K];
  logic signed [ DIST_W:0] off_re [K];
  logic signed [ DIST_W:0] off_im [K];
  logic        [    K-1:0] far_re;
  logic        [    K-1:0] far_im;

  always_comb begin
    for (int k = 0; k < K; k++) begin
      gap_re[k] = offset(rot_re[k], dense);
      gap_im[k] = offset(rot_im[k], dense);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < K; k++) begin
      off_re[k] <= gap_re[k][DIST_W:0];
      off_im[k] <= gap_im[k][DIST_W:0];
      far_re[k] <= outside(gap_re[k]);
      far_im[k] <= outside(gap_im[k]);
    end
  end

  // ===========================================================================
  // Saturated squares
  // ===========================================================================
  // A negative offset enters as its ones' complement u, and (u + 1)^2 is
  // u^2 + 2u + 1, one more row of the squarer instead of a negation.
  function automatic logic [SQUARE_W-1:0] square(logic far, logic signed [DIST_W:0] value);
    logic                sign;
    logic [  DIST_W-1:0] u;
    logic [SQUARE_W-1:0] row;
    logic [SQUARE_W-1:0] sum;
    if (far) begin
      return SQUARE_W'(DIST_MAX * DIST_MAX);
    end
    sign = value[DIST_W];
    u = value[DIST_W-1:0] ^ {DIST_W{sign}};
    sum = SQUARE_W'({u, 1'b1}) & {SQUARE_W{sign}};
    for (int i = 0; i < DIST_W; i++) begin
      row = (SQUARE_W'(u >> (i + 1)) << (2 * i + 2)) | (SQUARE_W'(1) << (2 * i));
      sum = sum + (row & {SQUARE_W{u[i]}});
    end
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    for (int k = 0; k < K; k++) begin
      sq_re[k] <= square(far_re[k], off_re[k]);
      sq_im[k] <= square(far_im[k], off_im[k]);
    end
  end

  for (genvar k = 0; k <= K; k++) begin : g_digits
    if (TEST_PLUS[k] - TEST_MINUS[k] != TEST_COS[k]) begin : g_check
      $error("osd_car_bps_lane: signed digits of test phase %0d do not match TEST_COS", k);
    end
  end

endmodule
