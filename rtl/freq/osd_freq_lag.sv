// =============================================================================
// osd_freq_lag.sv : fourth powers and lag-product sums over the window
// =============================================================================

module osd_freq_lag
  import osd_pkg::*;
  import osd_freq_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      in_valid,
    input  logic        [       P-1:0][    SYM_W-1:0] in_x_re,
    input  logic        [       P-1:0][    SYM_W-1:0] in_x_im,
    input  logic        [       P-1:0][    SYM_W-1:0] in_y_re,
    input  logic        [       P-1:0][    SYM_W-1:0] in_y_im,
    input  logic                                      in_take,
    input  logic                                      in_open,
    input  logic                                      in_close,
    output logic                                      out_done,
    output logic signed [FRQ_NLAG-1:0][FRQ_ACC_W-1:0] out_re,
    output logic signed [FRQ_NLAG-1:0][FRQ_ACC_W-1:0] out_im
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NPOL = 2;
  localparam int NLAG = FRQ_NLAG;
  localparam int ACC_W = FRQ_ACC_W;
  localparam int HIST = FRQ_HIST;
  localparam int SQ_W = 2 * SYM_W;  // symbol squared
  localparam int POW_W = 16;  // normalized z^2 and z^4
  localparam int POW_SH = 8;  // normalizing shift per squaring
  localparam int PROD_W = 2 * POW_W;
  localparam int LAG_SH = 12;  // lag product scaling
  localparam int LANE_W = PROD_W - LAG_SH + 2;  // one lane, both polarizations
  localparam int TREE_N = 64;  // tree inputs, lanes past P are zero
  localparam int TREE_ST = 3;  // two levels per stage
  localparam int FAN = 4;
  localparam int SUM_W = LANE_W + 2 * TREE_ST;
  localparam int NSTAGE = 9;  // input to tree output

  localparam logic signed [POW_W-1:0] POW_MAX = {1'b0, {(POW_W - 1) {1'b1}}};
  localparam logic signed [POW_W-1:0] POW_MIN = {1'b1, {(POW_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Scale a squared value to POW_W bits and clip it. Clipping only touches
  // samples of more than eight times the nominal fourth-power magnitude.
  function automatic logic signed [POW_W-1:0] clip(input logic signed [PROD_W:0] value);
    if (value > (PROD_W + 1)'(POW_MAX)) begin
      return POW_MAX;
    end else if (value < (PROD_W + 1)'(POW_MIN)) begin
      return POW_MIN;
    end
    return value[POW_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: symbol squares
  // ---------------------------------------------------------------------------
  logic signed [SYM_W-1:0] sym_re[NPOL][P];
  logic signed [SYM_W-1:0] sym_im[NPOL][P];

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      sym_re[0][lane] = $signed(in_x_re[lane]);
      sym_im[0][lane] = $signed(in_x_im[lane]);
      sym_re[1][lane] = $signed(in_y_re[lane]);
      sym_im[1][lane] = $signed(in_y_im[lane]);
    end
  end

  logic signed [SQ_W-1:0] s1_rr[NPOL][P];
  logic signed [SQ_W-1:0] s1_ii[NPOL][P];
  logic signed [SQ_W-1:0] s1_ri[NPOL][P];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        s1_rr[pol][lane] <= SQ_W'(sym_re[pol][lane]) * SQ_W'(sym_re[pol][lane]);
        s1_ii[pol][lane] <= SQ_W'(sym_im[pol][lane]) * SQ_W'(sym_im[pol][lane]);
        s1_ri[pol][lane] <= SQ_W'(sym_re[pol][lane]) * SQ_W'(sym_im[pol][lane]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: z^2, nominal magnitude 2^10
  // ---------------------------------------------------------------------------
  logic signed [POW_W-1:0] s2_re[NPOL][P];
  logic signed [POW_W-1:0] s2_im[NPOL][P];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        s2_re[pol][lane] <= clip((PROD_W + 1)'(s1_rr[pol][lane] - s1_ii[pol][lane]) >>> POW_SH);
        s2_im[pol][lane] <= clip((PROD_W + 1)'(s1_ri[pol][lane]) >>> (POW_SH - 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: squares of z^2
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] s3_rr[NPOL][P];
  logic signed [PROD_W-1:0] s3_ii[NPOL][P];
  logic signed [PROD_W-1:0] s3_ri[NPOL][P];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        s3_rr[pol][lane] <= PROD_W'(s2_re[pol][lane]) * PROD_W'(s2_re[pol][lane]);
        s3_ii[pol][lane] <= PROD_W'(s2_im[pol][lane]) * PROD_W'(s2_im[pol][lane]);
        s3_ri[pol][lane] <= PROD_W'(s2_re[pol][lane]) * PROD_W'(s2_im[pol][lane]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: z^4, nominal magnitude 2^12
  // ---------------------------------------------------------------------------
  logic signed [POW_W-1:0] s4_re[NPOL][P];
  logic signed [POW_W-1:0] s4_im[NPOL][P];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        s4_re[pol][lane] <= clip(
            ((PROD_W + 1)'(s3_rr[pol][lane]) - (PROD_W + 1)'(s3_ii[pol][lane])) >>> POW_SH
        );
        s4_im[pol][lane] <= clip((PROD_W + 1)'(s3_ri[pol][lane]) >>> (POW_SH - 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fourth-power history
  // ---------------------------------------------------------------------------
  // The stream is continuous, so lane m at lag L pairs with symbol m - L of
  // the stream, reaching back into the previous cycle (two cycles at P = 8).
  // Trial cycles come in with in_valid low and never enter the history.
  localparam int HIST_STAGE = 4;

  logic        [HIST_STAGE-1:0] valid_pipe;
  logic signed [     POW_W-1:0] hist_re    [NPOL][  HIST];
  logic signed [     POW_W-1:0] hist_im    [NPOL][  HIST];
  logic signed [     POW_W-1:0] ext_re     [NPOL][HIST+P];
  logic signed [     POW_W-1:0] ext_im     [NPOL][HIST+P];

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int j = 0; j < HIST; j++) begin
        ext_re[pol][j] = hist_re[pol][j];
        ext_im[pol][j] = hist_im[pol][j];
      end
      for (int lane = 0; lane < P; lane++) begin
        ext_re[pol][HIST+lane] = s4_re[pol][lane];
        ext_im[pol][HIST+lane] = s4_im[pol][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[HIST_STAGE-1]) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int j = 0; j < HIST; j++) begin
          hist_re[pol][j] <= ext_re[pol][P+j];
          hist_im[pol][j] <= ext_im[pol][P+j];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: lag products w[m] conj(w[m - m_k])
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] s5_rr[NLAG][NPOL][P];
  logic signed [PROD_W-1:0] s5_ii[NLAG][NPOL][P];
  logic signed [PROD_W-1:0] s5_ir[NLAG][NPOL][P];
  logic signed [PROD_W-1:0] s5_ri[NLAG][NPOL][P];

  always_ff @(posedge clk) begin
    for (int lag = 0; lag < NLAG; lag++) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int lane = 0; lane < P; lane++) begin
          s5_rr[lag][pol][lane] <= PROD_W'(ext_re[pol][HIST+lane])
              * PROD_W'(ext_re[pol][HIST+lane-FRQ_LAG[lag]]);
          s5_ii[lag][pol][lane] <= PROD_W'(ext_im[pol][HIST+lane])
              * PROD_W'(ext_im[pol][HIST+lane-FRQ_LAG[lag]]);
          s5_ir[lag][pol][lane] <= PROD_W'(ext_im[pol][HIST+lane])
              * PROD_W'(ext_re[pol][HIST+lane-FRQ_LAG[lag]]);
          s5_ri[lag][pol][lane] <= PROD_W'(ext_re[pol][HIST+lane])
              * PROD_W'(ext_im[pol][HIST+lane-FRQ_LAG[lag]]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: lane terms, both polarizations
  // ---------------------------------------------------------------------------
  logic signed [LANE_W-1:0] s6_re[NLAG][TREE_N];
  logic signed [LANE_W-1:0] s6_im[NLAG][TREE_N];

  always_ff @(posedge clk) begin
    for (int lag = 0; lag < NLAG; lag++) begin
      for (int lane = 0; lane < TREE_N; lane++) begin
        if (lane < P) begin
          s6_re[lag][lane] <= (LANE_W'(s5_rr[lag][0][lane] >>> LAG_SH)
              + LANE_W'(s5_ii[lag][0][lane] >>> LAG_SH))
              + (LANE_W'(s5_rr[lag][1][lane] >>> LAG_SH)
              + LANE_W'(s5_ii[lag][1][lane] >>> LAG_SH));
          s6_im[lag][lane] <= (LANE_W'(s5_ir[lag][0][lane] >>> LAG_SH)
              - LANE_W'(s5_ri[lag][0][lane] >>> LAG_SH))
              + (LANE_W'(s5_ir[lag][1][lane] >>> LAG_SH)
              - LANE_W'(s5_ri[lag][1][lane] >>> LAG_SH));
        end else begin
          s6_re[lag][lane] <= '0;
          s6_im[lag][lane] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 7 to 9: adder tree across lanes
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] s7_re[NLAG][TREE_N/FAN];
  logic signed [SUM_W-1:0] s7_im[NLAG][TREE_N/FAN];
  logic signed [SUM_W-1:0] s8_re[NLAG][TREE_N/FAN/FAN];
  logic signed [SUM_W-1:0] s8_im[NLAG][TREE_N/FAN/FAN];
  logic signed [SUM_W-1:0] s9_re[NLAG];
  logic signed [SUM_W-1:0] s9_im[NLAG];

  always_ff @(posedge clk) begin
    for (int lag = 0; lag < NLAG; lag++) begin
      for (int g = 0; g < TREE_N / FAN; g++) begin
        s7_re[lag][g] <= (SUM_W'(s6_re[lag][FAN*g]) + SUM_W'(s6_re[lag][FAN*g+1]))
            + (SUM_W'(s6_re[lag][FAN*g+2]) + SUM_W'(s6_re[lag][FAN*g+3]));
        s7_im[lag][g] <= (SUM_W'(s6_im[lag][FAN*g]) + SUM_W'(s6_im[lag][FAN*g+1]))
            + (SUM_W'(s6_im[lag][FAN*g+2]) + SUM_W'(s6_im[lag][FAN*g+3]));
      end
      for (int g = 0; g < TREE_N / FAN / FAN; g++) begin
        s8_re[lag][g] <= (s7_re[lag][FAN*g] + s7_re[lag][FAN*g+1])
            + (s7_re[lag][FAN*g+2] + s7_re[lag][FAN*g+3]);
        s8_im[lag][g] <= (s7_im[lag][FAN*g] + s7_im[lag][FAN*g+1])
            + (s7_im[lag][FAN*g+2] + s7_im[lag][FAN*g+3]);
      end
      s9_re[lag] <= (s8_re[lag][0] + s8_re[lag][1]) + (s8_re[lag][2] + s8_re[lag][3]);
      s9_im[lag] <= (s8_im[lag][0] + s8_im[lag][1]) + (s8_im[lag][2] + s8_im[lag][3]);
    end
  end

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  logic [NSTAGE-1:0] take_pipe;
  logic [NSTAGE-1:0] open_pipe;
  logic [NSTAGE-1:0] close_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
      take_pipe  <= '0;
      open_pipe  <= '0;
      close_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[HIST_STAGE-2:0], in_valid};
      take_pipe  <= {take_pipe[NSTAGE-2:0], in_valid && in_take};
      open_pipe  <= {open_pipe[NSTAGE-2:0], in_open};
      close_pipe <= {close_pipe[NSTAGE-2:0], in_close};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: accumulator
  // ---------------------------------------------------------------------------
  logic signed [NLAG-1:0][ACC_W-1:0] acc_re;
  logic signed [NLAG-1:0][ACC_W-1:0] acc_im;

  always_ff @(posedge clk) begin
    if (take_pipe[NSTAGE-1]) begin
      for (int lag = 0; lag < NLAG; lag++) begin
        acc_re[lag] <= (open_pipe[NSTAGE-1] ? '0 : $signed(acc_re[lag])) + ACC_W'(s9_re[lag]);
        acc_im[lag] <= (open_pipe[NSTAGE-1] ? '0 : $signed(acc_im[lag])) + ACC_W'(s9_im[lag]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_done <= 1'b0;
    end else begin
      out_done <= take_pipe[NSTAGE-1] && close_pipe[NSTAGE-1];
    end
  end

  assign out_re = acc_re;
  assign out_im = acc_im;

endmodule
