// =============================================================================
// osd_car_class.sv : 16QAM data positions of one equalizer output
// =============================================================================

module osd_car_class
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int P      = 64,
    parameter int LANES  = 64,
    parameter int STRIDE = 1
) (
    input  logic             live,
    input  logic             fmt,
    input  logic [CYC_W-1:0] cycle,
    input  logic [LEN_W-1:0] length,
    input  logic [OFF_W-1:0] offset,
    output logic [LANES-1:0] dense
);

  localparam int POS_W = CYC_W + $clog2(P) + 2;

  logic signed [POS_W-1:0] base;
  logic signed [POS_W-1:0] count;

  // payload index of lane 0, with q + 2 as the offset
  assign base  = POS_W'(cycle) * POS_W'(P) - POS_W'(offset) + POS_W'(OFF_BIAS)
      - POS_W'(PRE_CYCLES * P);
  assign count = (POS_W'(length) - POS_W'(PRE_CYCLES)) * POS_W'(P);

  // pilots sit at every 64th payload symbol
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [POS_W-1:0] index;
      index    = base + POS_W'(l * STRIDE);
      dense[l] = live && fmt && (index >= 0) && (index < count) && (index[5:0] != 6'd0);
    end
  end

endmodule
