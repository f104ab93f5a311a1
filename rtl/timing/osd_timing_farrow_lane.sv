// =============================================================================
// osd_timing_farrow_lane.sv : burst gain and cubic interpolation of one sample
// =============================================================================

module osd_timing_farrow_lane
  import osd_pkg::*;
#(
    parameter int SPAN = 6
) (
    input  logic                                clk,
    input  logic        [  FE_W-1:0]            in_sample,
    input  logic        [GAIN_W-1:0]            gain,
    output logic        [ SMP_W-1:0]            gained,
    input  logic        [  SPAN+2:0][SMP_W-1:0] window,
    input  logic signed [       3:0][     15:0] coef,
    input  logic        [       2:0]            select,
    output logic        [ SMP_W-1:0]            out_sample
);

  localparam int GAIN_PROD_W = FE_W + GAIN_W + 1;
  localparam int COEF_FRAC = 14;
  localparam int TERM_W = SMP_W + 16;
  localparam int SUM_W = TERM_W + 2;

  function automatic logic [SMP_W-1:0] clip_gain(input logic signed [GAIN_PROD_W-1:0] value);
    if (&value[GAIN_PROD_W-1:SMP_W-1] || ~|value[GAIN_PROD_W-1:SMP_W-1]) begin
      return value[SMP_W-1:0];
    end
    return value[GAIN_PROD_W-1] ? {1'b1, {(SMP_W - 1) {1'b0}}} : {1'b0, {(SMP_W - 1) {1'b1}}};
  endfunction

  function automatic logic [SMP_W-1:0] clip_sum(input logic signed [SUM_W-1:0] value);
    if (&value[SUM_W-1:SMP_W-1] || ~|value[SUM_W-1:SMP_W-1]) begin
      return value[SMP_W-1:0];
    end
    return value[SUM_W-1] ? {1'b1, {(SMP_W - 1) {1'b0}}} : {1'b0, {(SMP_W - 1) {1'b1}}};
  endfunction

  // ---------------------------------------------------------------------------
  // Input register and burst gain
  // ---------------------------------------------------------------------------
  logic [FE_W-1:0] in_reg;

  always_ff @(posedge clk) begin
    in_reg <= in_sample;
  end

  always_ff @(posedge clk) begin
    gained <= clip_gain(($signed(in_reg) * $signed({1'b0, gain}) +
                         GAIN_PROD_W'(1 << (GAIN_FRAC - 1))) >>> GAIN_FRAC);
  end

  // ---------------------------------------------------------------------------
  // Tap products and sum
  // ---------------------------------------------------------------------------
  logic signed [TERM_W-1:0] product[4];

  for (genvar j = 0; j < 4; j++) begin : g_tap
    logic        [ SPAN-1:0][SMP_W-1:0] choice;
    logic signed [SMP_W-1:0]            sample;

    for (genvar d = 0; d < SPAN; d++) begin : g_choice
      assign choice[d] = window[d+j];
    end

    assign sample = (select < 3'(SPAN)) ? $signed(choice[select]) : $signed(choice[0]);

    always_ff @(posedge clk) begin
      if (j == 0) begin
        product[j] <= $signed(coef[j]) * sample + TERM_W'(1 << (COEF_FRAC - 1));
      end else begin
        product[j] <= $signed(coef[j]) * sample;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_sample <= clip_sum(((SUM_W'(product[0]) + SUM_W'(product[1]))
                            + (SUM_W'(product[2]) + SUM_W'(product[3]))) >>> COEF_FRAC);
  end

endmodule
