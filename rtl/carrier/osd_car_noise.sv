// =============================================================================
// osd_car_noise.sv : data-aided noise power and LLR scale
// =============================================================================

module osd_car_noise
  import osd_pkg::*;
  import osd_car_pkg::*;
  import osd_car_tables_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic [P-1:0][SYM_W-1:0] x_re,
    input  logic [P-1:0][SYM_W-1:0] x_im,
    input  logic [P-1:0][SYM_W-1:0] y_re,
    input  logic [P-1:0][SYM_W-1:0] y_im,
    input  logic [P-1:0][      1:0] known_x,
    input  logic [P-1:0][      1:0] known_y,
    input  logic [P-1:0]            known_valid,
    input  logic                    window,
    input  logic                    clear,
    input  logic                    finish,
    output logic [ 15:0]            noise,
    output logic [ 15:0]            scale
);

  localparam int NB = P / SUB_SYMS;
  localparam int EB_W = 2 * SYM_W - 2;
  localparam int TL = tree_lat(2 * NB);
  localparam int TOTAL_W = EB_W + $clog2(2 * NB) + 3;
  localparam int T_EB = 4;
  localparam int T_ACC = T_EB + TL + 1;
  localparam int T_SIGMA = T_ACC + 3;
  localparam int T_SCALE = T_SIGMA + 6;
  localparam int AVG_SH = $clog2(P) + 1 + $clog2(EST_CYCLES);
  localparam int FOUR_3RD = 21845;  // 4/3, 1.0 = 2^14
  localparam int TWO_RT2 = 46341;  // 2 sqrt(2), 1.0 = 2^14

  // ---------------------------------------------------------------------------
  // Control delays
  // ---------------------------------------------------------------------------
  logic [   T_EB-1:1] window_d;
  logic [  T_ACC-1:1] clear_d;
  logic [T_SCALE-1:1] finish_d;

  always_ff @(posedge clk) begin
    if (rst) begin
      window_d <= '0;
      clear_d  <= '0;
      finish_d <= '0;
    end else begin
      window_d <= {window_d[T_EB-2:1], window && (&known_valid)};
      clear_d  <= {clear_d[T_ACC-2:1], clear};
      finish_d <= {finish_d[T_SCALE-2:1], finish};
    end
  end

  // ---------------------------------------------------------------------------
  // Per sub-block residual power, sum |z|^2 - |sum z conj(p)|^2 / 4
  // ---------------------------------------------------------------------------
  // Each sub-block fits its own phase, which leaves three of its four noise
  // dimensions, so the expected sum is 3 sigma^2 per sub-block.
  logic [   P-1:0][SYM_W-1:0] sym_re   [2];
  logic [   P-1:0][SYM_W-1:0] sym_im   [2];
  logic [   P-1:0][      1:0] sym_known[2];
  logic [2*NB-1:0][ EB_W-1:0] residual;

  assign sym_re[0]    = x_re;
  assign sym_im[0]    = x_im;
  assign sym_re[1]    = y_re;
  assign sym_im[1]    = y_im;
  assign sym_known[0] = known_x;
  assign sym_known[1] = known_y;

  for (genvar p = 0; p < 2; p++) begin : g_block_pol
    for (genvar b = 0; b < NB; b++) begin : g_block
      osd_car_noise_block u_block (
          .clk     (clk),
          .z_re    (sym_re[p][b*SUB_SYMS+:SUB_SYMS]),
          .z_im    (sym_im[p][b*SUB_SYMS+:SUB_SYMS]),
          .known   (sym_known[p][b*SUB_SYMS+:SUB_SYMS]),
          .keep    (window_d[T_EB-1]),
          .residual(residual[p*NB+b])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Sum over the window
  // ---------------------------------------------------------------------------
  logic signed [TOTAL_W-1:0] cycle_sum;
  logic signed [TOTAL_W-1:0] total;

  osd_car_tree #(
      .N    (2 * NB),
      .WIDTH(EB_W),
      .SUM_W(TOTAL_W)
  ) u_tree (
      .clk(clk),
      .din(residual),
      .sum(cycle_sum)
  );

  always_ff @(posedge clk) begin
    if (clear_d[T_ACC-1]) begin
      total <= cycle_sum;
    end else begin
      total <= total + cycle_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Noise power per complex symbol, U4.12
  // ---------------------------------------------------------------------------
  // The window holds EST_CYCLES P / 2 sub-blocks, so sigma^2 is taken as
  // total / (2 EST_CYCLES P) * 4/3.
  logic [15:0] average;
  logic [31:0] average_scaled;
  logic [15:0] sigma;

  always_ff @(posedge clk) begin
    if (total < 0) begin
      average <= '0;
    end else if ((total >>> AVG_SH) > 65535) begin
      average <= 16'hFFFF;
    end else begin
      average <= 16'(total >>> AVG_SH);
    end
    average_scaled <= 32'(average) * 32'(FOUR_3RD);
    sigma          <= ((average_scaled >> 14) > 65535) ? 16'hFFFF : 16'(average_scaled >> 14);
  end

  // ---------------------------------------------------------------------------
  // LLR scale 2 sqrt(2) / sigma^2, U8.8
  // ---------------------------------------------------------------------------
  // The reciprocal comes from a 256-step table with linear interpolation.
  logic [ 3:0] lead       [T_SCALE-1:T_SIGMA+1];
  logic [14:0] mantissa;
  logic        sigma_zero [T_SCALE-1:T_SIGMA+1];
  logic [15:0] recip_low;
  logic [15:0] recip_high;
  logic [ 6:0] fraction;
  logic [22:0] slope;
  logic [15:0] recip;
  logic [31:0] product;
  logic [ 3:0] zeros;

  always_comb begin
    zeros = 4'd15;
    for (int i = 0; i < 16; i++) begin
      if (sigma[i]) begin
        zeros = 4'(15 - i);
      end
    end
  end

  always_ff @(posedge clk) begin
    lead[T_SIGMA+1]       <= zeros;
    sigma_zero[T_SIGMA+1] <= (sigma == 0);
    mantissa              <= 15'(sigma << zeros);
    for (int t = T_SIGMA + 2; t < T_SCALE; t++) begin
      lead[t]       <= lead[t-1];
      sigma_zero[t] <= sigma_zero[t-1];
    end
    recip_low  <= RECIP[mantissa[14:7]];
    recip_high <= RECIP[{1'b0, mantissa[14:7]}+9'd1];
    fraction   <= mantissa[6:0];
    slope      <= 23'(recip_low - recip_high) * 23'(fraction);
    recip      <= recip_low - 16'(slope >> 7);
    product    <= 32'(recip) * 32'(TWO_RT2);
  end

  logic [31:0] shifted;

  assign shifted = product >> (5'd24 - 5'(lead[T_SCALE-1]));

  always_ff @(posedge clk) begin
    if (rst) begin
      noise <= '0;
      scale <= '0;
    end else begin
      if (finish_d[T_SIGMA]) begin
        noise <= sigma;
      end
      if (finish_d[T_SCALE-1]) begin
        if (sigma_zero[T_SCALE-1] || shifted > 65535) begin
          scale <= 16'hFFFF;
        end else begin
          scale <= 16'(shifted);
        end
      end
    end
  end

  if (T_SCALE > SCALE_LAT) begin : g_check
    $error("osd_car_noise: scale later than SCALE_LAT");
  end

endmodule
