// =============================================================================
// osd_car_derot.sv : derotation of every lane by its sub-block phase
// =============================================================================

module osd_car_derot
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                               clk,
    input  logic [P/SUB_SYMS-1:0][PHASE_W-1:0] phase_x,
    input  logic [P/SUB_SYMS-1:0][PHASE_W-1:0] phase_y,
    input  logic [         P-1:0][  SYM_W-1:0] z_x_re,
    input  logic [         P-1:0][  SYM_W-1:0] z_x_im,
    input  logic [         P-1:0][  SYM_W-1:0] z_y_re,
    input  logic [         P-1:0][  SYM_W-1:0] z_y_im,
    output logic [P/SUB_SYMS-1:0][  COS_W-1:0] cos_x,
    output logic [P/SUB_SYMS-1:0][  COS_W-1:0] sin_x,
    output logic [P/SUB_SYMS-1:0][  COS_W-1:0] cos_y,
    output logic [P/SUB_SYMS-1:0][  COS_W-1:0] sin_y,
    output logic [         P-1:0][  SYM_W-1:0] u_x_re,
    output logic [         P-1:0][  SYM_W-1:0] u_x_im,
    output logic [         P-1:0][  SYM_W-1:0] u_y_re,
    output logic [         P-1:0][  SYM_W-1:0] u_y_im
);

  // phases arrive at S_PHASE, the symbols and the cosines at S_DEROT
  localparam int NB = P / SUB_SYMS;

  // ---------------------------------------------------------------------------
  // Cosine and sine per sub-block
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NB; b++) begin : g_sub
    osd_car_sincos u_sincos_x (
        .clk   (clk),
        .phase (phase_x[b]),
        .cosine(cos_x[b]),
        .sine  (sin_x[b])
    );

    osd_car_sincos u_sincos_y (
        .clk   (clk),
        .phase (phase_y[b]),
        .cosine(cos_y[b]),
        .sine  (sin_y[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Symbol lanes
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < P; k++) begin : g_lane
    osd_car_derot_lane u_lane_x (
        .clk   (clk),
        .z_re  (z_x_re[k]),
        .z_im  (z_x_im[k]),
        .cosine(cos_x[k/SUB_SYMS]),
        .sine  (sin_x[k/SUB_SYMS]),
        .u_re  (u_x_re[k]),
        .u_im  (u_x_im[k])
    );

    osd_car_derot_lane u_lane_y (
        .clk   (clk),
        .z_re  (z_y_re[k]),
        .z_im  (z_y_im[k]),
        .cosine(cos_y[k/SUB_SYMS]),
        .sine  (sin_y[k/SUB_SYMS]),
        .u_re  (u_y_re[k]),
        .u_im  (u_y_im[k])
    );
  end

endmodule
