// =============================================================================
// osd_tap_grad_lane.sv : error and gradient products of one lane
// =============================================================================

module osd_tap_grad_lane
  import osd_pkg::*;
#(
    localparam int GX_W = 8,
    localparam int SC_W = 9,
    localparam int E_W  = SYM_W + 2,
    localparam int PR_W = E_W + GX_W
) (
    input  logic                                                    clk,
    input  logic signed [      1:0][      1:0][SYM_W-1:0]           y,
    input  logic signed [      1:0][      1:0][SYM_W-1:0]           err,
    input  logic        [ SC_W-1:0]                                 scale,
    input  logic                                                    rde,
    input  logic                                                    dd,
    input  logic signed [      3:0][NTAPS-1:0][ GX_W-1:0]           window,
    output logic signed [NFILT-1:0][NTAPS-1:0][      3:0][PR_W-1:0] prod
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int SQ_W = 2 * SYM_W;
  localparam int R_W = 16;  // R2 - |y|^2, 1.0 = 2**14
  localparam int YS_W = SYM_W + 2;  // scaled output, 1.0 = 2**11
  localparam int EF_W = YS_W + R_W;  // y_s (R2 - |y|^2), 1.0 = 2**25

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [YS_W-1:0] ys_t;
  typedef logic signed [E_W-1:0] err_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [R_W-1:0] rad_t;
  typedef logic signed [EF_W-1:0] ef_t;
  typedef logic signed [PR_W-1:0] pr_t;

  // ---------------------------------------------------------------------------
  // CMA and radius-directed error y (R2 - |y|^2), clamped at R2 - |y|^2 = -2
  // ---------------------------------------------------------------------------
  localparam int FULL_W = SQ_W + 2;
  localparam logic signed [FULL_W-1:0] ONE_SQ = FULL_W'(1) <<< (2 * SYM_FRAC);
  localparam logic signed [FULL_W-1:0] RAD_MIN = -(FULL_W'(1) <<< (2 * SYM_FRAC + 1));

  // 16QAM rings 0.2, 1.0, 1.8 and the edges 0.6, 1.4 between them
  localparam logic signed [FULL_W-1:0] RING_INNER = FULL_W'(52429);
  localparam logic signed [FULL_W-1:0] RING_OUTER = FULL_W'(471859);
  localparam logic signed [FULL_W-1:0] EDGE_INNER = FULL_W'(157286);
  localparam logic signed [FULL_W-1:0] EDGE_OUTER = FULL_W'(367002);

  // powers above which R2 - |y|^2 falls below the clamp
  localparam logic signed [FULL_W-1:0] CLAMP_ONE = ONE_SQ - RAD_MIN;
  localparam logic signed [FULL_W-1:0] CLAMP_OUTER = RING_OUTER - RAD_MIN;

  ys_t  [1:0][1:0] ys_1;
  ys_t  [1:0][1:0] ys_2;
  sq_t  [1:0][1:0] sq_1;
  rad_t [1:0]      rad;
  rad_t [1:0]      rad_2;
  ef_t  [1:0][1:0] ef_3;
  sym_t [1:0][1:0] err_1;
  err_t [1:0][1:0] e_sel;

  // The differences and compares all hang off the power sum, so the ring
  // choice adds a multiplexer and no adder level.
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      logic signed [FULL_W-1:0] power;
      logic signed [FULL_W-1:0] diff;
      logic                     clamp;
      power = FULL_W'(sq_1[a][0]) + FULL_W'(sq_1[a][1]);

      if (!rde) begin
        diff  = ONE_SQ - power;
        clamp = power > CLAMP_ONE;
      end else if (power < EDGE_INNER) begin
        diff  = RING_INNER - power;
        clamp = 1'b0;
      end else if (power < EDGE_OUTER) begin
        diff  = ONE_SQ - power;
        clamp = 1'b0;
      end else begin
        diff  = RING_OUTER - power;
        clamp = power > CLAMP_OUTER;
      end

      if (clamp) begin
        rad[a] = -R_W'(1 << 15);
      end else begin
        rad[a] = R_W'(diff >>> (2 * SYM_FRAC - 14));
      end
    end
  end

  // The CMA and radius-directed errors keep two bits above the symbol
  // format, so they need no saturation ahead of the gradient products.
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int c = 0; c < 2; c++) begin
        if (dd) begin
          e_sel[a][c] = E_W'(err_1[a][c]);
        end else begin
          e_sel[a][c] = E_W'(ef_3[a][c] >>> 16);
        end
      end
    end
  end

  // The operands are sign-extended by hand. With signed typed operands the
  // products came out unsigned in Verilator 5.052 at P = 64.
  function automatic sq_t square(logic [SYM_W-1:0] value);
    sq_t wide;
    wide = {{SYM_W{value[SYM_W-1]}}, value};
    return wide * wide;
  endfunction

  function automatic ef_t radial(logic [YS_W-1:0] value, logic [R_W-1:0] radius);
    ef_t value_wide;
    ef_t radius_wide;
    value_wide  = {{R_W{value[YS_W-1]}}, value};
    radius_wide = {{YS_W{radius[R_W-1]}}, radius};
    return value_wide * radius_wide;
  endfunction

  // Both scalings sit in the first stage beside the squares, so every
  // stage keeps one multiplier.
  localparam int SP_W = SYM_W + SC_W + 1;

  function automatic logic signed [SP_W-1:0] scaled(logic [SYM_W-1:0] value, logic [SC_W:0] factor);
    logic signed [SP_W-1:0] value_wide;
    logic signed [SP_W-1:0] factor_wide;
    value_wide  = {{(SP_W - SYM_W) {value[SYM_W-1]}}, value};
    factor_wide = {{(SP_W - SC_W - 1) {factor[SC_W]}}, factor};
    return value_wide * factor_wide;
  endfunction

  logic signed [  SC_W:0] factor;
  logic signed [SP_W-1:0] y_scaled  [2][2];
  logic signed [SP_W-1:0] err_scaled[2][2];

  assign factor = $signed({1'b0, scale});

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int c = 0; c < 2; c++) begin
        y_scaled[a][c]   = scaled(y[a][c], factor);
        err_scaled[a][c] = scaled(err[a][c], factor);
      end
    end
  end

  always_ff @(posedge clk) begin
    ys_2  <= ys_1;
    rad_2 <= rad;
    for (int a = 0; a < 2; a++) begin
      for (int c = 0; c < 2; c++) begin
        sq_1[a][c]  <= square(y[a][c]);
        ys_1[a][c]  <= YS_W'(y_scaled[a][c] >>> (SC_W - 3));
        err_1[a][c] <= SYM_W'(err_scaled[a][c] >>> (SC_W - 1));
        ef_3[a][c]  <= radial(ys_2[a][c], rad_2[a]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products e_a conj(x_b), one per filter and tap
  // ---------------------------------------------------------------------------
  function automatic pr_t term(logic [E_W-1:0] error, logic [GX_W-1:0] sample);
    pr_t error_wide;
    pr_t sample_wide;
    error_wide  = {{(PR_W - E_W) {error[E_W-1]}}, error};
    sample_wide = {{(PR_W - GX_W) {sample[GX_W-1]}}, sample};
    return error_wide * sample_wide;
  endfunction

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        prod[f][k][0] <= term(e_sel[f/2][0], window[2*(f%2)][NTAPS-1-k]);
        prod[f][k][1] <= term(e_sel[f/2][1], window[2*(f%2)+1][NTAPS-1-k]);
        prod[f][k][2] <= term(e_sel[f/2][1], window[2*(f%2)][NTAPS-1-k]);
        prod[f][k][3] <= term(e_sel[f/2][0], window[2*(f%2)+1][NTAPS-1-k]);
      end
    end
  end

endmodule
