// =============================================================================
// osd_car_err.sv : decision-directed errors in the equalizer-output domain
// =============================================================================

module osd_car_err
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int P  = 64,
    parameter int NG = 16
) (
    input logic                                        clk,
    input logic                                        rst,
    input logic          [P/SUB_SYMS-1:0][PHASE_W-1:0] phase_x,
    input logic          [P/SUB_SYMS-1:0][PHASE_W-1:0] phase_y,
    input logic          [   PHASE_W-1:0]              nco_phase,
    input logic signed   [    FREQ_W-1:0]              nco_freq,
    input logic          [         P-1:0][  SYM_W-1:0] u_x_re,
    input logic          [         P-1:0][  SYM_W-1:0] u_x_im,
    input logic          [         P-1:0][  SYM_W-1:0] u_y_re,
    input logic          [         P-1:0][  SYM_W-1:0] u_y_im,
    input logic          [        NG-1:0]              dense_x,
    input logic          [        NG-1:0]              dense_y,
    input logic                                        valid,
    input logic          [   EPOCH_W-1:0]              epoch,
    input logic          [     CYC_W-1:0]              cycle,
          osd_err_if.src                               err
);

  // phases arrive at t0, symbols and classes at t3 and the qualifiers at t5
  localparam int NB = P / SUB_SYMS;
  localparam int STRIDE = P / NG;
  localparam int STEP_W = FREQ_W + $clog2(P) + 2;
  localparam int ERR_W = SYM_W + 1;
  localparam int PROD_W = ERR_W + COS_W;
  localparam int SYM_MAX = 2 ** (SYM_W - 1) - 1;

  // ---------------------------------------------------------------------------
  // Carrier plus NCO phase of each gradient lane
  // ---------------------------------------------------------------------------
  // lane l of the NCO is derotated by phase + l freq, freq in 2^-22 turns
  logic [NG-1:0][PHASE_W-1:0] lane_nco;
  logic [NB-1:0][PHASE_W-1:0] phase_x_d;
  logic [NB-1:0][PHASE_W-1:0] phase_y_d;
  logic [NG-1:0][PHASE_W-1:0] angle[2];
  logic signed [STEP_W-1:0] lane_step[NG];

  always_comb begin
    for (int g = 0; g < NG; g++) begin
      lane_step[g] = STEP_W'(nco_freq) * STEP_W'(g * STRIDE) + STEP_W'(32);
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NG; g++) begin
      lane_nco[g] <= nco_phase + PHASE_W'(lane_step[g] >>> 6);
    end
    phase_x_d <= phase_x;
    phase_y_d <= phase_y;
    for (int g = 0; g < NG; g++) begin
      angle[0][g] <= phase_x_d[(g*STRIDE)/SUB_SYMS] + lane_nco[g];
      angle[1][g] <= phase_y_d[(g*STRIDE)/SUB_SYMS] + lane_nco[g];
    end
  end

  logic signed [COS_W-1:0] cosine[2][NG];
  logic signed [COS_W-1:0] sine  [2][NG];

  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar g = 0; g < NG; g++) begin : g_lane
      osd_car_sincos u_sincos (
          .clk   (clk),
          .phase (angle[p][g]),
          .cosine(cosine[p][g]),
          .sine  (sine[p][g])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Error d - u, then rotated back by the carrier and NCO phases
  // ---------------------------------------------------------------------------
  logic signed [ SYM_W-1:0] sym_re [2][NG];
  logic signed [ SYM_W-1:0] sym_im [2][NG];
  logic signed [ COS_W-1:0] cos_d  [2][NG];
  logic signed [ COS_W-1:0] sin_d  [2][NG];
  logic signed [ ERR_W-1:0] dev_re [2][NG];
  logic signed [ ERR_W-1:0] dev_im [2][NG];
  logic signed [PROD_W-1:0] prod_rc[2][NG];
  logic signed [PROD_W-1:0] prod_is[2][NG];
  logic signed [PROD_W-1:0] prod_rs[2][NG];
  logic signed [PROD_W-1:0] prod_ic[2][NG];

  always_comb begin
    for (int g = 0; g < NG; g++) begin
      sym_re[0][g] = u_x_re[g*STRIDE];
      sym_im[0][g] = u_x_im[g*STRIDE];
      sym_re[1][g] = u_y_re[g*STRIDE];
      sym_im[1][g] = u_y_im[g*STRIDE];
    end
  end

  // nearest level of one component, QPSK or 16QAM
  function automatic logic signed [ERR_W-1:0] deviation(logic signed [SYM_W-1:0] value, logic qam);
    logic signed [ERR_W-1:0] level;
    if (!qam) begin
      level = ERR_W'(QPSK_AMP);
    end else if (value >= SYM_W'(QAM_EDGE) || value <= -SYM_W'(QAM_EDGE)) begin
      level = ERR_W'(QAM_OUTER);
    end else begin
      level = ERR_W'(QAM_INNER);
    end
    if (value < 0) begin
      level = -level;
    end
    return level - ERR_W'(value);
  endfunction

  logic [NG-1:0] dense[2];

  assign dense[0] = dense_x;
  assign dense[1] = dense_y;

  always_ff @(posedge clk) begin
    cos_d <= cosine;
    sin_d <= sine;
    for (int p = 0; p < 2; p++) begin
      for (int g = 0; g < NG; g++) begin
        dev_re[p][g]  <= deviation(sym_re[p][g], dense[p][g]);
        dev_im[p][g]  <= deviation(sym_im[p][g], dense[p][g]);
        prod_rc[p][g] <= dev_re[p][g] * cos_d[p][g];
        prod_is[p][g] <= dev_im[p][g] * sin_d[p][g];
        prod_rs[p][g] <= dev_re[p][g] * sin_d[p][g];
        prod_ic[p][g] <= dev_im[p][g] * cos_d[p][g];
      end
    end
  end

  function automatic logic [SYM_W-1:0] limit(logic signed [PROD_W:0] value);
    logic signed [PROD_W:0] s;
    s = value >>> COS_FRAC;
    if (s > (PROD_W + 1)'(SYM_MAX)) begin
      return SYM_W'(SYM_MAX);
    end else if (s < -(PROD_W + 1)'(SYM_MAX)) begin
      return SYM_W'(-SYM_MAX);
    end
    return s[SYM_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int g = 0; g < NG; g++) begin
      err.x_re[g] <= limit((PROD_W + 1)'(prod_rc[0][g]) - (PROD_W + 1)'(prod_is[0][g]));
      err.x_im[g] <= limit((PROD_W + 1)'(prod_rs[0][g]) + (PROD_W + 1)'(prod_ic[0][g]));
      err.y_re[g] <= limit((PROD_W + 1)'(prod_rc[1][g]) - (PROD_W + 1)'(prod_is[1][g]));
      err.y_im[g] <= limit((PROD_W + 1)'(prod_rs[1][g]) + (PROD_W + 1)'(prod_ic[1][g]));
    end
    err.epoch <= epoch;
    err.cycle <= cycle;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      err.valid <= 1'b0;
    end else begin
      err.valid <= valid;
    end
  end

  if (P % NG != 0) begin : g_check
    $error("osd_car_err: the gradient lanes must divide P");
  end

endmodule
