// =============================================================================
// osd_tap_seed.sv : seed engine with first-order PMD, both halves
// =============================================================================

module osd_tap_seed #(
    parameter int ACC_W = 24
) (
    input logic clk,
    input logic rst,
    input logic start,
    input logic signed [osd_pkg::NFILT-1:0][2:0] offset,
    input logic signed [1:0][1:0][1:0][osd_pkg::JONES_W-1:0] jones,
    input logic signed [2:0][osd_pkg::JONES_W-1:0] state,
    input logic [osd_pkg::PMD_TAU_W-1:0] tau,
    input logic filter_on,
    input logic signed [osd_pkg::NTAPS-1:0][1:0][osd_pkg::TAP_W-1:0] precomp,
    input logic prepare,
    input logic signed [osd_pkg::FREQ_W-1:0] rot_freq,
    input logic rot_valid,
    input logic [osd_pkg::PMD_TAU_W-1:0] rot_tau,
    input logic rot_weak,
    input logic rot_keep,
    input logic rot_kept,
    output logic busy,
    output logic ready,
    output logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][ACC_W-1:0] plus,
    output logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][ACC_W-1:0] minus
);

  import osd_pkg::*;
  import osd_tap_pmd_table_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats and steps
  // ---------------------------------------------------------------------------
  localparam int COEF_W = 16;  // table value, 1.0 = 2**14
  localparam int COEF_FRAC = 14;
  localparam int FP_W = COEF_W + TAP_W;  // filter product
  localparam int FS_W = FP_W + 3;  // filter sums
  localparam int ROT_W = FS_W + 2;  // rotated filter sums
  localparam int PR_W = TAP_W + JONES_W;  // tap product, 1.0 = 2**27
  localparam int CX_W = PR_W + 1;  // complex part
  localparam int SUM_W = PR_W + 2;  // plus or minus sum
  localparam int DROP = JONES_FRAC + TAP_FRAC - (ACC_W - 3);
  localparam int K_DROP = JONES_FRAC;
  localparam int STEP_W = 4;
  localparam int STEP_READY = 15;
  localparam int ENTRY_MAX = PMD_ENTRIES - 1;
  localparam int CENTRE = 2;  // table taps j = -2 to 2
  localparam logic signed [JONES_W-1:0] ONE = JONES_W'(1 << JONES_FRAC);

  typedef logic signed [JONES_W-1:0] jones_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [FP_W-1:0] fp_t;
  typedef logic signed [FS_W-1:0] fs_t;
  typedef logic signed [PR_W-1:0] pr_t;
  typedef logic signed [CX_W-1:0] cx_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [3:0] tap_index_t;

  // a0, a1, a2, d1, d2
  typedef coef_t [4:0] entry_t;

  // entry scaled by cos (0) and sin (1)
  typedef entry_t [1:0] scaled_t;

  function automatic entry_t table_entry(logic [PMD_TAU_W-1:0] index, logic on);
    entry_t value;
    int     row;
    row      = !on ? 0 : (int'(index) > ENTRY_MAX) ? ENTRY_MAX : int'(index);
    value[0] = PMD_A0[row];
    value[1] = PMD_A1[row];
    value[2] = PMD_A2[row];
    value[3] = PMD_D1[row];
    value[4] = PMD_D2[row];
    return value;
  endfunction

  function automatic tap_t [1:0] pre_tap(tap_t [NTAPS-1:0][1:0] taps, int index);
    if (index < 0 || index >= NTAPS) begin
      return '0;
    end
    return taps[index];
  endfunction

  function automatic tap_t sat_tap(logic signed [ROT_W-1:0] value);
    logic signed [ROT_W-1:0] shifted;
    shifted = value >>> COEF_FRAC;
    if (shifted > ROT_W'((1 << (TAP_W - 1)) - 1)) begin
      return tap_t'((1 << (TAP_W - 1)) - 1);
    end else if (shifted < -ROT_W'(1 << (TAP_W - 1))) begin
      return tap_t'(-(1 << (TAP_W - 1)));
    end
    return tap_t'(shifted);
  endfunction

  function automatic acc_t sat_acc(sum_t value);
    sum_t shifted;
    shifted = value >>> DROP;
    if (shifted > SUM_W'((1 << (ACC_W - 1)) - 1)) begin
      return acc_t'((1 << (ACC_W - 1)) - 1);
    end else if (shifted < -SUM_W'(1 << (ACC_W - 1))) begin
      return acc_t'(-(1 << (ACC_W - 1)));
    end
    return acc_t'(shifted);
  endfunction

  function automatic jones_t sat_jones(sum_t value);
    sum_t shifted;
    shifted = value >>> K_DROP;
    if (shifted > SUM_W'((1 << (JONES_W - 1)) - 1)) begin
      return jones_t'((1 << (JONES_W - 1)) - 1);
    end else if (shifted < -SUM_W'(1 << (JONES_W - 1))) begin
      return jones_t'(-(1 << (JONES_W - 1)));
    end
    return jones_t'(shifted);
  endfunction

  // The operands are sign-extended by hand. With signed typed arguments the
  // product came out unsigned in Verilator 5.052 for this module.
  function automatic pr_t mul(logic [JONES_W-1:0] left, logic [JONES_W-1:0] right);
    pr_t left_wide;
    pr_t right_wide;
    left_wide  = {{(PR_W - JONES_W) {left[JONES_W-1]}}, left};
    right_wide = {{(PR_W - JONES_W) {right[JONES_W-1]}}, right};
    return left_wide * right_wide;
  endfunction

  function automatic fs_t widen_fp(fp_t value);
    return FS_W'(value);
  endfunction

  function automatic logic signed [ROT_W-1:0] widen_fs(fs_t value);
    return ROT_W'(value);
  endfunction

  function automatic sum_t widen_cx(cx_t value);
    return SUM_W'(value);
  endfunction

  function automatic cx_t widen_pr(pr_t value);
    return CX_W'(value);
  endfunction

  function automatic scaled_t scale_entry(entry_t value, jones_t rot_cos, jones_t rot_sin);
    scaled_t scaled;
    for (int i = 0; i < 5; i++) begin
      scaled[0][i] = coef_t'(mul(rot_cos, value[i]) >>> COEF_FRAC);
      scaled[1][i] = coef_t'(mul(rot_sin, value[i]) >>> COEF_FRAC);
    end
    return scaled;
  endfunction

  function automatic jones_t neg_sat(jones_t value);
    return (value == jones_t'(-(1 << (JONES_W - 1)))) ? jones_t'((1 << (JONES_W - 1)) - 1) : -value;
  endfunction

  // ---------------------------------------------------------------------------
  // Job step and inputs
  // ---------------------------------------------------------------------------
  // A start ends the job in progress. The caller decides which requests may
  // do that.
  logic        [STEP_W-1:0]           step_q;
  jones_t      [       1:0][1:0][1:0] m_q;
  jones_t      [       1:0][1:0][1:0] sigma_q;  // p . sigma
  scaled_t                            coef_q;
  logic signed [ NFILT-1:0][2:0]      off_q;
  jones_t                             rot_cos;
  jones_t                             rot_sin;
  scaled_t                            start_coef;

  osd_tap_rotation u_rotation (
      .clk         (clk),
      .rst         (rst),
      .prepare     (prepare),
      .offset      (rot_freq),
      .offset_valid(rot_valid),
      .tau         (rot_tau),
      .tau_weak    (rot_weak),
      .keep        (rot_keep),
      .use_kept    (rot_kept),
      .rot_cos     (rot_cos),
      .rot_sin     (rot_sin)
  );

  // A job without the PMD filter takes no rotation either.
  assign start_coef = scale_entry(
      table_entry(tau, filter_on), filter_on ? rot_cos : ONE, filter_on ? rot_sin : '0
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      step_q <= '0;
    end else if (start) begin
      step_q <= STEP_W'(1);
    end else if (step_q == STEP_W'(STEP_READY)) begin
      step_q <= '0;
    end else if (step_q != '0) begin
      step_q <= step_q + STEP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      m_q              <= jones;
      coef_q           <= start_coef;
      off_q            <= offset;
      sigma_q[0][0][0] <= state[0];
      sigma_q[0][0][1] <= '0;
      sigma_q[0][1][0] <= state[1];
      sigma_q[0][1][1] <= neg_sat(state[2]);
      sigma_q[1][0][0] <= state[1];
      sigma_q[1][0][1] <= state[2];
      sigma_q[1][1][0] <= neg_sat(state[0]);
      sigma_q[1][1][1] <= '0;
    end
  end

  assign busy  = step_q != '0 && step_q != STEP_W'(STEP_READY);
  assign ready = step_q == STEP_W'(STEP_READY);

  // ---------------------------------------------------------------------------
  // Scaled table taps times precomp, one tap index per cycle
  // ---------------------------------------------------------------------------
  // Products of each scaled set in the order a0 p[k], a1 p[k-1], a1 p[k+1],
  // a2 p[k-2], a2 p[k+2], d1 p[k-1], d1 p[k+1], d2 p[k-2], d2 p[k+2].
  logic                       f2_valid;
  tap_index_t                 f2_tap;
  fp_t        [1:0][8:0][1:0] fprod_q;
  logic                       f3_valid;
  tap_index_t                 f3_tap;
  fs_t        [1:0][1:0]      near_q;
  fs_t        [1:0][1:0]      far_q;
  fs_t        [1:0][1:0]      odd_q;
  logic                       f4_valid;
  tap_index_t                 f4_tap;
  tap_t       [1:0]           a_q;
  tap_t       [1:0]           d_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
      f4_valid <= 1'b0;
    end else begin
      f2_valid <= !start && step_q >= STEP_W'(1) && step_q <= STEP_W'(NTAPS);
      f3_valid <= !start && f2_valid;
      f4_valid <= !start && f3_valid;
    end
  end

  // precomp taps k - 2 to k + 2 of the tap in this stage
  tap_t [4:0][1:0] window;

  always_comb begin
    for (int j = -CENTRE; j <= CENTRE; j++) begin
      window[j+CENTRE] = pre_tap(precomp, int'(step_q) - 1 + j);
    end
  end

  always_ff @(posedge clk) begin
    f2_tap <= tap_index_t'(step_q - STEP_W'(1));
    for (int set = 0; set < 2; set++) begin
      for (int c = 0; c < 2; c++) begin
        fprod_q[set][0][c] <= mul(coef_q[set][0], window[2][c]);
        fprod_q[set][1][c] <= mul(coef_q[set][1], window[1][c]);
        fprod_q[set][2][c] <= mul(coef_q[set][1], window[3][c]);
        fprod_q[set][3][c] <= mul(coef_q[set][2], window[0][c]);
        fprod_q[set][4][c] <= mul(coef_q[set][2], window[4][c]);
        fprod_q[set][5][c] <= mul(coef_q[set][3], window[1][c]);
        fprod_q[set][6][c] <= mul(coef_q[set][3], window[3][c]);
        fprod_q[set][7][c] <= mul(coef_q[set][4], window[0][c]);
        fprod_q[set][8][c] <= mul(coef_q[set][4], window[4][c]);
      end
    end
  end

  // d[j] takes p[k - j], so d1 goes with p[k-1] and -d1 with p[k+1]
  always_ff @(posedge clk) begin
    f3_tap <= f2_tap;
    for (int set = 0; set < 2; set++) begin
      for (int c = 0; c < 2; c++) begin
        near_q[set][c] <= widen_fp(
            fprod_q[set][0][c]
        ) + widen_fp(
            fprod_q[set][1][c]
        ) + widen_fp(
            fprod_q[set][2][c]
        );
        far_q[set][c] <= widen_fp(fprod_q[set][3][c]) + widen_fp(fprod_q[set][4][c]);
        odd_q[set][c] <= (widen_fp(
            fprod_q[set][5][c]
        ) - widen_fp(
            fprod_q[set][6][c]
        )) + (widen_fp(
            fprod_q[set][7][c]
        ) - widen_fp(
            fprod_q[set][8][c]
        ));
      end
    end
  end

  // A = c a - j s d and D = c d - j s a, each part on its own
  always_ff @(posedge clk) begin
    f4_tap <= f3_tap;
    a_q[0] <= sat_tap((widen_fs(near_q[0][0]) + widen_fs(far_q[0][0])) + widen_fs(odd_q[1][1]));
    a_q[1] <= sat_tap((widen_fs(near_q[0][1]) + widen_fs(far_q[0][1])) - widen_fs(odd_q[1][0]));
    d_q[0] <= sat_tap(widen_fs(odd_q[0][0]) + (widen_fs(near_q[1][1]) + widen_fs(far_q[1][1])));
    d_q[1] <= sat_tap(widen_fs(odd_q[0][1]) - (widen_fs(near_q[1][0]) + widen_fs(far_q[1][0])));
  end

  // ---------------------------------------------------------------------------
  // Element products, shared by M (p . sigma) and the taps
  // ---------------------------------------------------------------------------
  // Element [r][c] forms x1 y1 + x2 y2. For K at step 1 that is
  // M[r][0] sigma[0][c] + M[r][1] sigma[1][c], and for tap k it is
  // A[k] M[r][c] and D[k] K[r][c].
  logic                       k_pass;
  logic                       k_pick_q;
  jones_t     [1:0][1:0][1:0] k_q;
  logic                       f5_valid;
  logic                       f5_kpass;
  tap_index_t                 f5_tap;
  pr_t        [1:0][1:0][7:0] prod_q;

  assign k_pass = !start && step_q == STEP_W'(1);

  // The operands of the K pass are picked by a register of their own, set in
  // the cycle after a start (step 1), so that neither the start port nor the
  // step compare lies ahead of the multipliers. A start in the K pass cycle
  // still clears f5_kpass, and the products of that cycle are never used.
  always_ff @(posedge clk) begin
    if (rst) begin
      k_pick_q <= 1'b0;
    end else begin
      k_pick_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      f5_valid <= 1'b0;
      f5_kpass <= 1'b0;
    end else begin
      f5_valid <= !start && f4_valid;
      f5_kpass <= k_pass;
    end
  end

  always_ff @(posedge clk) begin
    f5_tap <= f4_tap;
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 2; c++) begin
        jones_t [1:0] x1;
        jones_t [1:0] y1;
        jones_t [1:0] x2;
        jones_t [1:0] y2;
        if (k_pick_q) begin
          x1 = sigma_q[0][c];
          y1 = m_q[r][0];
          x2 = sigma_q[1][c];
          y2 = m_q[r][1];
        end else begin
          x1 = a_q;
          y1 = m_q[r][c];
          x2 = d_q;
          y2 = k_q[r][c];
        end
        prod_q[r][c][0] <= mul(x1[0], y1[0]);
        prod_q[r][c][1] <= mul(x1[1], y1[1]);
        prod_q[r][c][2] <= mul(x1[0], y1[1]);
        prod_q[r][c][3] <= mul(x1[1], y1[0]);
        prod_q[r][c][4] <= mul(x2[0], y2[0]);
        prod_q[r][c][5] <= mul(x2[1], y2[1]);
        prod_q[r][c][6] <= mul(x2[0], y2[1]);
        prod_q[r][c][7] <= mul(x2[1], y2[0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Complex parts, then both signs
  // ---------------------------------------------------------------------------
  logic                       f6_valid;
  logic                       f6_kpass;
  tap_index_t                 f6_tap;
  cx_t        [1:0][1:0][1:0] first_q;  // [r][c][re, im]
  cx_t        [1:0][1:0][1:0] second_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      f6_valid <= 1'b0;
      f6_kpass <= 1'b0;
    end else begin
      f6_valid <= !start && f5_valid;
      f6_kpass <= !start && f5_kpass;
    end
  end

  always_ff @(posedge clk) begin
    f6_tap <= f5_tap;
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 2; c++) begin
        first_q[r][c][0]  <= widen_pr(prod_q[r][c][0]) - widen_pr(prod_q[r][c][1]);
        first_q[r][c][1]  <= widen_pr(prod_q[r][c][2]) + widen_pr(prod_q[r][c][3]);
        second_q[r][c][0] <= widen_pr(prod_q[r][c][4]) - widen_pr(prod_q[r][c][5]);
        second_q[r][c][1] <= widen_pr(prod_q[r][c][6]) + widen_pr(prod_q[r][c][7]);
      end
    end
  end

  sum_t [1:0][1:0][1:0] sum_plus;
  sum_t [1:0][1:0][1:0] sum_minus;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 2; c++) begin
        for (int part = 0; part < 2; part++) begin
          sum_plus[r][c][part]  = widen_cx(first_q[r][c][part]) + widen_cx(second_q[r][c][part]);
          sum_minus[r][c][part] = widen_cx(first_q[r][c][part]) - widen_cx(second_q[r][c][part]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (f6_kpass) begin
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < 2; c++) begin
          for (int part = 0; part < 2; part++) begin
            k_q[r][c][part] <= sat_jones(sum_plus[r][c][part]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Seed buffers
  // ---------------------------------------------------------------------------
  // Tap k of filter f lands at k + offset. A tap whose source lies outside
  // the filter is cleared with the first write of the job.
  function automatic int source_tap(int tap, logic [2:0] offset_bits);
    return tap - int'($signed(offset_bits));
  endfunction

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      for (int j = 0; j < NTAPS; j++) begin
        if (f6_valid && int'(f6_tap) == source_tap(j, off_q[f])) begin
          for (int part = 0; part < 2; part++) begin
            plus[f][j][part]  <= sat_acc(sum_plus[f/2][f%2][part]);
            minus[f][j][part] <= sat_acc(sum_minus[f/2][f%2][part]);
          end
        end else if (f6_valid && f6_tap == '0 && (source_tap(
                j, off_q[f]
            ) < 0 || source_tap(
                j, off_q[f]
            ) >= NTAPS)) begin
          plus[f][j]  <= '0;
          minus[f][j] <= '0;
        end
      end
    end
  end

endmodule
