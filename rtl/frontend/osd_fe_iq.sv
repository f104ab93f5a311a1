// =============================================================================
// osd_fe_iq.sv : Gram-Schmidt IQ correction of one polarization
// =============================================================================

module osd_fe_iq #(
    parameter int P = 64
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic                              enable,
    input  logic [    3:0]                    shift,
    input  logic [2*P-1:0][osd_pkg::FE_W-1:0] in_i,
    input  logic [2*P-1:0][osd_pkg::FE_W-1:0] in_q,
    output logic [2*P-1:0][osd_pkg::FE_W-1:0] out_i,
    output logic [2*P-1:0][osd_pkg::FE_W-1:0] out_q
);
  import osd_pkg::*;

  localparam int NS = 2 * P;
  localparam int NG = (NS < 16) ? NS : 16;
  localparam int STRIDE = NS / NG;
  localparam int COEF_FRAC = 14;
  localparam int ACC_FRAC = 24;
  localparam int ACC_W = ACC_FRAC + 3;
  localparam int SQ_W = 2 * FE_W;
  localparam int STAT_W = SQ_W + $clog2(NG);
  localparam int SHIFT_MIN = 4;
  localparam int GROUP = (NS < 16) ? NS : 16;  // lanes on one coefficient copy
  localparam int COPIES = NS / GROUP;

  localparam logic signed [ACC_W-1:0] ONE = ACC_W'(1) <<< ACC_FRAC;
  localparam logic signed [ACC_W-1:0] BETA_MIN = ONE >>> 1;
  localparam logic signed [ACC_W-1:0] BETA_MAX = (ONE <<< 1) - 1;
  localparam logic signed [ACC_W-1:0] GAMMA_MAX = ONE - 1;
  localparam logic signed [ACC_W-1:0] GAMMA_MIN = -ONE;

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------
  // The corrected quadrature lane is beta * Q - gamma * I. Gamma removes the
  // I component and beta matches the Q power to the I power. The lanes take
  // them from one register copy per lane group, loaded beside the
  // accumulators.
  logic signed [ ACC_W-1:0]       beta_acc;
  logic signed [ ACC_W-1:0]       gamma_acc;
  logic signed [COPIES-1:0][15:0] beta;
  logic signed [COPIES-1:0][15:0] gamma;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < NS; k++) begin : g_lane
    osd_fe_iq_lane #(
        .COEF_FRAC(COEF_FRAC)
    ) u_lane (
        .clk  (clk),
        .beta (beta[k/GROUP]),
        .gamma(gamma[k/GROUP]),
        .in_i (in_i[k]),
        .in_q (in_q[k]),
        .out_i(out_i[k]),
        .out_q(out_q[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Loop statistics on a lane subset of the output
  // ---------------------------------------------------------------------------
  logic [NG-1:0][SQ_W-1:0] cross_term;
  logic [NG-1:0][SQ_W-1:0] i_power;
  logic [NG-1:0][SQ_W-1:0] q_power;
  logic signed [STAT_W-1:0] cross_sum;
  logic signed [STAT_W-1:0] i_sum;
  logic signed [STAT_W-1:0] q_sum;

  for (genvar g = 0; g < NG; g++) begin : g_stat
    always_ff @(posedge clk) begin
      cross_term[g] <= $signed(out_i[g*STRIDE]) * $signed(out_q[g*STRIDE]);
      i_power[g]    <= $signed(out_i[g*STRIDE]) * $signed(out_i[g*STRIDE]);
      q_power[g]    <= $signed(out_q[g*STRIDE]) * $signed(out_q[g*STRIDE]);
    end
  end

  osd_tree_sum #(
      .N (NG),
      .IW(SQ_W),
      .OW(STAT_W)
  ) u_cross (
      .clk  (clk),
      .terms(cross_term),
      .sum  (cross_sum)
  );

  osd_tree_sum #(
      .N (NG),
      .IW(SQ_W),
      .OW(STAT_W)
  ) u_ipow (
      .clk  (clk),
      .terms(i_power),
      .sum  (i_sum)
  );

  osd_tree_sum #(
      .N (NG),
      .IW(SQ_W),
      .OW(STAT_W)
  ) u_qpow (
      .clk  (clk),
      .terms(q_power),
      .sum  (q_sum)
  );

  // ---------------------------------------------------------------------------
  // Sign-error update
  // ---------------------------------------------------------------------------
  // Only the signs of the statistics are used, so the convergence rate does
  // not depend on the signal power, which changes by 20 dB between bursts.
  logic        [      3:0] step_shift;
  logic signed [ACC_W-1:0] step;
  logic                    cross_pos;
  logic                    cross_neg;
  logic                    q_low;
  logic                    q_high;
  logic signed [  ACC_W:0] beta_next;
  logic signed [  ACC_W:0] gamma_next;
  logic signed [ACC_W-1:0] beta_load;
  logic signed [ACC_W-1:0] gamma_load;

  assign step_shift = (shift < 4'(SHIFT_MIN)) ? 4'(SHIFT_MIN) : shift;
  assign step       = ONE >>> step_shift;

  always_ff @(posedge clk) begin
    cross_pos <= (cross_sum > 0);
    cross_neg <= (cross_sum < 0);
    q_low     <= (q_sum < i_sum);
    q_high    <= (q_sum > i_sum);
  end

  always_comb begin
    beta_next = (ACC_W + 1)'(beta_acc);
    if (q_low) begin
      beta_next = beta_next + (ACC_W + 1)'(step);
    end else if (q_high) begin
      beta_next = beta_next - (ACC_W + 1)'(step);
    end

    gamma_next = (ACC_W + 1)'(gamma_acc);
    if (cross_pos) begin
      gamma_next = gamma_next + (ACC_W + 1)'(step);
    end else if (cross_neg) begin
      gamma_next = gamma_next - (ACC_W + 1)'(step);
    end
  end

  always_comb begin
    if (rst || !enable) begin
      beta_load  = ONE;
      gamma_load = '0;
    end else begin
      if (beta_next > (ACC_W + 1)'(BETA_MAX)) begin
        beta_load = BETA_MAX;
      end else if (beta_next < (ACC_W + 1)'(BETA_MIN)) begin
        beta_load = BETA_MIN;
      end else begin
        beta_load = ACC_W'(beta_next);
      end

      if (gamma_next > (ACC_W + 1)'(GAMMA_MAX)) begin
        gamma_load = GAMMA_MAX;
      end else if (gamma_next < (ACC_W + 1)'(GAMMA_MIN)) begin
        gamma_load = GAMMA_MIN;
      end else begin
        gamma_load = ACC_W'(gamma_next);
      end
    end
  end

  always_ff @(posedge clk) begin
    beta_acc  <= beta_load;
    gamma_acc <= gamma_load;
  end

  // The keep attribute stops synthesis from merging the equal copies.
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      beta[c]  <= 16'(beta_load >>> (ACC_FRAC - COEF_FRAC));
      gamma[c] <= 16'(gamma_load >>> (ACC_FRAC - COEF_FRAC));
    end
  end

endmodule
