// =============================================================================
// osd_fe_dc.sv : per-lane DC estimate loop
// =============================================================================

module osd_fe_dc #(
    parameter int P = 64
) (
    input  logic                                              clk,
    input  logic                                              rst,
    input  logic                                              enable,
    input  logic        [            3:0]                     shift,
    input  logic        [        2*P-1:0][osd_pkg::ADC_W-1:0] samples,
    output logic signed [osd_pkg::FE_W:0]                     dc
);
  import osd_pkg::*;

  localparam int NS = 2 * P;
  localparam int NS_LOG = $clog2(NS);
  localparam int SUM_W = ADC_W + NS_LOG;
  localparam int DC_FRAC = 16;
  localparam int ACC_W = FE_W + DC_FRAC + 1;
  localparam int SHIFT_MIN = 4;
  localparam int FE_SCALE = 2;  // FE LSB = ADC LSB / 4

  // ---------------------------------------------------------------------------
  // Cycle sum of the raw lane
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] cycle_sum;

  osd_tree_sum #(
      .N (NS),
      .IW(ADC_W),
      .OW(SUM_W)
  ) u_sum (
      .clk  (clk),
      .terms(samples),
      .sum  (cycle_sum)
  );

  // ---------------------------------------------------------------------------
  // First-order loop
  // ---------------------------------------------------------------------------
  // The cycle mean in FE LSB with DC_FRAC extra bits is the sum scaled by
  // 4 / NS. Shifts below SHIFT_MIN are raised to it, because the loop sees the
  // mean several cycles late and would ring at a larger step.
  logic signed [ACC_W-1:0] acc;
  logic signed [ACC_W-1:0] mean;
  logic signed [  ACC_W:0] error;
  logic        [      3:0] step_shift;

  assign mean       = ACC_W'(cycle_sum) <<< (FE_SCALE + DC_FRAC - NS_LOG);
  assign error      = (ACC_W + 1)'(mean) - (ACC_W + 1)'(acc);
  assign step_shift = (shift < 4'(SHIFT_MIN)) ? 4'(SHIFT_MIN) : shift;

  always_ff @(posedge clk) begin
    if (rst || !enable) begin
      acc <= '0;
    end else begin
      acc <= acc + ACC_W'(error >>> step_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Rounded estimate in FE LSB
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      dc <= '0;
    end else begin
      dc <= (FE_W + 1)'((acc + (ACC_W'(1) <<< (DC_FRAC - 1))) >>> DC_FRAC);
    end
  end

endmodule
