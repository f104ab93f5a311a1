// =============================================================================
// osd_car_quad.sv : quadrant per polarization from the derotated preamble
// =============================================================================

module osd_car_quad
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                             clk,
    input  logic                             rst,
    input  logic [         P-1:0][SYM_W-1:0] x_re,
    input  logic [         P-1:0][SYM_W-1:0] x_im,
    input  logic [         P-1:0][SYM_W-1:0] y_re,
    input  logic [         P-1:0][SYM_W-1:0] y_im,
    input  logic [         P-1:0][      1:0] known_x,
    input  logic [         P-1:0][      1:0] known_y,
    input  logic                             window,
    input  logic                             clear,
    input  logic                             finish,
    input  logic [P/SUB_SYMS-1:0][COS_W-1:0] cos_x,
    input  logic [P/SUB_SYMS-1:0][COS_W-1:0] sin_x,
    input  logic [P/SUB_SYMS-1:0][COS_W-1:0] cos_y,
    input  logic [P/SUB_SYMS-1:0][COS_W-1:0] sin_y,
    output logic                             done,
    output logic [           1:0]            quadrant_x,
    output logic [           1:0]            quadrant_y
);

  localparam int NB = P / SUB_SYMS;
  localparam int AB_W = SYM_W + 5;
  localparam int TL = tree_lat(NB);
  localparam int SUM_W = AB_W + $clog2(NB) + 1;
  localparam int ACC_W = SUM_W + 3;
  localparam int T_AB = 4;
  localparam int T_ACC = T_AB + TL + 1;

  // ---------------------------------------------------------------------------
  // Control delays
  // ---------------------------------------------------------------------------
  logic [ T_AB-1:1] window_d;
  logic [T_ACC-1:1] clear_d;
  logic [T_ACC-1:1] finish_d;

  always_ff @(posedge clk) begin
    if (rst) begin
      window_d <= '0;
      clear_d  <= '0;
      finish_d <= '0;
    end else begin
      window_d <= {window_d[T_AB-2:1], window};
      clear_d  <= {clear_d[T_ACC-2:1], clear};
      finish_d <= {finish_d[T_ACC-2:1], finish};
    end
  end

  // ---------------------------------------------------------------------------
  // Sub-blocks correlated with the known symbols and derotated
  // ---------------------------------------------------------------------------
  logic [ P-1:0][SYM_W-1:0] sym_re   [2];
  logic [ P-1:0][SYM_W-1:0] sym_im   [2];
  logic [ P-1:0][      1:0] sym_known[2];
  logic [NB-1:0][COS_W-1:0] rot_cos  [2];
  logic [NB-1:0][COS_W-1:0] rot_sin  [2];
  logic [NB-1:0][ AB_W-1:0] rot_re   [2];
  logic [NB-1:0][ AB_W-1:0] rot_im   [2];

  assign sym_re[0]    = x_re;
  assign sym_im[0]    = x_im;
  assign sym_re[1]    = y_re;
  assign sym_im[1]    = y_im;
  assign sym_known[0] = known_x;
  assign sym_known[1] = known_y;
  assign rot_cos[0]   = cos_x;
  assign rot_sin[0]   = sin_x;
  assign rot_cos[1]   = cos_y;
  assign rot_sin[1]   = sin_y;

  for (genvar p = 0; p < 2; p++) begin : g_block_pol
    for (genvar b = 0; b < NB; b++) begin : g_block
      osd_car_quad_block u_block (
          .clk   (clk),
          .z_re  (sym_re[p][b*SUB_SYMS+:SUB_SYMS]),
          .z_im  (sym_im[p][b*SUB_SYMS+:SUB_SYMS]),
          .known (sym_known[p][b*SUB_SYMS+:SUB_SYMS]),
          .cosine(rot_cos[p][b]),
          .sine  (rot_sin[p][b]),
          .keep  (window_d[T_AB-1]),
          .rot_re(rot_re[p][b]),
          .rot_im(rot_im[p][b])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums and decision
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] cycle_re[2];
  logic signed [SUM_W-1:0] cycle_im[2];
  logic signed [ACC_W-1:0] acc_re  [2];
  logic signed [ACC_W-1:0] acc_im  [2];
  logic signed [ACC_W-1:0] total_re[2];
  logic signed [ACC_W-1:0] total_im[2];
  logic        [      1:0] decided [2];

  for (genvar p = 0; p < 2; p++) begin : g_pol
    osd_car_tree #(
        .N    (NB),
        .WIDTH(AB_W),
        .SUM_W(SUM_W)
    ) u_tree_re (
        .clk(clk),
        .din(rot_re[p]),
        .sum(cycle_re[p])
    );

    osd_car_tree #(
        .N    (NB),
        .WIDTH(AB_W),
        .SUM_W(SUM_W)
    ) u_tree_im (
        .clk(clk),
        .din(rot_im[p]),
        .sum(cycle_im[p])
    );
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      acc_re[p] <= total_re[p];
      acc_im[p] <= total_im[p];
    end
  end

  // The last cycle is decided on the way into the accumulator, from the
  // signs of re + im and re - im, to keep the quadrant ahead of the payload.
  // u conj(p) points along j^k when the symbols sit a quadrant k away.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic signed [ACC_W:0] plus;
      logic signed [ACC_W:0] minus;
      total_re[p] = (clear_d[T_ACC-1] ? '0 : acc_re[p]) + ACC_W'(cycle_re[p]);
      total_im[p] = (clear_d[T_ACC-1] ? '0 : acc_im[p]) + ACC_W'(cycle_im[p]);
      plus        = (ACC_W + 1)'(total_re[p]) + (ACC_W + 1)'(total_im[p]);
      minus       = (ACC_W + 1)'(total_re[p]) - (ACC_W + 1)'(total_im[p]);
      if (plus >= 0 && minus >= 0) begin
        decided[p] = 2'd0;
      end else if (plus <= 0 && minus <= 0) begin
        decided[p] = 2'd2;
      end else if (plus > 0) begin
        decided[p] = 2'd1;
      end else begin
        decided[p] = 2'd3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      done       <= 1'b0;
      quadrant_x <= '0;
      quadrant_y <= '0;
    end else begin
      done <= finish_d[T_ACC-1];
      if (finish_d[T_ACC-1]) begin
        quadrant_x <= decided[0];
        quadrant_y <= decided[1];
      end
    end
  end

  if (T_ACC > QUAD_LAT) begin : g_check
    $error("osd_car_quad: decision later than QUAD_LAT");
  end

endmodule
