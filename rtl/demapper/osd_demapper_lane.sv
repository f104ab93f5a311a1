// =============================================================================
// osd_demapper_lane.sv : max-log LLRs of one lane, both polarizations
// =============================================================================

module osd_demapper_lane
  import osd_pkg::*;
#(
    localparam int NPOL    = 2,
    localparam int NPART   = 2,
    localparam int SCALE_W = 16
) (
    input  logic                                               clk,
    input  logic signed [   NPOL-1:0][   NPART-1:0][SYM_W-1:0] sym,
    input  logic                                               qam_data,
    input  logic                                               mask,
    input  logic        [SCALE_W-1:0]                          scale,
    input  logic        [SCALE_W-1:0]                          scale16,
    output logic signed [   NPOL-1:0][LLR_BITS-1:0][LLR_W-1:0] llr
);

  // ---------------------------------------------------------------------------
  // Sizes and constants
  // ---------------------------------------------------------------------------
  localparam int NKIND = 2;  // sign bit, amplitude bit
  localparam int SCALE_FRAC = 8;
  localparam int OPER_W = SYM_W + 1;
  localparam int PROD_W = OPER_W + SCALE_W + 1;
  localparam int LLR_SHIFT = SYM_FRAC + SCALE_FRAC;
  localparam int ROUND_W = PROD_W - LLR_SHIFT;
  localparam int LLR_MAX = 15;

  // 2/sqrt(10) in the symbol format, the inner decision threshold of 16QAM
  localparam logic signed [OPER_W-1:0] QAM_EDGE = OPER_W'(324);

  localparam logic signed [PROD_W-1:0] HALF = PROD_W'(1) <<< (LLR_SHIFT - 1);
  localparam logic signed [PROD_W-1:0] HALF_DOWN = HALF - PROD_W'(1);

  // ---------------------------------------------------------------------------
  // Stage 2: operands
  // ---------------------------------------------------------------------------
  // Operand kind 0 feeds slots 0 and 1, kind 1 slots 2 and 3. Kind 1 is zero
  // unless the position is a 16QAM data symbol, which leaves those slots
  // zero for QPSK bursts and for pilots.
  logic                     s2_qam;
  logic                     s2_mask;
  logic signed [OPER_W-1:0] s2_oper [NPOL][NKIND][NPART];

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

  always_ff @(posedge clk) begin
    s2_qam  <= qam_data;
    s2_mask <= mask;
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int part = 0; part < NPART; part++) begin
        s2_oper[pol][0][part] <= sign_operand($signed(sym[pol][part]), qam_data);
        s2_oper[pol][1][part] <= amplitude_operand($signed(sym[pol][part]), qam_data);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: delay beside the scale rounding
  // ---------------------------------------------------------------------------
  logic                     s3_qam;
  logic                     s3_mask;
  logic signed [OPER_W-1:0] s3_oper [NPOL][NKIND][NPART];

  always_ff @(posedge clk) begin
    s3_qam  <= s2_qam;
    s3_mask <= s2_mask;
    s3_oper <= s2_oper;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: scaling products
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] s4_prod [NPOL][NKIND][NPART];
  logic                     s4_mask;

  always_ff @(posedge clk) begin
    s4_mask <= s3_mask;
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int kind = 0; kind < NKIND; kind++) begin
        for (int part = 0; part < NPART; part++) begin
          s4_prod[pol][kind][part] <= PROD_W'(s3_oper[pol][kind][part]) *
              $signed({1'b0, s3_qam ? scale16 : scale});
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

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int kind = 0; kind < NKIND; kind++) begin
        for (int part = 0; part < NPART; part++) begin
          llr[pol][NPART*kind+part] = s4_mask ? round_saturate(s4_prod[pol][kind][part]) : '0;
        end
      end
    end
  end

endmodule
