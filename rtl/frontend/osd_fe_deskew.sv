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
  localparam int GROUP = (NS < 16) ? NS : 16;  // lanes on one weight copy
  localparam int COPIES = NS / GROUP;

  // ---------------------------------------------------------------------------
  // Weights
  // ---------------------------------------------------------------------------
  // Output sample k is the lane at position k + delay. A negative delay moves
  // the base sample one back and uses the fraction delay + 1, which is the
  // same code without its sign bit.
  logic signed [COPIES-1:0][3:0][15:0] coef;
  logic        [COPIES-1:0]            back;

  osd_lagrange_coef #(
      .MU_W  (15),
      .TAG_W (1),
      .COPIES(COPIES)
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
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < NS; k++) begin : g_lane
    osd_fe_deskew_lane #(
        .COEF_FRAC(COEF_FRAC)
    ) u_lane (
        .clk   (clk),
        .coef  (coef[k/GROUP]),
        .back  (back[k/GROUP]),
        .window(window[k+4:k]),
        .sample(lane_out[k])
    );
  end

endmodule
