// =============================================================================
// osd_fe_deskew.sv : fractional delay of one real lane
// =============================================================================

module osd_fe_deskew #(
    parameter int P = 64
) (
    input  logic                                     clk,
    input  logic signed [   15:0]                    delay,
    input  logic        [2*P-1:0][osd_pkg::FE_W-1:0] lane_in,
    output logic        [2*P-1:0][osd_pkg::FE_W-1:0] lane_out
);
  import osd_pkg::*;

  localparam int NS = 2 * P;
  localparam int COEF_FRAC = 14;
  localparam int PROD_W = FE_W + 16;
  localparam int SUM_W = PROD_W + 2;

  function automatic logic [FE_W-1:0] clip(input logic signed [SUM_W-1:0] value);
    if (&value[SUM_W-1:FE_W-1] || ~|value[SUM_W-1:FE_W-1]) begin
      return value[FE_W-1:0];
    end
    return value[SUM_W-1] ? {1'b1, {(FE_W - 1) {1'b0}}} : {1'b0, {(FE_W - 1) {1'b1}}};
  endfunction

  // ---------------------------------------------------------------------------
  // Weights
  // ---------------------------------------------------------------------------
  // Output sample k is the lane at position k + delay. A negative delay moves
  // the base sample one back and uses the fraction delay + 1, which is the
  // same code without its sign bit.
  logic signed [3:0][15:0] coef;
  logic                    back;

  osd_lagrange_coef #(
      .MU_W (15),
      .TAG_W(1)
  ) u_coef (
      .clk    (clk),
      .mu     (delay[14:0]),
      .tag_in (delay[15]),
      .coef   (coef),
      .tag_out(back)
  );

  // ---------------------------------------------------------------------------
  // Sample window across the cycle boundary
  // ---------------------------------------------------------------------------
  // The window runs from two samples of the previous cycle to two samples of
  // the next, so the output lags the input by one cycle.
  logic [NS-1:0][FE_W-1:0] hold;
  logic [1:0][FE_W-1:0]    tail;
  logic [NS+3:0][FE_W-1:0] window;

  always_ff @(posedge clk) begin
    hold <= lane_in;
    tail <= hold[NS-1-:2];
  end

  assign window = {lane_in[1:0], hold, tail};

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] product[NS][4];

  for (genvar k = 0; k < NS; k++) begin : g_prod
    for (genvar j = 0; j < 4; j++) begin : g_tap
      logic signed [FE_W-1:0] sample;
      assign sample = back ? $signed(window[k+j]) : $signed(window[k+j+1]);
      always_ff @(posedge clk) begin
        if (j == 0) begin
          product[k][j] <= $signed(coef[j]) * sample + PROD_W'(1 <<< (COEF_FRAC - 1));
        end else begin
          product[k][j] <= $signed(coef[j]) * sample;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum and saturation
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < NS; k++) begin : g_sum
    logic signed [SUM_W-1:0] total;
    logic signed [SUM_W-1:0] scaled;
    assign total  = SUM_W'(product[k][0]) + SUM_W'(product[k][1])
                  + (SUM_W'(product[k][2]) + SUM_W'(product[k][3]));
    assign scaled = total >>> COEF_FRAC;
    always_ff @(posedge clk) begin
      lane_out[k] <= clip(scaled);
    end
  end

endmodule
