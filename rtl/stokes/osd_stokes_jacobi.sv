// =============================================================================
// osd_stokes_jacobi.sv : cyclic Jacobi sweeps on a 3x3 symmetric matrix
// =============================================================================

module osd_stokes_jacobi #(
    parameter int ITER     = 6,
    parameter int SWEEPS   = 2,
    parameter bit MIN_LAST = 1'b0,
    parameter int W        = 24
) (
    input  logic              clk,
    input  logic              rst,
    input  logic              start,
    input  logic              abort,
    input  logic [5:0][W-1:0] mat_in,
    input  logic [8:0][W-1:0] vec_in,
    output logic              busy,
    output logic              done,
    output logic [5:0][W-1:0] mat_out,
    output logic [8:0][W-1:0] vec_out
);

  // ---------------------------------------------------------------------------
  // Gain compensation constants
  // ---------------------------------------------------------------------------
  localparam int ITER_W = $clog2(ITER + 1);
  localparam int SWEEP_W = $clog2(SWEEPS + 1);
  localparam int MUL_W = 16;
  localparam int WX = W + 2;

  // product of (1 + 4^-i) over i = 1 .. ITER, Q2.30
  function automatic longint gain_q30();
    longint gain;
    gain = longint'(1) << 30;
    for (int i = 1; i <= ITER; i++) begin
      gain = gain + (gain >>> (2 * i));
    end
    return gain;
  endfunction

  function automatic longint isqrt(longint value);
    longint root;
    root = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      if ((root + (longint'(1) << bit_index)) * (root + (longint'(1) << bit_index)) <= value) begin
        root = root + (longint'(1) << bit_index);
      end
    end
    return root;
  endfunction

  // Q0.15 reciprocals of the two-sided (block) and one-sided gains
  localparam longint GAIN2 = gain_q30();
  localparam longint KBLK_L = (longint'(1) << 45) / GAIN2;
  localparam longint KONE_L = (longint'(1) << 30) / isqrt(GAIN2);
  localparam logic signed [MUL_W-1:0] KBLK = MUL_W'(KBLK_L);
  localparam logic signed [MUL_W-1:0] KONE = MUL_W'(KONE_L);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOAD,
    ST_SCALE,
    ST_ROTATE
  } state_e;

  state_e state;
  logic [1:0] pair;
  logic [1:0] step;
  logic [1:0] order_min;
  logic [SWEEP_W-1:0] sweep;
  logic [ITER_W-1:0] iter;
  logic last_iter;
  logic last_step;

  assign last_iter = (iter == ITER_W'(ITER));
  assign last_step = (step == 2'd2) && (sweep == SWEEP_W'(SWEEPS - 1));

  always_ff @(posedge clk) begin
    if (rst || abort) begin
      state <= ST_IDLE;
      step  <= '0;
      sweep <= '0;
      iter  <= '0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_LOAD;
            step  <= '0;
            sweep <= '0;
          end
        end
        ST_LOAD: state <= ST_SCALE;
        ST_SCALE: begin
          state <= ST_ROTATE;
          iter  <= ITER_W'(1);
        end
        ST_ROTATE: begin
          if (last_iter) begin
            if (last_step) begin
              state <= ST_IDLE;
              done  <= 1'b1;
            end else begin
              state <= ST_LOAD;
              if (step == 2'd2) begin
                step  <= '0;
                sweep <= sweep + SWEEP_W'(1);
              end else begin
                step <= step + 2'd1;
              end
            end
          end else begin
            iter <= iter + ITER_W'(1);
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign busy = (state != ST_IDLE);

  // ---------------------------------------------------------------------------
  // Pair order
  // ---------------------------------------------------------------------------
  // Pair 0 is (0, 1), pair 1 is (0, 2) and pair 2 is (1, 2). With MIN_LAST the
  // pair without the smallest diagonal entry goes first. A rotation inside a
  // nearly degenerate pair can be large, and it moves the residue of the
  // smallest entry's column into an element that was already cleared. Placing
  // it first leaves the two rotations that fix the normal at the end.
  logic [1:0] min_index;

  always_comb begin
    if ($signed(mat_in[0]) <= $signed(mat_in[1]) && $signed(mat_in[0]) <= $signed(mat_in[2])) begin
      min_index = 2'd0;
    end else if ($signed(mat_in[1]) <= $signed(mat_in[2])) begin
      min_index = 2'd1;
    end else begin
      min_index = 2'd2;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      order_min <= MIN_LAST ? min_index : 2'd2;
    end
  end

  always_comb begin
    case (order_min)
      2'd0:    pair = (step == 2'd0) ? 2'd2 : step - 2'd1;
      2'd1:    pair = (step == 2'd0) ? 2'd1 : ((step == 2'd1) ? 2'd0 : 2'd2);
      default: pair = step;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Element selection for the active pair
  // ---------------------------------------------------------------------------
  // Matrix order: a00, a11, a22, a01, a02, a12. Vector element 3 i + j is
  // row i of eigenvector column j.
  logic signed [W-1:0] mat[6];
  logic signed [W-1:0] vec[9];
  logic [2:0] idx_p, idx_q, idx_o, idx_x, idx_y;
  logic [1:0] col_p, col_q;

  always_comb begin
    case (pair)
      2'd0: begin
        idx_p = 3'd0;
        idx_q = 3'd1;
        idx_o = 3'd3;
        idx_x = 3'd4;
        idx_y = 3'd5;
        col_p = 2'd0;
        col_q = 2'd1;
      end
      2'd1: begin
        idx_p = 3'd0;
        idx_q = 3'd2;
        idx_o = 3'd4;
        idx_x = 3'd3;
        idx_y = 3'd5;
        col_p = 2'd0;
        col_q = 2'd2;
      end
      default: begin
        idx_p = 3'd1;
        idx_q = 3'd2;
        idx_o = 3'd5;
        idx_x = 3'd3;
        idx_y = 3'd4;
        col_p = 2'd1;
        col_q = 2'd2;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Load with gain pre-compensation
  // ---------------------------------------------------------------------------
  // Each entry is split into a signed top part and an unsigned 8-bit low part,
  // so the product with the Q0.15 gain takes two 16 x 16 multipliers in the
  // load cycle and one adder in the scale cycle. A single multiplier on the
  // top 16 bits lost enough precision to tilt the normal by up to 0.4 degrees
  // for clouds with a small eigenvalue gap.
  localparam int LOW_W = W - MUL_W;
  localparam int NLOAD = 11;

  logic signed [W-1:0] load_value[NLOAD];
  logic signed [MUL_W-1:0] load_gain[NLOAD];
  logic signed [2*MUL_W-1:0] prod_high[NLOAD];
  logic signed [2*MUL_W-1:0] prod_low[NLOAD];
  logic signed [W-1:0] scaled[NLOAD];

  // load order: p, q, o, x, y, then the p and q columns of the three rows
  always_comb begin
    load_value[0] = mat[idx_p];
    load_value[1] = mat[idx_q];
    load_value[2] = mat[idx_o];
    load_value[3] = mat[idx_x];
    load_value[4] = mat[idx_y];
    for (int i = 0; i < 3; i++) begin
      load_value[5+i] = vec[3*i+int'(col_p)];
      load_value[8+i] = vec[3*i+int'(col_q)];
    end
    for (int k = 0; k < NLOAD; k++) begin
      load_gain[k] = (k < 3) ? KBLK : KONE;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_LOAD) begin
      for (int k = 0; k < NLOAD; k++) begin
        prod_high[k] <= MUL_W'(load_value[k] >>> LOW_W) * load_gain[k];
        prod_low[k] <= $signed({{(MUL_W - LOW_W) {1'b0}}, load_value[k][LOW_W-1:0]}) * load_gain[k];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NLOAD; k++) begin
      scaled[k] = W'((prod_high[k] + (prod_low[k] >>> LOW_W)) >>> (MUL_W - 1 - LOW_W));
    end
  end

  logic signed [W-1:0] blk_p, blk_q, blk_o, off_x, off_y;
  logic signed [W-1:0] new_p, new_q, new_o, new_x, new_y;
  logic signed [W-1:0] new_vp[3];
  logic signed [W-1:0] new_vq[3];
  logic signed [W-1:0] vec_p[3];
  logic signed [W-1:0] vec_q[3];
  logic fold_neg;

  always_ff @(posedge clk) begin
    if (state == ST_LOAD) begin
      fold_neg <= (mat[idx_q] < mat[idx_p]);
    end
    if (state == ST_SCALE) begin
      blk_p <= scaled[0];
      blk_q <= scaled[1];
      blk_o <= scaled[2];
      off_x <= scaled[3];
      off_y <= scaled[4];
      for (int i = 0; i < 3; i++) begin
        vec_p[i] <= scaled[5+i];
        vec_q[i] <= scaled[8+i];
      end
    end else if (state == ST_ROTATE) begin
      blk_p <= new_p;
      blk_q <= new_q;
      blk_o <= new_o;
      off_x <= new_x;
      off_y <= new_y;
      for (int i = 0; i < 3; i++) begin
        vec_p[i] <= new_vp[i];
        vec_q[i] <= new_vq[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Microrotation
  // ---------------------------------------------------------------------------
  // The direction follows the sign of the block's off-diagonal, so the block
  // itself acts as the vectoring path. Folding on sign(a_qq - a_pp) keeps every
  // rotation within 45 degrees.
  logic sigma_neg;
  // The row pass brings the block back within W bits, so the top bits of the
  // wide results are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WX-1:0] new_p_x, new_q_x, new_o_x;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [WX-1:0] step_add(logic signed [WX-1:0] base,
                                                    logic signed [WX-1:0] term, logic neg);
    return neg ? base - term : base + term;
  endfunction

  assign sigma_neg = blk_o[W-1] ^ fold_neg;

  // x + sy (y >>> i) + st ((z + sw (w >>> i)) >>> i), each s being -1 when
  // its flag is set. The row step's shift of a column result is taken apart
  // into shifted terms and the carry out of the bits it drops, so both steps
  // make one carry-save sum and one carry-propagate adder. The result equals
  // the two steps in sequence, because the column results fit WX bits.
  localparam int DROP_W = ITER + 1;

  function automatic logic signed [WX-1:0] two_steps(
      logic signed [WX-1:0] x, logic signed [WX-1:0] y, logic signed [WX-1:0] z,
      logic signed [WX-1:0] w, logic neg_y, logic neg_w, logic neg_t, logic [ITER_W-1:0] i);
    logic signed [WX-1:0] y_i, w_ii, z_i, inner;
    logic [DROP_W-1:0] w_i, mask, low;
    logic carry;
    logic [1:0] ones;
    logic [ITER_W:0] ii;
    ii    = (ITER_W + 1)'(i) << 1;
    y_i   = y >>> i;
    w_i   = neg_w ? ~DROP_W'(w >>> i) : DROP_W'(w >>> i);
    w_ii  = neg_w ? ~(w >>> ii) : (w >>> ii);
    z_i   = z >>> i;
    mask  = (DROP_W'(1) << i) - DROP_W'(1);
    low   = (DROP_W'(z) & mask) + (w_i & mask) + DROP_W'(neg_w);
    carry = low[i];
    inner = neg_t ? ~z_i : z_i;
    ones  = 2'(neg_y) + (neg_t ? 2'd2 - 2'(carry) : 2'(carry));
    return x + (neg_y ? ~y_i : y_i) + inner + (neg_t ? ~w_ii : w_ii) + WX'(ones);
  endfunction

  always_comb begin
    // columns, then rows, as one sum per entry
    new_p_x = two_steps(WX'(blk_p), WX'(blk_o), WX'(blk_o), WX'(blk_q), !sigma_neg, !sigma_neg,
                        !sigma_neg, iter);
    new_o_x = two_steps(WX'(blk_o), WX'(blk_p), WX'(blk_q), WX'(blk_o), sigma_neg, sigma_neg,
                        !sigma_neg, iter);
    new_q_x = two_steps(WX'(blk_q), WX'(blk_o), WX'(blk_o), WX'(blk_p), sigma_neg, sigma_neg,
                        sigma_neg, iter);
    new_p = W'(new_p_x);
    new_q = W'(new_q_x);
    new_o = W'(new_o_x);

    // one-sided followers
    new_x = W'(step_add(WX'(off_x), WX'(off_y) >>> iter, !sigma_neg));
    new_y = W'(step_add(WX'(off_y), WX'(off_x) >>> iter, sigma_neg));
    for (int i = 0; i < 3; i++) begin
      new_vp[i] = W'(step_add(WX'(vec_p[i]), WX'(vec_q[i]) >>> iter, !sigma_neg));
      new_vq[i] = W'(step_add(WX'(vec_q[i]), WX'(vec_p[i]) >>> iter, sigma_neg));
    end
  end

  // ---------------------------------------------------------------------------
  // Matrix and eigenvectors
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      for (int i = 0; i < 6; i++) begin
        mat[i] <= mat_in[i];
      end
      for (int i = 0; i < 9; i++) begin
        vec[i] <= vec_in[i];
      end
    end else if (state == ST_ROTATE && last_iter) begin
      mat[idx_p] <= new_p;
      mat[idx_q] <= new_q;
      mat[idx_o] <= new_o;
      mat[idx_x] <= new_x;
      mat[idx_y] <= new_y;
      for (int i = 0; i < 3; i++) begin
        vec[3*i+int'(col_p)] <= new_vp[i];
        vec[3*i+int'(col_q)] <= new_vq[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 6; i++) begin
      mat_out[i] = mat[i];
    end
    for (int i = 0; i < 9; i++) begin
      vec_out[i] = vec[i];
    end
  end

endmodule
