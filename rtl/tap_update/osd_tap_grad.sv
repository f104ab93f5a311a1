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
    output logic rd_dd,
    output logic [5:0] rd_dd_addr,
    output logic rd_eq,
    output logic [5:0] rd_eq_addr,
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

  typedef logic signed [GX_W-1:0] gx_t;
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
  assign rd_dd      = dd_now;
  assign rd_dd_addr = src_addr;
  assign rd_eq      = eq_valid_q[2];
  assign rd_eq_addr = eq_addr_q[2];

  // ---------------------------------------------------------------------------
  // Lanes: error and products e_a conj(x_b)
  // ---------------------------------------------------------------------------
  gx_t [3:0][NSPAN-1:0] xw;
  assign xw = rd_data;

  pr_t [NFILT-1:0][NTAPS-1:0][NG-1:0][3:0] prod_4;

  for (genvar g = 0; g < NG; g++) begin : g_lane
    logic signed [      1:0][      1:0][SYM_W-1:0] lane_y;
    logic signed [      1:0][      1:0][SYM_W-1:0] lane_err;
    gx_t         [      3:0][NTAPS-1:0]            lane_window;
    pr_t         [NFILT-1:0][NTAPS-1:0][      3:0] lane_prod;

    for (genvar a = 0; a < 2; a++) begin : g_pol
      assign lane_y[a]   = src_y[a][g];
      assign lane_err[a] = src_err[a][g];
    end

    for (genvar b = 0; b < 4; b++) begin : g_part
      assign lane_window[b] = xw[b][2*g*LSTEP+:NTAPS];
    end

    for (genvar f = 0; f < NFILT; f++) begin : g_filt
      for (genvar k = 0; k < NTAPS; k++) begin : g_tap
        assign prod_4[f][k][g] = lane_prod[f][k];
      end
    end

    osd_tap_grad_lane u_lane (
        .clk   (clk),
        .y     (lane_y),
        .err   (lane_err),
        .scale (src_scale),
        .rde   (rde_1),
        .dd    (dd_valid_1),
        .window(lane_window),
        .prod  (lane_prod)
    );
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
