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
  localparam int DPROD_W = SYM_W + COS_W;

  typedef logic [P-1:0][SYM_W-1:0] lanes_t;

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
  // Products, rounding and saturation
  // ---------------------------------------------------------------------------
  logic signed [DPROD_W-1:0] dp_rc [2] [P];
  logic signed [DPROD_W-1:0] dp_is [2] [P];
  logic signed [DPROD_W-1:0] dp_ic [2] [P];
  logic signed [DPROD_W-1:0] dp_rs [2] [P];
  lanes_t                    u_re  [2];
  lanes_t                    u_im  [2];
  lanes_t                    u_re_d[2];
  lanes_t                    u_im_d[2];

  // u = z (cos - j sin)
  always_ff @(posedge clk) begin
    for (int k = 0; k < P; k++) begin
      dp_rc[0][k] <= $signed(z_x_re[k]) * $signed(cos_x[k/SUB_SYMS]);
      dp_is[0][k] <= $signed(z_x_im[k]) * $signed(sin_x[k/SUB_SYMS]);
      dp_ic[0][k] <= $signed(z_x_im[k]) * $signed(cos_x[k/SUB_SYMS]);
      dp_rs[0][k] <= $signed(z_x_re[k]) * $signed(sin_x[k/SUB_SYMS]);
      dp_rc[1][k] <= $signed(z_y_re[k]) * $signed(cos_y[k/SUB_SYMS]);
      dp_is[1][k] <= $signed(z_y_im[k]) * $signed(sin_y[k/SUB_SYMS]);
      dp_ic[1][k] <= $signed(z_y_im[k]) * $signed(cos_y[k/SUB_SYMS]);
      dp_rs[1][k] <= $signed(z_y_re[k]) * $signed(sin_y[k/SUB_SYMS]);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < P; k++) begin
        u_re[p][k] <= sym_limit(LIMIT_W'(dp_rc[p][k]) + LIMIT_W'(dp_is[p][k]), 1'b1);
        u_im[p][k] <= sym_limit(LIMIT_W'(dp_ic[p][k]) - LIMIT_W'(dp_rs[p][k]), 1'b1);
      end
    end
    u_re_d <= u_re;
    u_im_d <= u_im;
  end

  assign u_x_re = u_re_d[0];
  assign u_x_im = u_im_d[0];
  assign u_y_re = u_re_d[1];
  assign u_y_im = u_im_d[1];

endmodule
