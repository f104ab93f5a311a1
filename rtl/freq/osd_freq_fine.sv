// =============================================================================
// osd_freq_fine.sv : derotation, fine periodogram grid and estimate
// =============================================================================

module osd_freq_fine
  import osd_pkg::*;
  import osd_freq_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      in_valid,
    input  logic signed [ FRQ_NLAG-1:0][ FRQ_R_W-1:0] in_re,
    input  logic signed [ FRQ_NLAG-1:0][ FRQ_R_W-1:0] in_im,
    input  logic        [FRQ_IDX_W-1:0]               in_index,
    input  logic signed [ FRQ_NLAG-1:0][FRQ_TW_W-1:0] in_cos,
    input  logic signed [ FRQ_NLAG-1:0][FRQ_TW_W-1:0] in_sin,
    output logic                                      out_valid,
    output logic signed [   FREQ_W-1:0]               out_freq
);

  // ---------------------------------------------------------------------------
  // Sizes and tables
  // ---------------------------------------------------------------------------
  localparam int NLAG = FRQ_NLAG;
  localparam int SLOTS = 8;  // lag slots of the sum trees
  localparam int NPOS = FRQ_JF + 1;  // candidates j >= 0
  localparam int NF = FRQ_NF;
  localparam int J_W = FRQ_J_W;
  localparam int DSUM_W = FRQ_PROD_W + 1;

  localparam osd_frq_fine_tab_t FINE_COS = frq_fine_table(1'b0);
  localparam osd_frq_fine_tab_t FINE_SIN = frq_fine_table(1'b1);
  localparam osd_frq_est_tab_t ESTIMATE = frq_estimate_table();

  // ---------------------------------------------------------------------------
  // Stage 1: derotation products
  // ---------------------------------------------------------------------------
  // The normalized lag sums are held from the coarse step.
  logic signed [   FRQ_R_W-1:0] r_re     [NLAG];
  logic signed [   FRQ_R_W-1:0] r_im     [NLAG];
  logic signed [FRQ_PROD_W-1:0] s1_re_cos[NLAG];
  logic signed [FRQ_PROD_W-1:0] s1_im_sin[NLAG];
  logic signed [FRQ_PROD_W-1:0] s1_im_cos[NLAG];
  logic signed [FRQ_PROD_W-1:0] s1_re_sin[NLAG];

  always_comb begin
    for (int k = 0; k < NLAG; k++) begin
      r_re[k] = $signed(in_re[k]);
      r_im[k] = $signed(in_im[k]);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NLAG; k++) begin
      s1_re_cos[k] <= FRQ_PROD_W'(r_re[k]) * FRQ_PROD_W'($signed(in_cos[k]));
      s1_im_sin[k] <= FRQ_PROD_W'(r_im[k]) * FRQ_PROD_W'($signed(in_sin[k]));
      s1_im_cos[k] <= FRQ_PROD_W'(r_im[k]) * FRQ_PROD_W'($signed(in_cos[k]));
      s1_re_sin[k] <= FRQ_PROD_W'(r_re[k]) * FRQ_PROD_W'($signed(in_sin[k]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: derotated lag sums, r exp(-j theta)
  // ---------------------------------------------------------------------------
  logic signed [DSUM_W-1:0] derot_re[NLAG];
  logic signed [DSUM_W-1:0] derot_im[NLAG];
  logic signed [FRQ_R_W-1:0] s2_re   [NLAG];
  logic signed [FRQ_R_W-1:0] s2_im   [NLAG];

  always_comb begin
    for (int k = 0; k < NLAG; k++) begin
      derot_re[k] = DSUM_W'(s1_re_cos[k]) + DSUM_W'(s1_im_sin[k]);
      derot_im[k] = DSUM_W'(s1_im_cos[k]) - DSUM_W'(s1_re_sin[k]);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NLAG; k++) begin
      s2_re[k] <= FRQ_R_W'(derot_re[k] >>> FRQ_TW_FRAC);
      s2_im[k] <= FRQ_R_W'(derot_im[k] >>> FRQ_TW_FRAC);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: fine twiddle products
  // ---------------------------------------------------------------------------
  logic signed [FRQ_PROD_W-1:0] prod_re[NLAG][NPOS];
  logic signed [FRQ_PROD_W-1:0] prod_im[NLAG][NPOS];
  logic signed [   FRQ_Q_W-1:0] s3_re  [NLAG][NPOS];
  logic signed [   FRQ_Q_W-1:0] s3_im  [NLAG][NPOS];

  always_comb begin
    for (int k = 0; k < NLAG; k++) begin
      for (int j = 0; j < NPOS; j++) begin
        prod_re[k][j] = FRQ_PROD_W'(s2_re[k]) * FRQ_PROD_W'($signed(FINE_COS[j][k]));
        prod_im[k][j] = FRQ_PROD_W'(s2_im[k]) * FRQ_PROD_W'($signed(FINE_SIN[j][k]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NLAG; k++) begin
      for (int j = 0; j < NPOS; j++) begin
        s3_re[k][j] <= FRQ_Q_W'(prod_re[k][j] >>> FRQ_Q_SH);
        s3_im[k][j] <= FRQ_Q_W'(prod_im[k][j] >>> FRQ_Q_SH);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: partial sums over half the lags
  // ---------------------------------------------------------------------------
  logic signed [J_W-1:0] term_c[NPOS][SLOTS];
  logic signed [J_W-1:0] term_s[NPOS][SLOTS];
  logic signed [J_W-1:0] s4_c  [NPOS][    2];
  logic signed [J_W-1:0] s4_s  [NPOS][    2];

  always_comb begin
    for (int j = 0; j < NPOS; j++) begin
      for (int k = 0; k < SLOTS; k++) begin
        term_c[j][k] = (k < NLAG) ? J_W'(s3_re[k][j]) : '0;
        term_s[j][k] = (k < NLAG) ? J_W'(s3_im[k][j]) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NPOS; j++) begin
      for (int h = 0; h < 2; h++) begin
        s4_c[j][h] <= (term_c[j][4*h] + term_c[j][4*h+1]) + (term_c[j][4*h+2] + term_c[j][4*h+3]);
        s4_s[j][h] <= (term_s[j][4*h] + term_s[j][4*h+1]) + (term_s[j][4*h+2] + term_s[j][4*h+3]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: periodogram at position q = j + FRQ_JF, estimates of the row
  // ---------------------------------------------------------------------------
  logic        [FRQ_IDX_W-1:0] index_pipe[   4];
  logic signed [      J_W-1:0] sum_c     [NPOS];
  logic signed [      J_W-1:0] sum_s     [NPOS];
  logic signed [      J_W-1:0] s5_j      [  NF];
  logic        [   FREQ_W-1:0] s5_est    [  NF];

  always_ff @(posedge clk) begin
    index_pipe[0] <= in_index;
    for (int s = 1; s < 4; s++) begin
      index_pipe[s] <= index_pipe[s-1];
    end
  end

  always_comb begin
    for (int j = 0; j < NPOS; j++) begin
      sum_c[j] = s4_c[j][0] + s4_c[j][1];
      sum_s[j] = s4_s[j][0] + s4_s[j][1];
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NPOS; j++) begin
      s5_j[FRQ_JF+j] <= sum_c[j] + sum_s[j];
      s5_j[FRQ_JF-j] <= sum_c[j] - sum_s[j];
    end
    for (int q = 0; q < NF; q++) begin
      s5_est[q] <= ESTIMATE[index_pipe[3]][q];
    end
  end

  // ---------------------------------------------------------------------------
  // Fine peak and estimate, unregistered
  // ---------------------------------------------------------------------------
  // The estimate goes straight into the frequency register, which saves the
  // cycle of an output register. Ties go to the lower index.
  logic              upper_wins[NF][NF];
  logic [    NF-1:0] peak_hot;
  logic [FREQ_W-1:0] peak_est;

  always_comb begin
    upper_wins = '{default: 1'b0};
    for (int a = 0; a < NF; a++) begin
      for (int b = a + 1; b < NF; b++) begin
        upper_wins[a][b] = s5_j[b] > s5_j[a];
      end
    end

    peak_est = '0;
    for (int a = 0; a < NF; a++) begin
      peak_hot[a] = 1'b1;
      for (int b = 0; b < NF; b++) begin
        if (b < a) begin
          peak_hot[a] &= upper_wins[b][a];
        end else if (b > a) begin
          peak_hot[a] &= !upper_wins[a][b];
        end
      end
      peak_est |= peak_hot[a] ? s5_est[a] : '0;
    end
  end

  assign out_freq = $signed(peak_est);

  // ---------------------------------------------------------------------------
  // Valid
  // ---------------------------------------------------------------------------
  logic [FRQ_FINE_STAGES-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[FRQ_FINE_STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[FRQ_FINE_STAGES-1];

endmodule
