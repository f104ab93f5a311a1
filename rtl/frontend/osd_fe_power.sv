// =============================================================================
// osd_fe_power.sv : sub-block power for burst detection
// =============================================================================

module osd_fe_power #(
    parameter int P = 64
) (
    input  logic                                                                       clk,
    input  logic [                         3:0][           2*P-1:0][osd_pkg::FE_W-1:0] lanes,
    output logic [P/osd_pkg::SUBBLOCK_SYMS-1:0][osd_pkg::PWR_W-1:0]                    sub_power
);
  import osd_pkg::*;

  localparam int NSB = P / SUBBLOCK_SYMS;
  localparam int SUB_SMP = 2 * SUBBLOCK_SYMS;

  for (genvar s = 0; s < NSB; s++) begin : g_sub
    logic [3:0][SUB_SMP-1:0][FE_W-1:0] block;

    for (genvar l = 0; l < 4; l++) begin : g_lane
      assign block[l] = lanes[l][s*SUB_SMP+:SUB_SMP];
    end

    osd_fe_power_block u_block (
        .clk  (clk),
        .lanes(block),
        .power(sub_power[s])
    );
  end

endmodule
