// =============================================================================
// osd_fe_iq_lane.sv : IQ correction of one complex sample
// =============================================================================

module osd_fe_iq_lane #(
    parameter int COEF_FRAC = 14
) (
    input  logic                            clk,
    input  logic signed [             15:0] beta,
    input  logic signed [             15:0] gamma,
    input  logic        [osd_pkg::FE_W-1:0] in_i,
    input  logic        [osd_pkg::FE_W-1:0] in_q,
    output logic        [osd_pkg::FE_W-1:0] out_i,
    output logic        [osd_pkg::FE_W-1:0] out_q
);
  import osd_pkg::*;
  import osd_fe_pkg::*;

  localparam int PROD_W = FE_W + 16;

  // ---------------------------------------------------------------------------
  // Stage 1: products
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] q_scaled;
  logic signed [PROD_W-1:0] i_leak;
  logic        [  FE_W-1:0] i_hold;

  always_ff @(posedge clk) begin
    q_scaled <= beta * $signed(in_q);
    i_leak   <= gamma * $signed(in_i);
    i_hold   <= in_i;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: difference, rounding, saturation
  // ---------------------------------------------------------------------------
  logic signed [FE_WIDE_W-1:0] diff;

  logic signed [FE_WIDE_W-1:0] total;

  assign total = FE_WIDE_W'(q_scaled) - FE_WIDE_W'(i_leak) + FE_WIDE_W'(1 <<< (COEF_FRAC - 1));
  assign diff  = total >>> COEF_FRAC;

  always_ff @(posedge clk) begin
    out_q <= fe_clip(diff);
    out_i <= i_hold;
  end

endmodule
