// =============================================================================
// osd_mimo_lane.sv : one output lane of the butterfly equalizer
// =============================================================================

module osd_mimo_lane
  import osd_pkg::*;
#(
    localparam int NPOL      = 2,
    localparam int SMP_SUM_W = SMP_W + 1,
    localparam int TAP_SUM_W = TAP_W + 1
) (
    input  logic                        clk,
    input  logic signed [    TAP_W-1:0] tap_re    [NPOL][NTAPS],
    input  logic signed [TAP_SUM_W-1:0] tap_sum   [NPOL][NTAPS],
    input  logic signed [TAP_SUM_W-1:0] tap_diff  [NPOL][NTAPS],
    input  logic signed [    SMP_W-1:0] sample_re [NPOL][NTAPS],
    input  logic signed [    SMP_W-1:0] sample_im [NPOL][NTAPS],
    input  logic signed [SMP_SUM_W-1:0] sample_sum[NPOL][NTAPS],
    output logic signed [    SYM_W-1:0] out_re,
    output logic signed [    SYM_W-1:0] out_im
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int PROD_W = TAP_W + SMP_W;  // one real product
  localparam int PAIR_W = PROD_W + 1;  // re or im of one complex product
  localparam int SUM2_W = PROD_W + 2;  // both inputs of one tap
  localparam int SUM8_W = PROD_W + 4;  // up to four taps
  localparam int ACC_W = PROD_W + 5;  // all nine taps, both inputs
  localparam int NPART = 3;  // partial sums after four levels
  localparam int OUT_SHIFT = TAP_FRAC + SMP_FRAC - SYM_FRAC;
  localparam int SCALED_W = ACC_W - OUT_SHIFT;

  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam logic signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // Tap k of input polarization i meets sample_*[i][k]. With tap c + jd and
  // sample a + jb, the shared product is c (a + b), the real part subtracts
  // b (c + d) and the imaginary part adds a (d - c). Each product fits PAIR_W
  // exactly.
  logic signed [PAIR_W-1:0] prod_shared[NPOL][NTAPS];
  logic signed [PAIR_W-1:0] prod_re    [NPOL][NTAPS];
  logic signed [PAIR_W-1:0] prod_im    [NPOL][NTAPS];

  // 16 x 13 signed multiplier
  function automatic logic signed [PAIR_W-1:0] multiply_shared(logic signed [TAP_W-1:0] tap,
                                                               logic signed [SMP_SUM_W-1:0] sample);
    return PAIR_W'(tap) * PAIR_W'(sample);
  endfunction

  // 17 x 12 signed multiplier
  function automatic logic signed [PAIR_W-1:0] multiply_part(logic signed [TAP_SUM_W-1:0] tap,
                                                             logic signed [SMP_W-1:0] sample);
    return PAIR_W'(tap) * PAIR_W'(sample);
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < NPOL; i++) begin
      for (int k = 0; k < NTAPS; k++) begin
        prod_shared[i][k] <= multiply_shared(tap_re[i][k], sample_sum[i][k]);
        prod_re[i][k]     <= multiply_part(tap_sum[i][k], sample_im[i][k]);
        prod_im[i][k]     <= multiply_part(tap_diff[i][k], sample_re[i][k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  // Levels 1 and 2: complex product parts, then both inputs of each tap.
  // The parts wrap at PAIR_W bits, which is exact because the true part
  // always fits.
  logic signed [SUM2_W-1:0] tap_out_re[NTAPS];
  logic signed [SUM2_W-1:0] tap_out_im[NTAPS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < NTAPS; k++) begin
      tap_out_re[k] <= SUM2_W'(PAIR_W'(prod_shared[0][k] - prod_re[0][k]))
          + SUM2_W'(PAIR_W'(prod_shared[1][k] - prod_re[1][k]));
      tap_out_im[k] <= SUM2_W'(PAIR_W'(prod_shared[0][k] + prod_im[0][k]))
          + SUM2_W'(PAIR_W'(prod_shared[1][k] + prod_im[1][k]));
    end
  end

  // Levels 3 and 4: taps 0-3, 4-7 and 8
  logic signed [SUM8_W-1:0] part_re[NPART];
  logic signed [SUM8_W-1:0] part_im[NPART];

  always_ff @(posedge clk) begin
    part_re[0] <= SUM8_W'(tap_out_re[0]) + SUM8_W'(tap_out_re[1])
        + SUM8_W'(tap_out_re[2]) + SUM8_W'(tap_out_re[3]);
    part_re[1] <= SUM8_W'(tap_out_re[4]) + SUM8_W'(tap_out_re[5])
        + SUM8_W'(tap_out_re[6]) + SUM8_W'(tap_out_re[7]);
    part_re[2] <= SUM8_W'(tap_out_re[8]);
    part_im[0] <= SUM8_W'(tap_out_im[0]) + SUM8_W'(tap_out_im[1])
        + SUM8_W'(tap_out_im[2]) + SUM8_W'(tap_out_im[3]);
    part_im[1] <= SUM8_W'(tap_out_im[4]) + SUM8_W'(tap_out_im[5])
        + SUM8_W'(tap_out_im[6]) + SUM8_W'(tap_out_im[7]);
    part_im[2] <= SUM8_W'(tap_out_im[8]);
  end

  // Level 5 alone, because the sum passes 32 bits
  logic signed [ACC_W-1:0] half_re;
  logic signed [ACC_W-1:0] half_im;
  logic signed [ACC_W-1:0] rest_re;
  logic signed [ACC_W-1:0] rest_im;

  always_ff @(posedge clk) begin
    half_re <= ACC_W'(part_re[0]) + ACC_W'(part_re[1]);
    half_im <= ACC_W'(part_im[0]) + ACC_W'(part_im[1]);
    rest_re <= ACC_W'(part_re[2]) + ROUND_HALF;
    rest_im <= ACC_W'(part_im[2]) + ROUND_HALF;
  end

  // Level 6 with the rounding constant already in rest
  logic signed [ACC_W-1:0] sum_re;
  logic signed [ACC_W-1:0] sum_im;

  always_ff @(posedge clk) begin
    sum_re <= half_re + rest_re;
    sum_im <= half_im + rest_im;
  end

  // ---------------------------------------------------------------------------
  // Scaling and saturation
  // ---------------------------------------------------------------------------
  function automatic logic signed [SYM_W-1:0] saturate(input logic signed [ACC_W-1:0] value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(value >>> OUT_SHIFT);
    if (scaled > SCALED_W'(SYM_MAX)) begin
      return SYM_MAX;
    end else if (scaled < SCALED_W'(SYM_MIN)) begin
      return SYM_MIN;
    end
    return scaled[SYM_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    out_re <= saturate(sum_re);
    out_im <= saturate(sum_im);
  end

endmodule
