// =============================================================================
// osd_car_sync.sv : frame sync by differential preamble correlation
// =============================================================================

module osd_car_sync
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                                clk,
    input  logic                                rst,
    input  logic         [    P-1:0][SYM_W-1:0] x_re,
    input  logic         [    P-1:0][SYM_W-1:0] x_im,
    input  logic         [    P-1:0][SYM_W-1:0] y_re,
    input  logic         [    P-1:0][SYM_W-1:0] y_im,
    input  osd_car_ctl_t                        ctl,
    input  logic         [     15:0]            sync_min,
    output logic                                done,
    output logic                                ok,
    output logic                                swap,
    output logic         [OFF_W-1:0]            offset
);

  localparam int DR_W = 10;  // differential product, 1.0 = 64
  localparam int CAND_W = DR_W + 2;
  localparam int TREE_W = CAND_W + $clog2(P);
  localparam int ACC_W = TREE_W + $clog2(SYNC_LAST + 1);
  localparam int MAG_W = ACC_W;
  localparam int TL = tree_lat(P);
  localparam int TL_E = tree_lat(2 * P);
  localparam int EXTRA = SYNC_CANDS;
  localparam int NOUT = P + EXTRA;
  localparam int S_CAND = S_SYNC_DR + 1;
  localparam int S_ACC = S_CAND + TL + 1;
  localparam int S_EACC = S_CAND + 2 + TL_E;
  localparam int NMET = 2 * SYNC_CANDS;
  localparam int ARG_L = $clog2(NMET);
  localparam int ARG_LAT = (ARG_L + 1) / 2;
  localparam int S_DONE = S_ACC + 2 + ARG_LAT + 1;
  localparam int EMAG_W = DR_W + 1;
  localparam int ESUM_W = EMAG_W + 1 + $clog2(P) + $clog2(SYNC_LAST + 1);
  localparam int E_SHIFT = (ESUM_W > 16) ? ESUM_W - 16 : 0;
  localparam int IDX_W = $clog2(NMET);

  // ---------------------------------------------------------------------------
  // Control delays
  // ---------------------------------------------------------------------------
  osd_car_ctl_t ctl_d[1:S_DONE];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 1; s <= S_DONE; s++) begin
        ctl_d[s] <= '0;
      end
    end else begin
      ctl_d[1] <= ctl;
      for (int s = 2; s <= S_DONE; s++) begin
        ctl_d[s] <= ctl_d[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Differential products z[k] conj(z[k-1])
  // ---------------------------------------------------------------------------
  logic signed [  SYM_W-1:0]           last_re [2];
  logic signed [  SYM_W-1:0]           last_im [2];
  logic signed [2*SYM_W-1:0]           prod_rr [2] [P];
  logic signed [2*SYM_W-1:0]           prod_ii [2] [P];
  logic signed [2*SYM_W-1:0]           prod_ir [2] [P];
  logic signed [2*SYM_W-1:0]           prod_ri [2] [P];
  logic        [      P-1:0]           mask_s1;
  logic        [      P-1:0]           mask_s0;
  logic        [      P-1:0][DR_W-1:0] dr_re   [2];
  logic        [      P-1:0][DR_W-1:0] dr_im   [2];
  logic        [DSAMP_W-2:0]           centre;

  assign centre = ctl.det_sample[DSAMP_W-1:1];

  // positions that every candidate sees inside the preamble
  always_comb begin
    for (int k = 0; k < P; k++) begin
      mask_s0[k] = ctl.live && (ctl.cycle <= CYC_W'(SYNC_LAST))
          && ((CYC_W + 8)'(ctl.cycle) * (CYC_W + 8)'(P) + (CYC_W + 8)'(k)
              >= (CYC_W + 8)'(centre) + (CYC_W + 8)'(SYNC_RANGE + 1));
    end
  end

  logic signed [SYM_W-1:0] cur_re[2][P];
  logic signed [SYM_W-1:0] cur_im[2][P];
  logic signed [SYM_W-1:0] old_re[2][P];
  logic signed [SYM_W-1:0] old_im[2][P];

  always_comb begin
    for (int k = 0; k < P; k++) begin
      cur_re[0][k] = x_re[k];
      cur_im[0][k] = x_im[k];
      cur_re[1][k] = y_re[k];
      cur_im[1][k] = y_im[k];
    end
    for (int p = 0; p < 2; p++) begin
      old_re[p][0] = last_re[p];
      old_im[p][0] = last_im[p];
      for (int k = 1; k < P; k++) begin
        old_re[p][k] = cur_re[p][k-1];
        old_im[p][k] = cur_im[p][k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    mask_s1 <= mask_s0;
    for (int p = 0; p < 2; p++) begin
      last_re[p] <= cur_re[p][P-1];
      last_im[p] <= cur_im[p][P-1];
      for (int k = 0; k < P; k++) begin
        prod_rr[p][k] <= cur_re[p][k] * old_re[p][k];
        prod_ii[p][k] <= cur_im[p][k] * old_im[p][k];
        prod_ir[p][k] <= cur_im[p][k] * old_re[p][k];
        prod_ri[p][k] <= cur_re[p][k] * old_im[p][k];
      end
    end
  end

  function automatic logic [DR_W-1:0] scale_dr(logic signed [2*SYM_W:0] value);
    logic signed [2*SYM_W:0] shifted;
    shifted = value >>> 12;
    if (shifted > (2 ** (DR_W - 1) - 1)) begin
      return DR_W'(2 ** (DR_W - 1) - 1);
    end else if (shifted < -(2 ** (DR_W - 1) - 1)) begin
      return DR_W'(-(2 ** (DR_W - 1) - 1));
    end
    return shifted[DR_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < P; k++) begin
        if (mask_s1[k]) begin
          dr_re[p][k] <= scale_dr(
              (2 * SYM_W + 1)'(prod_rr[p][k]) + (2 * SYM_W + 1)'(prod_ii[p][k])
          );
          dr_im[p][k] <= scale_dr(
              (2 * SYM_W + 1)'(prod_ir[p][k]) - (2 * SYM_W + 1)'(prod_ri[p][k])
          );
        end else begin
          dr_re[p][k] <= '0;
          dr_im[p][k] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Known preambles around the placed start
  // ---------------------------------------------------------------------------
  logic [   NOUT-1:0][1:0] known_sym   [2];
  logic [   NOUT-1:0]      known_valid [2];
  logic [  OFF_W-1:0]      sync_offset;
  logic [DSAMP_W-2:0]      centre_dr;

  assign centre_dr   = ctl_d[S_SYNC_DR].det_sample[DSAMP_W-1:1];
  assign sync_offset = OFF_W'(centre_dr) - OFF_W'(SYNC_RANGE - OFF_BIAS);

  osd_car_known #(
      .P      (P),
      .SEED   (15'h7B3D),
      .EXTRA  (EXTRA),
      .OFF_MAX(P - 1)
  ) u_known_x (
      .clk   (clk),
      .rst   (rst),
      .start (ctl.first),
      .cycle (ctl_d[S_SYNC_DR].cycle),
      .offset(sync_offset),
      .sym   (known_sym[0]),
      .valid (known_valid[0])
  );

  osd_car_known #(
      .P      (P),
      .SEED   (15'h1C6A),
      .EXTRA  (EXTRA),
      .OFF_MAX(P - 1)
  ) u_known_y (
      .clk   (clk),
      .rst   (rst),
      .start (ctl.first),
      .cycle (ctl_d[S_SYNC_DR].cycle),
      .offset(sync_offset),
      .sym   (known_sym[1]),
      .valid (known_valid[1])
  );

  // ---------------------------------------------------------------------------
  // Candidate terms, both polarization orders summed coherently
  // ---------------------------------------------------------------------------
  // The differential phase is the carrier offset per symbol, common to both
  // polarizations, so the X and Y terms of one order add in phase.
  function automatic logic [2*CAND_W-1:0] derotate(logic [DR_W-1:0] re, logic [DR_W-1:0] im,
                                                   logic [1:0] quarter, logic enable);
    logic signed [CAND_W-1:0] a;
    logic signed [CAND_W-1:0] b;
    a = CAND_W'($signed(re));
    b = CAND_W'($signed(im));
    if (!enable) begin
      return '0;
    end
    case (quarter)
      2'd0:    return {a, b};
      2'd1:    return {b, -a};
      2'd2:    return {-a, -b};
      default: return {-b, a};
    endcase
  endfunction

  logic [SYNC_CANDS-1:0][P-1:0][CAND_W-1:0] cand_re   [2];
  logic [SYNC_CANDS-1:0][P-1:0][CAND_W-1:0] cand_im   [2];
  logic [SYNC_CANDS-1:0][P-1:0][CAND_W-1:0] term_re   [2];
  logic [SYNC_CANDS-1:0][P-1:0][CAND_W-1:0] term_im   [2];
  logic [      NOUT-1:1][  1:0]             diff      [2];
  logic [      NOUT-1:1]                    pair_valid[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int v = 1; v < NOUT; v++) begin
        diff[p][v]       = qpsk_quadrant(known_sym[p][v]) - qpsk_quadrant(known_sym[p][v-1]);
        pair_valid[p][v] = known_valid[p][v] && known_valid[p][v-1];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < SYNC_CANDS; e++) begin
      for (int k = 0; k < P; k++) begin
        logic [2*CAND_W-1:0] t_xx;
        logic [2*CAND_W-1:0] t_yy;
        logic [2*CAND_W-1:0] t_xy;
        logic [2*CAND_W-1:0] t_yx;
        t_xx = derotate(dr_re[0][k], dr_im[0][k], diff[0][k+EXTRA-e], pair_valid[0][k+EXTRA-e]);
        t_yy = derotate(dr_re[1][k], dr_im[1][k], diff[1][k+EXTRA-e], pair_valid[1][k+EXTRA-e]);
        t_xy = derotate(dr_re[0][k], dr_im[0][k], diff[1][k+EXTRA-e], pair_valid[1][k+EXTRA-e]);
        t_yx = derotate(dr_re[1][k], dr_im[1][k], diff[0][k+EXTRA-e], pair_valid[0][k+EXTRA-e]);
        term_re[0][e][k] = t_xx[2*CAND_W-1:CAND_W] + t_yy[2*CAND_W-1:CAND_W];
        term_im[0][e][k] = t_xx[CAND_W-1:0] + t_yy[CAND_W-1:0];
        term_re[1][e][k] = t_xy[2*CAND_W-1:CAND_W] + t_yx[2*CAND_W-1:CAND_W];
        term_im[1][e][k] = t_xy[CAND_W-1:0] + t_yx[CAND_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    cand_re <= term_re;
    cand_im <= term_im;
  end

  // ---------------------------------------------------------------------------
  // Lane trees and accumulators
  // ---------------------------------------------------------------------------
  logic signed [TREE_W-1:0] lane_re[2][SYNC_CANDS];
  logic signed [TREE_W-1:0] lane_im[2][SYNC_CANDS];
  logic signed [ ACC_W-1:0] acc_re [2][SYNC_CANDS];
  logic signed [ ACC_W-1:0] acc_im [2][SYNC_CANDS];

  for (genvar o = 0; o < 2; o++) begin : g_order
    for (genvar e = 0; e < SYNC_CANDS; e++) begin : g_cand
      osd_car_tree #(
          .N    (P),
          .WIDTH(CAND_W),
          .SUM_W(TREE_W)
      ) u_tree_re (
          .clk(clk),
          .din(cand_re[o][e]),
          .sum(lane_re[o][e])
      );

      osd_car_tree #(
          .N    (P),
          .WIDTH(CAND_W),
          .SUM_W(TREE_W)
      ) u_tree_im (
          .clk(clk),
          .din(cand_im[o][e]),
          .sum(lane_im[o][e])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int o = 0; o < 2; o++) begin
      for (int e = 0; e < SYNC_CANDS; e++) begin
        if (ctl_d[S_ACC-1].first) begin
          acc_re[o][e] <= ACC_W'(lane_re[o][e]);
          acc_im[o][e] <= ACC_W'(lane_im[o][e]);
        end else begin
          acc_re[o][e] <= acc_re[o][e] + ACC_W'(lane_re[o][e]);
          acc_im[o][e] <= acc_im[o][e] + ACC_W'(lane_im[o][e]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Energy for the normalization
  // ---------------------------------------------------------------------------
  logic        [   2*P-1:0][EMAG_W-1:0] dr_abs_re;
  logic        [   2*P-1:0][EMAG_W-1:0] dr_abs_im;
  logic        [   2*P-1:0][  EMAG_W:0] dr_mag;
  logic signed [ESUM_W-1:0]             energy_cycle;
  logic        [ESUM_W-1:0]             energy;
  logic        [      31:0]             threshold;

  function automatic logic [EMAG_W-1:0] magnitude_of(logic [DR_W-1:0] value);
    logic signed [DR_W-1:0] s;
    s = value;
    return (s < 0) ? EMAG_W'(-s) : EMAG_W'(s);
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < P; k++) begin
        dr_abs_re[p*P+k] <= magnitude_of(dr_re[p][k]);
        dr_abs_im[p*P+k] <= magnitude_of(dr_im[p][k]);
      end
    end
    for (int i = 0; i < 2 * P; i++) begin
      if (dr_abs_re[i] >= dr_abs_im[i]) begin
        dr_mag[i] <= (EMAG_W + 1)'(dr_abs_re[i]) + (EMAG_W + 1)'(dr_abs_im[i] >> 1);
      end else begin
        dr_mag[i] <= (EMAG_W + 1)'(dr_abs_im[i]) + (EMAG_W + 1)'(dr_abs_re[i] >> 1);
      end
    end
  end

  osd_car_tree #(
      .N    (2 * P),
      .WIDTH(EMAG_W + 1),
      .SUM_W(ESUM_W)
  ) u_tree_energy (
      .clk(clk),
      .din(dr_mag),
      .sum(energy_cycle)
  );

  always_ff @(posedge clk) begin
    if (ctl_d[S_EACC-1].first) begin
      energy <= ESUM_W'(energy_cycle);
    end else begin
      energy <= energy + ESUM_W'(energy_cycle);
    end
    threshold <= 32'(sync_min) * 32'(energy >> E_SHIFT);
  end

  // ---------------------------------------------------------------------------
  // Magnitudes and the best candidate
  // ---------------------------------------------------------------------------
  // Metric index 2e + o, so a tie goes to the earlier offset and then to the
  // straight order.
  logic [ACC_W-1:0] abs_re[NMET];
  logic [ACC_W-1:0] abs_im[NMET];
  logic [  MAG_W:0] metric[NMET];

  always_ff @(posedge clk) begin
    for (int e = 0; e < SYNC_CANDS; e++) begin
      for (int o = 0; o < 2; o++) begin
        abs_re[2*e+o] <= (acc_re[o][e] < 0) ? ACC_W'(-acc_re[o][e]) : ACC_W'(acc_re[o][e]);
        abs_im[2*e+o] <= (acc_im[o][e] < 0) ? ACC_W'(-acc_im[o][e]) : ACC_W'(acc_im[o][e]);
      end
    end
    for (int i = 0; i < NMET; i++) begin
      if (abs_re[i] >= abs_im[i]) begin
        metric[i] <= (MAG_W + 1)'(abs_re[i]) + (MAG_W + 1)'(abs_im[i] >> 1);
      end else begin
        metric[i] <= (MAG_W + 1)'(abs_im[i]) + (MAG_W + 1)'(abs_re[i] >> 1);
      end
    end
  end

  typedef struct packed {
    logic [MAG_W:0]   value;
    logic [IDX_W-1:0] index;
  } best_t;

  for (genvar l = 0; l <= ARG_L; l++) begin : g_arg
    localparam int WIDE = (2 ** ARG_L) >> l;
    localparam bit REG = (l > 0) && ((l % 2 == 0) || (l == ARG_L));
    best_t node[WIDE];

    for (genvar i = 0; i < WIDE; i++) begin : g_node
      best_t pick;
      if (l == 0) begin : g_leaf
        if (i < NMET) begin : g_used
          assign pick = '{value: metric[i], index: IDX_W'(i)};
        end else begin : g_pad
          assign pick = '{value: '0, index: IDX_W'(i)};
        end
      end else begin : g_cmp
        assign pick = (g_arg[l-1].node[2*i+1].value > g_arg[l-1].node[2*i].value)
            ? g_arg[l-1].node[2*i+1] : g_arg[l-1].node[2*i];
      end

      if (REG) begin : g_reg
        always_ff @(posedge clk) begin
          node[i] <= pick;
        end
      end else begin : g_comb
        assign node[i] = pick;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  best_t               best;
  logic                decide;
  logic  [  IDX_W-1:0] cand_index;
  logic  [DSAMP_W-2:0] centre_done;
  logic  [ MAG_W+16:0] scaled;

  assign best        = g_arg[ARG_L].node[0];
  assign decide      = ctl_d[S_DONE-1].live && (ctl_d[S_DONE-1].cycle == CYC_W'(SYNC_LAST));
  assign cand_index  = best.index >> 1;
  assign centre_done = ctl_d[S_DONE-1].det_sample[DSAMP_W-1:1];
  assign scaled      = (MAG_W + 17)'(best.value) << (16 - E_SHIFT);

  always_ff @(posedge clk) begin
    if (rst) begin
      done   <= 1'b0;
      ok     <= 1'b0;
      swap   <= 1'b0;
      offset <= '0;
    end else begin
      done <= decide;
      if (decide) begin
        ok   <= scaled >= (MAG_W + 17)'(threshold) && (energy != 0);
        swap <= best.index[0];
        if (scaled >= (MAG_W + 17)'(threshold) && (energy != 0)) begin
          offset <= OFF_W'(centre_done) - OFF_W'(SYNC_RANGE - OFF_BIAS) + OFF_W'(cand_index);
        end else begin
          offset <= OFF_W'(centre_done) + OFF_W'(OFF_BIAS);
        end
      end
    end
  end

endmodule
