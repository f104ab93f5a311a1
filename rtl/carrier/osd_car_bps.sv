// =============================================================================
// osd_car_bps.sv : 16-phase blind phase search for 16QAM
// =============================================================================

module osd_car_bps
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic [         P-1:0][ SYM_W-1:0] z_re,
    input  logic [         P-1:0][ SYM_W-1:0] z_im,
    input  logic [P/SUB_SYMS-1:0]             gate,
    input  logic [         P-1:0]             dense,
    input  logic [           3:0]             half,
    output logic [P/SUB_SYMS-1:0][TEST_W-1:0] index
);

  localparam int NB = P / SUB_SYMS;
  localparam int HALF_MAX = (NB < 15) ? NB : 15;
  localparam int K = TEST_PHASES;
  localparam int PAIR_W = SQUARE_W + 2;
  localparam int SUB_W = PAIR_W + 1 - METRIC_SHIFT;
  localparam int SUB_MAX = (2 * SUB_SYMS * (2 ** DIST_W - 1) ** 2) >> METRIC_SHIFT;
  localparam int WINDOW_W = $clog2((2 * HALF_MAX + 1) * SUB_MAX + 1);
  localparam int S_SUB = 7;
  localparam int S_SAVED = 1;

  // gate applies to the sub-block sums
  logic [NB-1:0] gate_d[S_SUB-1:1];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 1; s < S_SUB; s++) begin
        gate_d[s] <= '0;
      end
    end else begin
      gate_d[1] <= gate;
      for (int s = 2; s < S_SUB; s++) begin
        gate_d[s] <= gate_d[s-1];
      end
    end
  end

  // ===========================================================================
  // Squared distances and sub-block sums
  // ===========================================================================
  logic [K-1:0][SQUARE_W-1:0] sq_re[P];
  logic [K-1:0][SQUARE_W-1:0] sq_im[P];
  logic [  PAIR_W-1:0] pair [K][P/2];
  logic [   SUB_W-1:0] sub  [K][ NB];

  for (genvar i = 0; i < P; i++) begin : g_lane
    osd_car_bps_lane u_lane (
        .clk  (clk),
        .z_re (z_re[i]),
        .z_im (z_im[i]),
        .dense(dense[i]),
        .sq_re(sq_re[i]),
        .sq_im(sq_im[i])
    );
  end

  function automatic logic [SUB_W-1:0] sub_metric(logic [PAIR_W-1:0] low, logic [PAIR_W-1:0] high);
    logic [PAIR_W:0] sum;
    sum = (PAIR_W + 1)'(low) + (PAIR_W + 1)'(high);
    return SUB_W'(sum >> METRIC_SHIFT);
  endfunction

  always_ff @(posedge clk) begin
    for (int k = 0; k < K; k++) begin
      for (int i = 0; i < P / 2; i++) begin
        pair[k][i] <= PAIR_W'(sq_re[2*i][k]) + PAIR_W'(sq_im[2*i][k])
            + PAIR_W'(sq_re[2*i+1][k]) + PAIR_W'(sq_im[2*i+1][k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < K; k++) begin
      for (int b = 0; b < NB; b++) begin
        sub[k][b] <= gate_d[S_SUB-1][b] ? sub_metric(pair[k][2*b], pair[k][2*b+1]) : '0;
      end
    end
  end

  // ===========================================================================
  // Window sums from running prefix sums
  // ===========================================================================
  // The prefix wraps at WINDOW_W bits, which is harmless because the widest
  // window (2 HALF_MAX + 1 sub-blocks at SUB_MAX) stays below 2^WINDOW_W and
  // is a difference of two prefixes. WINDOW_W is 18 at P = 8 and 20 at P = 64.
  logic [WINDOW_W-1:0] ks1      [K] [  NB];
  logic [WINDOW_W-1:0] ks2      [K] [  NB];
  logic [WINDOW_W-1:0] ks3      [K] [  NB];
  logic [WINDOW_W-1:0] ks4      [K] [  NB];
  logic [WINDOW_W-1:0] lvl2     [K] [  NB];
  logic [WINDOW_W-1:0] lvl4     [K] [  NB];
  logic [WINDOW_W-1:0] run      [K];
  logic [WINDOW_W-1:0] pre      [4] [   K] [NB];
  logic [WINDOW_W-1:0] flat     [K] [4*NB];
  logic [WINDOW_W-1:0] window   [K] [  NB];
  logic [         3:0] half_eff;

  // Kogge-Stone prefix, distances 1 and 2 then 4 and 8
  always_comb begin
    for (int k = 0; k < K; k++) begin
      for (int b = 0; b < NB; b++) begin
        ks1[k][b] = WINDOW_W'(sub[k][b]) + ((b >= 1) ? WINDOW_W'(sub[k][(b>=1)?b-1 : 0]) : '0);
      end
      for (int b = 0; b < NB; b++) begin
        ks2[k][b] = ks1[k][b] + ((b >= 2) ? ks1[k][(b>=2)?b-2 : 0] : '0);
      end
      for (int b = 0; b < NB; b++) begin
        ks3[k][b] = lvl2[k][b] + ((b >= 4) ? lvl2[k][(b>=4)?b-4 : 0] : '0);
      end
      for (int b = 0; b < NB; b++) begin
        ks4[k][b] = ks3[k][b] + ((b >= 8) ? ks3[k][(b>=8)?b-8 : 0] : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    lvl2 <= ks2;
    lvl4 <= ks4;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 0; k < K; k++) begin
        run[k] <= '0;
      end
    end else begin
      for (int k = 0; k < K; k++) begin
        run[k] <= run[k] + lvl4[k][NB-1];
      end
    end
  end

  // pre[0] holds the next cycle, pre[1] this one, pre[2] and pre[3] the two
  // cycles before it
  always_ff @(posedge clk) begin
    for (int k = 0; k < K; k++) begin
      for (int b = 0; b < NB; b++) begin
        pre[0][k][b] <= run[k] + lvl4[k][b];
      end
    end
    for (int c = 1; c < 4; c++) begin
      pre[c] <= pre[c-1];
    end
  end

  if (HALF_MAX >= 15) begin : g_half_full
    assign half_eff = half;
  end else begin : g_half_clamp
    assign half_eff = (half > 4'(HALF_MAX)) ? 4'(HALF_MAX) : half;
  end

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < K; k++) begin
        for (int b = 0; b < NB; b++) begin
          flat[k][(3-c)*NB+b] = pre[c][k][b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < K; k++) begin
      for (int b = 0; b < NB; b++) begin
        for (int h = 0; h <= HALF_MAX; h++) begin
          if (half_eff == 4'(h)) begin
            window[k][b] <= flat[k][2*NB+b+h] - flat[k][2*NB+b-h-1];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Smallest window sum
  // ===========================================================================
  // The higher test phase wins only when strictly smaller, so a tie goes to
  // the smallest k.
  typedef struct packed {
    logic [WINDOW_W-1:0] value;
    logic [TEST_W-1:0]   index;
  } best_t;

  best_t level1[NB] [K/2];
  best_t level2[NB] [K/4];
  best_t level3[NB] [K/8];
  best_t level4[NB];

  function automatic best_t pick(best_t low, best_t high);
    return (high.value < low.value) ? high : low;
  endfunction

  // two comparison levels, then one a stage
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      for (int i = 0; i < K / 2; i++) begin
        level1[b][i] =
            pick({window[2*i][b], TEST_W'(2 * i)}, {window[2*i+1][b], TEST_W'(2 * i + 1)});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NB; b++) begin
      for (int i = 0; i < K / 4; i++) begin
        level2[b][i] <= pick(level1[b][2*i], level1[b][2*i+1]);
      end
      for (int i = 0; i < K / 8; i++) begin
        level3[b][i] <= pick(level2[b][2*i], level2[b][2*i+1]);
      end
      level4[b] <= pick(level3[b][0], level3[b][1]);
    end
  end

  // The lanes take one stage fewer than the arctangent, so the index waits
  // S_SAVED cycles to stay in step with it.
  logic [NB-1:0][TEST_W-1:0] index_d[S_SAVED];

  always_ff @(posedge clk) begin
    for (int b = 0; b < NB; b++) begin
      index_d[0][b] <= level4[b].index;
    end
    for (int s = 1; s < S_SAVED; s++) begin
      index_d[s] <= index_d[s-1];
    end
  end

  assign index = index_d[S_SAVED-1];

  if (NB > 16 || P % SUB_SYMS != 0 || K != 16) begin : g_check
    $error("osd_car_bps: P must be a multiple of 4 and at most 64, with 16 test phases");
  end

endmodule
