// =============================================================================
// osd_freq_fine.sv : fine periodogram grid and estimate
// =============================================================================

module osd_freq_fine
  import osd_pkg::*;
  import osd_freq_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst,
    input  logic                                     in_valid,
    input  logic signed [ FRQ_NLAG-1:0][FRQ_R_W-1:0] in_re,
    input  logic signed [ FRQ_NLAG-1:0][FRQ_R_W-1:0] in_im,
    input  logic        [FRQ_IDX_W-1:0]              in_index,
    output logic                                     out_valid,
    output logic signed [   FREQ_W-1:0]              out_freq
);

  // ---------------------------------------------------------------------------
  // Sizes and tables
  // ---------------------------------------------------------------------------
  localparam int NLAG = FRQ_NLAG;
  localparam int SLOTS = 8;  // lag slots of the sum trees
  localparam int NPOS = FRQ_JF + 1;  // candidates j >= 0
  localparam int NF = FRQ_NF;
  localparam int J_W = FRQ_J_W;

  localparam osd_frq_fine_tab_t FINE_COS = frq_fine_table(1'b0);
  localparam osd_frq_fine_tab_t FINE_SIN = frq_fine_table(1'b1);
  localparam osd_frq_est_tab_t ESTIMATE = frq_estimate_table();

  typedef logic [FRQ_NC-1:0][FREQ_W-1:0] estimate_column_t;

  function automatic estimate_column_t estimate_column(int q);
    estimate_column_t column;
    for (int p = 0; p < FRQ_NC; p++) begin
      column[p] = ESTIMATE[p][q];
    end
    return column;
  endfunction

  // ---------------------------------------------------------------------------
  // Derotated lag sums, held from the coarse step
  // ---------------------------------------------------------------------------
  logic signed [FRQ_R_W-1:0] derot_re[NLAG];
  logic signed [FRQ_R_W-1:0] derot_im[NLAG];

  always_comb begin
    for (int k = 0; k < NLAG; k++) begin
      derot_re[k] = $signed(in_re[k]);
      derot_im[k] = $signed(in_im[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: fine twiddle products
  // ---------------------------------------------------------------------------
  logic signed [FRQ_PROD_W-1:0] prod_re[NLAG][NPOS];
  logic signed [FRQ_PROD_W-1:0] prod_im[NLAG][NPOS];
  logic signed [   FRQ_Q_W-1:0] s1_re  [NLAG][NPOS];
  logic signed [   FRQ_Q_W-1:0] s1_im  [NLAG][NPOS];

  always_comb begin
    for (int k = 0; k < NLAG; k++) begin
      for (int j = 0; j < NPOS; j++) begin
        prod_re[k][j] = FRQ_PROD_W'(frq_mul(derot_re[k], frq_tw_wide(FINE_COS[j][k])));
        prod_im[k][j] = FRQ_PROD_W'(frq_mul(derot_im[k], frq_tw_wide(FINE_SIN[j][k])));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NLAG; k++) begin
      for (int j = 0; j < NPOS; j++) begin
        s1_re[k][j] <= FRQ_Q_W'(prod_re[k][j] >>> FRQ_Q_SH);
        s1_im[k][j] <= FRQ_Q_W'(prod_im[k][j] >>> FRQ_Q_SH);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial sums over half the lags
  // ---------------------------------------------------------------------------
  logic signed [J_W-1:0] term_c[NPOS][SLOTS];
  logic signed [J_W-1:0] term_s[NPOS][SLOTS];
  logic signed [J_W-1:0] s2_c  [NPOS][    2];
  logic signed [J_W-1:0] s2_s  [NPOS][    2];

  always_comb begin
    for (int j = 0; j < NPOS; j++) begin
      for (int k = 0; k < SLOTS; k++) begin
        term_c[j][k] = (k < NLAG) ? J_W'(s1_re[k][j]) : '0;
        term_s[j][k] = (k < NLAG) ? J_W'(s1_im[k][j]) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NPOS; j++) begin
      for (int h = 0; h < 2; h++) begin
        s2_c[j][h] <= (term_c[j][4*h] + term_c[j][4*h+1]) + (term_c[j][4*h+2] + term_c[j][4*h+3]);
        s2_s[j][h] <= (term_s[j][4*h] + term_s[j][4*h+1]) + (term_s[j][4*h+2] + term_s[j][4*h+3]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: periodogram at position q = j + FRQ_JF, estimates of the row
  // ---------------------------------------------------------------------------
  logic        [FRQ_IDX_W-1:0] index_pipe[   2];
  logic signed [      J_W-1:0] sum_c     [NPOS];
  logic signed [      J_W-1:0] sum_s     [NPOS];
  logic signed [      J_W-1:0] s3_j      [  NF];
  logic        [   FREQ_W-1:0] s3_est    [  NF];

  always_ff @(posedge clk) begin
    index_pipe[0] <= in_index;
    index_pipe[1] <= index_pipe[0];
  end

  // Each position reads a table of its own, because the layout flow refuses
  // the whole estimate table as one ROM of more than 4,096 bits.
  logic [FREQ_W-1:0] estimate_pick[NF];

  for (genvar q = 0; q < NF; q++) begin : g_estimate
    localparam estimate_column_t COLUMN = estimate_column(q);
    assign estimate_pick[q] = COLUMN[index_pipe[1]];
  end

  always_comb begin
    for (int j = 0; j < NPOS; j++) begin
      sum_c[j] = s2_c[j][0] + s2_c[j][1];
      sum_s[j] = s2_s[j][0] + s2_s[j][1];
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NPOS; j++) begin
      s3_j[FRQ_JF+j] <= sum_c[j] + sum_s[j];
      s3_j[FRQ_JF-j] <= sum_c[j] - sum_s[j];
    end
    for (int q = 0; q < NF; q++) begin
      s3_est[q] <= estimate_pick[q];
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
        upper_wins[a][b] = s3_j[b] > s3_j[a];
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
      peak_est |= peak_hot[a] ? s3_est[a] : '0;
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
