// =============================================================================
// osd_freq_nco_lane.sv : derotation of one lane, both polarizations
// =============================================================================

module osd_freq_nco_lane
  import osd_pkg::*;
  import osd_freq_pkg::*;
(
    input  logic                       clk,
    input  logic [FRQ_NCO_TABLE_W-1:0] in_phase,
    input  logic [          SYM_W-1:0] in_x_re,
    input  logic [          SYM_W-1:0] in_x_im,
    input  logic [          SYM_W-1:0] in_y_re,
    input  logic [          SYM_W-1:0] in_y_im,
    output logic [          SYM_W-1:0] out_x_re,
    output logic [          SYM_W-1:0] out_x_im,
    output logic [          SYM_W-1:0] out_y_re,
    output logic [          SYM_W-1:0] out_y_im
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NPOL = FRQ_NPOL;
  localparam int TABLE_W = FRQ_NCO_TABLE_W;
  localparam int ROM_ADDR_W = TABLE_W - 2;
  localparam int ROM_W = 12;  // table value, 1.0 = 2^11
  localparam int ROM_FRAC = ROM_W - 1;
  localparam int ROT_W = SYM_W + 1;  // quadrant-rotated symbol
  localparam int PROD_W = ROT_W + ROM_W + 1;
  localparam int SUM_W = PROD_W + 1;
  localparam int SCALED_W = SUM_W - ROM_FRAC;

  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (ROM_FRAC - 1);
  localparam logic signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam logic signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Stage 3: quadrant rotation of the data and table lookup
  // ---------------------------------------------------------------------------
  // The quadrant q is removed by multiplying the symbol by (-j)^q, and the
  // table supplies cos and sin of the rest, which lies in [0, 90) degrees.
  logic signed [SYM_W-1:0] sym_re  [NPOL];
  logic signed [SYM_W-1:0] sym_im  [NPOL];
  logic signed [ROT_W-1:0] s3_re   [NPOL];
  logic signed [ROT_W-1:0] s3_im   [NPOL];
  logic        [ROM_W-1:0] s3_cos;
  logic        [ROM_W-1:0] s3_sin;
  logic        [ROM_W-1:0] rom_cos;
  logic        [ROM_W-1:0] rom_sin;

  assign sym_re[0] = $signed(in_x_re);
  assign sym_im[0] = $signed(in_x_im);
  assign sym_re[1] = $signed(in_y_re);
  assign sym_im[1] = $signed(in_y_im);

  osd_freq_sin_rom u_sin (
      .addr (in_phase[ROM_ADDR_W-1:0]),
      .value(rom_sin)
  );

  osd_freq_sin_rom u_cos (
      .addr (~in_phase[ROM_ADDR_W-1:0]),
      .value(rom_cos)
  );

  always_ff @(posedge clk) begin
    s3_cos <= rom_cos;
    s3_sin <= rom_sin;
    for (int pol = 0; pol < NPOL; pol++) begin
      unique case (in_phase[TABLE_W-1-:2])
        2'd0: begin
          s3_re[pol] <= ROT_W'(sym_re[pol]);
          s3_im[pol] <= ROT_W'(sym_im[pol]);
        end
        2'd1: begin
          s3_re[pol] <= ROT_W'(sym_im[pol]);
          s3_im[pol] <= -ROT_W'(sym_re[pol]);
        end
        2'd2: begin
          s3_re[pol] <= -ROT_W'(sym_re[pol]);
          s3_im[pol] <= -ROT_W'(sym_im[pol]);
        end
        default: begin
          s3_re[pol] <= -ROT_W'(sym_im[pol]);
          s3_im[pol] <= ROT_W'(sym_re[pol]);
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: products
  // ---------------------------------------------------------------------------
  function automatic logic [FRQ_MUL_W-1:0] rot_wide(input logic [ROT_W-1:0] value);
    return {{(FRQ_MUL_W - ROT_W) {value[ROT_W-1]}}, value};
  endfunction

  function automatic logic [FRQ_MUL_W-1:0] rom_wide(input logic [ROM_W-1:0] value);
    return {{(FRQ_MUL_W - ROM_W) {1'b0}}, value};
  endfunction

  logic signed [PROD_W-1:0] s4_re_cos[NPOL];
  logic signed [PROD_W-1:0] s4_im_sin[NPOL];
  logic signed [PROD_W-1:0] s4_im_cos[NPOL];
  logic signed [PROD_W-1:0] s4_re_sin[NPOL];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      s4_re_cos[pol] <= PROD_W'(frq_mul(rot_wide(s3_re[pol]), rom_wide(s3_cos)));
      s4_im_sin[pol] <= PROD_W'(frq_mul(rot_wide(s3_im[pol]), rom_wide(s3_sin)));
      s4_im_cos[pol] <= PROD_W'(frq_mul(rot_wide(s3_im[pol]), rom_wide(s3_cos)));
      s4_re_sin[pol] <= PROD_W'(frq_mul(rot_wide(s3_re[pol]), rom_wide(s3_sin)));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: sum, rounding and saturation into the output register
  // ---------------------------------------------------------------------------
  // z exp(-j phi) = (re cos + im sin) + j (im cos - re sin)
  function automatic logic signed [SYM_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(value >>> ROM_FRAC);
    if (scaled > SCALED_W'(SYM_MAX)) begin
      return SYM_MAX;
    end else if (scaled < SCALED_W'(SYM_MIN)) begin
      return SYM_MIN;
    end
    return scaled[SYM_W-1:0];
  endfunction

  logic signed [SYM_W-1:0] s5_re[NPOL];
  logic signed [SYM_W-1:0] s5_im[NPOL];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      s5_re[pol] <= saturate(SUM_W'(s4_re_cos[pol]) + SUM_W'(s4_im_sin[pol]) + HALF);
      s5_im[pol] <= saturate(SUM_W'(s4_im_cos[pol]) - SUM_W'(s4_re_sin[pol]) + HALF);
    end
  end

  assign out_x_re = s5_re[0];
  assign out_x_im = s5_im[0];
  assign out_y_re = s5_re[1];
  assign out_y_im = s5_im[1];

endmodule
