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
  localparam int NKIND = 2;  // sign bit, amplitude bit
  localparam int SCALE_W = 16;  // llr_scale, U8.8
  localparam int SCALE_FRAC = 8;
  localparam int OPER_W = SYM_W + 1;
  localparam int PROD_W = OPER_W + SCALE_W + 1;
  localparam int LLR_SHIFT = SYM_FRAC + SCALE_FRAC;
  localparam int ROUND_W = PROD_W - LLR_SHIFT;
  localparam int LLR_MAX = 15;
  localparam int USER_W = 2 * P + 18;
  localparam int DATA_W = NPOS * LLR_BITS * LLR_W;

  localparam int INV_SQRT5_W = 15;
  localparam int INV_SQRT5_FRAC = 16;
  localparam int SCALE_PROD_W = SCALE_W + INV_SQRT5_W;
  localparam logic [INV_SQRT5_W-1:0] INV_SQRT5 = 15'd29309;  // 1/sqrt(5), U0.16
  localparam logic [SCALE_PROD_W-1:0] SCALE_HALF = SCALE_PROD_W'(1) << (INV_SQRT5_FRAC - 1);

  // 2/sqrt(10) in the symbol format, the inner decision threshold of 16QAM
  localparam logic signed [OPER_W-1:0] QAM_EDGE = OPER_W'(324);

  localparam logic signed [PROD_W-1:0] HALF = PROD_W'(1) <<< (LLR_SHIFT - 1);
  localparam logic signed [PROD_W-1:0] HALF_DOWN = HALF - PROD_W'(1);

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

  logic                                                   s1_send;
  logic                                                   s1_first;
  logic                                                   s1_last;
  logic        [      P-1:0]                              s1_mask;
  logic        [      P-1:0]                              s1_sym_valid;
  logic        [      P-1:0]                              s1_pilot;
  logic        [  TAG_W-1:0]                              s1_tag;
  logic        [  ONU_W-1:0]                              s1_onu;
  logic                                                   s1_fmt;
  logic        [SCALE_W-1:0]                              s1_scale;
  logic signed [   NPOL-1:0][NPART-1:0][P-1:0][SYM_W-1:0] s1_sym;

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
    s1_sym[0][0] <= in.x_re;
    s1_sym[0][1] <= in.x_im;
    s1_sym[1][0] <= in.y_re;
    s1_sym[1][1] <= in.y_im;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: 16QAM scale product and operands
  // ---------------------------------------------------------------------------
  // Operand kind 0 feeds slots 0 and 1, kind 1 slots 2 and 3. Kind 1 is zero
  // unless the position is a 16QAM data symbol, which leaves those slots
  // zero for QPSK bursts and for pilots.
  logic        [SCALE_PROD_W-1:0] s2_scale_prod;
  logic        [     SCALE_W-1:0] s2_scale;
  logic        [           P-1:0] s2_qam;
  logic        [           P-1:0] s2_mask;
  logic signed [      OPER_W-1:0] s2_oper       [NPOL][NKIND][NPART][P];

  function automatic logic signed [OPER_W-1:0] sign_operand(input logic signed [SYM_W-1:0] y,
                                                            input logic qam);
    logic signed [OPER_W-1:0] wide;
    wide = OPER_W'(y);
    if (!qam || (wide <= QAM_EDGE && wide >= -QAM_EDGE)) begin
      return wide;
    end
    return (wide <<< 1) + (wide < 0 ? QAM_EDGE : -QAM_EDGE);
  endfunction

  function automatic logic signed [OPER_W-1:0] amplitude_operand(input logic signed [SYM_W-1:0] y,
                                                                 input logic qam);
    logic signed [OPER_W-1:0] wide;
    wide = OPER_W'(y);
    if (!qam) begin
      return '0;
    end
    return wide < 0 ? QAM_EDGE + wide : QAM_EDGE - wide;
  endfunction

  logic [P-1:0] s1_qam;

  assign s1_qam = (s1_fmt == FMT_16QAM) ? ~s1_pilot : '0;

  always_ff @(posedge clk) begin
    s2_scale_prod <= SCALE_PROD_W'(s1_scale) * SCALE_PROD_W'(INV_SQRT5);
    s2_scale      <= s1_scale;
    s2_mask       <= s1_mask;
    s2_qam        <= s1_qam;
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int part = 0; part < NPART; part++) begin
        for (int lane = 0; lane < P; lane++) begin
          s2_oper[pol][0][part][lane] <= sign_operand(
              $signed(s1_sym[pol][part][lane]), s1_qam[lane]
          );
          s2_oper[pol][1][part][lane] <= amplitude_operand(
              $signed(s1_sym[pol][part][lane]), s1_qam[lane]
          );
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: 16QAM scale rounding
  // ---------------------------------------------------------------------------
  logic        [SCALE_W-1:0] s3_scale;
  logic        [SCALE_W-1:0] s3_scale16;
  logic        [      P-1:0] s3_qam;
  logic        [      P-1:0] s3_mask;
  logic signed [ OPER_W-1:0] s3_oper    [NPOL][NKIND][NPART][P];

  always_ff @(posedge clk) begin
    s3_scale   <= s2_scale;
    s3_scale16 <= SCALE_W'((s2_scale_prod + SCALE_HALF) >> INV_SQRT5_FRAC);
    s3_qam     <= s2_qam;
    s3_mask    <= s2_mask;
    s3_oper    <= s2_oper;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: scaling products
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] s4_prod [NPOL][NKIND][NPART][P];
  logic        [     P-1:0] s4_mask;

  always_ff @(posedge clk) begin
    s4_mask <= s3_mask;
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int kind = 0; kind < NKIND; kind++) begin
        for (int part = 0; part < NPART; part++) begin
          for (int lane = 0; lane < P; lane++) begin
            s4_prod[pol][kind][part][lane] <= PROD_W'(s3_oper[pol][kind][part][lane]) *
                $signed({1'b0, s3_qam[lane] ? s3_scale16 : s3_scale});
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: rounding, saturation and masking
  // ---------------------------------------------------------------------------
  // Rounding is symmetric so that the LLR of -y is exactly minus that of y.
  function automatic logic signed [LLR_W-1:0] round_saturate(
      input logic signed [PROD_W-1:0] product);
    logic signed [ROUND_W-1:0] value;
    value = ROUND_W'((product + (product < 0 ? HALF_DOWN : HALF)) >>> LLR_SHIFT);
    if (value > ROUND_W'(LLR_MAX)) begin
      return LLR_W'(LLR_MAX);
    end else if (value < -ROUND_W'(LLR_MAX)) begin
      return -LLR_W'(LLR_MAX);
    end
    return value[LLR_W-1:0];
  endfunction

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

  always_comb begin
    beat_data = '0;
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        for (int kind = 0; kind < NKIND; kind++) begin
          for (int part = 0; part < NPART; part++) begin
            beat_data[LLR_W*(LLR_BITS*(pol*P+lane)+NPART*kind+part)+:LLR_W] =
                s4_mask[lane] ? round_saturate(s4_prod[pol][kind][part][lane]) : '0;
          end
        end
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

  always_ff @(posedge clk) begin
    llr.tdata <= frame_send[FRAME_STAGES-1] ? beat_data : '0;
    llr.tuser <= frame_send[FRAME_STAGES-1] ? frame_user[FRAME_STAGES-1] : '0;
  end

  // ---------------------------------------------------------------------------
  // Inputs not used here
  // ---------------------------------------------------------------------------
  // The LLR stream has no backpressure, so tready is ignored.
  logic unused_inputs;

  assign unused_inputs = ^{cfg.cfg, in.sb, llr.tready};

endmodule
