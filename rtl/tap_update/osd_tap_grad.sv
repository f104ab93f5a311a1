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
    input logic [osd_pkg::EPOCH_W-1:0] src_epoch,
    input logic [5:0] src_addr,
    input logic signed [1:0][NG-1:0][1:0][osd_pkg::SYM_W-1:0] src_y,
    input logic signed [1:0][NG-1:0][1:0][osd_pkg::SYM_W-1:0] src_err,
    input logic [3:0] cma_shift,
    input logic [3:0] dd_shift,
    output logic rd_en,
    output logic [5:0] rd_addr,
    input logic [WORD_W-1:0] rd_data,
    output logic delta_valid,
    output logic delta_dd,
    output logic [osd_pkg::EPOCH_W-1:0] delta_epoch,
    output logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][DELTA_W-1:0] delta
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int LSTEP = P / NG;
  localparam int GX_W = 8;
  localparam int SQ_W = 2 * SYM_W;
  localparam int R_W = 16;  // 1 - |y|^2, 1.0 = 2**14
  localparam int EF_W = SYM_W + R_W;  // y (1 - |y|^2), 1.0 = 2**23
  localparam int PR_W = SYM_W + GX_W;  // e conj(x) term, 1.0 = 2**14
  localparam int T7_W = PR_W + 2;
  localparam int T8_W = T7_W + 2;
  localparam int SUM_W = T8_W + 2;
  localparam int N7 = NG / 2;
  localparam int N8 = NG / 8;
  localparam int LOG_NG = $clog2(NG);
  localparam int LSH_CMA = 9 - LOG_NG;  // 2**(2 - cma_shift) per cycle
  localparam int LSH_DD = 10 - LOG_NG;  // 2**(3 - dd_shift) per cycle
  localparam int WIDE_W = SUM_W + LSH_DD;
  localparam int NSTG = 10;

  // the lane tree below assumes 8 or 16 gradient lanes
  if (NG != 8 && NG != 16) begin : g_lane_check
    $error("osd_tap_grad: P must give 8 or 16 gradient lanes");
  end

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [GX_W-1:0] gx_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [R_W-1:0] rad_t;
  typedef logic signed [EF_W-1:0] ef_t;
  typedef logic signed [PR_W-1:0] pr_t;
  typedef logic signed [T7_W-1:0] t7_t;
  typedef logic signed [T8_W-1:0] t8_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  // ---------------------------------------------------------------------------
  // Control pipeline, stage s holds the token of source cycle s
  // ---------------------------------------------------------------------------
  logic [NSTG:2]              valid_q;
  logic [NSTG:2]              dd_q;
  logic [NSTG:2][EPOCH_W-1:0] epoch_q;
  logic [   4:2][        5:0] addr_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NSTG-1:2], src_valid};
    end
  end

  always_ff @(posedge clk) begin
    dd_q    <= {dd_q[NSTG-1:2], src_dd};
    epoch_q <= {epoch_q[NSTG-1:2], src_epoch};
    addr_q  <= {addr_q[3:2], src_addr};
  end

  assign rd_en   = valid_q[4];
  assign rd_addr = addr_q[4];

  // ---------------------------------------------------------------------------
  // CMA error y (1 - |y|^2), clamped at 1 - |y|^2 = -2
  // ---------------------------------------------------------------------------
  localparam int FULL_W = SQ_W + 2;
  localparam logic signed [FULL_W-1:0] ONE_SQ = FULL_W'(1) <<< (2 * SYM_FRAC);
  localparam logic signed [FULL_W-1:0] RAD_MIN = -(FULL_W'(1) <<< (2 * SYM_FRAC + 1));
  localparam logic signed [EF_W-1:0] EF_MAX = EF_W'((1 << (SYM_W - 1)) - 1) <<< 14;
  localparam logic signed [EF_W-1:0] EF_MIN = -(EF_W'(1 << (SYM_W - 1)) <<< 14);

  sym_t [1:0][NG-1:0][1:0] y_in;
  sym_t [1:0][NG-1:0][1:0] err_in;
  sym_t [1:0][NG-1:0][1:0] y_2;
  sym_t [1:0][NG-1:0][1:0] y_3;
  sq_t  [1:0][NG-1:0][1:0] sq_2;
  rad_t [1:0][NG-1:0]      rad;
  rad_t [1:0][NG-1:0]      rad_3;
  ef_t  [1:0][NG-1:0][1:0] ef_4;
  sym_t [1:0][NG-1:0][1:0] err_2;
  sym_t [1:0][NG-1:0][1:0] err_3;
  sym_t [1:0][NG-1:0][1:0] err_4;
  sym_t [1:0][NG-1:0][1:0] e_sel;
  sym_t [1:0][NG-1:0][1:0] e_5;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < NG; g++) begin
        logic signed [FULL_W-1:0] full;
        full = ONE_SQ - FULL_W'(sq_2[a][g][0]) - FULL_W'(sq_2[a][g][1]);
        if (full < RAD_MIN) begin
          rad[a][g] = -R_W'(1 << 15);
        end else begin
          rad[a][g] = R_W'(full >>> (2 * SYM_FRAC - 14));
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < NG; g++) begin
        for (int c = 0; c < 2; c++) begin
          if (dd_q[4]) begin
            e_sel[a][g][c] = err_4[a][g][c];
          end else if (ef_4[a][g][c] > EF_MAX) begin
            e_sel[a][g][c] = sym_t'((1 << (SYM_W - 1)) - 1);
          end else if (ef_4[a][g][c] < EF_MIN) begin
            e_sel[a][g][c] = sym_t'(-(1 << (SYM_W - 1)));
          end else begin
            e_sel[a][g][c] = sym_t'(ef_4[a][g][c] >>> 14);
          end
        end
      end
    end
  end

  assign y_in   = src_y;
  assign err_in = src_err;

  always_ff @(posedge clk) begin
    y_2   <= y_in;
    y_3   <= y_2;
    err_2 <= err_in;
    err_3 <= err_2;
    err_4 <= err_3;
    rad_3 <= rad;
    e_5   <= e_sel;
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < NG; g++) begin
        for (int c = 0; c < 2; c++) begin
          sq_2[a][g][c] <= SQ_W'(y_in[a][g][c] * y_in[a][g][c]);
          ef_4[a][g][c] <= EF_W'(y_3[a][g][c] * rad_3[a][g]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products e_a conj(x_b), one per filter, tap and lane
  // ---------------------------------------------------------------------------
  gx_t [3:0][NSPAN-1:0] xw;
  assign xw = rd_data;

  pr_t [NFILT-1:0][NTAPS-1:0][NG-1:0][3:0] prod_6;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int g = 0; g < NG; g++) begin
          prod_6[f][k][g][0] <= PR_W'(e_5[f/2][g][0] * xw[2*(f%2)][2*g*LSTEP+8-k]);
          prod_6[f][k][g][1] <= PR_W'(e_5[f/2][g][1] * xw[2*(f%2)+1][2*g*LSTEP+8-k]);
          prod_6[f][k][g][2] <= PR_W'(e_5[f/2][g][1] * xw[2*(f%2)][2*g*LSTEP+8-k]);
          prod_6[f][k][g][3] <= PR_W'(e_5[f/2][g][0] * xw[2*(f%2)+1][2*g*LSTEP+8-k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane sum, registered every two adder levels
  // ---------------------------------------------------------------------------
  t7_t [NFILT-1:0][NTAPS-1:0][1:0][N7-1:0] part;
  t7_t [NFILT-1:0][NTAPS-1:0][1:0][N7-1:0] part_7;
  t8_t [NFILT-1:0][NTAPS-1:0][1:0][N8-1:0] quad;
  t8_t [NFILT-1:0][NTAPS-1:0][1:0][N8-1:0] part_8;
  sum_t [NFILT-1:0][NTAPS-1:0][1:0] total;
  sum_t [NFILT-1:0][NTAPS-1:0][1:0] sum_9;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int i = 0; i < N7; i++) begin
          part[f][k][0][i] = (T7_W'(prod_6[f][k][2*i][0]) + T7_W'(prod_6[f][k][2*i][1]))
                             + (T7_W'(prod_6[f][k][2*i+1][0]) + T7_W'(prod_6[f][k][2*i+1][1]));
          part[f][k][1][i] = (T7_W'(prod_6[f][k][2*i][2]) - T7_W'(prod_6[f][k][2*i][3]))
                             + (T7_W'(prod_6[f][k][2*i+1][2]) - T7_W'(prod_6[f][k][2*i+1][3]));
        end
        for (int c = 0; c < 2; c++) begin
          for (int i = 0; i < N8; i++) begin
            quad[f][k][c][i] = (T8_W'(part_7[f][k][c][4*i]) + T8_W'(part_7[f][k][c][4*i+1]))
                               + (T8_W'(part_7[f][k][c][4*i+2]) + T8_W'(part_7[f][k][c][4*i+3]));
          end
          total[f][k][c] = SUM_W'(part_8[f][k][c][0]);
          if (N8 > 1) begin
            total[f][k][c] = SUM_W'(part_8[f][k][c][0]) + SUM_W'(part_8[f][k][c][N8-1]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    part_7 <= part;
    part_8 <= quad;
    sum_9  <= total;
  end

  // ---------------------------------------------------------------------------
  // Step scaling, floor, saturated to the increment width
  // ---------------------------------------------------------------------------
  localparam logic signed [WIDE_W-1:0] D_MAX = WIDE_W'((1 << (DELTA_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] D_MIN = -WIDE_W'(1 << (DELTA_W - 1));

  logic [3:0] shift_9;
  delta_t [NFILT-1:0][NTAPS-1:0][1:0] step;

  assign shift_9 = dd_q[9] ? dd_shift : cma_shift;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          logic signed [WIDE_W-1:0] wide;
          if (dd_q[9]) begin
            wide = WIDE_W'(sum_9[f][k][c]) <<< LSH_DD;
          end else begin
            wide = WIDE_W'(sum_9[f][k][c]) <<< LSH_CMA;
          end
          wide = wide >>> shift_9;
          if (wide > D_MAX) begin
            step[f][k][c] = D_MAX[DELTA_W-1:0];
          end else if (wide < D_MIN) begin
            step[f][k][c] = D_MIN[DELTA_W-1:0];
          end else begin
            step[f][k][c] = wide[DELTA_W-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    delta <= step;
  end

  assign delta_valid = valid_q[NSTG];
  assign delta_dd    = dd_q[NSTG];
  assign delta_epoch = epoch_q[NSTG];

endmodule
