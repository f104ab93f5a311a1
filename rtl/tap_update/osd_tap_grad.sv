// =============================================================================
// osd_tap_grad.sv : CMA error and block tap gradient
// =============================================================================

module osd_tap_grad #(
    parameter  int P       = 64,
    localparam int NG      = (P < 16) ? P : 16,
    localparam int NSPAN   = 2 * (NG - 1) * (P / NG) + 9,
    localparam int WORD_W  = 4 * NSPAN * 8,
    localparam int DELTA_W = 25
) (
    input logic clk,
    input logic rst,
    input logic src_valid,
    input logic src_dd,
    input logic src_rde,
    input logic [osd_pkg::EPOCH_W-1:0] src_epoch,
    input logic [5:0] src_addr,
    input logic [3:0] src_shift,
    input logic [8:0] src_scale,
    input logic signed [1:0][NG-1:0][1:0][osd_pkg::SYM_W-1:0] src_y,
    input logic signed [1:0][NG-1:0][1:0][osd_pkg::SYM_W-1:0] src_err,
    output logic rd_en,
    output logic [5:0] rd_addr,
    input logic [WORD_W-1:0] rd_data,
    output logic delta_valid,
    output logic delta_dd,
    output logic [osd_pkg::EPOCH_W-1:0] delta_epoch,
    output logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][DELTA_W-1:0] delta,
    output logic [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0] delta_over,
    output logic [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0] delta_under
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int LSTEP = P / NG;
  localparam int GX_W = 8;
  localparam int SQ_W = 2 * SYM_W;
  localparam int R_W = 16;  // R2 - |y|^2, 1.0 = 2**14
  localparam int SC_W = 9;  // step scale, 1.0 = 2**8
  localparam int YS_W = SYM_W + 2;  // scaled output, 1.0 = 2**11
  localparam int EF_W = YS_W + R_W;  // y_s (R2 - |y|^2), 1.0 = 2**25
  localparam int E_W = SYM_W + 2;  // error, 1.0 = 2**9
  localparam int PR_W = E_W + GX_W;  // e conj(x) term, 1.0 = 2**14
  localparam int T5_W = PR_W + 2;
  localparam int T6_W = T5_W + 2;
  localparam int SUM_W = T6_W + 2;
  localparam int THR_W = SUM_W + 1;
  localparam int N5 = NG / 2;
  localparam int N6 = NG / 8;
  localparam int LOG_NG = $clog2(NG);
  localparam int LSH_CMA = 9 - LOG_NG;  // 2**(2 - shift) per cycle
  localparam int LSH_DD = 10 - LOG_NG;  // 2**(3 - dd_shift) per cycle
  localparam int WIDE_W = SUM_W + LSH_DD;
  localparam int NTAIL = 3;  // products, two tree stages

  // the lane tree below assumes 8 or 16 gradient lanes
  if (NG != 8 && NG != 16) begin : g_lane_check
    $error("osd_tap_grad: P must give 8 or 16 gradient lanes");
  end

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [YS_W-1:0] ys_t;
  typedef logic signed [E_W-1:0] err_t;
  typedef logic signed [GX_W-1:0] gx_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [R_W-1:0] rad_t;
  typedef logic signed [EF_W-1:0] ef_t;
  typedef logic signed [PR_W-1:0] pr_t;
  typedef logic signed [T5_W-1:0] t5_t;
  typedef logic signed [T6_W-1:0] t6_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [THR_W-1:0] thr_t;

  // ---------------------------------------------------------------------------
  // Control pipelines
  // ---------------------------------------------------------------------------
  // An equalizer token spends three stages on its error and an error token
  // one on its scaling, then both share the products and the lane tree. An
  // error token takes the RAM read at the port and the products one cycle
  // later, the slots of the equalizer token two cycles ahead of it, which is
  // dropped.
  logic                            dd_now;
  logic [        3:1]              eq_valid_q;
  logic                            rde_1;
  logic [        3:1][EPOCH_W-1:0] eq_epoch_q;
  logic [        2:1][        5:0] eq_addr_q;
  logic [        3:1][        3:0] eq_shift_q;
  logic                            dd_valid_1;
  logic [EPOCH_W-1:0]              dd_epoch_1;
  logic [        3:0]              dd_shift_1;
  logic [    NTAIL:1]              tail_valid_q;
  logic [    NTAIL:1]              tail_dd_q;
  logic [    NTAIL:1][EPOCH_W-1:0] tail_epoch_q;
  logic [  NTAIL-1:1][        3:0] tail_shift_q;

  assign dd_now = src_valid && src_dd;

  always_ff @(posedge clk) begin
    if (rst) begin
      eq_valid_q   <= '0;
      dd_valid_1   <= 1'b0;
      tail_valid_q <= '0;
    end else begin
      eq_valid_q   <= {eq_valid_q[2] && !dd_now, eq_valid_q[1], src_valid && !src_dd};
      dd_valid_1   <= dd_now;
      tail_valid_q <= {tail_valid_q[NTAIL-1:1], dd_valid_1 || eq_valid_q[3]};
    end
  end

  always_ff @(posedge clk) begin
    rde_1        <= src_rde;
    eq_epoch_q   <= {eq_epoch_q[2:1], src_epoch};
    eq_addr_q    <= {eq_addr_q[1], src_addr};
    eq_shift_q   <= {eq_shift_q[2:1], src_shift};
    dd_epoch_1   <= src_epoch;
    dd_shift_1   <= src_shift;
    tail_dd_q    <= {tail_dd_q[NTAIL-1:1], dd_valid_1};
    tail_epoch_q <= {tail_epoch_q[NTAIL-1:1], dd_valid_1 ? dd_epoch_1 : eq_epoch_q[3]};
    tail_shift_q <= {tail_shift_q[NTAIL-2:1], dd_valid_1 ? dd_shift_1 : eq_shift_q[3]};
  end

  // an equalizer token's word arrives with its error, an error token's with
  // the scaled error
  assign rd_en   = dd_now || eq_valid_q[2];
  assign rd_addr = dd_now ? src_addr : eq_addr_q[2];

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

  sym_t [1:0][NG-1:0][1:0] y_in;
  sym_t [1:0][NG-1:0][1:0] err_in;
  ys_t  [1:0][NG-1:0][1:0] ys_1;
  ys_t  [1:0][NG-1:0][1:0] ys_2;
  sq_t  [1:0][NG-1:0][1:0] sq_1;
  rad_t [1:0][NG-1:0]      rad;
  rad_t [1:0][NG-1:0]      rad_2;
  ef_t  [1:0][NG-1:0][1:0] ef_3;
  sym_t [1:0][NG-1:0][1:0] err_1;
  err_t [1:0][NG-1:0][1:0] e_sel;

  // The differences and compares all hang off the power sum, so the ring
  // choice adds a multiplexer and no adder level.
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < NG; g++) begin
        logic signed [FULL_W-1:0] power;
        logic signed [FULL_W-1:0] diff;
        logic                     clamp;
        power = FULL_W'(sq_1[a][g][0]) + FULL_W'(sq_1[a][g][1]);

        if (!rde_1) begin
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
          rad[a][g] = -R_W'(1 << 15);
        end else begin
          rad[a][g] = R_W'(diff >>> (2 * SYM_FRAC - 14));
        end
      end
    end
  end

  // The CMA and radius-directed errors keep two bits above the symbol
  // format, so they need no saturation ahead of the gradient products.
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < NG; g++) begin
        for (int c = 0; c < 2; c++) begin
          if (dd_valid_1) begin
            e_sel[a][g][c] = E_W'(err_1[a][g][c]);
          end else begin
            e_sel[a][g][c] = E_W'(ef_3[a][g][c] >>> 16);
          end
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

  assign y_in   = src_y;
  assign err_in = src_err;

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

  logic signed [  SC_W:0] scale;
  logic signed [SP_W-1:0] y_scaled  [2][NG][2];
  logic signed [SP_W-1:0] err_scaled[2][NG][2];

  assign scale = $signed({1'b0, src_scale});

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < NG; g++) begin
        for (int c = 0; c < 2; c++) begin
          y_scaled[a][g][c]   = scaled(y_in[a][g][c], scale);
          err_scaled[a][g][c] = scaled(err_in[a][g][c], scale);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    ys_2  <= ys_1;
    rad_2 <= rad;
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < NG; g++) begin
        for (int c = 0; c < 2; c++) begin
          sq_1[a][g][c]  <= square(y_in[a][g][c]);
          ys_1[a][g][c]  <= YS_W'(y_scaled[a][g][c] >>> (SC_W - 3));
          err_1[a][g][c] <= SYM_W'(err_scaled[a][g][c] >>> (SC_W - 1));
          ef_3[a][g][c]  <= radial(ys_2[a][g][c], rad_2[a][g]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products e_a conj(x_b), one per filter, tap and lane
  // ---------------------------------------------------------------------------
  gx_t [3:0][NSPAN-1:0] xw;
  assign xw = rd_data;

  pr_t [NFILT-1:0][NTAPS-1:0][NG-1:0][3:0] prod_4;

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
        for (int g = 0; g < NG; g++) begin
          prod_4[f][k][g][0] <= term(e_sel[f/2][g][0], xw[2*(f%2)][2*g*LSTEP+8-k]);
          prod_4[f][k][g][1] <= term(e_sel[f/2][g][1], xw[2*(f%2)+1][2*g*LSTEP+8-k]);
          prod_4[f][k][g][2] <= term(e_sel[f/2][g][1], xw[2*(f%2)][2*g*LSTEP+8-k]);
          prod_4[f][k][g][3] <= term(e_sel[f/2][g][0], xw[2*(f%2)+1][2*g*LSTEP+8-k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane sum, registered every two adder levels
  // ---------------------------------------------------------------------------
  t5_t [NFILT-1:0][NTAPS-1:0][1:0][N5-1:0] part;
  t5_t [NFILT-1:0][NTAPS-1:0][1:0][N5-1:0] part_5;
  t6_t [NFILT-1:0][NTAPS-1:0][1:0][N6-1:0] quad;
  t6_t [NFILT-1:0][NTAPS-1:0][1:0][N6-1:0] part_6;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int i = 0; i < N5; i++) begin
          part[f][k][0][i] = (T5_W'(prod_4[f][k][2*i][0]) + T5_W'(prod_4[f][k][2*i][1]))
                             + (T5_W'(prod_4[f][k][2*i+1][0]) + T5_W'(prod_4[f][k][2*i+1][1]));
          part[f][k][1][i] = (T5_W'(prod_4[f][k][2*i][2]) - T5_W'(prod_4[f][k][2*i][3]))
                             + (T5_W'(prod_4[f][k][2*i+1][2]) - T5_W'(prod_4[f][k][2*i+1][3]));
        end
        for (int c = 0; c < 2; c++) begin
          for (int i = 0; i < N6; i++) begin
            quad[f][k][c][i] = (T6_W'(part_5[f][k][c][4*i]) + T6_W'(part_5[f][k][c][4*i+1]))
                               + (T6_W'(part_5[f][k][c][4*i+2]) + T6_W'(part_5[f][k][c][4*i+3]));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    part_5 <= part;
    part_6 <= quad;
  end

  // ---------------------------------------------------------------------------
  // Saturation limits of the token's step, ahead of the last level
  // ---------------------------------------------------------------------------
  // The limits are compared with the lane sum while the barrel shifter and
  // the accumulator add run, so the last stage holds two adder levels.
  localparam longint DMAX = (64'sd1 <<< (DELTA_W - 1)) - 1;
  localparam longint DMIN = -(64'sd1 <<< (DELTA_W - 1));
  localparam longint TMAX = (64'sd1 <<< (THR_W - 1)) - 1;
  localparam longint TMIN = -(64'sd1 <<< (THR_W - 1));

  function automatic thr_t clamp_thr(longint value);
    if (value > TMAX) begin
      return thr_t'(TMAX);
    end else if (value < TMIN) begin
      return thr_t'(TMIN);
    end
    return thr_t'(value);
  endfunction

  // largest sum that stays at or below D_MAX, smallest that stays at or above D_MIN
  function automatic thr_t limit_hi(logic dd, logic [3:0] shift);
    int up;
    up = (dd ? LSH_DD : LSH_CMA) - int'(shift);
    if (up >= 0) begin
      return clamp_thr(DMAX >>> up);
    end
    return clamp_thr(((DMAX + 1) <<< (-up)) - 1);
  endfunction

  function automatic thr_t limit_lo(logic dd, logic [3:0] shift);
    int up;
    up = (dd ? LSH_DD : LSH_CMA) - int'(shift);
    if (up >= 0) begin
      return clamp_thr(DMIN >>> up);
    end
    return clamp_thr(DMIN <<< (-up));
  endfunction

  thr_t hi_6;
  thr_t lo_6;
  logic [3:0] shift_6;

  always_ff @(posedge clk) begin
    hi_6    <= limit_hi(tail_dd_q[2], tail_shift_q[2]);
    lo_6    <= limit_lo(tail_dd_q[2], tail_shift_q[2]);
    shift_6 <= tail_shift_q[2];
  end

  // ---------------------------------------------------------------------------
  // Last level, step scaling and floor, beside the accumulator add
  // ---------------------------------------------------------------------------
  // The increment leaves unregistered. Its saturation is reported by the two
  // flags alone, because a saturated increment drives every accumulator
  // value past its own limit in the same direction.

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          sum_t total;
          logic signed [WIDE_W-1:0] wide;
          total = SUM_W'(part_6[f][k][c][0]);
          if (N6 > 1) begin
            total = SUM_W'(part_6[f][k][c][0]) + SUM_W'(part_6[f][k][c][N6-1]);
          end
          if (tail_dd_q[NTAIL]) begin
            wide = WIDE_W'(total) <<< LSH_DD;
          end else begin
            wide = WIDE_W'(total) <<< LSH_CMA;
          end
          wide                 = wide >>> shift_6;
          delta[f][k][c]       = wide[DELTA_W-1:0];
          delta_over[f][k][c]  = THR_W'(total) > hi_6;
          delta_under[f][k][c] = THR_W'(total) < lo_6;
        end
      end
    end
  end

  assign delta_valid = tail_valid_q[NTAIL];
  assign delta_dd    = tail_dd_q[NTAIL];
  assign delta_epoch = tail_epoch_q[NTAIL];

endmodule
