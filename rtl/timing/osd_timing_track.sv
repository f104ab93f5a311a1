// =============================================================================
// osd_timing_track.sv : interpolator offset and slow clock tracking
// =============================================================================

module osd_timing_track #(
    parameter int P = 64
) (
    input  logic                                                            clk,
    input  logic                                                            rst,
    input  logic                                                            enable,
    input  logic        [                 3:0]                              shift,
    input  logic                                                            hov_valid,
    input  logic        [osd_pkg::PHASE_W-1:0]                              hov_phase,
    input  logic                                                            burst_tag,
    input  logic        [                 3:0][2*P-1:0][osd_pkg::SMP_W-1:0] interp,
    input  logic                                                            interp_active,
    input  logic                                                            interp_tag,
    output logic signed [                18:0]                              offset,
    output logic signed [                18:0]                              centre
);
  import osd_pkg::*;

  localparam int NS = 2 * P;
  localparam int NG = (P < 16) ? P : 16;
  localparam int STRIDE = P / NG;
  localparam int NTERM = 4 * NG;
  localparam int PROD_W = 2 * SMP_W + 1;
  localparam int SUM_W = PROD_W + $clog2(NTERM);
  localparam int TREE_REGS = $clog2(NTERM) / 2;
  localparam int OFF_W = 19;
  localparam int OFF_FRAC = 16;
  localparam int GAIN_BASE = 2 + $clog2(NTERM);

  localparam int TRACK_SPAN = 1 << (OFF_FRAC - 1);

  // ---------------------------------------------------------------------------
  // Offset state
  // ---------------------------------------------------------------------------
  // The interpolator reads position m + offset for output m, in samples with
  // 16 fractional bits. A handover loads twice the clock phase, which puts the
  // symbol centres on the even outputs, and restarts tracking.
  logic signed [OFF_W-1:0] offset_reg;
  logic signed [OFF_W-1:0] handover_offset;
  logic signed [OFF_W-1:0] centre_reg;
  logic signed [OFF_W-1:0] track_low;
  logic signed [OFF_W-1:0] track_high;

  assign handover_offset = OFF_W'({hov_phase, 1'b0});
  assign offset          = hov_valid ? handover_offset : offset_reg;
  assign centre          = hov_valid ? handover_offset : centre_reg;

  // Tracking stays within half a sample of the handover offset. The ONU clock
  // is locked, so only the phase is refined, and an offset that moved by a
  // whole symbol would shift the symbol numbering inside the burst.
  always_ff @(posedge clk) begin
    if (rst) begin
      centre_reg <= '0;
      track_low  <= -OFF_W'(TRACK_SPAN);
      track_high <= OFF_W'(TRACK_SPAN);
    end else if (hov_valid) begin
      centre_reg <= handover_offset;
      track_low  <= handover_offset - OFF_W'(TRACK_SPAN);
      track_high <= handover_offset + OFF_W'(TRACK_SPAN);
    end
  end

  // ---------------------------------------------------------------------------
  // Gardner detector on a symbol subset of both polarizations
  // ---------------------------------------------------------------------------
  // Symbol m = g * STRIDE of the previous cycle uses outputs 2m, 2m + 1 and
  // 2m + 2, the last of which can be output 0 of the current cycle.
  logic                                    prev_active;
  logic                                    prev_tag;
  logic [NTERM-1:0][PROD_W-1:0]            ted_term;
  logic [      3:0][    NG-1:0][SMP_W-1:0] late;

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      for (int g = 0; g < NG; g++) begin
        if (2 * g * STRIDE + 2 < NS) begin
          late[l][g] = interp[l][(2*g*STRIDE+2)%NS];
        end else begin
          late[l][g] = interp[l][0];
        end
      end
    end
  end

  for (genvar l = 0; l < 4; l++) begin : g_lane
    for (genvar g = 0; g < NG; g++) begin : g_group
      osd_timing_ted_lane #(
          .WRAP(2 * g * STRIDE + 2 >= NS)
      ) u_lane (
          .clk  (clk),
          .early(interp[l][2*g*STRIDE]),
          .mid  (interp[l][2*g*STRIDE+1]),
          .late (late[l][g]),
          .term (ted_term[l*NG+g])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      prev_active <= 1'b0;
      prev_tag    <= 1'b0;
    end else begin
      prev_active <= interp_active;
      prev_tag    <= interp_tag;
    end
  end

  logic signed [SUM_W-1:0] ted_sum;
  logic signed [SUM_W-1:0] ted_hold;

  osd_tree_sum #(
      .N (NTERM),
      .IW(PROD_W),
      .OW(SUM_W)
  ) u_tree (
      .clk  (clk),
      .terms(ted_term),
      .sum  (ted_sum)
  );

  always_ff @(posedge clk) begin
    ted_hold <= ted_sum;
  end

  // ---------------------------------------------------------------------------
  // Tag pipeline
  // ---------------------------------------------------------------------------
  // A detector value counts only if its cycle was inside a burst window and
  // belongs to the burst now in the interpolator, so values in flight at a
  // handover are dropped.
  localparam int TAG_DELAY = 3 + TREE_REGS;

  logic [TAG_DELAY-1:0] use_pipe;
  logic [TAG_DELAY-1:0] tag_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      use_pipe <= '0;
      tag_pipe <= '0;
    end else begin
      use_pipe <= {use_pipe[TAG_DELAY-2:0], prev_active};
      tag_pipe <= {tag_pipe[TAG_DELAY-2:0], prev_tag};
    end
  end

  // ---------------------------------------------------------------------------
  // Loop update
  // ---------------------------------------------------------------------------
  // A positive Gardner value means the outputs sit late, so the offset moves
  // down by mean(e) * 2^-shift samples.
  logic                    apply;
  logic signed [SUM_W-1:0] step;
  logic signed [OFF_W+1:0] moved;
  logic signed [OFF_W+1:0] step_limited;

  // A step larger than the offset range is cut to a value just beyond it
  always_comb begin
    if (&step[SUM_W-1:OFF_W] || ~|step[SUM_W-1:OFF_W]) begin
      step_limited = (OFF_W + 2)'(step);
    end else begin
      step_limited = step[SUM_W-1] ? -((OFF_W + 2)'(1) <<< OFF_W) : ((OFF_W + 2)'(1) <<< OFF_W);
    end
  end

  assign apply = enable && use_pipe[TAG_DELAY-1] && (tag_pipe[TAG_DELAY-1] == burst_tag);
  assign step  = ted_hold >>> (GAIN_BASE + 32'(shift));
  assign moved = (OFF_W + 2)'(offset_reg) - step_limited;

  always_ff @(posedge clk) begin
    if (rst) begin
      offset_reg <= '0;
    end else if (hov_valid) begin
      offset_reg <= handover_offset;
    end else if (apply) begin
      if (moved > (OFF_W + 2)'(track_high)) begin
        offset_reg <= track_high;
      end else if (moved < (OFF_W + 2)'(track_low)) begin
        offset_reg <= track_low;
      end else begin
        offset_reg <= OFF_W'(moved);
      end
    end
  end

endmodule
