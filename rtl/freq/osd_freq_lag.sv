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
  localparam int NPOL = FRQ_NPOL;
  localparam int NLAG = FRQ_NLAG;
  localparam int ACC_W = FRQ_ACC_W;
  localparam int HIST = FRQ_HIST;
  localparam int POW_W = FRQ_POW_W;
  localparam int LANE_W = FRQ_LANE_W;
  localparam int TREE_N = 64;  // tree inputs, lanes past P are zero
  localparam int TREE_ST = 3;  // two levels per stage
  localparam int FAN = 4;
  localparam int SUM_W = LANE_W + 2 * TREE_ST;
  localparam int NSTAGE = 9;  // input to tree output

  // ---------------------------------------------------------------------------
  // Stages 1 to 6: one lane module per lane
  // ---------------------------------------------------------------------------
  // The stream is continuous, so lane m at lag L pairs with symbol m - L of
  // the stream, reaching back into the previous cycle (two cycles at P = 8).
  // Trial cycles come in with in_valid low and never enter the history.
  localparam int HIST_STAGE = 4;

  logic        [HIST_STAGE-1:0]                       valid_pipe;
  logic signed [         P-1:0][NPOL-1:0][ POW_W-1:0] pow_re;
  logic signed [         P-1:0][NPOL-1:0][ POW_W-1:0] pow_im;
  logic signed [         P-1:0][NLAG-1:0][LANE_W-1:0] term_re;
  logic signed [         P-1:0][NLAG-1:0][LANE_W-1:0] term_im;
  logic signed [     POW_W-1:0]                       hist_re    [NPOL][  HIST];
  logic signed [     POW_W-1:0]                       hist_im    [NPOL][  HIST];
  logic signed [     POW_W-1:0]                       ext_re     [NPOL][HIST+P];
  logic signed [     POW_W-1:0]                       ext_im     [NPOL][HIST+P];

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int j = 0; j < HIST; j++) begin
        ext_re[pol][j] = hist_re[pol][j];
        ext_im[pol][j] = hist_im[pol][j];
      end
      for (int lane = 0; lane < P; lane++) begin
        ext_re[pol][HIST+lane] = $signed(pow_re[lane][pol]);
        ext_im[pol][HIST+lane] = $signed(pow_im[lane][pol]);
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

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    logic signed [NLAG-1:0][NPOL-1:0][POW_W-1:0] past_re;
    logic signed [NLAG-1:0][NPOL-1:0][POW_W-1:0] past_im;

    always_comb begin
      for (int lag = 0; lag < NLAG; lag++) begin
        for (int pol = 0; pol < NPOL; pol++) begin
          past_re[lag][pol] = ext_re[pol][HIST+lane-FRQ_LAG[lag]];
          past_im[lag][pol] = ext_im[pol][HIST+lane-FRQ_LAG[lag]];
        end
      end
    end

    osd_freq_lane u_lane (
        .clk        (clk),
        .in_x_re    (in_x_re[lane]),
        .in_x_im    (in_x_im[lane]),
        .in_y_re    (in_y_re[lane]),
        .in_y_im    (in_y_im[lane]),
        .out_pow_re (pow_re[lane]),
        .out_pow_im (pow_im[lane]),
        .in_past_re (past_re),
        .in_past_im (past_im),
        .out_term_re(term_re[lane]),
        .out_term_im(term_im[lane])
    );
  end

  logic signed [LANE_W-1:0] s6_re[NLAG][TREE_N];
  logic signed [LANE_W-1:0] s6_im[NLAG][TREE_N];

  always_comb begin
    for (int lag = 0; lag < NLAG; lag++) begin
      for (int lane = 0; lane < TREE_N; lane++) begin
        if (lane < P) begin
          s6_re[lag][lane] = $signed(term_re[lane][lag]);
          s6_im[lag][lane] = $signed(term_im[lane][lag]);
        end else begin
          s6_re[lag][lane] = '0;
          s6_im[lag][lane] = '0;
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
