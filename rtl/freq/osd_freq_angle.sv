// =============================================================================
// osd_freq_angle.sv : lag angles by CORDIC and lag-chain unwrapping
// =============================================================================

module osd_freq_angle
  import osd_pkg::*;
#(
    parameter int NLAG  = 5,
    parameter int ACC_W = 32
) (
    input  logic                                clk,
    input  logic                                rst,
    input  logic                                in_valid,
    input  logic signed [  NLAG-1:0][ACC_W-1:0] in_re,
    input  logic signed [  NLAG-1:0][ACC_W-1:0] in_im,
    output logic                                out_valid,
    output logic signed [FREQ_W-1:0]            out_freq
);

  // ---------------------------------------------------------------------------
  // Sizes and constants
  // ---------------------------------------------------------------------------
  localparam int IN_SH = 4;  // accumulator to CORDIC scaling
  localparam int CW = 30;  // CORDIC x and y
  localparam int ANG_FRAC = 16;  // angle in turns
  localparam int ANG_W = ANG_FRAC + 2;
  localparam int DIFF_W = ANG_W + 2;
  localparam int K_W = 3;  // unwrap step, -1 to 1
  localparam int N_W = 6;  // turns added to the last lag
  localparam int OUT_W = N_W + ANG_FRAC + 1;
  localparam int NITER = 9;  // last lag, iterations 0 to 8
  localparam int NCOARSE = 6;  // unwrap decisions, iterations 0 to 5
  localparam int LAST = NLAG - 1;
  localparam int NSTAGE = 5;

  localparam logic signed [ANG_W-1:0] QUARTER = ANG_W'(1) <<< (ANG_FRAC - 2);
  localparam logic signed [DIFF_W-1:0] HALF_TURN = DIFF_W'(1) <<< (ANG_FRAC - 1);
  localparam logic signed [OUT_W-1:0] FREQ_MAX = OUT_W'({1'b0, {(FREQ_W - 1) {1'b1}}});
  localparam logic signed [OUT_W-1:0] FREQ_MIN = -FREQ_MAX - OUT_W'(1);

  // atan(2^-i) in turns, scaled by 2^16
  localparam int ATAN[NITER] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41};

  typedef struct packed {
    logic signed [CW-1:0]    x;
    logic signed [CW-1:0]    y;
    logic signed [ANG_W-1:0] z;
  } osd_vec_t;

  // ---------------------------------------------------------------------------
  // CORDIC steps, vectoring mode
  // ---------------------------------------------------------------------------
  // Quadrants 2 and 3 are turned by -90 or +90 degrees first, which leaves
  // the range of iteration 0 onwards (about 100 degrees) in reach.
  function automatic osd_vec_t prerotate(input logic signed [ACC_W-1:0] re,
                                         input logic signed [ACC_W-1:0] im);
    osd_vec_t vec;
    logic signed [CW-1:0] x;
    logic signed [CW-1:0] y;
    x = CW'(re >>> IN_SH);
    y = CW'(im >>> IN_SH);
    if (!x[CW-1]) begin
      vec.x = x;
      vec.y = y;
      vec.z = '0;
    end else if (!y[CW-1]) begin
      vec.x = y;
      vec.y = -x;
      vec.z = QUARTER;
    end else begin
      vec.x = -y;
      vec.y = x;
      vec.z = -QUARTER;
    end
    return vec;
  endfunction

  function automatic osd_vec_t iterate(input osd_vec_t vec, input int step);
    osd_vec_t next;
    if (!vec.y[CW-1]) begin
      next.x = vec.x + (vec.y >>> step);
      next.y = vec.y - (vec.x >>> step);
      next.z = vec.z + ANG_W'(ATAN[step]);
    end else begin
      next.x = vec.x - (vec.y >>> step);
      next.y = vec.y + (vec.x >>> step);
      next.z = vec.z - ANG_W'(ATAN[step]);
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Stages 1 to 3: pre-rotation and iterations 0 to 4, every lag
  // ---------------------------------------------------------------------------
  osd_vec_t s1_vec[NLAG];
  osd_vec_t s2_vec[NLAG];
  osd_vec_t s3_vec[NLAG];

  always_ff @(posedge clk) begin
    for (int lag = 0; lag < NLAG; lag++) begin
      s1_vec[lag] <= iterate(prerotate(in_re[lag], in_im[lag]), 0);
      s2_vec[lag] <= iterate(iterate(s1_vec[lag], 1), 2);
      s3_vec[lag] <= iterate(iterate(s2_vec[lag], 3), 4);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: coarse angles after iteration 5, last lag on to iteration 6
  // ---------------------------------------------------------------------------
  osd_vec_t                coarse_vec[NLAG];
  logic signed [ANG_W-1:0] s4_coarse [NLAG];
  osd_vec_t                s4_last;

  always_comb begin
    for (int lag = 0; lag < NLAG; lag++) begin
      coarse_vec[lag] = iterate(s3_vec[lag], NCOARSE - 1);
    end
  end

  always_ff @(posedge clk) begin
    for (int lag = 0; lag < NLAG; lag++) begin
      s4_coarse[lag] <= coarse_vec[lag].z;
    end
    s4_last <= iterate(coarse_vec[LAST], NCOARSE);
  end

  // ---------------------------------------------------------------------------
  // Stage 5: unwrap steps and the fine angle of the last lag
  // ---------------------------------------------------------------------------
  // Lag 2L is predicted from lag L as twice its unwrapped angle. The
  // prediction differs from 2 a_L by whole turns only, so every step
  // k_L = round(2 a_L - a_2L) is found in parallel, and the last lag's
  // unwrapped angle is a_last + sum of k_L 2^(LAST-1-l).
  logic signed [DIFF_W-1:0] diff     [NLAG-1];
  logic signed [   K_W-1:0] step_k   [NLAG-1];
  logic signed [   N_W-1:0] turns;
  logic signed [   N_W-1:0] s5_turns;
  logic signed [ ANG_W-1:0] s5_angle;

  always_comb begin
    turns = '0;
    for (int lag = 0; lag < NLAG - 1; lag++) begin
      diff[lag] = (DIFF_W'(s4_coarse[lag]) <<< 1) - DIFF_W'(s4_coarse[lag+1]) + HALF_TURN;
      step_k[lag] = K_W'(diff[lag] >>> ANG_FRAC);
      turns = (turns <<< 1) + N_W'(step_k[lag]);
    end
  end

  always_ff @(posedge clk) begin
    s5_turns <= turns;
    s5_angle <= iterate(iterate(s4_last, NCOARSE + 1), NCOARSE + 2).z;
  end

  // ---------------------------------------------------------------------------
  // Result, turns per symbol at LSB 2^-22
  // ---------------------------------------------------------------------------
  // The last lag is 16 and the fourth power multiplies the frequency by 4,
  // so the unwrapped angle in 2^-16 turns equals the frequency code. Only
  // the top N_W bits take part in this add.
  logic signed [OUT_W-1:0] result;

  assign result = (OUT_W'(s5_turns) <<< ANG_FRAC) + OUT_W'(s5_angle);
  assign out_freq = (result > FREQ_MAX) ? FREQ_MAX[FREQ_W-1:0] :
                    (result < FREQ_MIN) ? FREQ_MIN[FREQ_W-1:0] : result[FREQ_W-1:0];

  // ---------------------------------------------------------------------------
  // Valid
  // ---------------------------------------------------------------------------
  logic [NSTAGE-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[NSTAGE-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[NSTAGE-1];

endmodule
