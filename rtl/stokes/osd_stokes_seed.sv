// =============================================================================
// osd_stokes_seed.sv : normal selection, CORDIC angle chain and confidence
// =============================================================================

module osd_stokes_seed
  import osd_pkg::*;
#(
    parameter int W    = 20,
    parameter int FRAC = 4
) (
    input  logic                             clk,
    input  logic                             rst,
    input  logic                             start,
    input  logic        [        5:0][W-1:0] mat,
    input  logic        [        8:0][W-1:0] vec,
    input  logic signed [        5:0]        shift,
    input  logic        [       31:0]        mean0_sq,
    input  logic        [       15:0]        conf_min,
    input  logic        [       15:0]        power_min,
    output logic                             done,
    output logic signed [JONES_W-1:0]        a_re,
    output logic signed [JONES_W-1:0]        a_im,
    output logic signed [JONES_W-1:0]        b_re,
    output logic signed [JONES_W-1:0]        b_im,
    output logic                             confident,
    output logic        [       15:0]        conf_ratio,
    output logic        [        2:0][ 15:0] normal
);

  // ---------------------------------------------------------------------------
  // Formats and constants
  // ---------------------------------------------------------------------------
  // Eigenvectors arrive with 1.0 = 2^(14 + FRAC). The angle chain runs on CW
  // bits, and its followers use 1.0 = 2^20.
  localparam int CW = 28;
  localparam int UNIT_SHIFT = 20;
  localparam int ITER = 12;
  localparam int ITER_W = 4;
  localparam int MUL_W = 16;
  localparam int ONE_JONES = 1 << JONES_FRAC;

  // 1 / prod sqrt(1 + 4^-i), i = 0 .. 11, with 1.0 = 2^20
  localparam logic signed [CW-1:0] FOLLOW_INIT = CW'(636751);
  // prod sqrt(1 + 4^-i), i = 0 .. 11, Q2.14
  localparam logic signed [MUL_W-1:0] GAIN_Q14 = MUL_W'(26981);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_FLIP,
    ST_PRE,
    ST_VEC_PHI,
    ST_VEC_ALPHA,
    ST_ROUND,
    ST_MUL,
    ST_OUT
  } state_e;

  state_e state;
  logic [ITER_W-1:0] iter;
  logic [ITER_W-1:0] shift_j;
  logic [ITER_W:0] shift_ij;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_IDLE;
      iter  <= '0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        ST_IDLE:  if (start) state <= ST_FLIP;
        ST_FLIP:  state <= ST_PRE;
        ST_PRE: begin
          state <= ST_VEC_PHI;
          iter  <= '0;
        end
        ST_VEC_PHI: begin
          if (iter == ITER_W'(ITER - 2)) begin
            state <= ST_VEC_ALPHA;
            iter  <= '0;
          end else begin
            iter <= iter + ITER_W'(2);
          end
        end
        ST_VEC_ALPHA: begin
          if (iter == ITER_W'(ITER - 1)) begin
            state <= ST_ROUND;
          end else begin
            iter <= iter + ITER_W'(1);
          end
        end
        ST_ROUND: state <= ST_MUL;
        ST_MUL:   state <= ST_OUT;
        ST_OUT: begin
          state <= ST_IDLE;
          done  <= 1'b1;
        end
        default:  state <= ST_IDLE;
      endcase
    end
  end

  // Shift amounts of the second microrotation of a cycle (iter + 1 for delta
  // phi, iter for alpha) and of the shift they nest, kept in registers of their
  // own. Every shifter of the angle chain hung on iter alone, and its fanout
  // cost a quarter of the cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      shift_j  <= '0;
      shift_ij <= '0;
    end else begin
      case (state)
        ST_PRE: begin
          shift_j  <= ITER_W'(1);
          shift_ij <= (ITER_W + 1)'(1);
        end
        ST_VEC_PHI: begin
          if (iter == ITER_W'(ITER - 2)) begin
            shift_j  <= '0;
            shift_ij <= '0;
          end else begin
            shift_j  <= iter + ITER_W'(3);
            shift_ij <= 2 * (ITER_W + 1)'(iter) + (ITER_W + 1)'(5);
          end
        end
        ST_VEC_ALPHA: begin
          shift_j  <= iter + ITER_W'(1);
          shift_ij <= 2 * (ITER_W + 1)'(iter) + (ITER_W + 1)'(2);
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Eigenvalue order
  // ---------------------------------------------------------------------------
  logic signed [W-1:0] diag[3];
  logic lt_01, lt_02, lt_12;
  logic [1:0] idx_min, idx_max, idx_mid;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      diag[i] = mat[i];
    end
    lt_01 = diag[0] < diag[1];
    lt_02 = diag[0] < diag[2];
    lt_12 = diag[1] < diag[2];
    if (lt_01 && lt_02) begin
      idx_min = 2'd0;
    end else if (!lt_01 && lt_12) begin
      idx_min = 2'd1;
    end else begin
      idx_min = 2'd2;
    end
    if (!lt_01 && !lt_02) begin
      idx_max = 2'd0;
    end else if (lt_01 && !lt_12) begin
      idx_max = 2'd1;
    end else begin
      idx_max = 2'd2;
    end
    idx_mid = 2'd3 - idx_min - idx_max;
  end

  // ---------------------------------------------------------------------------
  // Normal capture and hemisphere choice
  // ---------------------------------------------------------------------------
  // The normal is flipped onto the half space n1 + n3 >= 0. The seam of that
  // choice runs through +/-s2, away from the poles and from +/-s3, and across
  // it the seed changes only by a row swap and row phases.
  logic signed [W-1:0] norm_vec[3];
  logic [W-1:0] lam_min, lam_mid, lam_max;
  logic signed [W:0] hemi_sum;
  logic signed [5:0] job_shift;
  logic [31:0] job_mean0_sq;
  logic [15:0] job_conf_min;
  logic [15:0] job_power_min;

  assign hemi_sum = (W + 1)'(norm_vec[0]) + (W + 1)'(norm_vec[2]);

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      for (int k = 0; k < 3; k++) begin
        norm_vec[k] <= vec[3*k+int'(idx_min)];
      end
      lam_min       <= diag[idx_min][W-1] ? '0 : diag[idx_min];
      lam_mid       <= diag[idx_mid][W-1] ? '0 : diag[idx_mid];
      lam_max       <= diag[idx_max][W-1] ? '0 : diag[idx_max];
      job_shift     <= shift;
      job_mean0_sq  <= mean0_sq;
      job_conf_min  <= conf_min;
      job_power_min <= power_min;
    end else if (state == ST_FLIP && hemi_sum[W]) begin
      for (int k = 0; k < 3; k++) begin
        norm_vec[k] <= -norm_vec[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Eigenvalue ratios
  // ---------------------------------------------------------------------------
  // Both dividers start at ST_FLIP and are read at ST_OUT, long after they
  // finish.
  /* verilator lint_off UNUSEDSIGNAL */
  logic ratio_done, spread_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] ratio;
  logic [15:0] spread;

  osd_stokes_div #(
      .W(W)
  ) u_ratio (
      .clk  (clk),
      .rst  (rst),
      .start(state == ST_FLIP),
      .num  (lam_min),
      .den  (lam_mid),
      .done (ratio_done),
      .ratio(ratio)
  );

  osd_stokes_div #(
      .W(W)
  ) u_spread (
      .clk  (clk),
      .rst  (rst),
      .start(state == ST_FLIP),
      .num  (lam_mid),
      .den  (lam_max),
      .done (spread_done),
      .ratio(spread)
  );

  // ---------------------------------------------------------------------------
  // Power test
  // ---------------------------------------------------------------------------
  // The cloud is not a point when lambda_max >= power_min mean(s0)^2 / 2^16 in
  // covariance units. lam_max carries FRAC fraction bits, so lambda_max is
  // lam_max * 2^(shift - FRAC). The threshold product is split into two
  // 16 x 16 halves, and the low half keeps only its top 16 bits.
  logic [47:0] max_scaled;
  logic signed [6:0] power_shift;
  logic [31:0] power_hi;
  // Bits 15:0 of the low product lie below the LSB of the threshold.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] power_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] power_limit;
  logic not_point;

  assign power_shift = 7'(job_shift) - 7'(FRAC);

  always_ff @(posedge clk) begin
    if (state == ST_FLIP) begin
      if (power_shift[6]) begin
        max_scaled <= 48'(lam_max) >> (-power_shift);
      end else begin
        max_scaled <= 48'(lam_max) << power_shift;
      end
      power_hi <= job_mean0_sq[31:16] * job_power_min;
      power_lo <= job_mean0_sq[15:0] * job_power_min;
    end
    if (state == ST_PRE) begin
      power_limit <= power_hi + 32'(power_lo[31:16]);
    end
  end

  assign not_point = (max_scaled >= 48'(power_limit));

  // ---------------------------------------------------------------------------
  // Angle chain
  // ---------------------------------------------------------------------------
  // Delta phi comes from vectoring (n2, n3), and its follower turns (1, 0)
  // into exp(-j delta phi). Then 2 alpha is the angle of (n1, |n2 + j n3|),
  // and a double-rotation vectoring of that pair drives a follower to
  // (cos alpha, sin alpha) without an angle register.
  logic signed [CW-1:0] vx, vy, fu, fv;
  logic signed [CW-1:0] phi_c, phi_s;
  logic signed [CW-1:0] n1_gain;
  logic signed [CW-1:0] y_1;
  logic signed [CW-1:0] x_2[2];
  logic signed [CW-1:0] y_2[2];
  logic signed [CW-1:0] u_2[2];
  logic signed [CW-1:0] v_2[2];
  logic signed [CW-1:0] dx_2, dy_2;
  logic signed [2*MUL_W-1:0] n1_product;
  logic turn;

  // x + sy (y >>> i) + st ((z + sw (w >>> i)) >>> j), each s being -1 when its
  // flag is set. The inner shift is taken apart into shifted terms and the
  // carry out of the bits it drops, so two microrotations make one
  // carry-save sum and one carry-propagate adder. The result is exact as long
  // as z + sw (w >>> i) does not overflow, which the headroom of CW ensures.
  localparam int DROP_W = ITER + 1;

  function automatic logic signed [CW-1:0] two_steps(
      logic signed [CW-1:0] x, logic signed [CW-1:0] y, logic signed [CW-1:0] z,
      logic signed [CW-1:0] w, logic neg_y, logic neg_w, logic neg_t, logic [ITER_W-1:0] i,
      logic [ITER_W-1:0] j, logic [ITER_W:0] ij);
    logic signed [CW-1:0] y_i, w_ij, z_j, inner;
    logic [DROP_W-1:0] w_i, mask, low;
    logic carry;
    logic [1:0] ones;
    y_i   = y >>> i;
    w_i   = neg_w ? ~DROP_W'(w >>> i) : DROP_W'(w >>> i);
    w_ij  = neg_w ? ~(w >>> ij) : (w >>> ij);
    z_j   = z >>> j;
    mask  = (DROP_W'(1) << j) - DROP_W'(1);
    low   = (DROP_W'(z) & mask) + (w_i & mask) + DROP_W'(neg_w);
    carry = low[j];
    inner = neg_t ? ~z_j : z_j;
    ones  = 2'(neg_y) + (neg_t ? 2'd2 - 2'(carry) : 2'(carry));
    return x + (neg_y ? ~y_i : y_i) + inner + (neg_t ? ~w_ij : w_ij) + CW'(ones);
  endfunction

  assign n1_product = MUL_W'(norm_vec[0] >>> FRAC) * GAIN_Q14;
  assign turn       = vy[CW-1];

  // Two plain vectoring iterations for delta phi. The second direction is the
  // sign of y_1, known only after a full adder, so both outcomes are summed
  // and y_1 picks one.
  assign y_1        = turn ? vy + (vx >>> iter) : vy - (vx >>> iter);

  for (genvar e = 0; e < 2; e++) begin : g_phi
    assign x_2[e] = two_steps(vx, vy, vy, vx, turn, !turn, e != 0, iter, shift_j, shift_ij);
    assign y_2[e] = two_steps(vy, vx, vx, vy, !turn, turn, e == 0, iter, shift_j, shift_ij);
    assign u_2[e] = two_steps(fu, fv, fv, fu, turn, !turn, e != 0, iter, shift_j, shift_ij);
    assign v_2[e] = two_steps(fv, fu, fu, fv, !turn, turn, e == 0, iter, shift_j, shift_ij);
  end

  // one double-rotation iteration for alpha
  assign dx_2 = two_steps(vx, vy, vy, vx, turn, !turn, turn, iter, shift_j, shift_ij);
  assign dy_2 = two_steps(vy, vx, vx, vy, !turn, turn, !turn, iter, shift_j, shift_ij);

  always_ff @(posedge clk) begin
    case (state)
      ST_PRE: begin
        // quarter turn first when n2 < 0, so vectoring starts within 90 degrees
        if (norm_vec[1][W-1] && !norm_vec[2][W-1]) begin
          vx <= CW'(norm_vec[2]);
          vy <= -CW'(norm_vec[1]);
          fu <= '0;
          fv <= -FOLLOW_INIT;
        end else if (norm_vec[1][W-1]) begin
          vx <= -CW'(norm_vec[2]);
          vy <= CW'(norm_vec[1]);
          fu <= '0;
          fv <= FOLLOW_INIT;
        end else begin
          vx <= CW'(norm_vec[1]);
          vy <= CW'(norm_vec[2]);
          fu <= FOLLOW_INIT;
          fv <= '0;
        end
        n1_gain <= CW'(n1_product >>> (14 - FRAC));
      end
      ST_VEC_PHI: begin
        if (iter == ITER_W'(ITER - 2)) begin
          vx    <= n1_gain;
          vy    <= x_2[y_1[CW-1]];
          phi_c <= u_2[y_1[CW-1]];
          phi_s <= v_2[y_1[CW-1]];
          fu    <= FOLLOW_INIT;
          fv    <= '0;
        end else begin
          vx <= x_2[y_1[CW-1]];
          vy <= y_2[y_1[CW-1]];
          fu <= u_2[y_1[CW-1]];
          fv <= v_2[y_1[CW-1]];
        end
      end
      ST_VEC_ALPHA: begin
        vx <= dx_2;
        vy <= dy_2;
        fu <= vy[CW-1] ? fu + (fv >>> iter) : fu - (fv >>> iter);
        fv <= vy[CW-1] ? fv - (fu >>> iter) : fv + (fu >>> iter);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------
  localparam int DROP = UNIT_SHIFT - JONES_FRAC;

  function automatic logic signed [MUL_W-1:0] to_jones(logic signed [CW-1:0] value);
    return MUL_W'((value + CW'(1 << (DROP - 1))) >>> DROP);
  endfunction

  function automatic logic signed [JONES_W-1:0] round_product(logic signed [2*MUL_W-1:0] value);
    return JONES_W'((value + (2 * MUL_W)'(1 << (JONES_FRAC - 1))) >>> JONES_FRAC);
  endfunction

  logic signed [MUL_W-1:0] cos_alpha, sin_alpha, cos_phi, msin_phi;
  logic signed [2*MUL_W-1:0] prod_re, prod_im;
  logic signed [MUL_W-1:0] seed_a;

  always_ff @(posedge clk) begin
    case (state)
      ST_ROUND: begin
        cos_alpha <= to_jones(fu);
        sin_alpha <= to_jones(fv);
        cos_phi   <= to_jones(phi_c);
        msin_phi  <= to_jones(phi_s);
      end
      ST_MUL: begin
        prod_re <= sin_alpha * cos_phi;
        prod_im <= sin_alpha * msin_phi;
        seed_a  <= cos_alpha;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // A ratio of 0.999 or more is a ball, whose normal the moments do not fix.
  localparam logic [15:0] BALL_RATIO = 16'hFFBE;

  logic confident_next;

  assign confident_next = not_point && (spread >= job_conf_min) && (ratio < BALL_RATIO);

  always_ff @(posedge clk) begin
    if (state == ST_OUT) begin
      confident  <= confident_next;
      conf_ratio <= ratio;
      for (int k = 0; k < 3; k++) begin
        normal[k] <= 16'(norm_vec[k] >>> FRAC);
      end
      if (confident_next) begin
        a_re <= seed_a;
        a_im <= '0;
        b_re <= round_product(prod_re);
        b_im <= round_product(prod_im);
      end else begin
        a_re <= JONES_W'(ONE_JONES);
        a_im <= '0;
        b_re <= '0;
        b_im <= '0;
      end
    end
  end

endmodule
