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
  localparam int DPROD_W = SYM_W + COS_W;
  localparam int RAW_W = DPROD_W + 1 - COS_FRAC;
  localparam int DEV_W = SYM_W + 1;
  localparam int PROD_W = DEV_W + COS_W;
  localparam int SYM_MAX = 2 ** (SYM_W - 1) - 1;

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [COS_W-1:0] cos_t;
  typedef logic signed [DPROD_W-1:0] dprod_t;
  typedef logic signed [DEV_W-1:0] dev_t;
  typedef logic signed [PROD_W-1:0] prod_t;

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
  logic        [    NB-1:0][THETA_W-1:0] theta     [ 2];
  cos_t        [    NB-1:0]              raw_cos   [ 2];
  cos_t        [    NB-1:0]              raw_sin   [ 2];
  logic        [    NG-1:0][THETA_W-1:0] theta_lane[ 2];
  logic        [    NG-1:0][PHASE_W-1:0] lane_nco;
  logic signed [STEP_W-1:0]              lane_step [NG];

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
      lane_nco[g]      <= nco_phase + PHASE_W'(lane_step[g] >>> 6);
      theta_lane[0][g] <= theta[0][(g*STRIDE)/SUB_SYMS];
      theta_lane[1][g] <= theta[1][(g*STRIDE)/SUB_SYMS];
    end
  end

  // ---------------------------------------------------------------------------
  // Gradient lanes derotated by the raw phase, angle back to the equalizer
  // ---------------------------------------------------------------------------
  dprod_t                       dp_rc[2] [NG];
  dprod_t                       dp_is[2] [NG];
  dprod_t                       dp_ic[2] [NG];
  dprod_t                       dp_rs[2] [NG];
  logic   [NG-1:0][PHASE_W-1:0] angle[2];

  // The operands are elements of packed arrays of signed types. Some products
  // of such elements came out unsigned in the tap update under Verilator
  // 5.052, so both are sign-extended by hand.
  function automatic dprod_t times(logic [SYM_W-1:0] value, logic [COS_W-1:0] factor);
    dprod_t value_wide;
    dprod_t factor_wide;
    value_wide  = {{(DPROD_W - SYM_W) {value[SYM_W-1]}}, value};
    factor_wide = {{(DPROD_W - COS_W) {factor[COS_W-1]}}, factor};
    return value_wide * factor_wide;
  endfunction

  // u = z (cos - j sin)
  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int g = 0; g < NG; g++) begin
        dp_rc[p][g] <= times(z_re[p][g], raw_cos[p][(g*STRIDE)/SUB_SYMS]);
        dp_is[p][g] <= times(z_im[p][g], raw_sin[p][(g*STRIDE)/SUB_SYMS]);
        dp_ic[p][g] <= times(z_im[p][g], raw_cos[p][(g*STRIDE)/SUB_SYMS]);
        dp_rs[p][g] <= times(z_re[p][g], raw_sin[p][(g*STRIDE)/SUB_SYMS]);
        angle[p][g] <= PHASE_W'(theta_lane[p][g]) + lane_nco[g];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision and deviation d - u
  // ---------------------------------------------------------------------------
  // u is the rounded and saturated product sum. The compares that choose
  // the level and the saturation, and the difference to every candidate
  // level, all hang off the rounded sum, so the stage holds two adder levels
  // and a multiplexer.
  function automatic dev_t deviation(logic signed [DPROD_W:0] sum, logic qam);
    logic signed [RAW_W-1:0] raw;
    dev_t                    diff_inner;
    dev_t                    diff_outer;
    dev_t                    diff_qpsk;
    dev_t                    diff;
    logic                    negative;
    logic                    outer;
    logic                    high;
    logic                    low;
    logic signed [DEV_W-1:0] level;

    raw        = RAW_W'((sum + (DPROD_W + 1)'(2 ** (COS_FRAC - 1))) >>> COS_FRAC);

    negative   = raw < 0;
    outer      = raw >= RAW_W'(QAM_EDGE) || raw <= -RAW_W'(QAM_EDGE);
    high       = raw > RAW_W'(SYM_MAX);
    low        = raw < -RAW_W'(SYM_MAX);

    diff_qpsk  = negative ? -DEV_W'(QPSK_AMP) - DEV_W'(raw) : DEV_W'(QPSK_AMP) - DEV_W'(raw);
    diff_inner = negative ? -DEV_W'(QAM_INNER) - DEV_W'(raw) : DEV_W'(QAM_INNER) - DEV_W'(raw);
    diff_outer = negative ? -DEV_W'(QAM_OUTER) - DEV_W'(raw) : DEV_W'(QAM_OUTER) - DEV_W'(raw);

    if (!qam) begin
      level = DEV_W'(QPSK_AMP);
      diff  = diff_qpsk;
    end else if (outer) begin
      level = DEV_W'(QAM_OUTER);
      diff  = diff_outer;
    end else begin
      level = DEV_W'(QAM_INNER);
      diff  = diff_inner;
    end

    if (negative) begin
      level = -level;
    end

    if (high) begin
      return level - DEV_W'(SYM_MAX);
    end else if (low) begin
      return level + DEV_W'(SYM_MAX);
    end
    return diff;
  endfunction

  dev_t dev_re  [2][NG];
  dev_t dev_im  [2][NG];
  cos_t back_cos[2][NG];
  cos_t back_sin[2][NG];

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int g = 0; g < NG; g++) begin
        dev_re[p][g] <= deviation(
            (DPROD_W + 1)'(dp_rc[p][g]) + (DPROD_W + 1)'(dp_is[p][g]), dense[p][g]
        );
        dev_im[p][g] <= deviation(
            (DPROD_W + 1)'(dp_ic[p][g]) - (DPROD_W + 1)'(dp_rs[p][g]), dense[p][g]
        );
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_back_pol
    for (genvar g = 0; g < NG; g++) begin : g_back_lane
      osd_car_sincos u_sincos (
          .clk   (clk),
          .phase (angle[p][g]),
          .cosine(back_cos[p][g]),
          .sine  (back_sin[p][g])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Deviation rotated back by the raw phase and the NCO phase
  // ---------------------------------------------------------------------------
  prod_t prod_rc[2][NG];
  prod_t prod_is[2][NG];
  prod_t prod_rs[2][NG];
  prod_t prod_ic[2][NG];

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int g = 0; g < NG; g++) begin
        prod_rc[p][g] <= dev_re[p][g] * back_cos[p][g];
        prod_is[p][g] <= dev_im[p][g] * back_sin[p][g];
        prod_rs[p][g] <= dev_re[p][g] * back_sin[p][g];
        prod_ic[p][g] <= dev_im[p][g] * back_cos[p][g];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NG; g++) begin
      err.x_re[g] <= sym_limit(LIMIT_W'(prod_rc[0][g]) - LIMIT_W'(prod_is[0][g]), 1'b0);
      err.x_im[g] <= sym_limit(LIMIT_W'(prod_rs[0][g]) + LIMIT_W'(prod_ic[0][g]), 1'b0);
      err.y_re[g] <= sym_limit(LIMIT_W'(prod_rc[1][g]) - LIMIT_W'(prod_is[1][g]), 1'b0);
      err.y_im[g] <= sym_limit(LIMIT_W'(prod_rs[1][g]) + LIMIT_W'(prod_ic[1][g]), 1'b0);
    end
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
