// =============================================================================
// osd_car_vv.sv : carrier phase, Viterbi-Viterbi or search, unwrapped
// =============================================================================

module osd_car_vv
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                               clk,
    input  logic                               rst,
    input  logic [         P-1:0][  SYM_W-1:0] z_re,
    input  logic [         P-1:0][  SYM_W-1:0] z_im,
    input  logic [P/SUB_SYMS-1:0]              gate,
    input  logic                               start,
    input  logic                               search,
    input  logic [         P-1:0]              dense,
    input  logic [           3:0]              half,
    input  logic [           3:0]              search_half,
    output logic [P/SUB_SYMS-1:0][THETA_W-1:0] raw,
    output logic [P/SUB_SYMS-1:0][PHASE_W-1:0] phase,
    output logic [   PHASE_W-1:0]              advance
);

  localparam int NB = P / SUB_SYMS;
  localparam int HALF_MAX = (NB < 15) ? NB : 15;
  localparam int POW_W = 12;  // squares and fourth powers
  localparam int S_POW = 4;  // fourth powers

  // ---------------------------------------------------------------------------
  // Control delays
  // ---------------------------------------------------------------------------
  logic [P/SUB_SYMS-1:0] gate_d[S_POW:1];
  logic [S_PHASE-1:1] start_d;
  logic [S_ANGLE:1] search_d;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 1; s <= S_POW; s++) begin
        gate_d[s] <= '0;
      end
      start_d  <= '0;
      search_d <= '0;
    end else begin
      gate_d[1] <= gate;
      for (int s = 2; s <= S_POW; s++) begin
        gate_d[s] <= gate_d[s-1];
      end
      start_d  <= {start_d[S_PHASE-2:1], start};
      search_d <= {search_d[S_ANGLE-1:1], search};
    end
  end

  // ---------------------------------------------------------------------------
  // Fourth powers
  // ---------------------------------------------------------------------------
  logic signed [POW_W-1:0] pw_re[P];
  logic signed [POW_W-1:0] pw_im[P];

  for (genvar k = 0; k < P; k++) begin : g_lane
    osd_car_vv_lane #(
        .POW_W(POW_W)
    ) u_lane (
        .clk  (clk),
        .z_re (z_re[k]),
        .z_im (z_im[k]),
        .pw_re(pw_re[k]),
        .pw_im(pw_im[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Sub-block sums and running prefix
  // ---------------------------------------------------------------------------
  logic signed [PRE_W-1:0] sub_re [NB];
  logic signed [PRE_W-1:0] sub_im [NB];
  logic signed [PRE_W-1:0] ks1_re [NB];
  logic signed [PRE_W-1:0] ks1_im [NB];
  logic signed [PRE_W-1:0] ks2_re [NB];
  logic signed [PRE_W-1:0] ks2_im [NB];
  logic signed [PRE_W-1:0] ks3_re [NB];
  logic signed [PRE_W-1:0] ks3_im [NB];
  logic signed [PRE_W-1:0] ks4_re [NB];
  logic signed [PRE_W-1:0] ks4_im [NB];
  logic signed [PRE_W-1:0] lvl2_re[NB];
  logic signed [PRE_W-1:0] lvl2_im[NB];
  logic signed [PRE_W-1:0] lvl4_re[NB];
  logic signed [PRE_W-1:0] lvl4_im[NB];
  logic signed [PRE_W-1:0] run_re;
  logic signed [PRE_W-1:0] run_im;
  logic signed [PRE_W-1:0] pre_re [ 4] [NB];
  logic signed [PRE_W-1:0] pre_im [ 4] [NB];

  logic signed [PRE_W-1:0] sum_re [NB];
  logic signed [PRE_W-1:0] sum_im [NB];

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      sum_re[b] = '0;
      sum_im[b] = '0;
      for (int i = 0; i < SUB_SYMS; i++) begin
        sum_re[b] = sum_re[b] + PRE_W'(pw_re[b*SUB_SYMS+i]);
        sum_im[b] = sum_im[b] + PRE_W'(pw_im[b*SUB_SYMS+i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NB; b++) begin
      sub_re[b] <= gate_d[S_POW][b] ? sum_re[b] : '0;
      sub_im[b] <= gate_d[S_POW][b] ? sum_im[b] : '0;
    end
  end

  // Kogge-Stone prefix, distances 1 and 2 then 4 and 8
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      ks1_re[b] = sub_re[b] + ((b >= 1) ? sub_re[(b>=1)?b-1 : 0] : '0);
      ks1_im[b] = sub_im[b] + ((b >= 1) ? sub_im[(b>=1)?b-1 : 0] : '0);
    end
    for (int b = 0; b < NB; b++) begin
      ks2_re[b] = ks1_re[b] + ((b >= 2) ? ks1_re[(b>=2)?b-2 : 0] : '0);
      ks2_im[b] = ks1_im[b] + ((b >= 2) ? ks1_im[(b>=2)?b-2 : 0] : '0);
    end
    for (int b = 0; b < NB; b++) begin
      ks3_re[b] = lvl2_re[b] + ((b >= 4) ? lvl2_re[(b>=4)?b-4 : 0] : '0);
      ks3_im[b] = lvl2_im[b] + ((b >= 4) ? lvl2_im[(b>=4)?b-4 : 0] : '0);
    end
    for (int b = 0; b < NB; b++) begin
      ks4_re[b] = ks3_re[b] + ((b >= 8) ? ks3_re[(b>=8)?b-8 : 0] : '0);
      ks4_im[b] = ks3_im[b] + ((b >= 8) ? ks3_im[(b>=8)?b-8 : 0] : '0);
    end
  end

  always_ff @(posedge clk) begin
    lvl2_re <= ks2_re;
    lvl2_im <= ks2_im;
    lvl4_re <= ks4_re;
    lvl4_im <= ks4_im;
  end

  // The running sum wraps, which is harmless because a window sum is the
  // difference of two running sums and fits the width.
  always_ff @(posedge clk) begin
    if (rst) begin
      run_re <= '0;
      run_im <= '0;
    end else begin
      run_re <= run_re + lvl4_re[NB-1];
      run_im <= run_im + lvl4_im[NB-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NB; b++) begin
      pre_re[0][b] <= run_re + lvl4_re[b];
      pre_im[0][b] <= run_im + lvl4_im[b];
    end
    for (int c = 1; c < 4; c++) begin
      pre_re[c] <= pre_re[c-1];
      pre_im[c] <= pre_im[c-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Centred window sums
  // ---------------------------------------------------------------------------
  // pre[0] holds the next cycle, pre[1] this one, pre[2] and pre[3] the two
  // cycles before it.
  logic signed [PRE_W-1:0] flat_re  [4*NB];
  logic signed [PRE_W-1:0] flat_im  [4*NB];
  logic signed [PRE_W-1:0] win_re   [  NB];
  logic signed [PRE_W-1:0] win_im   [  NB];
  logic        [      3:0] half_eff;

  if (HALF_MAX >= 15) begin : g_half_full
    assign half_eff = half;
  end else begin : g_half_clamp
    assign half_eff = (half > 4'(HALF_MAX)) ? 4'(HALF_MAX) : half;
  end

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int b = 0; b < NB; b++) begin
        flat_re[(3-c)*NB+b] = pre_re[c][b];
        flat_im[(3-c)*NB+b] = pre_im[c][b];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NB; b++) begin
      for (int h = 0; h <= HALF_MAX; h++) begin
        if (half_eff == 4'(h)) begin
          win_re[b] <= flat_re[2*NB+b+h] - flat_re[2*NB+b-h-1];
          win_im[b] <= flat_im[2*NB+b+h] - flat_im[2*NB+b-h-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Angles, a quarter of the fourth-power angle
  // ---------------------------------------------------------------------------
  // The QPSK points raised to the fourth power sit at one half turn, so the
  // arctangent starts from that offset.
  logic [PHASE_W-1:0] angle[NB];

  for (genvar b = 0; b < NB; b++) begin : g_atan
    osd_car_atan #(
        .WIDTH (PRE_W),
        .OFFSET(PHASE_W'(2 ** (PHASE_W - 1)))
    ) u_atan (
        .clk  (clk),
        .x    (win_re[b]),
        .y    (win_im[b]),
        .angle(angle[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Blind phase search
  // ---------------------------------------------------------------------------
  // Its classes arrive at S_CLASS and its index at S_ANGLE, in step with the
  // arctangent.
  logic [NB-1:0][TEST_W-1:0] test_index;

  osd_car_bps #(
      .P(P)
  ) u_bps (
      .clk  (clk),
      .rst  (rst),
      .z_re (z_re),
      .z_im (z_im),
      .gate (gate),
      .dense(dense),
      .half (search_half),
      .index(test_index)
  );

  // ---------------------------------------------------------------------------
  // Unwrapping, prefix of the steps with the previous cycle as carry-in
  // ---------------------------------------------------------------------------
  logic        [THETA_W-1:0] theta      [                 NB];
  logic        [THETA_W-1:0] theta_last;
  logic signed [PHASE_W-1:0] step       [                 NB];
  logic signed [PHASE_W-1:0] us1        [                 NB];
  logic signed [PHASE_W-1:0] us2        [                 NB];
  logic signed [PHASE_W-1:0] us3        [                 NB];
  logic signed [PHASE_W-1:0] us4        [                 NB];
  logic signed [PHASE_W-1:0] ul1        [                 NB];
  logic signed [PHASE_W-1:0] ul3        [                 NB];
  logic        [THETA_W-1:0] theta_first[S_PHASE-1:S_ANGLE+1];
  logic        [PHASE_W-1:0] carry;
  logic        [PHASE_W-1:0] base;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      logic [THETA_W-1:0] previous;
      logic [THETA_W-1:0] delta;
      theta[b] = search_d[S_ANGLE] ? {test_index[b], (THETA_W - TEST_W)'(0)} : angle[b][PHASE_W-1:2];
      if (b == 0) begin
        previous = start_d[S_ANGLE] ? theta[0] : theta_last;
      end else begin
        previous = theta[(b>=1)?b-1 : 0];
      end
      delta   = theta[b] - previous;
      step[b] = PHASE_W'($signed(delta));
    end
    for (int b = 0; b < NB; b++) begin
      us1[b] = step[b] + ((b >= 1) ? step[(b>=1)?b-1 : 0] : '0);
    end
    for (int b = 0; b < NB; b++) begin
      us2[b] = ul1[b] + ((b >= 2) ? ul1[(b>=2)?b-2 : 0] : '0);
    end
    for (int b = 0; b < NB; b++) begin
      us3[b] = us2[b] + ((b >= 4) ? us2[(b>=4)?b-4 : 0] : '0);
    end
    for (int b = 0; b < NB; b++) begin
      us4[b] = ul3[b] + ((b >= 8) ? ul3[(b>=8)?b-8 : 0] : '0);
    end
  end

  assign base = start_d[S_PHASE-1] ? PHASE_W'(theta_first[S_PHASE-1]) : carry;

  // The raw phase leaves ahead of the unwrapping for the decision-directed
  // errors, which do not depend on whole quarter turns.
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      raw[b] = theta[b];
    end
  end

  always_ff @(posedge clk) begin
    theta_last             <= theta[NB-1];
    ul1                    <= us1;
    ul3                    <= us3;
    theta_first[S_ANGLE+1] <= theta[0];
    theta_first[S_ANGLE+2] <= theta_first[S_ANGLE+1];
    for (int b = 0; b < NB; b++) begin
      phase[b] <= base + PHASE_W'(us4[b]);
    end
    advance <= PHASE_W'(us4[NB-1]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      carry <= '0;
    end else begin
      carry <= base + PHASE_W'(us4[NB-1]);
    end
  end

  if (NB > 16 || P % SUB_SYMS != 0) begin : g_check
    $error("osd_car_vv: P must be a multiple of 4 and at most 64");
  end

endmodule
