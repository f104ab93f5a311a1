// =============================================================================
// osd_demapper.sv : max-log DP-QPSK and DP-16QAM LLRs, beat framing
// =============================================================================

module osd_demapper #(
    parameter int P = 64
) (
    input logic clk,
    input logic rst,
    osd_cfg_if.unit cfg,
    osd_dem_if.snk in,
    osd_axis_if.tx llr
);
  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and constants
  // ---------------------------------------------------------------------------
  localparam int NPOL = 2;
  localparam int NPOS = NPOL * P;  // symbol positions per beat
  localparam int NPART = 2;  // in-phase, quadrature
  localparam int SCALE_W = 16;  // llr_scale, U8.8
  localparam int USER_W = 2 * P + 18;
  localparam int DATA_W = NPOS * LLR_BITS * LLR_W;

  localparam int INV_SQRT5_W = 15;
  localparam int INV_SQRT5_FRAC = 16;
  localparam int SCALE_PROD_W = SCALE_W + INV_SQRT5_W;
  localparam logic [INV_SQRT5_W-1:0] INV_SQRT5 = 15'd29309;  // 1/sqrt(5), U0.16
  localparam logic [SCALE_PROD_W-1:0] SCALE_HALF = SCALE_PROD_W'(1) << (INV_SQRT5_FRAC - 1);

  // ---------------------------------------------------------------------------
  // Stage 1: input register and beat framing
  // ---------------------------------------------------------------------------
  // A beat is sent from the one flagged beat_first through the one flagged
  // beat_last. The window's last cycle also closes the framing, so a missing
  // beat_last cannot leave the stream open into the next burst.
  logic payload_open;
  logic beat_send;

  assign beat_send = in.valid && (in.beat_first || payload_open);

  always_ff @(posedge clk) begin
    if (rst) begin
      payload_open <= 1'b0;
    end else if (in.valid) begin
      if (in.beat_last || (in.sb.active && in.sb.last)) begin
        payload_open <= 1'b0;
      end else if (in.beat_first) begin
        payload_open <= 1'b1;
      end
    end
  end

  logic                                                      s1_send;
  logic                                                      s1_first;
  logic                                                      s1_last;
  logic        [      P-1:0]                                 s1_mask;
  logic        [      P-1:0]                                 s1_sym_valid;
  logic        [      P-1:0]                                 s1_pilot;
  logic        [  TAG_W-1:0]                                 s1_tag;
  logic        [  ONU_W-1:0]                                 s1_onu;
  logic                                                      s1_fmt;
  logic        [SCALE_W-1:0]                                 s1_scale;
  logic signed [      P-1:0][NPOL-1:0][NPART-1:0][SYM_W-1:0] s1_sym;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_send <= 1'b0;
    end else begin
      s1_send <= beat_send;
    end
  end

  // the manual scale overrides the carrier's whenever it is nonzero
  always_ff @(posedge clk) begin
    s1_first     <= in.beat_first;
    s1_last      <= in.beat_last;
    s1_mask      <= in.zero ? '0 : in.sym_valid;
    s1_sym_valid <= in.sym_valid;
    s1_pilot     <= in.pilot;
    s1_tag       <= in.sb.tag;
    s1_onu       <= in.sb.onu;
    s1_fmt       <= in.sb.fmt;
    s1_scale     <= (cfg.cfg.llr_scale_man != '0) ? cfg.cfg.llr_scale_man : in.llr_scale;
    for (int lane = 0; lane < P; lane++) begin
      s1_sym[lane][0][0] <= in.x_re[lane];
      s1_sym[lane][0][1] <= in.x_im[lane];
      s1_sym[lane][1][0] <= in.y_re[lane];
      s1_sym[lane][1][1] <= in.y_im[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 and 3: 16QAM scale
  // ---------------------------------------------------------------------------
  logic [SCALE_PROD_W-1:0] s2_scale_prod;
  logic [     SCALE_W-1:0] s2_scale;
  logic [     SCALE_W-1:0] s3_scale;
  logic [     SCALE_W-1:0] s3_scale16;

  always_ff @(posedge clk) begin
    s2_scale_prod <= SCALE_PROD_W'(s1_scale) * SCALE_PROD_W'(INV_SQRT5);
    s2_scale      <= s1_scale;
    s3_scale      <= s2_scale;
    s3_scale16    <= SCALE_W'((s2_scale_prod + SCALE_HALF) >> INV_SQRT5_FRAC);
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 5: lanes
  // ---------------------------------------------------------------------------
  logic [P-1:0] s1_qam;
  logic signed [P-1:0][NPOL-1:0][LLR_BITS-1:0][LLR_W-1:0] lane_llr;

  assign s1_qam = (s1_fmt == FMT_16QAM) ? ~s1_pilot : '0;

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    osd_demapper_lane u_lane (
        .clk     (clk),
        .sym     (s1_sym[lane]),
        .qam_data(s1_qam[lane]),
        .mask    (s1_mask[lane]),
        .scale   (s3_scale),
        .scale16 (s3_scale16),
        .llr     (lane_llr[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Framing pipeline
  // ---------------------------------------------------------------------------
  localparam int FRAME_STAGES = 3;  // stages 2 to 4

  logic [FRAME_STAGES-1:0] frame_send;
  logic [      USER_W-1:0] frame_user [FRAME_STAGES];
  logic [FRAME_STAGES-1:0] frame_last;
  logic [      USER_W-1:0] s1_user;

  assign s1_user = {s1_first, s1_fmt, s1_onu, s1_tag, s1_pilot, s1_sym_valid};

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_send <= '0;
    end else begin
      frame_send <= {frame_send[FRAME_STAGES-2:0], s1_send};
    end
  end

  always_ff @(posedge clk) begin
    frame_user[0] <= s1_user;
    frame_last[0] <= s1_last;
    for (int s = 1; s < FRAME_STAGES; s++) begin
      frame_user[s] <= frame_user[s-1];
      frame_last[s] <= frame_last[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  // Slot 4s + b holds bit b of position s, X lanes first.
  logic [DATA_W-1:0] beat_data;
  logic              beat_out;

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        beat_data[LLR_W*LLR_BITS*(pol*P+lane)+:LLR_W*LLR_BITS] = lane_llr[lane][pol];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      llr.tvalid <= 1'b0;
      llr.tlast  <= 1'b0;
    end else begin
      llr.tvalid <= frame_send[FRAME_STAGES-1];
      llr.tlast  <= frame_send[FRAME_STAGES-1] && frame_last[FRAME_STAGES-1];
    end
  end

  // The data lines are not loaded in a reset cycle, because the same edge
  // clears tvalid and the beat in flight would stay on them.
  assign beat_out = frame_send[FRAME_STAGES-1] && !rst;

  always_ff @(posedge clk) begin
    llr.tdata <= beat_out ? beat_data : '0;
    llr.tuser <= beat_out ? frame_user[FRAME_STAGES-1] : '0;
  end

  // ---------------------------------------------------------------------------
  // Inputs not used here
  // ---------------------------------------------------------------------------
  // The LLR stream has no backpressure, so tready is ignored.
  logic unused_inputs;

  assign unused_inputs = ^{cfg.cfg, in.sb, llr.tready};

endmodule
