// =============================================================================
// osd_fe_agc.sv : burst gain from the first burst cycles
// =============================================================================

module osd_fe_agc #(
    parameter int P = 64
) (
    input  logic                                                    clk,
    input  logic                                                    rst,
    input  logic                                                    start,
    input  logic [         osd_pkg::GAIN_W-1:0]                     target,
    input  logic [P/osd_pkg::SUBBLOCK_SYMS-1:0][osd_pkg::PWR_W-1:0] sub_power,
    output logic                                                    done,
    output logic [         osd_pkg::GAIN_W-1:0]                     gain,
    output logic [          osd_pkg::PWR_W-1:0]                     power
);
  import osd_pkg::*;

  localparam int NSB = P / SUBBLOCK_SYMS;
  localparam int NSB_LOG = $clog2(NSB);
  localparam int WINDOW = T_AGC_LAST - T_JOB_START + 1;
  localparam int WIN_LOG = $clog2(WINDOW);
  localparam int CYCLE_SUM_W = PWR_W + NSB_LOG + 1;
  localparam int TOTAL_W = PWR_W + NSB_LOG + WIN_LOG;
  localparam int TREE_REGS = NSB_LOG / 2;

  // The mean power per sample is total / (WINDOW * NSB * 16) and the gain is
  // target * sqrt(2 / mean) = target * 2^HALF_EXP / sqrt(total << EXP_ODD).
  localparam int GAIN_EXP = 1 + WIN_LOG + NSB_LOG + $clog2(2 * SUBBLOCK_SYMS);
  localparam int EXP_ODD = GAIN_EXP % 2;
  localparam int HALF_EXP = (GAIN_EXP + EXP_ODD) / 2;
  localparam int NORM_W = 32;
  localparam int Y_FRAC = 15;
  localparam int M_FRAC = 14;
  localparam int GAIN_MAX = (1 << GAIN_W) - 1;

  // ---------------------------------------------------------------------------
  // Reciprocal square root seeds
  // ---------------------------------------------------------------------------
  // Entry n holds 2^15 / sqrt(m) at the centre of the mantissa interval
  // [n / 64, (n + 1) / 64), m in [1, 4). The seed is within 0.4 percent, and
  // one Newton step brings it within 3e-5.
  function automatic logic [15:0] seed_entry(input int index);
    longint unsigned radicand;
    longint unsigned root;
    longint unsigned trial;
    if (index < 64) begin
      return 16'h7fff;
    end
    radicand = (64'd1 << 37) / longint'(2 * index + 1);
    root     = 0;
    for (int b = 31; b >= 0; b--) begin
      trial = root | (64'd1 << b);
      if (trial * trial <= radicand) begin
        root = trial;
      end
    end
    return 16'(root);
  endfunction

  function automatic logic [255:0][15:0] seed_table();
    logic [255:0][15:0] table_value;
    for (int n = 0; n < 256; n++) begin
      table_value[n] = seed_entry(n);
    end
    return table_value;
  endfunction

  localparam logic [255:0][15:0] SEED = seed_table();

  // ---------------------------------------------------------------------------
  // Window over the gain cycles
  // ---------------------------------------------------------------------------
  logic [  WIN_LOG:0] win_count;
  logic               win_on;
  logic               win_first;
  logic               win_last;
  logic [TREE_REGS:0] on_pipe;
  logic [TREE_REGS:0] first_pipe;
  logic [TREE_REGS:0] last_pipe;

  assign win_on    = start || (win_count != 0);
  assign win_first = start;
  assign win_last  = start ? (WINDOW == 1) : (win_count == (WIN_LOG + 1)'(WINDOW - 1));

  always_ff @(posedge clk) begin
    if (rst) begin
      win_count <= '0;
    end else if (start) begin
      win_count <= (WINDOW == 1) ? '0 : (WIN_LOG + 1)'(1);
    end else if (win_count != 0) begin
      win_count <= win_last ? '0 : win_count + 1'b1;
    end
  end

  assign on_pipe[0]    = win_on;
  assign first_pipe[0] = win_first;
  assign last_pipe[0]  = win_on && win_last;

  for (genvar i = 1; i <= TREE_REGS; i++) begin : g_align
    always_ff @(posedge clk) begin
      if (rst) begin
        on_pipe[i]    <= 1'b0;
        first_pipe[i] <= 1'b0;
        last_pipe[i]  <= 1'b0;
      end else begin
        on_pipe[i]    <= on_pipe[i-1];
        first_pipe[i] <= first_pipe[i-1];
        last_pipe[i]  <= last_pipe[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Power accumulation
  // ---------------------------------------------------------------------------
  logic        [        NSB-1:0][PWR_W:0] sub_term;
  logic signed [CYCLE_SUM_W-1:0]          cycle_sum;
  logic        [    TOTAL_W-1:0]          total;
  logic                                   total_valid;

  for (genvar s = 0; s < NSB; s++) begin : g_term
    assign sub_term[s] = {1'b0, sub_power[s]};
  end

  osd_tree_sum #(
      .N (NSB),
      .IW(PWR_W + 1),
      .OW(CYCLE_SUM_W)
  ) u_cycle (
      .clk  (clk),
      .terms(sub_term),
      .sum  (cycle_sum)
  );

  always_ff @(posedge clk) begin
    if (on_pipe[TREE_REGS]) begin
      total <= (first_pipe[TREE_REGS] ? '0 : total) + TOTAL_W'(unsigned'(cycle_sum));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      total_valid <= 1'b0;
    end else begin
      total_valid <= last_pipe[TREE_REGS];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: even normalization to a mantissa in [1, 4)
  // ---------------------------------------------------------------------------
  logic [NORM_W-1:0] scaled_total;
  logic [       4:0] top_bit;
  logic [       4:0] zeros_even;
  logic [      15:0] n1_mant;
  logic [       3:0] n1_half_zeros;
  logic              n1_zero;

  assign scaled_total = NORM_W'(total) << EXP_ODD;

  always_comb begin
    top_bit = '0;
    for (int b = 0; b < NORM_W; b++) begin
      if (scaled_total[b]) begin
        top_bit = 5'(b);
      end
    end
  end

  assign zeros_even = (5'(NORM_W - 1) - top_bit) & 5'b11110;

  always_ff @(posedge clk) begin
    n1_mant       <= 16'((scaled_total << zeros_even) >> (NORM_W - 16));
    n1_half_zeros <= zeros_even[4:1];
    n1_zero       <= (total == '0);
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 6: seed and one Newton step, y1 = y0 (3 - m y0^2) / 2
  // ---------------------------------------------------------------------------
  logic [15:0] n2_mant;
  logic [15:0] n2_seed;
  logic [15:0] n3_mant;
  logic [15:0] n3_seed;
  logic [15:0] n3_square;
  logic [15:0] n4_seed;
  logic [17:0] n4_product;
  logic [15:0] n5_seed;
  logic [15:0] n5_half;
  logic [15:0] n6_root;
  logic [31:0] n7_gain;
  logic [ 3:0] half_zeros_pipe[2:7];
  logic        zero_pipe      [2:7];

  always_ff @(posedge clk) begin
    n2_mant   <= n1_mant;
    n2_seed   <= SEED[n1_mant[15:8]];

    n3_mant   <= n2_mant;
    n3_seed   <= n2_seed;
    n3_square <= 16'((32'(n2_seed) * 32'(n2_seed)) >> Y_FRAC);

    n4_seed    <= n3_seed;
    n4_product <= 18'((32'(n3_mant) * 32'(n3_square)) >> (M_FRAC + Y_FRAC - 16));

    n5_seed <= n4_seed;
    n5_half <= 16'((19'(3 << 16) - 19'(n4_product)) >> 2);

    n6_root <= 16'((32'(n5_seed) * 32'(n5_half)) >> Y_FRAC);

    n7_gain <= 32'(target) * 32'(n6_root);
  end

  always_ff @(posedge clk) begin
    half_zeros_pipe[2] <= n1_half_zeros;
    zero_pipe[2]       <= n1_zero;
    for (int i = 3; i <= 7; i++) begin
      half_zeros_pipe[i] <= half_zeros_pipe[i-1];
      zero_pipe[i]       <= zero_pipe[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: exponent, rounding and saturation
  // ---------------------------------------------------------------------------
  // gain = n7_gain * 2^(HALF_EXP + half_zeros - 19)
  localparam int SHIFT_BIAS = 19 - HALF_EXP;

  logic signed [       6:0] right_shift;
  logic        [      32:0] rounded;
  logic        [GAIN_W-1:0] gain_value;

  assign right_shift = 7'(SHIFT_BIAS) - 7'(half_zeros_pipe[7]);

  always_comb begin
    rounded = '0;
    if (right_shift > 0) begin
      rounded = ((33'(n7_gain) >> (right_shift - 1)) + 33'd1) >> 1;
    end else begin
      rounded = 33'(n7_gain) << (-right_shift);
    end
    if (zero_pipe[7] || (|rounded[32:GAIN_W])) begin
      gain_value = GAIN_W'(GAIN_MAX);
    end else begin
      gain_value = rounded[GAIN_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Valid chain and outputs
  // ---------------------------------------------------------------------------
  logic [7:1] valid_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[6:1], total_valid};
    end
  end

  // Mean sub-block power, held until the gain is delivered
  logic [PWR_W-1:0] power_hold;

  always_ff @(posedge clk) begin
    if (total_valid) begin
      power_hold <= PWR_W'(total >> (WIN_LOG + NSB_LOG));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      done  <= 1'b0;
      gain  <= '0;
      power <= '0;
    end else begin
      done <= valid_pipe[7];
      if (valid_pipe[7]) begin
        gain  <= gain_value;
        power <= power_hold;
      end
    end
  end

endmodule
