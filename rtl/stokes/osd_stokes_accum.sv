// =============================================================================
// osd_stokes_accum.sv : Stokes mapping and moment accumulation
// =============================================================================

module osd_stokes_accum
  import osd_pkg::*;
#(
    parameter int P      = 64,
    parameter int META_W = 19
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic [   2*P-1:0][FE_W-1:0] x_re,
    input  logic [   2*P-1:0][FE_W-1:0] x_im,
    input  logic [   2*P-1:0][FE_W-1:0] y_re,
    input  logic [   2*P-1:0][FE_W-1:0] y_im,
    input  logic                        sample_en,
    input  logic                        first,
    input  logic                        last,
    input  logic [META_W-1:0]           meta,
    output logic                        mom_valid,
    output logic [META_W-1:0]           mom_meta,
    output logic [       3:0][    15:0] mean,
    output logic [       5:0][    31:0] cov
);

  // ---------------------------------------------------------------------------
  // Sizes and formats
  // ---------------------------------------------------------------------------
  localparam int NSAMP = 2 * P;
  localparam int LOG_NSAMP = $clog2(NSAMP);
  localparam int STOKES_W = 16;
  localparam int PROD_SHIFT = 7;
  localparam int PROD_W = 2 * STOKES_W - PROD_SHIFT;
  localparam int TREE_SHIFT = LOG_NSAMP + 4 - PROD_SHIFT;
  localparam int TREE_BIAS = NSAMP / 2 + (1 << (TREE_SHIFT - 1));
  localparam int TREE_STAGES = (LOG_NSAMP + 1) / 2;
  localparam int SUM_W = STOKES_W + 1 + LOG_NSAMP;
  localparam int SQ_W = PROD_W + LOG_NSAMP;
  localparam int ACC_S_W = SUM_W + 4;
  localparam int ACC_Q_W = 32;
  localparam int FLAG_DELAY = 3 + TREE_STAGES;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [NSAMP-1:0][PROD_W-1:0] prod_11, prod_22, prod_33, prod_12, prod_13, prod_23;
  logic [NSAMP-1:0][STOKES_W:0] lane_0;
  logic [NSAMP-1:0][STOKES_W-1:0] lane_1, lane_2, lane_3;

  for (genvar j = 0; j < NSAMP; j++) begin : g_lane
    logic [2:0][STOKES_W-1:0] stokes;
    logic [5:0][  PROD_W-1:0] moment;

    osd_stokes_lane #(
        .STOKES_W  (STOKES_W),
        .PROD_SHIFT(PROD_SHIFT)
    ) u_lane (
        .clk     (clk),
        .x_re    (x_re[j]),
        .x_im    (x_im[j]),
        .y_re    (y_re[j]),
        .y_im    (y_im[j]),
        .stokes_0(lane_0[j]),
        .stokes  (stokes),
        .moment  (moment)
    );

    assign lane_1[j]  = stokes[0];
    assign lane_2[j]  = stokes[1];
    assign lane_3[j]  = stokes[2];
    assign prod_11[j] = moment[0];
    assign prod_22[j] = moment[1];
    assign prod_33[j] = moment[2];
    assign prod_12[j] = moment[3];
    assign prod_13[j] = moment[4];
    assign prod_23[j] = moment[5];
  end

  // ---------------------------------------------------------------------------
  // Lane trees
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] sum_0;
  logic signed [SUM_W-2:0] sum_1, sum_2, sum_3;
  logic signed [SQ_W-1:0] sum_11, sum_22, sum_33, sum_12, sum_13, sum_23;

  osd_stokes_tree #(
      .N(NSAMP),
      .W(STOKES_W + 1)
  ) u_tree_0 (
      .clk  (clk),
      .lanes(lane_0),
      .sum  (sum_0)
  );
  osd_stokes_tree #(
      .N(NSAMP),
      .W(STOKES_W)
  ) u_tree_1 (
      .clk  (clk),
      .lanes(lane_1),
      .sum  (sum_1)
  );
  osd_stokes_tree #(
      .N(NSAMP),
      .W(STOKES_W)
  ) u_tree_2 (
      .clk  (clk),
      .lanes(lane_2),
      .sum  (sum_2)
  );
  osd_stokes_tree #(
      .N(NSAMP),
      .W(STOKES_W)
  ) u_tree_3 (
      .clk  (clk),
      .lanes(lane_3),
      .sum  (sum_3)
  );
  osd_stokes_tree #(
      .N(NSAMP),
      .W(PROD_W)
  ) u_tree_11 (
      .clk  (clk),
      .lanes(prod_11),
      .sum  (sum_11)
  );
  osd_stokes_tree #(
      .N(NSAMP),
      .W(PROD_W)
  ) u_tree_22 (
      .clk  (clk),
      .lanes(prod_22),
      .sum  (sum_22)
  );
  osd_stokes_tree #(
      .N(NSAMP),
      .W(PROD_W)
  ) u_tree_33 (
      .clk  (clk),
      .lanes(prod_33),
      .sum  (sum_33)
  );
  osd_stokes_tree #(
      .N(NSAMP),
      .W(PROD_W)
  ) u_tree_12 (
      .clk  (clk),
      .lanes(prod_12),
      .sum  (sum_12)
  );
  osd_stokes_tree #(
      .N(NSAMP),
      .W(PROD_W)
  ) u_tree_13 (
      .clk  (clk),
      .lanes(prod_13),
      .sum  (sum_13)
  );
  osd_stokes_tree #(
      .N(NSAMP),
      .W(PROD_W)
  ) u_tree_23 (
      .clk  (clk),
      .lanes(prod_23),
      .sum  (sum_23)
  );

  // ---------------------------------------------------------------------------
  // Window flags, delayed with the data
  // ---------------------------------------------------------------------------
  logic [FLAG_DELAY-1:0] en_pipe, first_pipe, last_pipe;
  logic [META_W-1:0] meta_pipe[FLAG_DELAY];
  logic acc_en, acc_first, acc_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      en_pipe    <= '0;
      first_pipe <= '0;
      last_pipe  <= '0;
    end else begin
      en_pipe    <= {en_pipe[FLAG_DELAY-2:0], sample_en};
      first_pipe <= {first_pipe[FLAG_DELAY-2:0], first};
      last_pipe  <= {last_pipe[FLAG_DELAY-2:0], last};
    end
  end

  always_ff @(posedge clk) begin
    meta_pipe[0] <= meta;
    for (int k = 1; k < FLAG_DELAY; k++) begin
      meta_pipe[k] <= meta_pipe[k-1];
    end
  end

  assign acc_en    = en_pipe[FLAG_DELAY-1];
  assign acc_first = first_pipe[FLAG_DELAY-1];
  assign acc_last  = last_pipe[FLAG_DELAY-1];

  // ---------------------------------------------------------------------------
  // Window accumulators
  // ---------------------------------------------------------------------------
  logic signed [ACC_S_W-1:0] acc_s[4];
  logic signed [ACC_Q_W-1:0] acc_q[6];
  logic signed [ACC_S_W-1:0] in_s [4];
  logic signed [ACC_Q_W-1:0] in_q [6];

  // TREE_BIAS puts back the mean floor of the lane products (half an LSB
  // each) and rounds the scaling of the tree sum.
  function automatic logic signed [ACC_Q_W-1:0] scale_tree(logic signed [SQ_W-1:0] value);
    logic signed [ACC_Q_W:0] biased;
    biased = (ACC_Q_W + 1)'(value) + (ACC_Q_W + 1)'(TREE_BIAS);
    return ACC_Q_W'(biased >>> TREE_SHIFT);
  endfunction

  always_comb begin
    in_s[0] = ACC_S_W'(sum_0);
    in_s[1] = ACC_S_W'(sum_1);
    in_s[2] = ACC_S_W'(sum_2);
    in_s[3] = ACC_S_W'(sum_3);
    in_q[0] = scale_tree(sum_11);
    in_q[1] = scale_tree(sum_22);
    in_q[2] = scale_tree(sum_33);
    in_q[3] = scale_tree(sum_12);
    in_q[4] = scale_tree(sum_13);
    in_q[5] = scale_tree(sum_23);
  end

  always_ff @(posedge clk) begin
    if (acc_first) begin
      for (int k = 0; k < 4; k++) begin
        acc_s[k] <= acc_en ? in_s[k] : '0;
      end
      for (int k = 0; k < 6; k++) begin
        acc_q[k] <= acc_en ? in_q[k] : '0;
      end
    end else if (acc_en) begin
      for (int k = 0; k < 4; k++) begin
        acc_s[k] <= acc_s[k] + in_s[k];
      end
      for (int k = 0; k < 6; k++) begin
        acc_q[k] <= acc_q[k] + in_q[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Close: means and covariance about the mean
  // ---------------------------------------------------------------------------
  // The window holds N = 15 NSAMP samples. Division by 15 is the series
  // 16/15 = 1 + 2^-4 + 2^-8 + 2^-12, which leaves a relative error of 2^-16.
  logic [2:0] close_pipe;
  logic [META_W-1:0] close_meta[3];
  logic signed [ACC_S_W-1:0] mean_x16[4];
  logic signed [ACC_Q_W-1:0] moment[6];
  logic signed [ACC_Q_W-1:0] moment_hold[6];
  logic signed [2*STOKES_W-1:0] mean_prod[6];
  logic [STOKES_W-1:0] mean_val[4];
  logic signed [ACC_Q_W:0] cov_full[6];

  function automatic logic signed [ACC_S_W-1:0] sixteen_fifteenths_s(logic signed [ACC_S_W-1:0] v);
    return v + (v >>> 4) + (v >>> 8) + (v >>> 12);
  endfunction

  function automatic logic signed [ACC_Q_W-1:0] sixteen_fifteenths_q(logic signed [ACC_Q_W-1:0] v);
    return v + (v >>> 4) + (v >>> 8) + (v >>> 12);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      close_pipe <= '0;
    end else begin
      close_pipe <= {close_pipe[1:0], acc_last};
    end
  end

  always_ff @(posedge clk) begin
    close_meta[0] <= meta_pipe[FLAG_DELAY-1];
    close_meta[1] <= close_meta[0];
    close_meta[2] <= close_meta[1];

    for (int k = 0; k < 4; k++) begin
      mean_x16[k] <= sixteen_fifteenths_s(acc_s[k] >>> LOG_NSAMP);
    end
    for (int k = 0; k < 6; k++) begin
      moment[k] <= sixteen_fifteenths_q(acc_q[k]);
    end

    for (int k = 0; k < 6; k++) begin
      moment_hold[k] <= moment[k];
    end
    mean_prod[0] <= $signed(mean_val[1]) * $signed(mean_val[1]);
    mean_prod[1] <= $signed(mean_val[2]) * $signed(mean_val[2]);
    mean_prod[2] <= $signed(mean_val[3]) * $signed(mean_val[3]);
    mean_prod[3] <= $signed(mean_val[1]) * $signed(mean_val[2]);
    mean_prod[4] <= $signed(mean_val[1]) * $signed(mean_val[3]);
    mean_prod[5] <= $signed(mean_val[2]) * $signed(mean_val[3]);
    for (int k = 0; k < 4; k++) begin
      mean[k] <= mean_val[k];
    end
  end

  function automatic logic [31:0] saturate(logic signed [ACC_Q_W:0] value);
    if (value > (ACC_Q_W + 1)'(33'sh0_7FFF_FFFF)) begin
      return 32'h7FFF_FFFF;
    end else if (value < -(ACC_Q_W + 1)'(33'sh0_7FFF_FFFF)) begin
      return 32'h8000_0001;
    end
    return value[31:0];
  endfunction

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      mean_val[k] = STOKES_W'(mean_x16[k] >>> 4);
    end
    for (int k = 0; k < 6; k++) begin
      cov_full[k] = (ACC_Q_W + 1)'(moment_hold[k]) - (ACC_Q_W + 1)'(mean_prod[k]);
      cov[k] = saturate(cov_full[k]);
    end
  end

  assign mom_valid = close_pipe[2];
  assign mom_meta  = close_meta[2];

endmodule
