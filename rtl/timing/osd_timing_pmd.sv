// =============================================================================
// osd_timing_pmd.sv : first-order PMD estimate from the clock line
// =============================================================================

module osd_timing_pmd #(
    parameter int CORDIC_W = 30
) (
    input logic clk,
    input logic rst,
    input logic start,

    // clock result and the Stokes components of its line
    input logic                                          clk_done,
    input logic                                          clk_ctx,
    input logic        [osd_pkg::PHASE_W-1:0]            clk_phase,
    input logic                                          clk_weak,
    input logic signed [                 3:0][1:0][16:0] line_stokes,

    // passes through the determinant CORDIC
    output logic                       pass_valid,
    output logic                       pass_rotate,
    output logic signed [CORDIC_W-1:0] pass_x,
    output logic signed [CORDIC_W-1:0] pass_y,
    output logic        [        15:0] pass_z,
    input  logic signed [CORDIC_W-1:0] pass_x_out,
    input  logic signed [CORDIC_W-1:0] pass_y_out,
    input  logic        [        15:0] pass_angle,

    // result
    output logic                                 done,
    output logic                                 done_ctx,
    output logic        [osd_pkg::PMD_TAU_W-1:0] tau,
    output logic signed [  osd_pkg::JONES_W-1:0] p1,
    output logic signed [  osd_pkg::JONES_W-1:0] p2,
    output logic signed [  osd_pkg::JONES_W-1:0] p3,
    output logic                                 line_weak
);
  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Schedule, cycles after the clock result
  // ---------------------------------------------------------------------------
  // Each constant is the cycle of a pass in the issue register. Its result is
  // in the last CORDIC stage PASS_LAT cycles later, and a pass that needs it
  // issues one cycle after that.
  localparam int STEP_W = 6;

  typedef logic [STEP_W-1:0] step_t;

  localparam step_t PASS_LAT = 4;
  localparam step_t ROT_C3 = 2;
  localparam step_t ROT_C1 = 3;
  localparam step_t ROT_C2 = 4;
  localparam step_t ROT_C0 = 5;
  localparam step_t GAIN_V3 = ROT_C3 + PASS_LAT + 1;
  localparam step_t VEC_V12 = ROT_C2 + PASS_LAT + 1;
  localparam step_t GAIN_C0A = ROT_C0 + PASS_LAT + 1;
  localparam step_t VEC_V3 = VEC_V12 + PASS_LAT + 1;
  localparam step_t GAIN_C0B = GAIN_C0A + PASS_LAT + 1;
  localparam step_t ROT_CHI = VEC_V3 + PASS_LAT + 1;
  localparam step_t VEC_THETA = GAIN_C0B + PASS_LAT + 1;
  localparam step_t ROT_PHI = ROT_CHI + PASS_LAT + 1;
  localparam step_t GAIN_P3 = ROT_PHI + 1;
  localparam step_t RESULT = GAIN_P3 + PASS_LAT;

  localparam int LINE_SHIFT = 7;  // line component scale into the CORDIC
  localparam logic signed [CORDIC_W-1:0] UNIT = CORDIC_W'(1546707);  // 2^22 / K^2
  localparam int P_SHIFT = 8;  // 2^22 down to 1.0 = 2^14
  localparam logic signed [JONES_W-1:0] JONES_ONE = JONES_W'(1 << JONES_FRAC);

  // ---------------------------------------------------------------------------
  // Step count from the clock result
  // ---------------------------------------------------------------------------
  // The count from acq.start gives the cycle of the clock result, which
  // differs by one between the sizes. The done pulse is then placed at
  // T_PMD_DONE after t0, the start being at T_JOB_START. A later start does
  // not stop the estimate.
  logic  [6:0] age;
  step_t       step;
  logic        running;
  step_t       finish;

  always_ff @(posedge clk) begin
    if (rst) begin
      age <= '0;
    end else if (start) begin
      age <= 7'd1;
    end else if (age != '1) begin
      age <= age + 7'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      running <= 1'b0;
      step    <= '0;
      finish  <= '0;
      done    <= 1'b0;
    end else begin
      done <= running && step == finish - 1'b1;
      if (clk_done) begin
        running <= 1'b1;
        step    <= step_t'(1);
        finish  <= step_t'(T_PMD_DONE - T_JOB_START - int'(age));
      end else if (running) begin
        running <= step != finish - 1'b1;
        step    <= step + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clock result held for the estimate
  // ---------------------------------------------------------------------------
  logic [PHASE_W-1:0] phase_hold;
  logic               weak_hold;

  always_ff @(posedge clk) begin
    if (clk_done) begin
      phase_hold <= clk_phase;
      weak_hold  <= clk_weak;
      done_ctx   <= clk_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Results kept between passes
  // ---------------------------------------------------------------------------
  logic signed [CORDIC_W-1:0] v1_hold;
  logic signed [CORDIC_W-1:0] v3_hold;
  logic signed [CORDIC_W-1:0] mag_hold;
  logic signed [CORDIC_W-1:0] sin_hold;
  logic signed [CORDIC_W-1:0] e1_hold;
  logic signed [CORDIC_W-1:0] e2_hold;
  logic        [        15:0] phi_hold;
  logic        [        15:0] theta_hold;

  always_ff @(posedge clk) begin
    if (step == ROT_C1 + PASS_LAT) begin
      v1_hold <= pass_y_out;
    end
    if (step == GAIN_V3 + PASS_LAT) begin
      v3_hold <= pass_x_out;
    end
    if (step == VEC_V12 + PASS_LAT) begin
      phi_hold <= pass_angle;
    end
    if (step == VEC_V3 + PASS_LAT) begin
      mag_hold <= pass_x_out;
    end
    if (step == ROT_CHI + PASS_LAT) begin
      sin_hold <= pass_y_out;
    end
    if (step == VEC_THETA + PASS_LAT) begin
      theta_hold <= pass_angle;
    end
    if (step == ROT_PHI + PASS_LAT) begin
      e1_hold <= pass_x_out;
      e2_hold <= pass_y_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Next pass
  // ---------------------------------------------------------------------------
  // Selected one cycle ahead of its issue cycle. A rotation by the angle a is
  // prepared here: the quadrant turns (x, y) exactly, with one's complement
  // negation, and the CORDIC takes the residue of +/-1/8 turn.
  typedef logic signed [CORDIC_W-1:0] word_t;

  function automatic word_t line_word(input logic signed [16:0] value);
    return word_t'(value) <<< LINE_SHIFT;
  endfunction

  logic         issue;
  logic         next_rotate;
  word_t        next_x;
  word_t        next_y;
  logic  [15:0] next_angle;
  logic  [ 1:0] quadrant;

  always_comb begin
    issue       = running;
    next_rotate = 1'b1;
    next_x      = '0;
    next_y      = '0;
    next_angle  = '0;
    case (step + 1'b1)
      ROT_C3: begin
        next_x     = line_word(line_stokes[3][0]);
        next_y     = line_word(line_stokes[3][1]);
        next_angle = ~phase_hold;
      end
      ROT_C1: begin
        next_x     = line_word(line_stokes[1][0]);
        next_y     = line_word(line_stokes[1][1]);
        next_angle = ~phase_hold;
      end
      ROT_C2: begin
        next_x     = line_word(line_stokes[2][0]);
        next_y     = line_word(line_stokes[2][1]);
        next_angle = ~phase_hold;
      end
      ROT_C0: begin
        next_x     = line_word(line_stokes[0][0]);
        next_y     = line_word(line_stokes[0][1]);
        next_angle = ~phase_hold;
      end
      GAIN_V3: begin
        next_x = pass_y_out;
      end
      VEC_V12: begin
        next_rotate = 1'b0;
        next_x      = v1_hold;
        next_y      = pass_y_out;
      end
      GAIN_C0A, GAIN_C0B: begin
        next_x = pass_x_out;
      end
      VEC_V3: begin
        next_rotate = 1'b0;
        next_x      = pass_x_out;
        next_y      = v3_hold;
      end
      ROT_CHI: begin
        next_x     = UNIT;
        next_angle = pass_angle;
      end
      VEC_THETA: begin
        next_rotate = 1'b0;
        next_x      = pass_x_out[CORDIC_W-1] ? ~pass_x_out : pass_x_out;
        next_y      = mag_hold;
      end
      ROT_PHI: begin
        next_x     = pass_x_out;
        next_angle = phi_hold;
      end
      GAIN_P3: begin
        next_x = sin_hold;
      end
      default: begin
        issue = 1'b0;
      end
    endcase
  end

  assign quadrant = next_angle[15:14] + {1'b0, next_angle[13]};

  always_ff @(posedge clk) begin
    if (rst) begin
      pass_valid <= 1'b0;
    end else begin
      pass_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    pass_rotate <= next_rotate;
    pass_z      <= {{2{next_angle[13]}}, next_angle[13:0]};
    pass_x      <= next_x;
    pass_y      <= next_y;
    if (next_rotate) begin
      case (quadrant)
        2'd1: begin
          pass_x <= ~next_y;
          pass_y <= next_x;
        end
        2'd2: begin
          pass_x <= ~next_x;
          pass_y <= ~next_y;
        end
        2'd3: begin
          pass_x <= next_y;
          pass_y <= ~next_x;
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and fallback
  // ---------------------------------------------------------------------------
  // theta is read as a signed angle, so a small negative residue gives 0
  logic signed [         15:0] theta;
  logic signed [         16:0] theta_round;
  logic        [PMD_TAU_W-1:0] tau_value;
  word_t                       e3_round;
  word_t                       e1_round;
  word_t                       e2_round;

  assign theta = theta_hold;
  assign theta_round = (17'(theta) + 17'sd64) >>> 7;
  assign tau_value = theta_round < 0 ? '0 : theta_round > 128 ? PMD_TAU_W'(128) : theta_round[7:0];
  assign e1_round = (e1_hold + word_t'(1 << (P_SHIFT - 1))) >>> P_SHIFT;
  assign e2_round = (e2_hold + word_t'(1 << (P_SHIFT - 1))) >>> P_SHIFT;
  assign e3_round = (pass_x_out + word_t'(1 << (P_SHIFT - 1))) >>> P_SHIFT;

  always_ff @(posedge clk) begin
    if (step == RESULT) begin
      line_weak <= weak_hold;
      if (weak_hold) begin
        tau <= '0;
        p1  <= JONES_ONE;
        p2  <= '0;
        p3  <= '0;
      end else begin
        tau <= tau_value;
        p1  <= e1_round[JONES_W-1:0];
        p2  <= e2_round[JONES_W-1:0];
        p3  <= e3_round[JONES_W-1:0];
      end
    end
  end

  // A unit vector needs no more than JONES_W bits after the rounding
  logic unused_round;

  assign unused_round = ^{e1_round[CORDIC_W-1:JONES_W], e2_round[CORDIC_W-1:JONES_W],
                          e3_round[CORDIC_W-1:JONES_W]};

endmodule
