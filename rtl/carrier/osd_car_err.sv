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
    input logic          [P/SUB_SYMS-1:0][THETA_W-1:0] theta_x,
    input logic          [P/SUB_SYMS-1:0][THETA_W-1:0] theta_y,
    input logic          [   PHASE_W-1:0]              rot_phase,
    input logic signed   [    FREQ_W-1:0]              rot_freq,
    input logic          [         P-1:0][  SYM_W-1:0] z_x_re,
    input logic          [         P-1:0][  SYM_W-1:0] z_x_im,
    input logic          [         P-1:0][  SYM_W-1:0] z_y_re,
    input logic          [         P-1:0][  SYM_W-1:0] z_y_im,
    /* verilator lint_off UNUSEDSIGNAL */
    // the burst control is shared, and some of its fields serve other stages
    input osd_car_ctl_t                                ctl_class,
    input osd_car_ctl_t                                ctl_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [     OFF_W-1:0]              offset_x,
    input logic          [     OFF_W-1:0]              offset_y,
    input logic          [     OFF_W-1:0]              early_offset,
    input logic                                        sync_ok,
    input logic          [   EPOCH_W-1:0]              epoch,
          osd_err_if.src                               err
);

  // The raw phases arrive at S_ANGLE, the NCO with the input, the symbols
  // at S_RAW, the classes' control at S_RAW + 1 and the qualifiers' at
  // S_ERR - 1.
  localparam int NB = P / SUB_SYMS;
  localparam int STRIDE = P / NG;
  localparam int LOG_P = $clog2(P);
  localparam int POS_W = CYC_W + LOG_P + 2;
  localparam int STEP_W = FREQ_W + LOG_P + 2;

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [COS_W-1:0] cos_t;

  // ---------------------------------------------------------------------------
  // NCO phase, gradient lanes, their classes and validity
  // ---------------------------------------------------------------------------
  logic        [PHASE_W-1:0] nco_phase;
  logic signed [ FREQ_W-1:0] nco_freq;
  sym_t        [     NG-1:0] z_re      [2];
  sym_t        [     NG-1:0] z_im      [2];
  logic        [     NG-1:0] dense     [2];
  logic        [  OFF_W-1:0] offset    [2];
  logic signed [  POS_W-1:0] grad_last;
  logic                      valid;

  osd_car_delay #(
      .WIDTH(PHASE_W + FREQ_W),
      .DEPTH(S_ANGLE)
  ) u_delay_rot (
      .clk (clk),
      .din ({rot_phase, rot_freq}),
      .dout({nco_phase, nco_freq})
  );

  always_comb begin
    for (int g = 0; g < NG; g++) begin
      z_re[0][g] = z_x_re[g*STRIDE];
      z_im[0][g] = z_x_im[g*STRIDE];
      z_re[1][g] = z_y_re[g*STRIDE];
      z_im[1][g] = z_y_im[g*STRIDE];
    end
  end

  assign offset[0] = offset_x;
  assign offset[1] = offset_y;

  for (genvar p = 0; p < 2; p++) begin : g_class
    osd_car_class #(
        .P     (P),
        .LANES (NG),
        .STRIDE(STRIDE)
    ) u_class (
        .live  (ctl_class.live),
        .fmt   (ctl_class.fmt),
        .cycle (ctl_class.cycle),
        .length(ctl_class.length),
        .offset(offset[p]),
        .dense (dense[p])
    );
  end

  // every gradient lane must hold a symbol of this burst on both outputs
  assign grad_last = POS_W'(ctl_err.cycle) * POS_W'(P) + POS_W'((NG - 1) * STRIDE)
      - POS_W'(early_offset) + POS_W'(OFF_BIAS);
  assign valid = ctl_err.live && !ctl_err.trunc && sync_ok && (ctl_err.cycle >= CYC_W'(T_PAYLOAD))
      && (grad_last < POS_W'(ctl_err.length) * POS_W'(P));

  // ---------------------------------------------------------------------------
  // Cosine and sine of the raw phase, lane NCO phase
  // ---------------------------------------------------------------------------
  logic        [    NB-1:0][THETA_W-1:0] theta    [ 2];
  cos_t        [    NB-1:0]              raw_cos  [ 2];
  cos_t        [    NB-1:0]              raw_sin  [ 2];
  logic        [    NG-1:0][PHASE_W-1:0] lane_nco;
  logic signed [STEP_W-1:0]              lane_step[NG];

  assign theta[0] = theta_x;
  assign theta[1] = theta_y;

  for (genvar p = 0; p < 2; p++) begin : g_raw_pol
    for (genvar b = 0; b < NB; b++) begin : g_raw_sub
      osd_car_sincos u_sincos (
          .clk   (clk),
          .phase (PHASE_W'(theta[p][b])),
          .cosine(raw_cos[p][b]),
          .sine  (raw_sin[p][b])
      );
    end
  end

  // lane l of the NCO is derotated by phase + l freq, freq in 2^-22 turns
  always_comb begin
    for (int g = 0; g < NG; g++) begin
      lane_step[g] = STEP_W'(nco_freq) * STEP_W'(g * STRIDE) + STEP_W'(32);
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NG; g++) begin
      lane_nco[g] <= nco_phase + PHASE_W'(lane_step[g] >>> 6);
    end
  end

  // ---------------------------------------------------------------------------
  // Gradient lanes
  // ---------------------------------------------------------------------------
  logic [NG-1:0][SYM_W-1:0] err_re[2];
  logic [NG-1:0][SYM_W-1:0] err_im[2];

  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar g = 0; g < NG; g++) begin : g_lane
      osd_car_err_lane u_lane (
          .clk     (clk),
          .z_re    (z_re[p][g]),
          .z_im    (z_im[p][g]),
          .raw_cos (raw_cos[p][(g*STRIDE)/SUB_SYMS]),
          .raw_sin (raw_sin[p][(g*STRIDE)/SUB_SYMS]),
          .theta   (theta[p][(g*STRIDE)/SUB_SYMS]),
          .lane_nco(lane_nco[g]),
          .dense   (dense[p][g]),
          .err_re  (err_re[p][g]),
          .err_im  (err_im[p][g])
      );
    end
  end

  assign err.x_re = err_re[0];
  assign err.x_im = err_im[0];
  assign err.y_re = err_re[1];
  assign err.y_im = err_im[1];

  // ---------------------------------------------------------------------------
  // Burst fields and valid
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    err.epoch <= epoch;
    err.cycle <= ctl_err.cycle;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      err.valid <= 1'b0;
    end else begin
      err.valid <= valid;
    end
  end

  if (P % NG != 0 || STRIDE > SUB_SYMS) begin : g_check
    $error("osd_car_err: the gradient lanes must divide P, one or more per sub-block");
  end

endmodule
