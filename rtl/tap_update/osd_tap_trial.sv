// =============================================================================
// osd_tap_trial.sv : half-symbol decision from the trial replay
// =============================================================================

module osd_tap_trial #(
    parameter int P = 64
) (
    input  logic                                              clk,
    input  logic                                              rst,
    input  logic                                              clear,
    input  logic                                              eq_valid,
    input  logic                                              eq_trial,
    input  logic                                              eq_current,
    input  logic                                              eq_snapshot,
    input  logic signed [1:0]                                 eq_shift,
    input  logic signed [1:0][P-1:0][1:0][osd_pkg::SYM_W-1:0] eq_y,
    output logic                                              decided,
    output logic signed [1:0]                                 shift
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats and stages
  // ---------------------------------------------------------------------------
  localparam int SQ_W = 2 * SYM_W - 1;  // one squared part
  localparam int Q_W = SQ_W + 3;  // abs(y_x)^2 + abs(y_y)^2
  localparam int D_W = Q_W;  // dispersion term, unsigned
  localparam int S_W = D_W + 4;  // slot accumulator, signed
  localparam int LEVELS = $clog2(P);
  localparam int TREE_STAGES = (LEVELS + 1) / 2;
  localparam int T_W = S_W + LEVELS;
  localparam logic [Q_W-1:0] RADIUS = Q_W'(2) << (2 * SYM_FRAC);

  // The decision leaves at a fixed cycle after the last replay output, so
  // that it is always T_TRIAL_DECIDE cycles after t0.
  localparam int DECIDE_LAT = T_TRIAL_DECIDE - T_SNAP_INTERP - (SNAP_CYCLES - 1) - LAT_TIMING
                              - SNAP_CYCLES - LAT_MIMO;
  localparam int TOTAL_LAT = 3 + TREE_STAGES;

  if (TOTAL_LAT > DECIDE_LAT) begin : g_latency_check
    $error("osd_tap_trial: the decision tree misses T_TRIAL_DECIDE");
  end

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic [SQ_W-1:0] sq_t;
  typedef logic signed [S_W-1:0] s_t;
  typedef logic signed [T_W-1:0] t_t;

  // ---------------------------------------------------------------------------
  // Replay outputs of the current trial
  // ---------------------------------------------------------------------------
  logic                       take;
  logic        [         2:0] count_q;
  logic                       last;
  logic        [         2:1] valid_q;
  logic        [DECIDE_LAT:1] last_q;
  logic        [         2:1] plus_q;
  logic                       snap_1;
  logic signed [         1:0] step_q;

  assign take = eq_valid && eq_trial && eq_current;
  assign last = take && count_q == 3'(TRIAL_CYCLES - 1);

  always_ff @(posedge clk) begin
    if (rst) begin
      count_q <= '0;
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      if (clear) begin
        count_q <= '0;
      end else if (take && count_q != 3'(TRIAL_CYCLES)) begin
        count_q <= count_q + 3'd1;
      end
      valid_q <= {valid_q[1], take && !clear};
      last_q  <= {last_q[DECIDE_LAT-1:1], last && !clear};
    end
  end

  always_ff @(posedge clk) begin
    plus_q <= {plus_q[1], eq_shift != '0};
    snap_1 <= eq_snapshot;
    if (take && eq_shift != '0) begin
      step_q <= eq_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Squares, then the distance of abs(y)^2 from unit radius
  // ---------------------------------------------------------------------------
  sym_t [1:0][P-1:0][1:0] y_in;
  sq_t [1:0][P-1:0][1:0] sq_1;
  logic [P-1:0][Q_W-1:0] q_2;

  assign y_in = eq_y;

  // The operand is sign-extended by hand, as in osd_tap_arith_pkg.
  function automatic sq_t square(logic [SYM_W-1:0] value);
    logic signed [2*SYM_W-1:0] wide;
    wide = {{SYM_W{value[SYM_W-1]}}, value};
    return SQ_W'(wide * wide);
  endfunction

  always_ff @(posedge clk) begin
    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < P; l++) begin
        for (int c = 0; c < 2; c++) begin
          sq_1[o][l][c] <= square(y_in[o][l][c]);
        end
      end
    end
  end

  // lanes whose Farrow and equalizer windows lie inside the snapshot
  function automatic logic lane_used(int l, logic snapshot);
    return snapshot ? (l <= P - 5) : (l >= 3);
  endfunction

  // output power of both polarizations, a lane outside the snapshot at the
  // nominal power so that its distance is zero
  always_ff @(posedge clk) begin
    for (int l = 0; l < P; l++) begin
      if (!lane_used(l, snap_1)) begin
        q_2[l] <= RADIUS;
      end else begin
        q_2[l] <= (Q_W'(sq_1[0][l][0]) + Q_W'(sq_1[0][l][1]))
                  + (Q_W'(sq_1[1][l][0]) + Q_W'(sq_1[1][l][1]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Signed sum per lane, shift h counts up and shift 0 down
  // ---------------------------------------------------------------------------
  s_t [P-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (clear) begin
      slot_q <= '0;
    end else if (valid_q[2]) begin
      for (int l = 0; l < P; l++) begin
        s_t distance;
        distance = (q_2[l] >= RADIUS) ? S_W'(q_2[l] - RADIUS) : S_W'(RADIUS - q_2[l]);
        slot_q[l] <= plus_q[2] ? slot_q[l] + distance : slot_q[l] - distance;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane tree, two levels per stage
  // ---------------------------------------------------------------------------
  t_t [TREE_STAGES:0][P-1:0] tree;

  always_comb begin
    tree[0] = '0;
    for (int l = 0; l < P; l++) begin
      tree[0][l] = T_W'(slot_q[l]);
    end
  end

  for (genvar s = 0; s < TREE_STAGES; s++) begin : g_tree
    localparam int IN_N = (P + (1 << (2 * s)) - 1) >> (2 * s);
    localparam int OUT_N = (IN_N + 3) / 4;

    always_ff @(posedge clk) begin
      tree[s+1] <= '0;
      for (int i = 0; i < OUT_N; i++) begin
        t_t a;
        t_t b;
        a = (4 * i < IN_N ? tree[s][4*i] : '0) + (4 * i + 1 < IN_N ? tree[s][4*i+1] : '0);
        b = (4 * i + 2 < IN_N ? tree[s][4*i+2] : '0) + (4 * i + 3 < IN_N ? tree[s][4*i+3] : '0);
        tree[s+1][i] <= a + b;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision, D_h < D_0 takes the shift
  // ---------------------------------------------------------------------------
  // The sums hold still after the last replay output, so the tree output is
  // read at the fixed decision cycle.
  assign decided = last_q[DECIDE_LAT];
  assign shift   = tree[TREE_STAGES][0][T_W-1] ? step_q : 2'sd0;

endmodule
