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
    output logic         [      1:0]            skew,
    output logic         [OFF_W-1:0]            offset
);

  localparam int DR_W = 10;  // differential product, 1.0 = 64
  localparam int CAND_W = DR_W + 2;
  localparam int TREE_W = CAND_W + $clog2(P);
  localparam int ACC_W = TREE_W + $clog2(SYNC_LAST + 1);
  localparam int MAG_W = ACC_W + 1;
  localparam int TL = tree_lat(P);
  localparam int TL_E = tree_lat(2 * P);
  localparam int EXTRA = SYNC_CANDS;
  localparam int NOUT = P + EXTRA;
  localparam int S_CAND = S_SYNC_DR + 1;
  localparam int S_ACC = S_CAND + TL + 1;
  localparam int S_EACC = S_CAND + 2 + TL_E;
  localparam int NCORR = 4;
  localparam int CAND_L = $clog2(SYNC_CANDS);
  localparam int S_DONE = S_ACC + 5 + CAND_L / 2;
  localparam int EMAG_W = DR_W + 1;
  localparam int ESUM_W = EMAG_W + 1 + $clog2(P) + $clog2(SYNC_LAST + 1);
  localparam int E_SHIFT = (ESUM_W > 16) ? ESUM_W - 16 : 0;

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
    for (int p = 0; p < 2; p++) begin
      last_re[p] <= cur_re[p][P-1];
      last_im[p] <= cur_im[p][P-1];
    end
  end

  logic [2*P-1:0][EMAG_W:0] dr_mag;

  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar k = 0; k < P; k++) begin : g_lane
      osd_car_sync_lane #(
          .DR_W(DR_W)
      ) u_lane (
          .clk   (clk),
          .cur_re(cur_re[p][k]),
          .cur_im(cur_im[p][k]),
          .old_re(old_re[p][k]),
          .old_im(old_im[p][k]),
          .mask  (mask_s0[k]),
          .dr_re (dr_re[p][k]),
          .dr_im (dr_im[p][k]),
          .dr_mag(dr_mag[p*P+k])
      );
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
  // Candidate terms, one per equalizer output and preamble sequence
  // ---------------------------------------------------------------------------
  // Correlation r = 2 p + s holds output p against sequence s, so that each
  // output can be placed on its own.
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

  logic [SYNC_CANDS-1:0][P-1:0][CAND_W-1:0] cand_re   [NCORR];
  logic [SYNC_CANDS-1:0][P-1:0][CAND_W-1:0] cand_im   [NCORR];
  logic [SYNC_CANDS-1:0][P-1:0][CAND_W-1:0] term_re   [NCORR];
  logic [SYNC_CANDS-1:0][P-1:0][CAND_W-1:0] term_im   [NCORR];
  logic [      NOUT-1:1][  1:0]             diff      [    2];
  logic [      NOUT-1:1]                    pair_valid[    2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int v = 1; v < NOUT; v++) begin
        diff[p][v]       = qpsk_quadrant(known_sym[p][v]) - qpsk_quadrant(known_sym[p][v-1]);
        pair_valid[p][v] = known_valid[p][v] && known_valid[p][v-1];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NCORR; r++) begin
      for (int e = 0; e < SYNC_CANDS; e++) begin
        for (int k = 0; k < P; k++) begin
          logic [2*CAND_W-1:0] term;
          term = derotate(dr_re[r/2][k], dr_im[r/2][k], diff[r%2][k+EXTRA-e],
                          pair_valid[r%2][k+EXTRA-e]);
          term_re[r][e][k] = term[2*CAND_W-1:CAND_W];
          term_im[r][e][k] = term[CAND_W-1:0];
        end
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
  logic signed [TREE_W-1:0] lane_re[NCORR][SYNC_CANDS];
  logic signed [TREE_W-1:0] lane_im[NCORR][SYNC_CANDS];
  logic signed [ ACC_W-1:0] acc_re [NCORR][SYNC_CANDS];
  logic signed [ ACC_W-1:0] acc_im [NCORR][SYNC_CANDS];

  for (genvar r = 0; r < NCORR; r++) begin : g_corr
    for (genvar e = 0; e < SYNC_CANDS; e++) begin : g_cand
      osd_car_tree #(
          .N    (P),
          .WIDTH(CAND_W),
          .SUM_W(TREE_W)
      ) u_tree_re (
          .clk(clk),
          .din(cand_re[r][e]),
          .sum(lane_re[r][e])
      );

      osd_car_tree #(
          .N    (P),
          .WIDTH(CAND_W),
          .SUM_W(TREE_W)
      ) u_tree_im (
          .clk(clk),
          .din(cand_im[r][e]),
          .sum(lane_im[r][e])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NCORR; r++) begin
      for (int e = 0; e < SYNC_CANDS; e++) begin
        if (ctl_d[S_ACC-1].first) begin
          acc_re[r][e] <= ACC_W'(lane_re[r][e]);
          acc_im[r][e] <= ACC_W'(lane_im[r][e]);
        end else begin
          acc_re[r][e] <= acc_re[r][e] + ACC_W'(lane_re[r][e]);
          acc_im[r][e] <= acc_im[r][e] + ACC_W'(lane_im[r][e]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Energy for the normalization
  // ---------------------------------------------------------------------------
  logic signed [ESUM_W-1:0] energy_cycle;
  logic        [ESUM_W-1:0] energy;
  logic        [      31:0] threshold;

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
  // Placements of both outputs, one symbol apart at most
  // ---------------------------------------------------------------------------
  // Candidate (o, f, k) sums the two correlations of order o with the later
  // output at offset f. k = 0 places both at f, k = 1 places output 0 one
  // symbol earlier and k = 2 output 1.
  logic [MAG_W-1:0] pair_re[2][SYNC_CANDS][3];
  logic [MAG_W-1:0] pair_im[2][SYNC_CANDS][3];
  logic [MAG_W-1:0] metric [   SYNC_CANDS][6];

  function automatic logic [MAG_W-1:0] magnitude_sum(logic signed [ACC_W-1:0] a,
                                                     logic signed [ACC_W-1:0] b);
    logic signed [MAG_W-1:0] sum;
    sum = MAG_W'(a) + MAG_W'(b);
    return (sum < 0) ? -sum : sum;
  endfunction

  always_ff @(posedge clk) begin
    for (int o = 0; o < 2; o++) begin
      for (int f = 0; f < SYNC_CANDS; f++) begin
        for (int k = 0; k < 3; k++) begin
          automatic int e0;
          automatic int e1;
          e0 = (k == 1) ? f - 1 : f;
          e1 = (k == 2) ? f - 1 : f;
          if (e0 < 0 || e1 < 0) begin
            pair_re[o][f][k] <= '0;
            pair_im[o][f][k] <= '0;
          end else begin
            pair_re[o][f][k] <= magnitude_sum(acc_re[o][e0], acc_re[3-o][e1]);
            pair_im[o][f][k] <= magnitude_sum(acc_im[o][e0], acc_im[3-o][e1]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < SYNC_CANDS; f++) begin
      for (int i = 0; i < 6; i++) begin
        if (pair_re[i/3][f][i%3] >= pair_im[i/3][f][i%3]) begin
          metric[f][i] <= pair_re[i/3][f][i%3] + (pair_im[i/3][f][i%3] >> 1);
        end else begin
          metric[f][i] <= pair_im[i/3][f][i%3] + (pair_re[i/3][f][i%3] >> 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Best candidate of each offset
  // ---------------------------------------------------------------------------
  // Index i = 3 o + k, so a tie goes to the straight order, then to equal
  // placements.
  typedef struct packed {
    logic [MAG_W-1:0] value;
    logic [2:0]       index;
  } pick_t;

  function automatic pick_t larger(pick_t a, pick_t b);
    return (b.value > a.value) ? b : a;
  endfunction

  pick_t group_ab[SYNC_CANDS];
  pick_t group_c [SYNC_CANDS];
  pick_t group   [SYNC_CANDS];

  always_ff @(posedge clk) begin
    for (int f = 0; f < SYNC_CANDS; f++) begin
      pick_t m[6];
      for (int i = 0; i < 6; i++) begin
        m[i] = '{value: metric[f][i], index: 3'(i)};
      end
      group_ab[f] <= larger(larger(m[0], m[1]), larger(m[2], m[3]));
      group_c[f]  <= larger(m[4], m[5]);
    end
  end

  always_comb begin
    for (int f = 0; f < SYNC_CANDS; f++) begin
      group[f] = larger(group_ab[f], group_c[f]);
    end
  end

  // ---------------------------------------------------------------------------
  // Best offset and runner-up
  // ---------------------------------------------------------------------------
  // Each node covers a run of offsets and keeps its best, the best at least
  // two offsets away from it (runner), and its best without the first or the
  // last offset of the run, which is all a merge needs to keep the runner
  // exact. A tie goes to the smaller offset.
  typedef struct packed {
    logic [MAG_W-1:0]  value;
    logic [CAND_L-1:0] offset;
    logic [2:0]        index;
    logic [MAG_W-1:0]  runner;
    logic [MAG_W-1:0]  no_first;
    logic [MAG_W-1:0]  no_last;
  } node_t;

  function automatic logic [MAG_W-1:0] maximum(logic [MAG_W-1:0] a, logic [MAG_W-1:0] b);
    return (b > a) ? b : a;
  endfunction

  function automatic node_t merge(node_t left, node_t right, logic [CAND_L-1:0] mid);
    node_t             n;
    logic  [MAG_W-1:0] runner_left;
    logic  [MAG_W-1:0] runner_right;
    runner_left  = maximum(left.runner, (left.offset == mid) ? right.no_first : right.value);
    runner_right = maximum(right.runner, (right.offset == mid + 1'b1) ? left.no_last : left.value);
    if (right.value > left.value) begin
      n.value  = right.value;
      n.offset = right.offset;
      n.index  = right.index;
      n.runner = runner_right;
    end else begin
      n.value  = left.value;
      n.offset = left.offset;
      n.index  = left.index;
      n.runner = runner_left;
    end
    n.no_first = maximum(left.no_first, right.value);
    n.no_last  = maximum(left.value, right.no_last);
    return n;
  endfunction

  for (genvar l = 0; l <= CAND_L; l++) begin : g_arg
    localparam int WIDE = (2 ** CAND_L) >> l;
    localparam bit REG = (l % 2 == 1) || (l == CAND_L);
    node_t node[WIDE];

    for (genvar i = 0; i < WIDE; i++) begin : g_node
      node_t pick;
      if (l == 0) begin : g_leaf
        if (i < SYNC_CANDS) begin : g_used
          assign pick = '{
                  value: group[i].value,
                  offset: CAND_L'(i),
                  index: group[i].index,
                  runner: '0,
                  no_first: '0,
                  no_last: '0
              };
        end else begin : g_pad
          assign pick = '{
                  value: '0,
                  offset: CAND_L'(i),
                  index: '0,
                  runner: '0,
                  no_first: '0,
                  no_last: '0
              };
        end
      end else begin : g_cmp
        assign pick = merge(
            g_arg[l-1].node[2*i], g_arg[l-1].node[2*i+1], CAND_L'((2 * i + 1) * (2 ** (l - 1)) - 1)
        );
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
  // A placement is taken only when its correlation clears sync_min against
  // the energy and is at least twice the runner-up, because a line or point
  // preamble correlates almost equally well at several offsets.
  logic [  MAG_W-1:0] best_value;
  logic [  MAG_W-1:0] best_runner;
  logic [ CAND_L-1:0] best_offset;
  logic [        2:0] best_index;
  logic               decide;
  logic               accept;
  logic [DSAMP_W-2:0] centre_done;
  logic [ MAG_W+16:0] scaled;

  assign best_value = g_arg[CAND_L].node[0].value;
  assign best_runner = g_arg[CAND_L].node[0].runner;
  assign best_offset = g_arg[CAND_L].node[0].offset;
  assign best_index = g_arg[CAND_L].node[0].index;
  assign decide = ctl_d[S_DONE-1].live && (ctl_d[S_DONE-1].cycle == CYC_W'(SYNC_LAST));
  assign centre_done = ctl_d[S_DONE-1].det_sample[DSAMP_W-1:1];
  assign scaled = (MAG_W + 17)'(best_value) << (16 - E_SHIFT);
  assign accept      = (scaled >= (MAG_W + 17)'(threshold)) && (energy != 0)
      && ((MAG_W + 1)'(best_value) >= ((MAG_W + 1)'(best_runner) << SYNC_CLEAR_SHIFT));

  always_ff @(posedge clk) begin
    if (rst) begin
      done   <= 1'b0;
      ok     <= 1'b0;
      swap   <= 1'b0;
      skew   <= '0;
      offset <= '0;
    end else begin
      done <= decide;
      if (decide) begin
        ok <= accept;
        if (accept) begin
          swap <= (best_index >= 3'd3);
          skew   <= (best_index == 3'd1 || best_index == 3'd4) ? 2'b01
                  : (best_index == 3'd2 || best_index == 3'd5) ? 2'b10 : 2'b00;
          offset <= OFF_W'(centre_done) - OFF_W'(SYNC_RANGE - OFF_BIAS) + OFF_W'(best_offset);
        end else begin
          swap   <= 1'b0;
          skew   <= '0;
          offset <= OFF_W'(centre_done) + OFF_W'(OFF_BIAS);
        end
      end
    end
  end

  if (S_DONE > SYNC_LAT) begin : g_check
    $error("osd_car_sync: decision later than SYNC_LAT");
  end

endmodule
