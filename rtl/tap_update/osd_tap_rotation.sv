// =============================================================================
// osd_tap_rotation.sv : PMD rotation pair at the stored offset
// =============================================================================

module osd_tap_rotation (
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic                                 prepare,
    input  logic signed [   osd_pkg::FREQ_W-1:0] offset,
    input  logic                                 offset_valid,
    input  logic        [osd_pkg::PMD_TAU_W-1:0] tau,
    input  logic                                 tau_weak,
    input  logic                                 keep,
    input  logic                                 use_kept,
    output logic signed [  osd_pkg::JONES_W-1:0] rot_cos,
    output logic signed [  osd_pkg::JONES_W-1:0] rot_sin
);

  import osd_pkg::*;
  import osd_tap_pmd_table_pkg::*;
  import osd_tap_arith_pkg::mul16;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int W = 16;
  localparam int STEPS = 6;
  localparam int ENTRY_MAX = PMD_ENTRIES - 1;
  localparam logic signed [W-1:0] PI_Q13 = 16'sd25736;  // pi, Q2.13
  localparam logic signed [W-1:0] SIXTH_U16 = 16'sd10923;  // 1/6, U0.16 below 0.5
  localparam logic signed [JONES_W-1:0] ONE = JONES_W'(1 << JONES_FRAC);

  typedef logic signed [W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Inputs of the burst
  // ---------------------------------------------------------------------------
  word_t frequency;
  word_t entry;

  assign frequency = offset_valid ? offset[FREQ_W-1:FREQ_W-W] : '0;
  assign entry     = tau_weak ? '0 : (int'(tau) > ENTRY_MAX) ? W'(ENTRY_MAX) : W'(tau);

  // ---------------------------------------------------------------------------
  // Angle, square and cube
  // ---------------------------------------------------------------------------
  logic  [STEPS-1:0] step_q;
  word_t             turns_q;
  word_t             theta_q;
  word_t [      2:0] theta_pipe_q;
  word_t             square_q;
  word_t             sixth_q;
  word_t             cube_q;
  word_t             cos_q;
  word_t             cos_late_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-2:0], prepare};
    end
  end

  always_ff @(posedge clk) begin
    turns_q      <= W'(mul16(frequency, entry) >>> 7);
    theta_q      <= W'(mul16(turns_q, PI_Q13) >>> 15);
    square_q     <= W'(mul16(theta_q, theta_q) >>> 17);
    theta_pipe_q <= {theta_pipe_q[1:0], theta_q};
    sixth_q      <= W'(mul16(square_q, SIXTH_U16) >>> 16);
    cos_q        <= ONE - (square_q >>> 4);
    cube_q       <= W'(mul16(theta_pipe_q[1], sixth_q) >>> 17);
    cos_late_q   <= cos_q;
  end

  // ---------------------------------------------------------------------------
  // Pair of the burst and pair kept for its re-seeds
  // ---------------------------------------------------------------------------
  logic signed [JONES_W-1:0] next_cos;
  logic signed [JONES_W-1:0] next_sin;
  logic signed [JONES_W-1:0] kept_cos;
  logic signed [JONES_W-1:0] kept_sin;

  always_ff @(posedge clk) begin
    if (rst) begin
      next_cos <= ONE;
      next_sin <= '0;
      kept_cos <= ONE;
      kept_sin <= '0;
    end else begin
      if (step_q[STEPS-2]) begin
        next_cos <= cos_late_q;
        next_sin <= (theta_pipe_q[2] - cube_q) >>> 3;
      end
      if (keep) begin
        kept_cos <= next_cos;
        kept_sin <= next_sin;
      end
    end
  end

  assign rot_cos = use_kept ? kept_cos : next_cos;
  assign rot_sin = use_kept ? kept_sin : next_sin;

  // fraction below the product's LSB
  logic unused;
  assign unused = ^offset[FREQ_W-W-1:0];

endmodule
