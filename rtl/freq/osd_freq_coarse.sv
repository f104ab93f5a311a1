// =============================================================================
// osd_freq_coarse.sv : coarse periodogram scan, peak and derotation
// =============================================================================

module osd_freq_coarse
  import osd_freq_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst,
    input  logic                                       in_valid,
    input  logic signed [ FRQ_NLAG-1:0][FRQ_ACC_W-1:0] in_re,
    input  logic signed [ FRQ_NLAG-1:0][FRQ_ACC_W-1:0] in_im,
    output logic                                       out_valid,
    output logic        [FRQ_IDX_W-1:0]                out_index,
    output logic signed [ FRQ_NLAG-1:0][  FRQ_R_W-1:0] out_re,
    output logic signed [ FRQ_NLAG-1:0][  FRQ_R_W-1:0] out_im
);

  // ---------------------------------------------------------------------------
  // Sizes and tables
  // ---------------------------------------------------------------------------
  localparam int NLAG = FRQ_NLAG;
  localparam int NMAG = FRQ_QUARTER + 1;
  localparam int SLOTS = FRQ_SLOTS;
  localparam int GROUPS = FRQ_GROUPS;
  localparam int HALF = NLAG / 2;
  localparam int ACC_W = FRQ_ACC_W;
  localparam int SH_W = $clog2(ACC_W);
  localparam int J_W = FRQ_J_W;
  localparam int TAB_W = FRQ_R_W + FRQ_TW_W - 2;  // |r| <= 2^14 times a magnitude <= 2^12
  localparam int DSUM_W = TAB_W + 1;
  localparam int ENTRIES = SLOTS + 1;  // slots and the running peak
  localparam int STAGES = FRQ_COARSE_STAGES;

  localparam osd_frq_mag_tab_t MAG = frq_mag_table();
  localparam osd_frq_idx_tab_t COS_INDEX = frq_index_table(1'b0);
  localparam osd_frq_idx_tab_t SIN_INDEX = frq_index_table(1'b1);
  localparam osd_frq_neg_tab_t COS_NEG = frq_negative_table(1'b0);
  localparam osd_frq_neg_tab_t SIN_NEG = frq_negative_table(1'b1);
  localparam osd_frq_derot_idx_tab_t DEROT_COS_INDEX = frq_derot_index_table(1'b0);
  localparam osd_frq_derot_idx_tab_t DEROT_SIN_INDEX = frq_derot_index_table(1'b1);
  localparam osd_frq_derot_neg_tab_t DEROT_COS_NEG = frq_derot_negative_table(1'b0);
  localparam osd_frq_derot_neg_tab_t DEROT_SIN_NEG = frq_derot_negative_table(1'b1);

  if (!frq_uniform_weights()) begin : g_weights
    $error("osd_freq_coarse: derotation needs its own products when the lag weights differ");
  end

  if (NLAG != 2 * HALF || HALF > 4) begin : g_lags
    $error("osd_freq_coarse: the partial sums take two halves of at most four lags");
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  // valid_pipe[s] is high in the cycle after stage s + 1 has registered the
  // window's values. Group g passes the selection stage while
  // valid_pipe[1 + g] is high.
  logic [STAGES-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[STAGES-1];

  // ---------------------------------------------------------------------------
  // Stage 1: lag sums normalized with one shift for all lags
  // ---------------------------------------------------------------------------
  // The shift brings the largest component to 2^13 or more and keeps every
  // component within +/-2^14. The normalized sums are held for the scan and
  // the derotation.
  logic        [  ACC_W-1:0] magnitude;
  logic        [   SH_W-1:0] shift;
  logic signed [  ACC_W-1:0] shifted_re[NLAG];
  logic signed [  ACC_W-1:0] shifted_im[NLAG];
  logic signed [FRQ_R_W-1:0] r_re      [NLAG];
  logic signed [FRQ_R_W-1:0] r_im      [NLAG];

  always_comb begin
    magnitude = '0;
    for (int k = 0; k < NLAG; k++) begin
      magnitude |= in_re[k] ^ {ACC_W{in_re[k][ACC_W-1]}};
      magnitude |= in_im[k] ^ {ACC_W{in_im[k][ACC_W-1]}};
    end

    shift = '0;
    for (int b = FRQ_R_TOP + 1; b < ACC_W - 1; b++) begin
      if (magnitude[b]) begin
        shift = SH_W'(b - FRQ_R_TOP);
      end
    end

    for (int k = 0; k < NLAG; k++) begin
      shifted_re[k] = $signed(in_re[k]) >>> shift;
      shifted_im[k] = $signed(in_im[k]) >>> shift;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int k = 0; k < NLAG; k++) begin
        r_re[k] <= FRQ_R_W'(shifted_re[k]);
        r_im[k] <= FRQ_R_W'(shifted_im[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalized sums times the twiddle magnitudes
  // ---------------------------------------------------------------------------
  // Full products are kept, because the derotation of stage 5 + GROUPS adds
  // them before truncating.
  logic signed [TAB_W-1:0] prod_re[NLAG][NMAG];
  logic signed [TAB_W-1:0] prod_im[NLAG][NMAG];

  always_ff @(posedge clk) begin
    for (int k = 0; k < NLAG; k++) begin
      for (int n = 0; n < NMAG; n++) begin
        prod_re[k][n] <= TAB_W'(frq_mul(r_re[k], frq_tw_wide(MAG[k][n])));
        prod_im[k][n] <= TAB_W'(frq_mul(r_im[k], frq_tw_wide(MAG[k][n])));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: signed partial sums of each slot over half the lags
  // ---------------------------------------------------------------------------
  // For i >= 0, C(i) sums Re r_k cos and S(i) sums Im r_k sin over the lags.
  // Each truncated product is negated as the sign of its twiddle asks, by
  // inverting it and adding the count of negated terms.
  logic [GROUPS-1:0] group_hot;
  logic              group_first;

  assign group_hot   = valid_pipe[GROUPS:1];
  assign group_first = valid_pipe[1];

  function automatic logic signed [J_W-1:0] term(input logic signed [TAB_W-1:0] product,
                                                 input logic negative);
    logic signed [J_W-1:0] truncated;
    truncated = J_W'(FRQ_Q_W'(product >>> FRQ_Q_SH));
    return truncated ^ {J_W{negative}};
  endfunction

  logic                        slot_used[SLOTS];
  logic signed [      J_W-1:0] term_c   [SLOTS] [NLAG];
  logic signed [      J_W-1:0] term_s   [SLOTS] [NLAG];
  logic        [          2:0] count_c  [SLOTS] [   2];
  logic        [          2:0] count_s  [SLOTS] [   2];
  logic                        s3_used  [SLOTS];
  logic                        s3_first;
  logic        [FRQ_IDX_W-1:0] s3_pos   [SLOTS];
  logic signed [      J_W-1:0] s3_c     [SLOTS] [   2];
  logic signed [      J_W-1:0] s3_s     [SLOTS] [   2];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_used[s] = 1'b0;
      count_c[s]   = '{default: '0};
      count_s[s]   = '{default: '0};
      for (int k = 0; k < NLAG; k++) begin
        term_c[s][k] = '0;
        term_s[s][k] = '0;
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (group_hot[g] && (s + SLOTS * g <= FRQ_IC)) begin
          slot_used[s] = 1'b1;
          for (int k = 0; k < NLAG; k++) begin
            term_c[s][k] = term(prod_re[k][COS_INDEX[s+SLOTS*g][k]], COS_NEG[s+SLOTS*g][k]);
            term_s[s][k] = term(prod_im[k][SIN_INDEX[s+SLOTS*g][k]], SIN_NEG[s+SLOTS*g][k]);
            count_c[s][k/HALF] += 3'(COS_NEG[s+SLOTS*g][k]);
            count_s[s][k/HALF] += 3'(SIN_NEG[s+SLOTS*g][k]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int h = 0; h < 2; h++) begin
        s3_c[s][h] <= (term_c[s][HALF*h] + term_c[s][HALF*h+1])
            + (term_c[s][HALF*h+2] + term_c[s][HALF*h+3]) + J_W'(count_c[s][h]);
        s3_s[s][h] <= (term_s[s][HALF*h] + term_s[s][HALF*h+1])
            + (term_s[s][HALF*h+2] + term_s[s][HALF*h+3]) + J_W'(count_s[s][h]);
      end
    end
  end

  always_ff @(posedge clk) begin
    s3_first <= group_first;
    for (int s = 0; s < SLOTS; s++) begin
      s3_used[s] <= slot_used[s];
      s3_pos[s]  <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group_hot[g]) begin
          s3_pos[s] <= FRQ_IDX_W'(s + SLOTS * g);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: larger periodogram value of each slot, J(i) or J(-i)
  // ---------------------------------------------------------------------------
  // J(i) - J(-i) = 2 S(i), so J(i) wins only when S(i) > 0 and a tie goes to
  // -i, the lower index. C and S stay within +/-2^20, so nothing wraps.
  logic signed [      J_W-1:0] sum_c    [SLOTS];
  logic signed [      J_W-1:0] sum_s    [SLOTS];
  logic                        s4_used  [SLOTS];
  logic                        s4_first;
  logic signed [      J_W-1:0] s4_value [SLOTS];
  logic        [FRQ_IDX_W-1:0] s4_index [SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      sum_c[s] = s3_c[s][0] + s3_c[s][1];
      sum_s[s] = s3_s[s][0] + s3_s[s][1];
    end
  end

  always_ff @(posedge clk) begin
    s4_first <= s3_first;
    for (int s = 0; s < SLOTS; s++) begin
      s4_used[s] <= s3_used[s];
      if (sum_s[s] > 0) begin
        s4_value[s] <= sum_c[s] + sum_s[s];
        s4_index[s] <= FRQ_IDX_W'(FRQ_IC) + s3_pos[s];
      end else begin
        s4_value[s] <= sum_c[s] - sum_s[s];
        s4_index[s] <= FRQ_IDX_W'(FRQ_IC) - s3_pos[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: running peak over the groups
  // ---------------------------------------------------------------------------
  // The slots and the peak so far are compared once per pair, in parallel. A
  // larger value wins, and of two equal values the lower index wins, as in a
  // search from the lowest index.
  logic                        entry_used [ENTRIES];
  logic signed [      J_W-1:0] entry_value[ENTRIES];
  logic        [FRQ_IDX_W-1:0] entry_index[ENTRIES];
  logic                        beats      [ENTRIES] [ENTRIES];
  logic        [  ENTRIES-1:0] winner;
  logic signed [      J_W-1:0] win_value;
  logic        [FRQ_IDX_W-1:0] win_index;
  logic signed [      J_W-1:0] peak_value;
  logic        [FRQ_IDX_W-1:0] peak_index;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      entry_used[s]  = s4_used[s];
      entry_value[s] = s4_value[s];
      entry_index[s] = s4_index[s];
    end
    entry_used[SLOTS] = !s4_first;
    entry_value[SLOTS] = peak_value;
    entry_index[SLOTS] = peak_index;

    beats = '{default: 1'b0};
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        beats[a][b] = entry_used[a] && (!entry_used[b] || (entry_value[a] > entry_value[b])
            || ((entry_value[a] == entry_value[b]) && (entry_index[a] < entry_index[b])));
        beats[b][a] = entry_used[b] && !beats[a][b];
      end
    end

    win_value = '0;
    win_index = '0;
    for (int a = 0; a < ENTRIES; a++) begin
      winner[a] = entry_used[a];
      for (int b = 0; b < ENTRIES; b++) begin
        if (a != b) begin
          winner[a] &= beats[a][b];
        end
      end
      win_value |= winner[a] ? entry_value[a] : '0;
      win_index |= winner[a] ? entry_index[a] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (|valid_pipe[GROUPS+2:3]) begin
      peak_value <= win_value;
      peak_index <= win_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5 + GROUPS: lag sums derotated by the coarse peak, r exp(-j theta)
  // ---------------------------------------------------------------------------
  // cos theta and sin theta are signed coarse magnitudes, so the products are
  // taken from stage 2 and only added here.
  function automatic logic signed [DSUM_W-1:0] signed_sum(
      input logic signed [TAB_W-1:0] left, input logic left_negative,
      input logic signed [TAB_W-1:0] right, input logic right_negative);
    logic signed [DSUM_W-1:0] left_wide;
    logic signed [DSUM_W-1:0] right_wide;
    left_wide  = DSUM_W'(left) ^ {DSUM_W{left_negative}};
    right_wide = DSUM_W'(right) ^ {DSUM_W{right_negative}};
    return left_wide + right_wide + DSUM_W'(left_negative) + DSUM_W'(right_negative);
  endfunction

  logic        [FRQ_MAG_IDX_W-1:0] cos_index[NLAG];
  logic        [FRQ_MAG_IDX_W-1:0] sin_index[NLAG];
  logic                            cos_neg  [NLAG];
  logic                            sin_neg  [NLAG];
  logic signed [       DSUM_W-1:0] derot_re [NLAG];
  logic signed [       DSUM_W-1:0] derot_im [NLAG];

  always_comb begin
    for (int k = 0; k < NLAG; k++) begin
      cos_index[k] = DEROT_COS_INDEX[peak_index][k];
      sin_index[k] = DEROT_SIN_INDEX[peak_index][k];
      cos_neg[k] = DEROT_COS_NEG[peak_index][k];
      sin_neg[k] = DEROT_SIN_NEG[peak_index][k];
      derot_re[k] =
          signed_sum(prod_re[k][cos_index[k]], cos_neg[k], prod_im[k][sin_index[k]], sin_neg[k]);
      derot_im[k] =
          signed_sum(prod_im[k][cos_index[k]], cos_neg[k], prod_re[k][sin_index[k]], !sin_neg[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[STAGES-2]) begin
      out_index <= peak_index;
      for (int k = 0; k < NLAG; k++) begin
        out_re[k] <= FRQ_R_W'(derot_re[k] >>> FRQ_TW_FRAC);
        out_im[k] <= FRQ_R_W'(derot_im[k] >>> FRQ_TW_FRAC);
      end
    end
  end

endmodule
