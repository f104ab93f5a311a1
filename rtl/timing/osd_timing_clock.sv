// =============================================================================
// osd_timing_clock.sv : feed-forward clock phase from the live preamble
// =============================================================================

module osd_timing_clock #(
    parameter int P        = 64,
    parameter int CORDIC_W = 30
) (
    input  logic                                           clk,
    input  logic                                           rst,
    input  logic [             2*P-1:0][osd_pkg::FE_W-1:0] x_re,
    input  logic [             2*P-1:0][osd_pkg::FE_W-1:0] x_im,
    input  logic [             2*P-1:0][osd_pkg::FE_W-1:0] y_re,
    input  logic [             2*P-1:0][osd_pkg::FE_W-1:0] y_im,
    input  logic                                           start,
    input  logic                                           start_ctx,
    input  logic [                15:0]                    line_min,
    output logic                                           done,
    output logic                                           done_ctx,
    output logic [osd_pkg::PHASE_W-1:0]                    phase,
    output logic                                           line_weak,

    // Stokes components of the line, C0 to C3, held from the determinant
    output logic signed [3:0][1:0][16:0] line_stokes,

    // passes of the PMD estimate through the determinant CORDIC
    input  logic                       pass_valid,
    input  logic                       pass_rotate,
    input  logic signed [CORDIC_W-1:0] pass_x,
    input  logic signed [CORDIC_W-1:0] pass_y,
    input  logic        [        15:0] pass_z,
    output logic signed [CORDIC_W-1:0] pass_x_out,
    output logic signed [CORDIC_W-1:0] pass_y_out,
    output logic        [        15:0] pass_angle
);
  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // The line matrix is accumulated over samples 0 to P - 1 of every cycle,
  // pairing sample k with k + 1 for the quadrature part.
  localparam int WINDOW = T_CLK_LAST - T_JOB_START + 1;
  localparam int WIN_LOG = $clog2(WINDOW);
  localparam int PROD_W = 2 * FE_W;
  localparam int LAM_N = 2 * P;
  localparam int POW_N = 4 * P;
  localparam int LAM_SUM_W = PROD_W + $clog2(LAM_N);
  localparam int POW_SUM_W = PROD_W + $clog2(POW_N);
  localparam int ACC_W = POW_SUM_W + WIN_LOG + 1;
  localparam int LAM_REGS = $clog2(LAM_N) / 2;
  localparam int POW_REGS = $clog2(POW_N) / 2;
  localparam int NORM_TOP = 13;
  localparam int DET_W = 34;
  localparam int DET_STAGES = 4;
  localparam int C0_W = 20;
  localparam int DET_SCALE = 5;
  localparam int SHIFTS = ACC_W - NORM_TOP + 1;

  // Accumulators of the line matrix, see the unit document for the algebra
  localparam int LXX_RE = 0;
  localparam int LYY_RE = 1;
  localparam int LXX_IM = 2;
  localparam int LYY_IM = 3;
  localparam int A_RE = 4;
  localparam int A_IM = 5;
  localparam int B_RE = 6;
  localparam int B_IM = 7;
  localparam int NACC = 8;

  // Odd samples and the subtracted cross terms enter one's complemented. Each
  // accumulator receives exactly P such terms per cycle, and the accumulator
  // starts from WINDOW * P to cancel the bias.
  localparam logic signed [ACC_W-1:0] BIAS = ACC_W'(WINDOW * P);

  // ---------------------------------------------------------------------------
  // Window control
  // ---------------------------------------------------------------------------
  logic [WIN_LOG:0] win_count;
  logic             win_on;
  logic             win_last;

  assign win_on   = start || (win_count != 0);
  assign win_last = start ? (WINDOW == 1) : (win_count == (WIN_LOG + 1)'(WINDOW - 1));

  always_ff @(posedge clk) begin
    if (rst) begin
      win_count <= '0;
    end else if (start) begin
      win_count <= (WIN_LOG + 1)'(1);
    end else if (win_count != 0) begin
      win_count <= win_last ? '0 : win_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: products of each sample pair
  // ---------------------------------------------------------------------------
  typedef logic signed [PROD_W-1:0] prod_t;

  prod_t xr_sq  [P];
  prod_t xi_sq  [P];
  prod_t yr_sq  [P];
  prod_t yi_sq  [P];
  prod_t xr_next[P];
  prod_t xi_next[P];
  prod_t yr_next[P];
  prod_t yi_next[P];
  prod_t xy_rr  [P];
  prod_t xy_ii  [P];
  prod_t xy_ir  [P];
  prod_t xy_ri  [P];
  prod_t xny_rr [P];
  prod_t xny_ii [P];
  prod_t xny_ir [P];
  prod_t xny_ri [P];

  for (genvar k = 0; k < P; k++) begin : g_prod
    osd_timing_line_lane u_lane (
        .clk    (clk),
        .xr     (x_re[k]),
        .xi     (x_im[k]),
        .yr     (y_re[k]),
        .yi     (y_im[k]),
        .xr1    (x_re[k+1]),
        .xi1    (x_im[k+1]),
        .yr1    (y_re[k+1]),
        .yi1    (y_im[k+1]),
        .xr_sq  (xr_sq[k]),
        .xi_sq  (xi_sq[k]),
        .yr_sq  (yr_sq[k]),
        .yi_sq  (yi_sq[k]),
        .xr_next(xr_next[k]),
        .xi_next(xi_next[k]),
        .yr_next(yr_next[k]),
        .yi_next(yi_next[k]),
        .xy_rr  (xy_rr[k]),
        .xy_ii  (xy_ii[k]),
        .xy_ir  (xy_ir[k]),
        .xy_ri  (xy_ri[k]),
        .xny_rr (xny_rr[k]),
        .xny_ii (xny_ii[k]),
        .xny_ir (xny_ir[k]),
        .xny_ri (xny_ri[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Tree terms with the alternating sign
  // ---------------------------------------------------------------------------
  logic [ NACC-1:0][ LAM_N-1:0][PROD_W-1:0] lam_term;
  logic [POW_N-1:0][PROD_W-1:0]             pow_term;

  function automatic prod_t signed_term(input prod_t value, input logic negate);
    return negate ? ~value : value;
  endfunction

  for (genvar k = 0; k < P; k++) begin : g_term
    localparam bit ODD = (k % 2 == 1);
    assign lam_term[LXX_RE][2*k]   = signed_term(xr_sq[k], ODD);
    assign lam_term[LXX_RE][2*k+1] = signed_term(xi_sq[k], ODD);
    assign lam_term[LYY_RE][2*k]   = signed_term(yr_sq[k], ODD);
    assign lam_term[LYY_RE][2*k+1] = signed_term(yi_sq[k], ODD);
    assign lam_term[LXX_IM][2*k]   = signed_term(xr_next[k], ODD);
    assign lam_term[LXX_IM][2*k+1] = signed_term(xi_next[k], ODD);
    assign lam_term[LYY_IM][2*k]   = signed_term(yr_next[k], ODD);
    assign lam_term[LYY_IM][2*k+1] = signed_term(yi_next[k], ODD);
    assign lam_term[A_RE][2*k]     = signed_term(xy_rr[k], ODD);
    assign lam_term[A_RE][2*k+1]   = signed_term(xy_ii[k], ODD);
    assign lam_term[A_IM][2*k]     = signed_term(xy_ir[k], ODD);
    assign lam_term[A_IM][2*k+1]   = signed_term(xy_ri[k], !ODD);
    assign lam_term[B_RE][2*k]     = signed_term(xny_rr[k], ODD);
    assign lam_term[B_RE][2*k+1]   = signed_term(xny_ii[k], ODD);
    assign lam_term[B_IM][2*k]     = signed_term(xny_ir[k], ODD);
    assign lam_term[B_IM][2*k+1]   = signed_term(xny_ri[k], !ODD);
    assign pow_term[4*k]           = xr_sq[k];
    assign pow_term[4*k+1]         = xi_sq[k];
    assign pow_term[4*k+2]         = yr_sq[k];
    assign pow_term[4*k+3]         = yi_sq[k];
  end

  // ---------------------------------------------------------------------------
  // Trees and accumulators
  // ---------------------------------------------------------------------------
  logic [LAM_REGS+1:0] lam_on;
  logic [LAM_REGS+1:0] lam_first;
  logic [LAM_REGS+1:0] lam_last;
  logic [POW_REGS+1:0] pow_on;
  logic [POW_REGS+1:0] pow_first;
  logic                ctx_pipe  [LAM_REGS+1];

  assign lam_on[0]    = win_on;
  assign lam_first[0] = start;
  assign lam_last[0]  = win_on && win_last;
  assign pow_on[0]    = win_on;
  assign pow_first[0] = start;

  always_ff @(posedge clk) begin
    if (rst) begin
      lam_on[LAM_REGS+1:1]    <= '0;
      lam_first[LAM_REGS+1:1] <= '0;
      lam_last[LAM_REGS+1:1]  <= '0;
      pow_on[POW_REGS+1:1]    <= '0;
      pow_first[POW_REGS+1:1] <= '0;
    end else begin
      lam_on[LAM_REGS+1:1]    <= lam_on[LAM_REGS:0];
      lam_first[LAM_REGS+1:1] <= lam_first[LAM_REGS:0];
      lam_last[LAM_REGS+1:1]  <= lam_last[LAM_REGS:0];
      pow_on[POW_REGS+1:1]    <= pow_on[POW_REGS:0];
      pow_first[POW_REGS+1:1] <= pow_first[POW_REGS:0];
    end
  end

  always_ff @(posedge clk) begin
    ctx_pipe[0] <= start ? start_ctx : ctx_pipe[0];
    for (int i = 1; i <= LAM_REGS; i++) begin
      ctx_pipe[i] <= ctx_pipe[i-1];
    end
  end

  logic signed [ACC_W-1:0] lam_acc [NACC];
  logic signed [ACC_W-1:0] pow_acc;

  for (genvar a = 0; a < NACC; a++) begin : g_lam
    logic signed [LAM_SUM_W-1:0] cycle_sum;

    osd_tree_sum #(
        .N (LAM_N),
        .IW(PROD_W),
        .OW(LAM_SUM_W)
    ) u_tree (
        .clk  (clk),
        .terms(lam_term[a]),
        .sum  (cycle_sum)
    );

    always_ff @(posedge clk) begin
      if (lam_on[LAM_REGS+1]) begin
        lam_acc[a] <= (lam_first[LAM_REGS+1] ? BIAS : lam_acc[a]) + ACC_W'(cycle_sum);
      end
    end
  end

  logic signed [POW_SUM_W-1:0] pow_cycle;

  osd_tree_sum #(
      .N (POW_N),
      .IW(PROD_W),
      .OW(POW_SUM_W)
  ) u_pow (
      .clk  (clk),
      .terms(pow_term),
      .sum  (pow_cycle)
  );

  always_ff @(posedge clk) begin
    if (pow_on[POW_REGS+1]) begin
      pow_acc <= (pow_first[POW_REGS+1] ? '0 : pow_acc) + ACC_W'(pow_cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization shift from the running power
  // ---------------------------------------------------------------------------
  // The power is at most doubled by the last cycles of the window, so a shift
  // that puts the running power below 2^13 puts the final power below 2^14.
  // Every line-matrix entry is bounded by the power.
  // The shift is also kept as a one-hot select and as the mask of the bits
  // that must equal the sign, so that the stage ahead of the multipliers has
  // no barrel shifter and tests the saturation beside the selection.
  logic [       5:0] top_bit;
  logic [       5:0] next_shift;
  logic [       5:0] norm_shift;
  logic [SHIFTS-1:0] shift_select;
  logic [ ACC_W-1:0] sign_mask;

  always_comb begin
    top_bit = '0;
    for (int b = 0; b < ACC_W; b++) begin
      if (pow_acc[b]) begin
        top_bit = 6'(b);
      end
    end
  end

  assign next_shift = (top_bit >= 6'(NORM_TOP)) ? top_bit - 6'(NORM_TOP - 1) : '0;

  always_ff @(posedge clk) begin
    norm_shift <= next_shift;
    for (int sh = 0; sh < SHIFTS; sh++) begin
      shift_select[sh] <= next_shift == 6'(sh);
    end
    for (int b = 0; b < ACC_W; b++) begin
      sign_mask[b] <= b >= 15 + int'(next_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Post-processing valid chain
  // ---------------------------------------------------------------------------
  logic [5:0] post;
  logic       post_ctx[6];

  always_ff @(posedge clk) begin
    if (rst) begin
      post <= '0;
    end else begin
      post <= {post[4:0], lam_last[LAM_REGS+1]};
    end
  end

  always_ff @(posedge clk) begin
    post_ctx[0] <= ctx_pipe[LAM_REGS];
    for (int i = 1; i < 6; i++) begin
      post_ctx[i] <= post_ctx[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage P1: normalized entries and their products
  // ---------------------------------------------------------------------------
  typedef logic signed [15:0] norm_t;
  typedef logic signed [31:0] wide_t;

  function automatic norm_t normalize(input logic signed [ACC_W-1:0] value,
                                      input logic [SHIFTS-1:0] select,
                                      input logic [ACC_W-1:0] mask);
    norm_t picked;
    logic  over;
    picked = '0;
    for (int sh = 0; sh < SHIFTS; sh++) begin
      picked = picked | (norm_t'(value >>> sh) & {16{select[sh]}});
    end
    over = |((value ^{ACC_W{value[ACC_W-1]}}) & mask);
    if (!over) begin
      return picked;
    end
    return value[ACC_W-1] ? 16'sh8001 : 16'sh7fff;
  endfunction

  norm_t                  n_entry    [NACC];
  wide_t                  p_re_re;
  wide_t                  p_im_im;
  wide_t                  p_re_im;
  wide_t                  p_im_re;
  wide_t                  p_ar_ar;
  wide_t                  p_ai_ai;
  wide_t                  p_br_br;
  wide_t                  p_bi_bi;
  wide_t                  p_ar_br;
  wide_t                  p_ai_bi;
  logic        [     5:0] shift_hold;
  logic signed [C0_W-1:0] c0_re;
  logic signed [C0_W-1:0] c0_im;

  for (genvar a = 0; a < NACC; a++) begin : g_norm
    assign n_entry[a] = normalize(lam_acc[a], shift_select, sign_mask);
  end

  always_ff @(posedge clk) begin
    p_re_re    <= n_entry[LXX_RE] * n_entry[LYY_RE];
    p_im_im    <= n_entry[LXX_IM] * n_entry[LYY_IM];
    p_re_im    <= n_entry[LXX_RE] * n_entry[LYY_IM];
    p_im_re    <= n_entry[LXX_IM] * n_entry[LYY_RE];
    p_ar_ar    <= n_entry[A_RE] * n_entry[A_RE];
    p_ai_ai    <= n_entry[A_IM] * n_entry[A_IM];
    p_br_br    <= n_entry[B_RE] * n_entry[B_RE];
    p_bi_bi    <= n_entry[B_IM] * n_entry[B_IM];
    p_ar_br    <= n_entry[A_RE] * n_entry[B_RE];
    p_ai_bi    <= n_entry[A_IM] * n_entry[B_IM];
    c0_re      <= C0_W'(n_entry[LXX_RE]) + C0_W'(n_entry[LYY_RE]);
    c0_im      <= C0_W'(n_entry[LXX_IM]) + C0_W'(n_entry[LYY_IM]);
    shift_hold <= norm_shift;
  end

  // ---------------------------------------------------------------------------
  // Stokes components of the line for the PMD estimate
  // ---------------------------------------------------------------------------
  // C0 = Lxx + Lyy, C1 = Lxx - Lyy, C2 = Lxy + Lyx, C3 = j (Lxy - Lyx), each as
  // [re, im] with the in-phase part of L in re and the quadrature part in im
  typedef logic signed [16:0] line_t;

  function automatic line_t twice(input norm_t value, input logic negate);
    line_t wide;
    wide = line_t'(value) <<< 1;
    return negate ? -wide : wide;
  endfunction

  always_ff @(posedge clk) begin
    if (post[0]) begin
      line_stokes[0][0] <= line_t'(n_entry[LXX_RE]) + line_t'(n_entry[LYY_RE]);
      line_stokes[0][1] <= line_t'(n_entry[LXX_IM]) + line_t'(n_entry[LYY_IM]);
      line_stokes[1][0] <= line_t'(n_entry[LXX_RE]) - line_t'(n_entry[LYY_RE]);
      line_stokes[1][1] <= line_t'(n_entry[LXX_IM]) - line_t'(n_entry[LYY_IM]);
      line_stokes[2][0] <= twice(n_entry[A_RE], 1'b0);
      line_stokes[2][1] <= twice(n_entry[B_RE], 1'b0);
      line_stokes[3][0] <= twice(n_entry[A_IM], 1'b1);
      line_stokes[3][1] <= twice(n_entry[B_IM], 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage P2: determinant
  // ---------------------------------------------------------------------------
  // re = Lxx_re Lyy_re - Lxx_im Lyy_im - |a|^2 + |b|^2
  // im = Lxx_re Lyy_im + Lxx_im Lyy_re - 2 Re(a conj(b))
  // The real part adds three differences. They are reduced with one
  // carry-save row and a single carry-propagate adder to stay within the
  // two-adder budget of the stage.
  logic signed [DET_W-1:0] diff_main;
  logic signed [DET_W-1:0] diff_re;
  logic signed [DET_W-1:0] diff_im;
  logic signed [DET_W-1:0] csa_sum;
  logic signed [DET_W-1:0] csa_carry;
  logic signed [DET_W-1:0] det_re;
  logic signed [DET_W-1:0] det_im;

  assign diff_main = DET_W'(p_re_re) - DET_W'(p_im_im);
  assign diff_re   = DET_W'(p_br_br) - DET_W'(p_ar_ar);
  assign diff_im   = DET_W'(p_bi_bi) - DET_W'(p_ai_ai);
  assign csa_sum   = diff_main ^ diff_re ^ diff_im;
  assign csa_carry = ((diff_main & diff_re) | (diff_main & diff_im) | (diff_re & diff_im)) <<< 1;

  always_ff @(posedge clk) begin
    det_re <= csa_sum + csa_carry;
    det_im <= (DET_W'(p_re_im) + DET_W'(p_im_re)) - ((DET_W'(p_ar_br) + DET_W'(p_ai_bi)) <<< 1);
  end

  // ---------------------------------------------------------------------------
  // Line strength threshold
  // ---------------------------------------------------------------------------
  // The line is line_strong when sqrt(|det| * 4) / power >= line_min / 2^16. The
  // CORDIC magnitude after four iterations carries the gain 1.6425, here
  // 1 + 1/2 + 1/8 + 1/64, and the determinant enters it divided by 32.
  logic [15:0] power_norm;
  logic [31:0] limit_product;
  logic [31:0] limit_square;
  logic [31:0] limit_scaled;

  assign power_norm = 16'(pow_acc >>> shift_hold);

  always_ff @(posedge clk) begin
    limit_product <= power_norm * line_min;
    limit_square <= limit_product[31:16] * limit_product[31:16];
    limit_scaled  <= ((limit_square + (limit_square >> 1)) + ((limit_square >> 3) + (limit_square >> 6)))
                     >> (DET_SCALE + 2);
  end

  // ---------------------------------------------------------------------------
  // Angles of the determinant and of the trace
  // ---------------------------------------------------------------------------
  // The determinant takes the CORDIC in post[2], the PMD passes come later.
  // Only the last stage serves the PMD estimate alone.
  logic signed [DET_STAGES-1:0][CORDIC_W-1:0] det_mag;
  logic signed [DET_STAGES-1:0][CORDIC_W-1:0] det_residue;
  logic        [DET_STAGES-1:0][        15:0] det_angle;
  logic signed [           1:0][    C0_W-1:0] c0_mag;
  logic signed [           1:0][    C0_W-1:0] c0_residue;
  logic        [           1:0][        15:0] c0_angle;

  osd_timing_cordic #(
      .W     (CORDIC_W),
      .STAGES(DET_STAGES)
  ) u_det_cordic (
      .clk   (clk),
      .rotate(pass_valid && pass_rotate),
      .x_in  (pass_valid ? pass_x : CORDIC_W'(det_re >>> DET_SCALE)),
      .y_in  (pass_valid ? pass_y : CORDIC_W'(det_im >>> DET_SCALE)),
      .z_in  (pass_z),
      .x_out (det_mag),
      .y_out (det_residue),
      .angle (det_angle)
  );

  assign pass_x_out = det_mag[DET_STAGES-1];
  assign pass_y_out = det_residue[DET_STAGES-1];
  assign pass_angle = det_angle[DET_STAGES-1];

  osd_timing_cordic #(
      .W     (C0_W),
      .STAGES(2)
  ) u_c0_cordic (
      .clk   (clk),
      .rotate(1'b0),
      .x_in  (c0_re),
      .y_in  (c0_im),
      .z_in  ('0),
      .x_out (c0_mag),
      .y_out (c0_residue),
      .angle (c0_angle)
  );

  // ---------------------------------------------------------------------------
  // Half angle, half-symbol choice and line test
  // ---------------------------------------------------------------------------
  // The phase is half the determinant angle. The trace picks the half: when
  // its angle is more than a quarter turn away, half a symbol is added.
  logic [15:0] c0_hold;
  logic [15:0] coarse_gap;
  logic        flip;
  logic        line_strong;
  logic        flip_hold;
  logic        weak_hold;
  logic        ctx_hold;
  logic [ 1:0] coarse_quadrant;
  logic        wrapped;

  always_ff @(posedge clk) begin
    if (post[3]) begin
      c0_hold <= c0_angle[1];
    end
  end

  assign coarse_gap  = c0_hold - {1'b0, det_angle[1][15:1]};
  assign flip        = coarse_gap[15] ^ coarse_gap[14];
  assign line_strong = $signed(det_mag[1]) > $signed({1'b0, limit_scaled[CORDIC_W-2:0]});

  always_ff @(posedge clk) begin
    if (post[4]) begin
      flip_hold       <= flip;
      weak_hold       <= !line_strong;
      ctx_hold        <= post_ctx[4];
      coarse_quadrant <= det_angle[1][15:14];
    end
  end

  // The half is chosen on the four-iteration angle, but the phase is halved
  // from the six-iteration one. When the last two iterations carry the angle
  // across zero, the halved angle moves by half a symbol, so the choice is
  // inverted to follow it.
  assign wrapped = (coarse_quadrant == 2'b11 && det_angle[2][15:14] == 2'b00)
                || (coarse_quadrant == 2'b00 && det_angle[2][15:14] == 2'b11);

  // The last CORDIC stage is the output register of the phase
  assign done = post[5];
  assign done_ctx = ctx_hold;
  assign line_weak = weak_hold;
  assign phase = {1'b0, det_angle[2][15:1]} ^ {flip_hold ^ wrapped, 15'd0};

  logic unused_c0;

  assign unused_c0 = ^{c0_mag, c0_residue, c0_angle[0], det_mag[0], det_mag[2], det_angle[0],
                       det_angle[2][0], det_residue[DET_STAGES-2:0],
                       x_re[2*P-1:P+1], x_im[2*P-1:P+1], y_re[2*P-1:P+1], y_im[2*P-1:P+1],
                       post_ctx[5], limit_product[15:0], limit_scaled[31:CORDIC_W-1], coarse_gap[13:0]};

endmodule
