// =============================================================================
// osd_fe_power_block.sv : power of one detector sub-block
// =============================================================================

module osd_fe_power_block (
    input  logic                                                                       clk,
    input  logic [               3:0][2*osd_pkg::SUBBLOCK_SYMS-1:0][osd_pkg::FE_W-1:0] lanes,
    output logic [osd_pkg::PWR_W-1:0]                                                  power
);
  import osd_pkg::*;

  localparam int SUB_SMP = 2 * SUBBLOCK_SYMS;
  localparam int NTERM = 4 * SUB_SMP;
  localparam int SQ_W = 2 * FE_W;
  localparam int SUM_W = SQ_W + $clog2(NTERM);
  localparam int PWR_MAX = (1 << PWR_W) - 1;

  // ---------------------------------------------------------------------------
  // Squares of the four lanes
  // ---------------------------------------------------------------------------
  logic        [NTERM-1:0][SQ_W-1:0] square;
  logic signed [SUM_W-1:0]           total;

  for (genvar l = 0; l < 4; l++) begin : g_lane
    for (genvar k = 0; k < SUB_SMP; k++) begin : g_smp
      always_ff @(posedge clk) begin
        square[l*SUB_SMP+k] <= $signed(lanes[l][k]) * $signed(lanes[l][k]);
      end
    end
  end

  osd_tree_sum #(
      .N (NTERM),
      .IW(SQ_W),
      .OW(SUM_W)
  ) u_tree (
      .clk  (clk),
      .terms(square),
      .sum  (total)
  );

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (|total[SUM_W-1:PWR_W]) begin
      power <= PWR_W'(PWR_MAX);
    end else begin
      power <= total[PWR_W-1:0];
    end
  end

endmodule
