// =============================================================================
// osd_freq_nco.sv : NCO derotating both polarizations, P lanes
// =============================================================================

module osd_freq_nco
  import osd_pkg::*;
  import osd_freq_pkg::*;
#(
    parameter int P        = 64,
    parameter int NCO_FRAC = 24,         // phase accumulator, fractional turns
    parameter int NFREQ_W  = FREQ_W + 2  // frequency, LSB 2^-NCO_FRAC turns
) (
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic                                 in_valid,
    input  logic        [      P-1:0][SYM_W-1:0] in_x_re,
    input  logic        [      P-1:0][SYM_W-1:0] in_x_im,
    input  logic        [      P-1:0][SYM_W-1:0] in_y_re,
    input  logic        [      P-1:0][SYM_W-1:0] in_y_im,
    input  osd_sb_t                              in_sb,
    input  logic                                 in_restart,
    input  logic signed [NFREQ_W-1:0]            in_freq,
    input  logic signed [ FREQ_W-1:0]            in_freq_report,
    input  logic                                 in_step_valid,
    output logic                                 out_valid,
    output logic        [      P-1:0][SYM_W-1:0] out_x_re,
    output logic        [      P-1:0][SYM_W-1:0] out_x_im,
    output logic        [      P-1:0][SYM_W-1:0] out_y_re,
    output logic        [      P-1:0][SYM_W-1:0] out_y_im,
    output osd_sb_t                              out_sb,
    output logic        [PHASE_W-1:0]            out_phase,
    output logic signed [ FREQ_W-1:0]            out_freq,
    output logic                                 out_step_valid
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NPOL = 2;
  localparam int SUB = 8;  // lanes per group
  localparam int NGROUP = P / SUB;
  localparam int TABLE_W = FRQ_NCO_TABLE_W;
  localparam int PSTEP_SH = $clog2(P);  // P * freq as a shift
  localparam int SUB_SH = $clog2(SUB);

  // ---------------------------------------------------------------------------
  // Small constant multiples of the frequency
  // ---------------------------------------------------------------------------
  // Multiples 0 to 7 need one adder each (3 = 4 - 1, 5 = 4 + 1, 6 = 8 - 2,
  // 7 = 8 - 1), which keeps the group and lane phases to two adder levels.
  function automatic logic [NCO_FRAC-1:0] times(input int unsigned factor,
                                                input logic [NCO_FRAC-1:0] freq);
    unique case (factor)
      0:       return '0;
      1:       return freq;
      2:       return freq << 1;
      3:       return (freq << 2) - freq;
      4:       return freq << 2;
      5:       return (freq << 2) + freq;
      6:       return (freq << 3) - (freq << 1);
      default: return (freq << 3) - freq;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: phase accumulator, group and lane steps
  // ---------------------------------------------------------------------------
  // Arithmetic is modulo one turn, so the frequency is taken as its two's
  // complement in NCO_FRAC bits.
  logic [NCO_FRAC-1:0] freq_turns;
  logic [NCO_FRAC-1:0] phase_acc;
  logic [NCO_FRAC-1:0] phase_lane0;

  assign freq_turns  = NCO_FRAC'(in_freq);
  assign phase_lane0 = in_restart ? '0 : phase_acc;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase_acc <= '0;
    end else if (in_valid) begin
      phase_acc <= phase_lane0 + (freq_turns << PSTEP_SH);
    end
  end

  logic [NCO_FRAC-1:0] s1_group[NGROUP];
  logic [NCO_FRAC-1:0] s1_sub[SUB];
  logic [PHASE_W-1:0] s1_phase0;

  always_ff @(posedge clk) begin
    for (int g = 0; g < NGROUP; g++) begin
      s1_group[g] <= phase_lane0 + (times(g % SUB, freq_turns) << SUB_SH) +
          (times(g / SUB, freq_turns) << (2 * SUB_SH));
    end
    for (int b = 0; b < SUB; b++) begin
      s1_sub[b] <= times(b, freq_turns);
    end
    s1_phase0 <= phase_lane0[NCO_FRAC-1-:PHASE_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: lane phases
  // ---------------------------------------------------------------------------
  logic [NCO_FRAC-1:0] lane_phase[P];
  logic [ TABLE_W-1:0] s2_phase  [P];

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      lane_phase[lane] = s1_group[lane/SUB] + s1_sub[lane%SUB];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < P; lane++) begin
      s2_phase[lane] <= lane_phase[lane][NCO_FRAC-1-:TABLE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: one derotation module per lane
  // ---------------------------------------------------------------------------
  logic signed [SYM_W-1:0] sym_re[NPOL][P];
  logic signed [SYM_W-1:0] sym_im[NPOL][P];
  logic signed [SYM_W-1:0] s1_re [NPOL][P];
  logic signed [SYM_W-1:0] s1_im [NPOL][P];
  logic signed [SYM_W-1:0] s2_re [NPOL][P];
  logic signed [SYM_W-1:0] s2_im [NPOL][P];

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      sym_re[0][lane] = $signed(in_x_re[lane]);
      sym_im[0][lane] = $signed(in_x_im[lane]);
      sym_re[1][lane] = $signed(in_y_re[lane]);
      sym_im[1][lane] = $signed(in_y_im[lane]);
    end
  end

  always_ff @(posedge clk) begin
    s1_re <= sym_re;
    s1_im <= sym_im;
    s2_re <= s1_re;
    s2_im <= s1_im;
  end

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    osd_freq_nco_lane u_lane (
        .clk     (clk),
        .in_phase(s2_phase[lane]),
        .in_x_re (s2_re[0][lane]),
        .in_x_im (s2_im[0][lane]),
        .in_y_re (s2_re[1][lane]),
        .in_y_im (s2_im[1][lane]),
        .out_x_re(out_x_re[lane]),
        .out_x_im(out_x_im[lane]),
        .out_y_re(out_y_re[lane]),
        .out_y_im(out_y_im[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Valid, sideband and rotation report
  // ---------------------------------------------------------------------------
  localparam int NSTAGE = LAT_NCO;

  logic        [ NSTAGE-1:0] valid_pipe;
  logic        [ NSTAGE-1:0] step_pipe;
  osd_sb_t                   sb_pipe    [  NSTAGE];
  logic signed [ FREQ_W-1:0] freq_pipe  [  NSTAGE];
  logic        [PHASE_W-1:0] phase_pipe [NSTAGE-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
      step_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[NSTAGE-2:0], in_valid};
      step_pipe  <= {step_pipe[NSTAGE-2:0], in_step_valid};
    end
  end

  always_ff @(posedge clk) begin
    sb_pipe[0]   <= in_sb;
    freq_pipe[0] <= in_freq_report;
    for (int s = 1; s < NSTAGE; s++) begin
      sb_pipe[s]   <= sb_pipe[s-1];
      freq_pipe[s] <= freq_pipe[s-1];
    end
    phase_pipe[0] <= s1_phase0;
    for (int s = 1; s < NSTAGE - 1; s++) begin
      phase_pipe[s] <= phase_pipe[s-1];
    end
  end

  assign out_valid      = valid_pipe[NSTAGE-1];
  assign out_step_valid = step_pipe[NSTAGE-1];
  assign out_sb         = sb_pipe[NSTAGE-1];
  assign out_freq       = freq_pipe[NSTAGE-1];
  assign out_phase      = phase_pipe[NSTAGE-2];

endmodule
