// =============================================================================
// osd_freq_coarse.sv : coarse periodogram grid and peak
// =============================================================================

module osd_freq_coarse
  import osd_freq_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst,
    input  logic                                       in_valid,
    input  logic signed [ FRQ_NLAG-1:0][FRQ_ACC_W-1:0] in_re,
    input  logic signed [ FRQ_NLAG-1:0][FRQ_ACC_W-1:0] in_im,
    output logic signed [ FRQ_NLAG-1:0][  FRQ_R_W-1:0] out_re,
    output logic signed [ FRQ_NLAG-1:0][  FRQ_R_W-1:0] out_im,
    output logic                                       out_valid,
    output logic        [FRQ_IDX_W-1:0]                out_index,
    output logic signed [ FRQ_NLAG-1:0][ FRQ_TW_W-1:0] out_cos,
    output logic signed [ FRQ_NLAG-1:0][ FRQ_TW_W-1:0] out_sin
);

  // ---------------------------------------------------------------------------
  // Sizes and tables
  // ---------------------------------------------------------------------------
  localparam int NLAG = FRQ_NLAG;
  localparam int SLOTS = 8;  // lag slots of the sum trees
  localparam int NMAG = FRQ_QUARTER + 1;
  localparam int NPOS = FRQ_IC + 1;  // candidates i >= 0
  localparam int NC = FRQ_NC;
  localparam int ACC_W = FRQ_ACC_W;
  localparam int SH_W = $clog2(ACC_W);
  localparam int J_W = FRQ_J_W;

  localparam osd_frq_mag_tab_t MAG = frq_mag_table();
  localparam osd_frq_idx_tab_t COS_INDEX = frq_index_table(1'b0);
  localparam osd_frq_idx_tab_t SIN_INDEX = frq_index_table(1'b1);
  localparam osd_frq_neg_tab_t COS_NEG = frq_negative_table(1'b0);
  localparam osd_frq_neg_tab_t SIN_NEG = frq_negative_table(1'b1);
  localparam osd_frq_derot_tab_t DEROT_COS = frq_derot_table(1'b0);
  localparam osd_frq_derot_tab_t DEROT_SIN = frq_derot_table(1'b1);

  // ---------------------------------------------------------------------------
  // Stage 1: lag sums normalized with one shift for all lags
  // ---------------------------------------------------------------------------
  // The shift brings the largest component to 2^13 or more and keeps every
  // component within +/-2^14. The normalized sums are written once per
  // window and held for the fine step.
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

  always_comb begin
    for (int k = 0; k < NLAG; k++) begin
      out_re[k] = r_re[k];
      out_im[k] = r_im[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalized sums times the twiddle magnitudes
  // ---------------------------------------------------------------------------
  logic signed [   FRQ_Q_W-1:0] s2_re  [NLAG] [NMAG];
  logic signed [   FRQ_Q_W-1:0] s2_im  [NLAG] [NMAG];
  logic signed [FRQ_PROD_W-1:0] prod_re[NLAG] [NMAG];
  logic signed [FRQ_PROD_W-1:0] prod_im[NLAG] [NMAG];

  always_comb begin
    for (int k = 0; k < NLAG; k++) begin
      for (int n = 0; n < NMAG; n++) begin
        prod_re[k][n] = FRQ_PROD_W'(r_re[k]) * FRQ_PROD_W'($signed(MAG[k][n]));
        prod_im[k][n] = FRQ_PROD_W'(r_im[k]) * FRQ_PROD_W'($signed(MAG[k][n]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NLAG; k++) begin
      for (int n = 0; n < NMAG; n++) begin
        s2_re[k][n] <= FRQ_Q_W'(prod_re[k][n] >>> FRQ_Q_SH);
        s2_im[k][n] <= FRQ_Q_W'(prod_im[k][n] >>> FRQ_Q_SH);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: signed partial sums over half the lags
  // ---------------------------------------------------------------------------
  // For i >= 0, C(i) sums Re r_k cos and S(i) sums Im r_k sin over the lags,
  // with the sign of each twiddle applied to its truncated product. Unused
  // lag slots are zero.
  function automatic logic signed [J_W-1:0] pair(input logic signed [J_W-1:0] a, input logic neg_a,
                                                 input logic signed [J_W-1:0] b, input logic neg_b);
    unique case ({
      neg_a, neg_b
    })
      2'b00:   return a + b;
      2'b01:   return a - b;
      2'b10:   return b - a;
      default: return -a - b;
    endcase
  endfunction

  logic signed [J_W-1:0] term_c[NPOS][SLOTS];
  logic signed [J_W-1:0] term_s[NPOS][SLOTS];
  logic                  neg_c [NPOS][SLOTS];
  logic                  neg_s [NPOS][SLOTS];
  logic signed [J_W-1:0] part_c[NPOS][    2];
  logic signed [J_W-1:0] part_s[NPOS][    2];
  logic signed [J_W-1:0] s3_c  [NPOS][    2];
  logic signed [J_W-1:0] s3_s  [NPOS][    2];

  always_comb begin
    for (int i = 0; i < NPOS; i++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (k < NLAG) begin
          term_c[i][k] = J_W'(s2_re[k][COS_INDEX[i][k]]);
          term_s[i][k] = J_W'(s2_im[k][SIN_INDEX[i][k]]);
          neg_c[i][k]  = COS_NEG[i][k];
          neg_s[i][k]  = SIN_NEG[i][k];
        end else begin
          term_c[i][k] = '0;
          term_s[i][k] = '0;
          neg_c[i][k]  = 1'b0;
          neg_s[i][k]  = 1'b0;
        end
      end
      for (int h = 0; h < 2; h++) begin
        part_c[i][h] = pair(term_c[i][4*h], neg_c[i][4*h], term_c[i][4*h+1], neg_c[i][4*h+1]) +
            pair(term_c[i][4*h+2], neg_c[i][4*h+2], term_c[i][4*h+3], neg_c[i][4*h+3]);
        part_s[i][h] = pair(term_s[i][4*h], neg_s[i][4*h], term_s[i][4*h+1], neg_s[i][4*h+1]) +
            pair(term_s[i][4*h+2], neg_s[i][4*h+2], term_s[i][4*h+3], neg_s[i][4*h+3]);
      end
    end
  end

  always_ff @(posedge clk) begin
    s3_c <= part_c;
    s3_s <= part_s;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: periodogram at position p = i + FRQ_IC
  // ---------------------------------------------------------------------------
  logic signed [J_W-1:0] sum_c[NPOS];
  logic signed [J_W-1:0] sum_s[NPOS];
  logic signed [J_W-1:0] s4_j [  NC];

  always_comb begin
    for (int i = 0; i < NPOS; i++) begin
      sum_c[i] = s3_c[i][0] + s3_c[i][1];
      sum_s[i] = s3_s[i][0] + s3_s[i][1];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NPOS; i++) begin
      s4_j[FRQ_IC+i] <= sum_c[i] + sum_s[i];
      s4_j[FRQ_IC-i] <= sum_c[i] - sum_s[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: coarse peak, index and derotation twiddles
  // ---------------------------------------------------------------------------
  // Every pair is compared once, in parallel. A candidate beats a lower
  // position only if it is larger, so ties go to the lower index.
  logic                 upper_wins [  NC] [NC];
  logic [       NC-1:0] peak_hot;
  logic [FRQ_IDX_W-1:0] peak_index;
  logic [ FRQ_TW_W-1:0] peak_cos   [NLAG];
  logic [ FRQ_TW_W-1:0] peak_sin   [NLAG];

  always_comb begin
    upper_wins = '{default: 1'b0};
    for (int a = 0; a < NC; a++) begin
      for (int b = a + 1; b < NC; b++) begin
        upper_wins[a][b] = s4_j[b] > s4_j[a];
      end
    end

    peak_index = '0;
    peak_cos   = '{default: '0};
    peak_sin   = '{default: '0};
    for (int a = 0; a < NC; a++) begin
      peak_hot[a] = 1'b1;
      for (int b = 0; b < NC; b++) begin
        if (b < a) begin
          peak_hot[a] &= upper_wins[b][a];
        end else if (b > a) begin
          peak_hot[a] &= !upper_wins[a][b];
        end
      end
      peak_index |= peak_hot[a] ? FRQ_IDX_W'(a) : '0;
      for (int k = 0; k < NLAG; k++) begin
        peak_cos[k] |= peak_hot[a] ? DEROT_COS[a][k] : '0;
        peak_sin[k] |= peak_hot[a] ? DEROT_SIN[a][k] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_index <= peak_index;
    for (int k = 0; k < NLAG; k++) begin
      out_cos[k] <= $signed(peak_cos[k]);
      out_sin[k] <= $signed(peak_sin[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Valid
  // ---------------------------------------------------------------------------
  logic [FRQ_COARSE_STAGES-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[FRQ_COARSE_STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[FRQ_COARSE_STAGES-1];

endmodule
