// =============================================================================
// osd_freq_lane.sv : fourth power and lag products of one lane
// =============================================================================

module osd_freq_lane
  import osd_pkg::*;
  import osd_freq_pkg::*;
(
    input  logic                                                      clk,
    input  logic        [   SYM_W-1:0]                                in_x_re,
    input  logic        [   SYM_W-1:0]                                in_x_im,
    input  logic        [   SYM_W-1:0]                                in_y_re,
    input  logic        [   SYM_W-1:0]                                in_y_im,
    output logic signed [FRQ_NPOL-1:0][ FRQ_POW_W-1:0]                out_pow_re,
    output logic signed [FRQ_NPOL-1:0][ FRQ_POW_W-1:0]                out_pow_im,
    input  logic signed [FRQ_NLAG-1:0][  FRQ_NPOL-1:0][FRQ_POW_W-1:0] in_past_re,
    input  logic signed [FRQ_NLAG-1:0][  FRQ_NPOL-1:0][FRQ_POW_W-1:0] in_past_im,
    output logic signed [FRQ_NLAG-1:0][FRQ_LANE_W-1:0]                out_term_re,
    output logic signed [FRQ_NLAG-1:0][FRQ_LANE_W-1:0]                out_term_im
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NPOL = FRQ_NPOL;
  localparam int NLAG = FRQ_NLAG;
  localparam int SQ_W = 2 * SYM_W;
  localparam int POW_W = FRQ_POW_W;
  localparam int POW_SH = 8;  // normalizing shift per squaring
  localparam int PROD_W = 2 * POW_W;
  localparam int LAG_SH = FRQ_LAG_SH;
  localparam int LANE_W = FRQ_LANE_W;

  localparam logic signed [POW_W-1:0] POW_MAX = {1'b0, {(POW_W - 1) {1'b1}}};
  localparam logic signed [POW_W-1:0] POW_MIN = {1'b1, {(POW_W - 1) {1'b0}}};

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
  logic [SYM_W-1:0] sym_re[NPOL];
  logic [SYM_W-1:0] sym_im[NPOL];

  assign sym_re[0] = in_x_re;
  assign sym_im[0] = in_x_im;
  assign sym_re[1] = in_y_re;
  assign sym_im[1] = in_y_im;

  logic signed [SQ_W-1:0] s1_rr[NPOL];
  logic signed [SQ_W-1:0] s1_ii[NPOL];
  logic signed [SQ_W-1:0] s1_ri[NPOL];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      s1_rr[pol] <= SQ_W'(frq_mul(frq_sym_wide(sym_re[pol]), frq_sym_wide(sym_re[pol])));
      s1_ii[pol] <= SQ_W'(frq_mul(frq_sym_wide(sym_im[pol]), frq_sym_wide(sym_im[pol])));
      s1_ri[pol] <= SQ_W'(frq_mul(frq_sym_wide(sym_re[pol]), frq_sym_wide(sym_im[pol])));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: z^2, nominal magnitude 2^10
  // ---------------------------------------------------------------------------
  logic signed [POW_W-1:0] s2_re[NPOL];
  logic signed [POW_W-1:0] s2_im[NPOL];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      s2_re[pol] <= clip((PROD_W + 1)'(s1_rr[pol] - s1_ii[pol]) >>> POW_SH);
      s2_im[pol] <= clip((PROD_W + 1)'(s1_ri[pol]) >>> (POW_SH - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: squares of z^2
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] s3_rr[NPOL];
  logic signed [PROD_W-1:0] s3_ii[NPOL];
  logic signed [PROD_W-1:0] s3_ri[NPOL];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      s3_rr[pol] <= frq_mul(s2_re[pol], s2_re[pol]);
      s3_ii[pol] <= frq_mul(s2_im[pol], s2_im[pol]);
      s3_ri[pol] <= frq_mul(s2_re[pol], s2_im[pol]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: z^4, nominal magnitude 2^12
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      out_pow_re[pol] <= clip(((PROD_W + 1)'(s3_rr[pol]) - (PROD_W + 1)'(s3_ii[pol])) >>> POW_SH);
      out_pow_im[pol] <= clip((PROD_W + 1)'(s3_ri[pol]) >>> (POW_SH - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: lag products w[m] conj(w[m - m_k])
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] s5_rr[NLAG][NPOL];
  logic signed [PROD_W-1:0] s5_ii[NLAG][NPOL];
  logic signed [PROD_W-1:0] s5_ir[NLAG][NPOL];
  logic signed [PROD_W-1:0] s5_ri[NLAG][NPOL];

  always_ff @(posedge clk) begin
    for (int lag = 0; lag < NLAG; lag++) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        s5_rr[lag][pol] <= frq_mul(out_pow_re[pol], in_past_re[lag][pol]);
        s5_ii[lag][pol] <= frq_mul(out_pow_im[pol], in_past_im[lag][pol]);
        s5_ir[lag][pol] <= frq_mul(out_pow_im[pol], in_past_re[lag][pol]);
        s5_ri[lag][pol] <= frq_mul(out_pow_re[pol], in_past_im[lag][pol]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: lane terms, both polarizations
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int lag = 0; lag < NLAG; lag++) begin
      out_term_re[lag] <= (LANE_W'(s5_rr[lag][0] >>> LAG_SH) + LANE_W'(s5_ii[lag][0] >>> LAG_SH))
          + (LANE_W'(s5_rr[lag][1] >>> LAG_SH) + LANE_W'(s5_ii[lag][1] >>> LAG_SH));
      out_term_im[lag] <= (LANE_W'(s5_ir[lag][0] >>> LAG_SH) - LANE_W'(s5_ri[lag][0] >>> LAG_SH))
          + (LANE_W'(s5_ir[lag][1] >>> LAG_SH) - LANE_W'(s5_ri[lag][1] >>> LAG_SH));
    end
  end

endmodule
