// =============================================================================
// osd_car_err_lane.sv : decision-directed error of one gradient lane
// =============================================================================

module osd_car_err_lane
  import osd_pkg::*;
  import osd_car_pkg::*;
(
    input  logic               clk,
    input  logic [  SYM_W-1:0] z_re,
    input  logic [  SYM_W-1:0] z_im,
    input  logic [  COS_W-1:0] raw_cos,
    input  logic [  COS_W-1:0] raw_sin,
    input  logic [THETA_W-1:0] theta,
    input  logic [PHASE_W-1:0] lane_nco,
    input  logic               dense,
    output logic [  SYM_W-1:0] err_re,
    output logic [  SYM_W-1:0] err_im
);

  localparam int DPROD_W = SYM_W + COS_W;
  localparam int RAW_W = DPROD_W + 1 - COS_FRAC;
  localparam int DEV_W = SYM_W + 1;
  localparam int PROD_W = DEV_W + COS_W;
  localparam int SYM_MAX = 2 ** (SYM_W - 1) - 1;

  typedef logic signed [COS_W-1:0] cos_t;
  typedef logic signed [DPROD_W-1:0] dprod_t;
  typedef logic signed [DEV_W-1:0] dev_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // ---------------------------------------------------------------------------
  // Derotation by the raw phase, angle back to the equalizer
  // ---------------------------------------------------------------------------
  logic   [THETA_W-1:0] theta_lane;
  dprod_t               dp_rc;
  dprod_t               dp_is;
  dprod_t               dp_ic;
  dprod_t               dp_rs;
  logic   [PHASE_W-1:0] angle;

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

  always_ff @(posedge clk) begin
    theta_lane <= theta;
  end

  // u = z (cos - j sin)
  always_ff @(posedge clk) begin
    dp_rc <= times(z_re, raw_cos);
    dp_is <= times(z_im, raw_sin);
    dp_ic <= times(z_im, raw_cos);
    dp_rs <= times(z_re, raw_sin);
    angle <= PHASE_W'(theta_lane) + lane_nco;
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

  dev_t dev_re;
  dev_t dev_im;
  cos_t back_cos;
  cos_t back_sin;

  always_ff @(posedge clk) begin
    dev_re <= deviation((DPROD_W + 1)'(dp_rc) + (DPROD_W + 1)'(dp_is), dense);
    dev_im <= deviation((DPROD_W + 1)'(dp_ic) - (DPROD_W + 1)'(dp_rs), dense);
  end

  osd_car_sincos u_sincos (
      .clk   (clk),
      .phase (angle),
      .cosine(back_cos),
      .sine  (back_sin)
  );

  // ---------------------------------------------------------------------------
  // Deviation rotated back by the raw phase and the NCO phase
  // ---------------------------------------------------------------------------
  prod_t prod_rc;
  prod_t prod_is;
  prod_t prod_rs;
  prod_t prod_ic;

  always_ff @(posedge clk) begin
    prod_rc <= dev_re * back_cos;
    prod_is <= dev_im * back_sin;
    prod_rs <= dev_re * back_sin;
    prod_ic <= dev_im * back_cos;
  end

  always_ff @(posedge clk) begin
    err_re <= sym_limit(LIMIT_W'(prod_rc) - LIMIT_W'(prod_is), 1'b0);
    err_im <= sym_limit(LIMIT_W'(prod_rs) + LIMIT_W'(prod_ic), 1'b0);
  end

endmodule
