// =============================================================================
// osd_tap_update_tb.sv : tap update in a loop with an equalizer model
// =============================================================================

module osd_tap_update_tb #(
    parameter int P = 64
);

  import osd_pkg::*;

  localparam int NS = 2 * P;
  localparam int NG = (P < 16) ? P : 16;
  localparam int LANE_STEP = P / NG;
  localparam int QPSK = 362;
  localparam int QAM_INNER = 162;
  localparam int QAM_OUTER = 486;
  localparam int RING = 128;
  localparam int NBURST = 48;
  localparam int QAM_LONG_RDE = 200;
  localparam int QAM_LONG_LENGTH = 450;
  localparam int HIST = 4;
  localparam int MARKS = 4;
  localparam int PULSE_CYCLES = 12;
  // cycles by which the equalizer's tap set leads the input cycle it filters
  localparam int TAP_LEAD = 2;
  localparam int REPLAY_LEAD = TRIAL_LOAD_LAT - TAP_LEAD;
  localparam int START_LEAD = T_TRIAL_SEED - T_TRIAL_START;
  localparam real PI = 3.14159265358979323846;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  osd_cfg_if cfg ();
  osd_handover_if hov ();
  osd_samp_if #(
      .P(P),
      .W(SMP_W)
  ) in_smp ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) eq ();
  osd_err_if #(.P(P)) err ();
  osd_reseed_if reseed ();
  osd_tap_if taps ();
  osd_evt_if evt ();
  osd_trial_if trial ();

  osd_tap_update #(
      .P(P)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.unit),
      .hov   (hov.snk),
      .in    (in_smp.snk),
      .eq    (eq.snk),
      .err   (err.snk),
      .reseed(reseed.snk),
      .trial (trial.tap),
      .taps  (taps.src),
      .evt   (evt.tap)
  );

  // snapshot gain and phase are for the timing unit only
  assign trial.gain      = '0;
  assign trial.clk_phase = '0;

  // ---------------------------------------------------------------------------
  // Burst plan
  // ---------------------------------------------------------------------------
  // seed: 0 exact inverse, 1 inverse tilted by tilt radians, 2 identity (low
  // confidence), 3 random unitary. err_mode: 0 none, 1 decisions, 2 pull
  // output Y onto X, 3 twice the output, 4 decisions plus stale errors, 5
  // decisions and stale errors until the first error arrives, 6 as 5 with
  // the errors of the refused cycles left out, 7 as 5 with output Y pulled
  // onto X until the first re-seed and stale errors in the slots after it.
  // pdl: PDL estimate of the handover, Q8.8 dB. trunc_at: first truncated
  // window cycle, or -1.
  // trial: 0 none, 1 shift h clearly better, 2 both halves equal, 3 as 1
  // with large symbols on the lanes that the decision must leave out, 4
  // shift 0 clearly better. trial_lead: full seed to handover, 7 to 9
  // cycles as the sequencer gives them. trial_weak: PMD of the trial marked
  // weak with a DGD that entry 0 must ignore.
  typedef struct {
    string label;
    int    hov_cycle;
    int    length;
    int    seed;
    real   tilt;
    real   rate;
    int    err_mode;
    int    err_delay;
    int    dd_enable;
    int    cma_shift;
    int    dd_shift;
    int    reseed_enable;
    int    precomp_random;
    int    estimate;
    int    reset_before;
    int    trial;
    int    trial_h;
    int    trial_weak;
    int    trial_lead;
    int    fast_shift;
    int    fast_cycles;
    int    fmt;
    int    rde_shift;
    int    dd16_shift;
    int    rde_cycles;
    int    pdl;
    int    trunc_at;
    int    reseed_at[MARKS];
    int    stale_at[MARKS];
  } burst_t;

  burst_t  plan       [NBURST];
  int      nburst;
  int      cycle = 0;
  int      log_file;
  int      seed_value;

  // channel and symbol state
  real     j0_re      [     2] [    2];
  real     j0_im      [     2] [    2];
  real     rate;
  int      rot_start;
  real     sym_re     [     2] [  P+1];
  real     sym_im     [     2] [  P+1];

  // input cycles kept for the equalizer model, newest last
  int      x_re       [  HIST] [    2] [   NS];
  int      x_im       [  HIST] [    2] [   NS];
  int      in_active  [  HIST];
  osd_sb_t in_sb      [  HIST];

  // taps seen in each cycle
  int      tap_re     [  RING] [NFILT] [NTAPS];
  int      tap_im     [  RING] [NFILT] [NTAPS];
  int      tap_epoch  [  RING];

  // equalizer output and error queues
  int      eq_valid_q [  RING];
  osd_sb_t eq_sb_q    [  RING];
  int      eq_re_q    [  RING] [    2] [    P];
  int      eq_im_q    [  RING] [    2] [    P];
  int      err_valid_q[  RING];
  int      err_epoch_q[  RING];
  int      err_cycle_q[  RING];
  int      err_re_q   [  RING] [    2] [   NG];
  int      err_im_q   [  RING] [    2] [   NG];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic real gauss();
    real u1 = (real'($urandom_range(1, 1000000))) / 1000001.0;
    real u2 = (real'($urandom_range(0, 1000000))) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int clip(real v, int limit);
    int r = int'(v);
    if (r > limit) r = limit;
    if (r < -limit) r = -limit;
    return r;
  endfunction

  function automatic int sgn(int v);
    return v < 0 ? -1 : 1;
  endfunction

  function automatic int qam_level(int v);
    return sgn(v) * ((v >= 324 || v <= -324) ? QAM_OUTER : QAM_INNER);
  endfunction

  function automatic int qam_random();
    return (($urandom_range(0, 1) != 0) ? 1 : -1) *
        (($urandom_range(0, 1) != 0) ? QAM_OUTER : QAM_INNER);
  endfunction

  function automatic burst_t make_burst(string label, int hov_cycle, int length, int seed,
                                        real tilt, int err_mode, int dd_enable);
    burst_t b;
    b.label          = label;
    b.hov_cycle      = hov_cycle;
    b.length         = length;
    b.seed           = seed;
    b.tilt           = tilt;
    b.rate           = 0.0;
    b.err_mode       = err_mode;
    b.err_delay      = 25;
    b.dd_enable      = dd_enable;
    b.cma_shift      = 8;
    b.dd_shift       = 9;
    b.reseed_enable  = 0;
    b.precomp_random = 0;
    b.estimate       = 0;
    b.reset_before   = 0;
    b.trial          = 0;
    b.trial_h        = 1;
    b.trial_weak     = 0;
    b.trial_lead     = 8;
    b.fast_shift     = 8;
    b.fast_cycles    = 0;
    b.fmt            = 0;
    b.rde_shift      = 9;
    b.dd16_shift     = 9;
    b.rde_cycles     = 8;
    b.pdl            = 0;
    b.trunc_at       = -1;
    for (int k = 0; k < MARKS; k++) begin
      b.reseed_at[k] = -1;
      b.stale_at[k]  = -1;
    end
    return b;
  endfunction

  // random SU(2) matrix [[p, q], [-conj(q), conj(p)]]
  task automatic random_su2(output real m_re[2][2], output real m_im[2][2]);
    real v[4];
    real norm;
    norm = 0.0;
    for (int k = 0; k < 4; k++) begin
      v[k] = gauss();
      norm += v[k] * v[k];
    end
    norm = $sqrt(norm);
    m_re[0][0] = v[0] / norm;
    m_im[0][0] = v[1] / norm;
    m_re[0][1] = v[2] / norm;
    m_im[0][1] = v[3] / norm;
    m_re[1][0] = -m_re[0][1];
    m_im[1][0] = m_im[0][1];
    m_re[1][1] = m_re[0][0];
    m_im[1][1] = -m_im[0][0];
  endtask

  // channel at a cycle, J0 times a rotation between the rows
  task automatic jones_at(input int t, output real m_re[2][2], output real m_im[2][2]);
    real phi;
    real c;
    real s;
    phi = rate * real'(t - rot_start);
    c   = $cos(phi);
    s   = $sin(phi);
    for (int r = 0; r < 2; r++) begin
      m_re[r][0] = j0_re[r][0] * c + j0_re[r][1] * s;
      m_im[r][0] = j0_im[r][0] * c + j0_im[r][1] * s;
      m_re[r][1] = -j0_re[r][0] * s + j0_re[r][1] * c;
      m_im[r][1] = -j0_im[r][0] * s + j0_im[r][1] * c;
    end
  endtask

  // controls as the unit reads them, by field name
  // The simulator leaves a cast of a packed struct or interface member
  // unsigned in some of these expressions, so the sign is taken through a
  // signed variable.
  function automatic int signed16(input logic [15:0] v);
    logic signed [15:0] s;
    s = v;
    return int'(s);
  endfunction

  task automatic log_precomp();
    for (int k = 0; k < NTAPS; k++) begin
      $fwrite(log_file, " %0d %0d", signed16(cfg.cfg.precomp[k][0]), signed16(cfg.cfg.precomp[k][1]
              ));
    end
    $fwrite(log_file, "\n");
  endtask

  task automatic log_controls(input int fmt);
    $fwrite(log_file, "reg %0d fmt %0d", cycle, fmt);
    $fwrite(log_file, " dd_enable %0d reseed_enable %0d", int'(cfg.cfg.dd_enable),
            int'(cfg.cfg.reseed_enable));
    $fwrite(log_file, " cma_shift %0d dd_shift %0d", int'(cfg.cfg.cma_shift),
            int'(cfg.cfg.dd_shift));
    $fwrite(log_file, " cma_fast_shift %0d cma_fast_cycles %0d", int'(cfg.cfg.cma_fast_shift),
            int'(cfg.cfg.cma_fast_cycles));
    $fwrite(log_file, " rde_shift %0d dd16_shift %0d rde_cycles %0d", int'(cfg.cfg.rde_shift),
            int'(cfg.cfg.dd16_shift), int'(cfg.cfg.rde_cycles));
    $fwrite(log_file, "\n");
  endtask

  function automatic int marked(int marks[MARKS], int n, int offset);
    for (int k = 0; k < MARKS; k++) begin
      if (marks[k] >= 0 && n == marks[k] + offset) return 1;
    end
    return 0;
  endfunction

  // lanes that the half-symbol decision takes from a replay output
  function automatic int decision_lane(int snap, int l);
    return snap == 0 ? l >= 3 : l <= P - 5;
  endfunction

  // replay outputs: QPSK points whose radius spread marks the better half
  task automatic make_replay(input int mode, output int rr[4][2][P], output int ri[4][2][P]);
    real spread;
    real a;
    int  good;
    good = (mode == 4) ? 0 : 1;
    for (int k = 0; k < 4; k++) begin
      for (int r = 0; r < 2; r++) begin
        for (int l = 0; l < P; l++) begin
          spread = ((k >= 2) == (good == 1)) ? 0.08 : 0.35;
          if (mode == 2 && k >= 2) begin
            rr[k][r][l] = rr[k-2][r][l];
            ri[k][r][l] = ri[k-2][r][l];
            continue;
          end
          a = 1.0 + spread * (2.0 * real'($urandom_range(0, 1000)) / 1000.0 - 1.0);
          if (mode == 3 && !decision_lane(k % 2, l)) a = (k >= 2) ? 5.6 : 1.0;
          rr[k][r][l] = clip(a * (($urandom_range(0, 1) != 0) ? QPSK : -QPSK), 2047);
          ri[k][r][l] = clip(a * (($urandom_range(0, 1) != 0) ? QPSK : -QPSK), 2047);
        end
      end
    end
  endtask

  // channel of a burst and its seed matrix, M = J^H for J in SU(2), drawn
  // before the full seed or the handover, whichever comes first
  task automatic draw_burst(input int b, output real jr[2][2], output real ji[2][2],
                            output real sr[2][2], output real si[2][2]);
    random_su2(jr, ji);
    sr[0][0] = jr[0][0];
    si[0][0] = -ji[0][0];
    sr[0][1] = -jr[0][1];
    si[0][1] = -ji[0][1];
    if (plan[b].seed == 1) begin
      // tilt: rotate a = a cos + b sin, b = b cos - a sin
      automatic real c = $cos(plan[b].tilt);
      automatic real s = $sin(plan[b].tilt);
      automatic real ar = sr[0][0];
      automatic real ai = si[0][0];
      sr[0][0] = ar * c + sr[0][1] * s;
      si[0][0] = ai * c + si[0][1] * s;
      sr[0][1] = sr[0][1] * c - ar * s;
      si[0][1] = si[0][1] * c - ai * s;
    end else if (plan[b].seed == 3) begin
      random_su2(sr, si);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Plan by build size
  // ---------------------------------------------------------------------------
  initial begin
    int t;
    int guard_gap;
    int win_extra;
    win_extra = (32 + P - 1) / P;
    guard_gap = 32 + 9;
    nburst = 0;
    t = 20;

    // back-to-back seeds, random pre-compensation, stale errors injected
    for (int k = 0; k < 4; k++) begin
      plan[nburst] = make_burst("seed", t, 48, (k == 2) ? 2 : 3, 0.0, 4, 1);
      plan[nburst].precomp_random = 1;
      // at P = 8 the first decision-directed steps land around the next seed load
      plan[nburst].err_delay = 25;
      t += 48 + win_extra + guard_gap - 9;
      nburst++;
    end
    t += 100;

    // CMA from a tilted seed over a whole burst
    plan[nburst] = make_burst("cma_seed", t, 400, 1, 0.25, 0, 0);
    t += 400 + win_extra + guard_gap + 40;
    nburst++;

    // CMA from the identity
    plan[nburst] = make_burst("cma_identity", t, 1200, 2, 0.0, 0, 0);
    t += 1200 + win_extra + guard_gap + 40;
    nburst++;

    // CMA then decision-directed, and one without any error returned
    plan[nburst] = make_burst("dd_switch", t, 300, 1, 0.2, 1, 1);
    t += 300 + win_extra + guard_gap + 40;
    nburst++;
    // reset while the errors of the previous burst are still in flight
    plan[nburst] = make_burst("dd_silent", t, 100, 1, 0.2, 0, 1);
    plan[nburst].reset_before = 1;
    t += 100 + win_extra + guard_gap + 40;
    nburst++;

    // reset step sizes, largest loop delay, 1 Mrad/s on the sphere
    plan[nburst] = make_burst("track", t, 1500, 0, 0.0, 1, 1);
    plan[nburst].rate = 1.25e-3;
    t += 1500 + win_extra + guard_gap + 40;
    nburst++;

    // smallest allowed CMA step
    plan[nburst] = make_burst("cma_fast", t, 600, 1, 0.25, 0, 0);
    plan[nburst].cma_shift = 7;
    t += 600 + win_extra + guard_gap + 40;
    nburst++;

    // singular and divergent taps, re-seed on and off
    plan[nburst] = make_burst("singular", t, 400, 0, 0.0, 2, 1);
    plan[nburst].reseed_enable = 1;
    plan[nburst].estimate = 1;
    t += 400 + win_extra + guard_gap + 40;
    nburst++;
    plan[nburst] = make_burst("singular_off", t, 300, 0, 0.0, 2, 1);
    t += 300 + win_extra + guard_gap + 40;
    nburst++;
    plan[nburst] = make_burst("diverge", t, 300, 0, 0.0, 3, 1);
    plan[nburst].reseed_enable = 1;
    t += 300 + win_extra + guard_gap + 40;
    nburst++;

    // half-symbol trials, each while the errors of the burst before are in flight
    plan[nburst] = make_burst("pre_trial", t, 100, 0, 0.0, 1, 1);
    t += 100 + win_extra + guard_gap;
    nburst++;
    plan[nburst] = make_burst("trial_plus", t, 100, 1, 0.1, 1, 1);
    plan[nburst].trial = 1;
    plan[nburst].trial_h = 1;
    plan[nburst].trial_lead = 7;
    t += 100 + win_extra + guard_gap;
    nburst++;
    plan[nburst] = make_burst("trial_tie", t, 100, 1, 0.1, 1, 1);
    plan[nburst].trial = 2;
    plan[nburst].trial_h = -1;
    t += 100 + win_extra + guard_gap;
    nburst++;
    plan[nburst] = make_burst("trial_lanes", t, 100, 1, 0.1, 1, 1);
    plan[nburst].trial = 3;
    plan[nburst].trial_h = -1;
    plan[nburst].trial_weak = 1;
    plan[nburst].trial_lead = 9;
    t += 100 + win_extra + guard_gap;
    nburst++;
    plan[nburst] = make_burst("trial_zero", t, 100, 1, 0.1, 4, 1);
    plan[nburst].trial = 4;
    plan[nburst].trial_h = 1;
    plan[nburst].trial_lead = 7;
    t += 100 + win_extra + guard_gap + 40;
    nburst++;

    // fast CMA steps over the first window cycles
    plan[nburst] = make_burst("cma_sched", t, 300, 1, 0.25, 0, 0);
    plan[nburst].fast_shift = 5;
    plan[nburst].fast_cycles = 8;
    t += 300 + win_extra + guard_gap + 40;
    nburst++;

    // re-seed in a burst that runs at a half-symbol shift
    plan[nburst] = make_burst("reseed_shift", t, 400, 0, 0.0, 2, 1);
    plan[nburst].trial = 1;
    plan[nburst].trial_h = 1;
    plan[nburst].trial_lead = 9;
    plan[nburst].reseed_enable = 1;
    plan[nburst].estimate = 1;
    plan[nburst].fast_shift = 6;
    plan[nburst].fast_cycles = 4;
    t += 400 + win_extra + guard_gap + 40;
    nburst++;

    // 16QAM hand-offs, stale errors across both, then a burst right behind
    plan[nburst] = make_burst("qam_handoff", t, 300, 1, 0.2, 5, 1);
    plan[nburst].fmt = 1;
    plan[nburst].rde_shift = 8;
    t += 300 + win_extra + guard_gap;
    nburst++;
    plan[nburst] = make_burst("qam_gap", t, 300, 1, 0.2, 6, 1);
    plan[nburst].fmt = 1;
    plan[nburst].rde_shift = 7;
    plan[nburst].dd16_shift = 10;
    plan[nburst].rde_cycles = 20;
    t += 300 + win_extra + guard_gap + 40;
    nburst++;

    // radius-directed to the burst end
    plan[nburst] = make_burst("qam_rde_only", t, 400, 1, 0.25, 5, 0);
    plan[nburst].fmt = 1;
    t += 400 + win_extra + guard_gap;
    nburst++;

    // a QPSK burst right behind a 16QAM one takes errors from window cycle 32
    plan[nburst] = make_burst("qpsk_after_qam", t, 200, 1, 0.2, 1, 1);
    t += 200 + win_extra + guard_gap + 40;
    nburst++;

    // 16QAM re-seed mid-payload, then one whose new gate lies past the burst end
    plan[nburst] = make_burst("qam_reseed", t, 400, 1, 0.2, 7, 1);
    plan[nburst].fmt = 1;
    plan[nburst].rde_shift = 9;
    plan[nburst].dd16_shift = 10;
    plan[nburst].rde_cycles = 16;
    plan[nburst].reseed_enable = 1;
    plan[nburst].estimate = 1;
    t += 400 + win_extra + guard_gap + 40;
    nburst++;
    plan[nburst] = make_burst("qam_reseed_long", t, QAM_LONG_LENGTH, 1, 0.2, 7, 1);
    plan[nburst].fmt = 1;
    plan[nburst].rde_shift = 9;
    plan[nburst].dd16_shift = 10;
    plan[nburst].rde_cycles = QAM_LONG_RDE;
    plan[nburst].reseed_enable = 1;
    plan[nburst].estimate = 1;
    t += QAM_LONG_LENGTH + win_extra + guard_gap + 40;
    nburst++;

    // every switch point with stale cycles, forced re-seeds in the later phases
    plan[nburst] = make_burst("qpsk_marks", t, 300, 1, 0.2, 1, 1);
    plan[nburst].fast_shift = 5;
    plan[nburst].fast_cycles = 12;
    plan[nburst].reseed_enable = 1;
    plan[nburst].estimate = 1;
    plan[nburst].reseed_at[0] = 100;
    plan[nburst].stale_at[0] = 12;
    plan[nburst].stale_at[1] = T_PAYLOAD;
    t += 300 + win_extra + guard_gap + 40;
    nburst++;
    plan[nburst] = make_burst("qam_marks", t, 400, 1, 0.2, 1, 1);
    plan[nburst].fmt = 1;
    plan[nburst].fast_shift = 6;
    plan[nburst].fast_cycles = 8;
    plan[nburst].rde_shift = 9;
    plan[nburst].dd16_shift = 10;
    plan[nburst].rde_cycles = 60;
    plan[nburst].reseed_enable = 1;
    plan[nburst].estimate = 1;
    plan[nburst].reseed_at[0] = 60;
    plan[nburst].reseed_at[1] = 200;
    plan[nburst].stale_at[0] = 8;
    plan[nburst].stale_at[1] = T_PAYLOAD;
    t += 400 + win_extra + guard_gap + 40;
    nburst++;

    // QPSK ahead of the 16QAM schedule cases, 16QAM controls at their extremes
    plan[nburst] = make_burst("qpsk_before_16", t, 200, 1, 0.2, 1, 1);
    plan[nburst].fast_shift = 6;
    plan[nburst].fast_cycles = 8;
    plan[nburst].rde_shift = 0;
    plan[nburst].dd16_shift = 0;
    plan[nburst].rde_cycles = 255;
    plan[nburst].stale_at[0] = 8;
    plan[nburst].stale_at[1] = T_PAYLOAD;
    t += 200 + win_extra + guard_gap + 40;
    nburst++;

    // largest fields, hand-off at the last rde_cycles
    plan[nburst] = make_burst("qam_max", t, 400, 1, 0.2, 1, 1);
    plan[nburst].fmt = 1;
    plan[nburst].cma_shift = 15;
    plan[nburst].fast_shift = 15;
    plan[nburst].fast_cycles = 15;
    plan[nburst].rde_shift = 15;
    plan[nburst].dd16_shift = 15;
    plan[nburst].rde_cycles = 255;
    plan[nburst].stale_at[0] = 15;
    plan[nburst].stale_at[1] = T_PAYLOAD;
    t += 400 + win_extra + guard_gap + 40;
    nburst++;

    // smallest fields, errors taken from window cycle 32
    plan[nburst] = make_burst("qam_min", t, 120, 1, 0.2, 1, 1);
    plan[nburst].fmt = 1;
    plan[nburst].cma_shift = 1;
    plan[nburst].fast_shift = 0;
    plan[nburst].fast_cycles = 1;
    plan[nburst].rde_shift = 0;
    plan[nburst].dd16_shift = 0;
    plan[nburst].rde_cycles = 0;
    plan[nburst].stale_at[0] = 1;
    plan[nburst].stale_at[1] = T_PAYLOAD;
    t += 120 + win_extra + guard_gap + 40;
    nburst++;

    // no fast cycles, re-seed in the 16QAM decision-directed phase
    plan[nburst] = make_burst("qam_nofast", t, 350, 1, 0.2, 1, 1);
    plan[nburst].fmt = 1;
    plan[nburst].cma_shift = 7;
    plan[nburst].fast_shift = 5;
    plan[nburst].fast_cycles = 0;
    plan[nburst].rde_shift = 9;
    plan[nburst].dd16_shift = 10;
    plan[nburst].rde_cycles = 40;
    plan[nburst].reseed_enable = 1;
    plan[nburst].estimate = 1;
    plan[nburst].reseed_at[0] = 150;
    plan[nburst].stale_at[0] = T_PAYLOAD;
    t += 350 + win_extra + guard_gap;
    nburst++;

    // 16QAM at the reset controls of both registers, 1 Mrad/s on the sphere
    plan[nburst] = make_burst("track16", t, 1500, 0, 0.0, 1, 1);
    plan[nburst].fmt = 1;
    plan[nburst].rate = 1.25e-3;
    plan[nburst].cma_shift = 7;
    plan[nburst].fast_shift = 6;
    plan[nburst].fast_cycles = 8;
    t += 1500 + win_extra + guard_gap + 40;
    nburst++;

    // PDL step scale: CMA through a QPSK payload at 3 dB, 16QAM above the
    // 4 dB limit, a negative estimate, and 1.5 dB under rotation
    plan[nburst] = make_burst("pdl_cma", t, 300, 1, 0.2, 0, 0);
    plan[nburst].cma_shift = 7;
    plan[nburst].fast_shift = 6;
    plan[nburst].fast_cycles = 8;
    plan[nburst].pdl = 768;
    t += 300 + win_extra + guard_gap + 40;
    nburst++;
    plan[nburst] = make_burst("pdl_qam", t, 300, 1, 0.2, 5, 1);
    plan[nburst].fmt = 1;
    plan[nburst].pdl = 1200;
    plan[nburst].stale_at[0] = T_PAYLOAD;
    t += 300 + win_extra + guard_gap + 40;
    nburst++;
    plan[nburst] = make_burst("pdl_negative", t, 200, 1, 0.2, 1, 1);
    plan[nburst].pdl = -300;
    t += 200 + win_extra + guard_gap + 40;
    nburst++;
    plan[nburst] = make_burst("pdl_track", t, 800, 0, 0.0, 1, 1);
    plan[nburst].rate = 1.25e-3;
    plan[nburst].pdl = 400;
    t += 800 + win_extra + guard_gap + 40;
    nburst++;

    // verdicts stop at the first truncated cycle, a re-seed started before it
    // is completed
    for (int k = 0; k < 2; k++) begin
      plan[nburst] = make_burst(k == 0 ? "trunc_stop" : "trunc_late", t, 300, 1, 0.2, 1, 1);
      plan[nburst].reseed_enable = 1;
      plan[nburst].estimate = 1;
      plan[nburst].trunc_at = 150;
      plan[nburst].reseed_at[0] = (k == 0) ? 152 : 130;
      t += 300 + win_extra + guard_gap + 40;
      nburst++;
    end

    // QPSK right behind a 16QAM burst
    plan[nburst] = make_burst("qpsk_after_16", t, 200, 1, 0.2, 1, 1);
    plan[nburst].fast_shift = 5;
    plan[nburst].fast_cycles = 4;
    plan[nburst].stale_at[0] = 4;
    plan[nburst].stale_at[1] = T_PAYLOAD;
    t += 200 + win_extra + guard_gap + 40;
    nburst++;
  end

  // ---------------------------------------------------------------------------
  // Stimulus, equalizer model and error path, one pass per cycle
  // ---------------------------------------------------------------------------
  initial begin
    string log_path;
    int    active_burst;
    int    window_cycle;
    int    window_length;
    int    epoch_live;
    int    reseed_seen;
    int    reseed_count;
    int    reseed_cycle;
    int    last_eq_cycle;
    int    gap_from;
    int    stale_cycle;
    int    pulse_until;
    real   m_re          [    2][    2];
    real   m_im          [    2][    2];
    real   s_re          [    2][    2];
    real   s_im          [    2][    2];
    int    prev_re       [NFILT][NTAPS];
    int    prev_im       [NFILT][NTAPS];
    int    prev_epoch;
    int    prev_dd;
    int    end_cycle;
    int    slot;
    int    changed;
    int    trial_base;
    int    trial_burst;
    int    pending_shift;
    int    pending_valid;
    int    pending_until;
    int    window_shift;
    int    stage_shift;
    real   next_re       [    2][    2];
    real   next_im       [    2][    2];
    int    replay_re     [    4][    2] [P];
    int    replay_im     [    4][    2] [P];

    if (!$value$plusargs("log=%s", log_path)) log_path = "tap_update.log";
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    void'($urandom(seed_value));
    log_file = $fopen(log_path, "w");

    cfg.cfg  = '0;
    for (int k = 0; k < NTAPS; k++) cfg.cfg.precomp[k] = '0;
    cfg.cfg.precomp[4][0] = 16'sd8192;
    cfg.cfg.cma_shift     = 4'd8;
    cfg.cfg.dd_shift      = 4'd9;
    cfg.cfg.singular_min  = 16'h1000;
    cfg.cfg.diverge_max   = 16'hC000;
    cfg.cfg.trial_enable  = 1'b1;
    cfg.cfg.rde_shift     = 4'd9;
    cfg.cfg.dd16_shift    = 4'd9;
    cfg.cfg.rde_cycles    = 8'd8;
    hov.valid             = 1'b0;
    hov.sb                = '0;
    hov.acq               = '0;
    in_smp.valid          = 1'b0;
    in_smp.sb             = '0;
    eq.valid              = 1'b0;
    eq.sb                 = '0;
    err.valid             = 1'b0;
    reseed.valid          = 1'b0;
    for (int k = 0; k < RING; k++) begin
      eq_valid_q[k]  = 0;
      err_valid_q[k] = 0;
    end
    for (int k = 0; k < HIST; k++) begin
      in_active[k] = 0;
      in_sb[k]     = '0;
      for (int r = 0; r < 2; r++) begin
        for (int s = 0; s < NS; s++) begin
          x_re[k][r][s] = 0;
          x_im[k][r][s] = 0;
        end
      end
    end
    random_su2(j0_re, j0_im);
    rate             = 0.0;
    rot_start        = 0;
    active_burst     = -1;
    window_cycle     = 0;
    epoch_live       = 0;
    trial_base       = -100;
    trial_burst      = 0;
    pending_shift    = 0;
    pending_valid    = 0;
    pending_until    = 0;
    window_shift     = 0;
    trial.prepare = 1'b0;
    trial.offset = '0;
    trial.offset_valid = 1'b0;

    trial.start      = 1'b0;
    trial.pmd_tau    = '0;
    trial.pmd_p1     = '0;
    trial.pmd_p2     = '0;
    trial.pmd_p3     = '0;
    trial.pmd_weak   = 1'b0;
    trial.seed_valid = 1'b0;
    trial.a_re       = '0;
    trial.a_im       = '0;
    trial.b_re       = '0;
    trial.b_im       = '0;
    trial.confident  = 1'b0;
    prev_epoch       = -1;
    prev_dd          = 0;
    window_length    = 0;
    reseed_seen      = 0;
    reseed_count     = 0;
    reseed_cycle     = 0;
    last_eq_cycle    = 0;
    gap_from         = T_PAYLOAD + 16;
    stale_cycle      = T_PAYLOAD + 12;
    pulse_until      = -1;
    for (int pol = 0; pol < 2; pol++) begin
      sym_re[pol][P] = QPSK;
      sym_im[pol][P] = QPSK;
    end
    end_cycle = plan[nburst-1].hov_cycle + plan[nburst-1].length + 120;

    repeat (4) @(negedge clk);
    rst = 1'b0;

    while (cycle < end_cycle) begin
      @(negedge clk);
      cycle = cycle + 1;
      slot  = cycle % RING;

      // taps seen in this cycle, and the hold rule
      for (int f = 0; f < NFILT; f++) begin
        for (int k = 0; k < NTAPS; k++) begin
          tap_re[slot][f][k] = signed16(taps.re[f][k]);
          tap_im[slot][f][k] = signed16(taps.im[f][k]);
        end
      end
      tap_epoch[slot] = int'(taps.epoch);
      if (taps.load) begin
        $fwrite(log_file, "load %0d %0d %0d", cycle, tap_epoch[slot], int'(evt.tap_reseed));
        for (int f = 0; f < NFILT; f++)
        for (int k = 0; k < NTAPS; k++) $fwrite(log_file, " %0d", tap_re[slot][f][k]);
        for (int f = 0; f < NFILT; f++)
        for (int k = 0; k < NTAPS; k++) $fwrite(log_file, " %0d", tap_im[slot][f][k]);
        $fwrite(log_file, "\n");
      end else if (prev_epoch >= 0) begin
        changed = 0;
        for (int f = 0; f < NFILT; f++) begin
          for (int k = 0; k < NTAPS; k++) begin
            if (tap_re[slot][f][k] != prev_re[f][k] || tap_im[slot][f][k] != prev_im[f][k])
              changed = 1;
          end
        end
        if (changed || tap_epoch[slot] != prev_epoch) $fwrite(log_file, "hold %0d\n", cycle);
      end
      if (evt.tap_reseed && !taps.load) $fwrite(log_file, "reseed_alone %0d\n", cycle);
      reseed_seen = int'(taps.load && evt.tap_reseed);
      if (int'(evt.tap_dd) != prev_dd)
        $fwrite(log_file, "tapdd %0d %0d\n", cycle, int'(evt.tap_dd));
      prev_dd = int'(evt.tap_dd);
      if (taps.load || prev_epoch >= 0) begin
        prev_re    = tap_re[slot];
        prev_im    = tap_im[slot];
        prev_epoch = tap_epoch[slot];
      end

      // reset between bursts, then errors of epoch 0 before any handover
      for (int b = 0; b < nburst; b++) begin
        if (plan[b].reset_before && cycle == plan[b].hov_cycle - 30) begin
          rst = 1'b1;
          prev_epoch = -1;
          pending_valid = 0;
          window_shift = 0;
          $fwrite(log_file, "reset %0d\n", cycle);
        end
        if (plan[b].reset_before && cycle == plan[b].hov_cycle - 27) rst = 1'b0;
        if (plan[b].reset_before && cycle > plan[b].hov_cycle - 27 &&
            cycle < plan[b].hov_cycle - 17) begin
          err_valid_q[slot] = 1;
          err_epoch_q[slot] = 0;
          err_cycle_q[slot] = 40;
          for (int g = 0; g < NG; g++) begin
            for (int r = 0; r < 2; r++) begin
              err_re_q[slot][r][g] = 1000;
              err_im_q[slot][r][g] = 1000;
            end
          end
        end
      end

      // handover and burst start
      hov.valid        = 1'b0;
      reseed.valid     = 1'b0;
      trial.seed_valid = 1'b0;

      // half-symbol decision, pending for TRIAL_HOLD cycles including this one
      if (pending_valid && cycle > pending_until) pending_valid = 0;
      if (trial.decided) begin
        $fwrite(log_file, "decided %0d %0d\n", cycle, int'($signed(trial.shift)));
        pending_shift = int'($signed(trial.shift));
        pending_valid = 1;
        pending_until = cycle + TRIAL_HOLD - 1;
      end

      // trial start and full seed ahead of the handover, then the four replay
      // outputs
      trial.start = 1'b0;
      for (int b = 0; b < nburst; b++) begin
        if (plan[b].trial != 0 && cycle == plan[b].hov_cycle - plan[b].trial_lead - START_LEAD)
            begin
          trial_base     = cycle;
          trial_burst    = b;
          trial.start    = 1'b1;
          trial.pmd_tau  = PMD_TAU_W'(plan[b].trial_weak ? 96 : 0);
          trial.pmd_p1   = '0;
          trial.pmd_p2   = JONES_W'(16384);
          trial.pmd_p3   = '0;
          trial.pmd_weak = plan[b].trial_weak[0];
          $fwrite(log_file, "trialstart %0d %0d %0d %0d %0d %0d %0d %s", cycle,
                  int'(trial.pmd_tau), int'(trial.pmd_p1), int'(trial.pmd_p2), int'(trial.pmd_p3),
                  int'(trial.pmd_weak), plan[b].trial_h, plan[b].label);
          log_precomp();
          make_replay(plan[b].trial, replay_re, replay_im);
        end
        if (plan[b].trial != 0 && cycle == plan[b].hov_cycle - plan[b].trial_lead) begin
          draw_burst(b, next_re, next_im, s_re, s_im);
          trial.seed_valid = 1'b1;
          trial.a_re       = JONES_W'(int'(s_re[0][0] * 16384.0));
          trial.a_im       = JONES_W'(int'(s_im[0][0] * 16384.0));
          trial.b_re       = JONES_W'(int'(s_re[0][1] * 16384.0));
          trial.b_im       = JONES_W'(int'(s_im[0][1] * 16384.0));
          trial.confident  = plan[b].seed != 2;
          $fwrite(log_file, "trialseed %0d %0d %0d %0d %0d %0d %0d %s", cycle, int'(trial.a_re),
                  int'(trial.a_im), int'(trial.b_re), int'(trial.b_im), int'(trial.confident),
                  plan[b].trial_h, plan[b].label);
          log_precomp();
        end
      end
      for (int b = 0; b < nburst; b++) begin
        if (cycle == plan[b].hov_cycle) begin
          if (plan[b].trial == 0) draw_burst(b, next_re, next_im, s_re, s_im);
          j0_re                   = next_re;
          j0_im                   = next_im;
          rate                    = plan[b].rate;
          rot_start               = cycle + LAT_TIMING;
          epoch_live              = (epoch_live + 3) % 16;

          hov.valid               = 1'b1;
          hov.sb                  = '0;
          hov.sb.active           = 1'b1;
          hov.sb.first            = 1'b1;
          hov.sb.length           = LEN_W'(plan[b].length);
          hov.sb.epoch            = EPOCH_W'(epoch_live);
          hov.sb.fmt              = plan[b].fmt[0];
          hov.acq                 = '0;
          hov.acq.confident       = plan[b].seed != 2;
          hov.acq.a_re            = JONES_W'(int'(s_re[0][0] * 16384.0));
          hov.acq.a_im            = JONES_W'(int'(s_im[0][0] * 16384.0));
          hov.acq.b_re            = JONES_W'(int'(s_re[0][1] * 16384.0));
          hov.acq.b_im            = JONES_W'(int'(s_im[0][1] * 16384.0));
          hov.acq.pdl             = 16'(plan[b].pdl);

          // controls for the burst
          cfg.cfg.dd_enable       = plan[b].dd_enable[0];
          cfg.cfg.cma_shift       = 4'(plan[b].cma_shift);
          cfg.cfg.dd_shift        = 4'(plan[b].dd_shift);
          cfg.cfg.reseed_enable   = plan[b].reseed_enable[0];
          cfg.cfg.cma_fast_shift  = 4'(plan[b].fast_shift);
          cfg.cfg.cma_fast_cycles = 4'(plan[b].fast_cycles);
          cfg.cfg.rde_shift       = 4'(plan[b].rde_shift);
          cfg.cfg.dd16_shift      = 4'(plan[b].dd16_shift);
          cfg.cfg.rde_cycles      = 8'(plan[b].rde_cycles);
          for (int k = 0; k < NTAPS; k++) begin
            if (plan[b].precomp_random) begin
              // -32768 is left out, because the second seed row is one LSB off the
              // formula there by design
              cfg.cfg.precomp[k][0] = TAP_W'($urandom_range(0, 65535));
              cfg.cfg.precomp[k][1] = TAP_W'($urandom_range(0, 65535));
              if (cfg.cfg.precomp[k][0] == 16'h8000) cfg.cfg.precomp[k][0] = 16'h8001;
              if (cfg.cfg.precomp[k][1] == 16'h8000) cfg.cfg.precomp[k][1] = 16'h8001;
            end else begin
              cfg.cfg.precomp[k][0] = (k == 4) ? 16'sd8192 : 16'sd0;
              cfg.cfg.precomp[k][1] = '0;
            end
          end
          if (b == 0) begin
            cfg.cfg.precomp[0][0] = 16'sd32767;
            cfg.cfg.precomp[0][1] = 16'sd32767;
          end

          $fwrite(log_file, "hov %0d %0d %0d %0d %0d %0d %0d %s %0d %0d\n", cycle, epoch_live,
                  int'(hov.acq.a_re), int'(hov.acq.a_im), int'(hov.acq.b_re), int'(hov.acq.b_im),
                  int'(hov.acq.confident), plan[b].label, plan[b].length, signed16(hov.acq.pdl));
          $fwrite(log_file, "cfg %0d %0d %0d %0d %0d", cycle, plan[b].dd_enable, plan[b].cma_shift,
                  plan[b].dd_shift, plan[b].reseed_enable);
          log_precomp();
          log_controls(int'(hov.sb.fmt));
          $fwrite(log_file, "jones %0d %f %f %f %f %f %f %f %f %f\n", rot_start, j0_re[0][0],
                  j0_im[0][0], j0_re[0][1], j0_im[0][1], j0_re[1][0], j0_im[1][0], j0_re[1][1],
                  j0_im[1][1], rate);
        end
        if (cycle == plan[b].hov_cycle + LAT_TIMING) begin
          active_burst  = b;
          window_cycle  = 0;
          window_length = plan[b].length + (32 + P - 1) / P;
          reseed_count  = 0;
          gap_from      = T_PAYLOAD + plan[b].rde_cycles + 8;
          stale_cycle   = T_PAYLOAD + plan[b].rde_cycles + 4;
        end

        // a confident payload estimate for re-seeding, the true inverse
        // with its rows exchanged as a Stokes estimate of -n would give
        if (plan[b].estimate && cycle == plan[b].hov_cycle + 60) begin
          jones_at(cycle, m_re, m_im);
          reseed.valid     = 1'b1;
          reseed.epoch     = EPOCH_W'(epoch_live);
          reseed.cycle     = '0;
          reseed.confident = 1'b1;
          reseed.a_re      = JONES_W'(int'(m_re[0][1] * 16384.0));
          reseed.a_im      = JONES_W'(int'(-m_im[0][1] * 16384.0));
          reseed.b_re      = JONES_W'(int'(m_re[0][0] * 16384.0));
          reseed.b_im      = JONES_W'(int'(m_im[0][0] * 16384.0));
          $fwrite(log_file, "estimate %0d %0d %0d %0d %0d %0d\n", cycle, epoch_live,
                  int'(reseed.a_re), int'(reseed.a_im), int'(reseed.b_re), int'(reseed.b_im));
        end
      end

      // input cycle: symbols at even samples, midpoints at odd samples
      for (int k = 0; k < HIST - 1; k++) begin
        x_re[k] = x_re[k+1];
        x_im[k] = x_im[k+1];
        in_active[k] = in_active[k+1];
        in_sb[k] = in_sb[k+1];
      end
      jones_at(cycle, m_re, m_im);
      for (int pol = 0; pol < 2; pol++) begin
        sym_re[pol][0] = sym_re[pol][P];
        sym_im[pol][0] = sym_im[pol][P];
        for (int m = 1; m <= P; m++) begin
          if (active_burst >= 0 && plan[active_burst].fmt != 0 && window_cycle >= T_PAYLOAD &&
              window_cycle < window_length) begin
            sym_re[pol][m] = qam_random();
            sym_im[pol][m] = qam_random();
          end else begin
            sym_re[pol][m] = ($urandom_range(0, 1) != 0) ? QPSK : -QPSK;
            sym_im[pol][m] = ($urandom_range(0, 1) != 0) ? QPSK : -QPSK;
          end
        end
      end
      for (int m = 0; m < P; m++) begin
        for (int half = 0; half < 2; half++) begin
          real vr[2];
          real vi[2];
          for (int pol = 0; pol < 2; pol++) begin
            vr[pol] = half == 0 ? sym_re[pol][m] : 0.5 * (sym_re[pol][m] + sym_re[pol][m+1]);
            vi[pol] = half == 0 ? sym_im[pol][m] : 0.5 * (sym_im[pol][m] + sym_im[pol][m+1]);
          end
          for (int r = 0; r < 2; r++) begin
            automatic real yr = 0.0;
            automatic real yi = 0.0;
            for (int c = 0; c < 2; c++) begin
              yr += m_re[r][c] * vr[c] - m_im[r][c] * vi[c];
              yi += m_re[r][c] * vi[c] + m_im[r][c] * vr[c];
            end
            x_re[HIST-1][r][2*m+half] = clip(yr, 2047);
            x_im[HIST-1][r][2*m+half] = clip(yi, 2047);
          end
        end
      end
      // sideband, shift 0 outside the replay
      in_sb[HIST-1] = '0;
      in_active[HIST-1] = 0;
      if (active_burst >= 0 && window_cycle < window_length) begin
        in_active[HIST-1] = 1;
        in_sb[HIST-1].active = 1'b1;
        in_sb[HIST-1].first = window_cycle == 0;
        in_sb[HIST-1].last = window_cycle == window_length - 1;
        in_sb[HIST-1].cycle = CYC_W'(window_cycle);
        in_sb[HIST-1].length = LEN_W'(plan[active_burst].length);
        in_sb[HIST-1].epoch = EPOCH_W'(epoch_live);
        in_sb[HIST-1].trunc  = plan[active_burst].trunc_at >= 0 &&
            window_cycle >= plan[active_burst].trunc_at;
        window_cycle++;
      end else if (cycle >= trial_base + REPLAY_LEAD &&
                   cycle < trial_base + REPLAY_LEAD + TRIAL_CYCLES) begin
        automatic int k = cycle - trial_base - REPLAY_LEAD;
        in_sb[HIST-1].trial = 1'b1;
        in_sb[HIST-1].cycle = CYC_W'(k % 2);
        in_sb[HIST-1].shift = 2'(k < 2 ? 0 : plan[trial_burst].trial_h);
      end
      in_smp.valid = 1'b1;
      $fwrite(log_file, "x %0d %0d %0d", cycle, int'(in_sb[HIST-1].active),
              int'(in_sb[HIST-1].cycle));
      for (int r = 0; r < 2; r++) begin
        for (int s = 0; s < NS; s++) $fwrite(log_file, " %0d", x_re[HIST-1][r][s]);
        for (int s = 0; s < NS; s++) $fwrite(log_file, " %0d", x_im[HIST-1][r][s]);
      end
      $fwrite(log_file, "\n");
      in_smp.sb = in_sb[HIST-1];
      for (int s = 0; s < NS; s++) begin
        in_smp.x_re[s] = SMP_W'(x_re[HIST-1][0][s]);
        in_smp.x_im[s] = SMP_W'(x_im[HIST-1][0][s]);
        in_smp.y_re[s] = SMP_W'(x_re[HIST-1][1][s]);
        in_smp.y_im[s] = SMP_W'(x_im[HIST-1][1][s]);
      end

      // window stage: the input cycle of two cycles ago picks its shift now
      if (in_sb[1].trial) stage_shift = int'($signed(in_sb[1].shift));
      else if (in_sb[1].active && in_sb[1].first) begin
        window_shift  = pending_valid ? pending_shift : 0;
        pending_valid = 0;
        stage_shift   = window_shift;
      end else if (in_sb[1].active) stage_shift = window_shift;
      else stage_shift = 0;

      // equalizer model: the window stage cycle with the taps seen TAP_LEAD
      // cycles after it entered, out LAT_MIMO cycles after it entered
      begin
        int src_slot;
        int dst;
        src_slot = (cycle - 2 + TAP_LEAD) % RING;
        dst = (cycle - 2 + LAT_MIMO) % RING;
        eq_valid_q[dst] = 1;
        eq_sb_q[dst]    = in_sb[1];
        eq_sb_q[dst].epoch = EPOCH_W'(tap_epoch[src_slot]);
        eq_sb_q[dst].shift = 2'(stage_shift);
        for (int r = 0; r < 2; r++) begin
          for (int l = 0; l < P; l++) begin
            automatic real acc_re = 0.0;
            automatic real acc_im = 0.0;
            for (int c = 0; c < 2; c++) begin
              automatic int f = 2 * r + c;
              for (int k = 0; k < NTAPS; k++) begin
                automatic int s = 2 * l + 4 - k + stage_shift;
                int sr;
                int si;
                if (s < 0) begin
                  sr = x_re[0][c][s+NS];
                  si = x_im[0][c][s+NS];
                end else if (s >= NS) begin
                  sr = x_re[2][c][s-NS];
                  si = x_im[2][c][s-NS];
                end else begin
                  sr = x_re[1][c][s];
                  si = x_im[1][c][s];
                end
                acc_re += real'(tap_re[src_slot][f][k]) * sr - real'(tap_im[src_slot][f][k]) * si;
                acc_im += real'(tap_re[src_slot][f][k]) * si + real'(tap_im[src_slot][f][k]) * sr;
              end
            end
            eq_re_q[dst][r][l] = clip(acc_re / 8192.0, 2047);
            eq_im_q[dst][r][l] = clip(acc_im / 8192.0, 2047);
          end
        end
      end

      // equalizer output of this cycle
      eq.valid = eq_valid_q[slot] != 0;
      eq.sb    = eq_sb_q[slot];
      for (int l = 0; l < P; l++) begin
        eq.x_re[l] = SYM_W'(eq_re_q[slot][0][l]);
        eq.x_im[l] = SYM_W'(eq_im_q[slot][0][l]);
        eq.y_re[l] = SYM_W'(eq_re_q[slot][1][l]);
        eq.y_im[l] = SYM_W'(eq_im_q[slot][1][l]);
      end
      eq_valid_q[slot] = 0;
      if (cycle >= trial_base + REPLAY_LEAD + LAT_MIMO &&
          cycle < trial_base + REPLAY_LEAD + LAT_MIMO + TRIAL_CYCLES) begin
        automatic int k = cycle - trial_base - REPLAY_LEAD - LAT_MIMO;
        eq.valid    = 1'b1;
        eq.sb       = '0;
        eq.sb.trial = 1'b1;
        eq.sb.cycle = CYC_W'(k % 2);
        eq.sb.shift = 2'(k < 2 ? 0 : plan[trial_burst].trial_h);
        eq.sb.epoch = EPOCH_W'(tap_epoch[(cycle-LAT_MIMO+TAP_LEAD)%RING]);
        $fwrite(log_file, "replay %0d %0d %0d %0d", cycle, k % 2, int'($signed(eq.sb.shift)),
                int'(eq.sb.epoch));
        for (int l = 0; l < P; l++) begin
          eq.x_re[l] = SYM_W'(replay_re[k][0][l]);
          eq.x_im[l] = SYM_W'(replay_im[k][0][l]);
          eq.y_re[l] = SYM_W'(replay_re[k][1][l]);
          eq.y_im[l] = SYM_W'(replay_im[k][1][l]);
        end
        for (int r = 0; r < 2; r++) begin
          for (int l = 0; l < P; l++) $fwrite(log_file, " %0d", replay_re[k][r][l]);
          for (int l = 0; l < P; l++) $fwrite(log_file, " %0d", replay_im[k][r][l]);
        end
        $fwrite(log_file, "\n");
      end
      // an older epoch on the output right after a switch point, and a
      // short divergence threshold of 1 to force a re-seed at a chosen cycle
      if (cycle == pulse_until) begin
        cfg.cfg.diverge_max = 16'hC000;
        pulse_until = -1;
      end
      if (eq.valid && eq.sb.active && !eq.sb.trial && active_burst >= 0) begin
        if (marked(plan[active_burst].stale_at, int'(eq.sb.cycle), 1)) begin
          eq.sb.epoch = EPOCH_W'((int'(eq.sb.epoch) + 15) % 16);
          $fwrite(log_file, "stale_eq %0d\n", cycle);
        end
        if (marked(plan[active_burst].reseed_at, int'(eq.sb.cycle), 0)) begin
          cfg.cfg.diverge_max = 16'd1;
          pulse_until = cycle + PULSE_CYCLES;
          $fwrite(log_file, "pulse %0d %0d\n", cycle, pulse_until);
        end
      end
      if (eq.valid && eq.sb.active) begin
        $fwrite(log_file, "eq %0d %0d %0d %0d", cycle, int'(eq.sb.epoch), int'(eq.sb.cycle),
                int'(eq.sb.trunc));
        $fwrite(log_file, " %0d", int'($signed(eq.sb.shift)));
        for (int g = 0; g < NG; g++) begin
          $fwrite(log_file, " %0d %0d %0d %0d", int'($signed(eq.x_re[g*LANE_STEP])), int'($signed
                  (eq.x_im[g*LANE_STEP])), int'($signed(eq.y_re[g*LANE_STEP])), int'($signed
                  (eq.y_im[g*LANE_STEP])));
        end
        $fwrite(log_file, "\n");
        last_eq_cycle = int'(eq.sb.cycle);
      end

      // move the gaps and the stale error cycle behind the gate that a re-seed
      // sets, so the stale errors would pass the gate on their window cycle
      if (reseed_seen && active_burst >= 0 && plan[active_burst].err_mode == 7) begin
        automatic int base = (last_eq_cycle > T_PAYLOAD) ? last_eq_cycle : T_PAYLOAD;
        gap_from     = base + plan[active_burst].rde_cycles + 8;
        stale_cycle  = base + plan[active_burst].rde_cycles + 4;
        reseed_cycle = cycle;
        reseed_count++;
      end

      // error path, a behavioural carrier recovery on the payload. On the 16QAM
      // cases every sixteenth error after the hand-off is left out, so a cycle
      // with an equalizer source and no error shows that the radius-directed
      // source has stopped.
      if (eq.valid && eq.sb.active && !eq.sb.trunc && int'(eq.sb.cycle) >= T_PAYLOAD &&
          active_burst >= 0 && plan[active_burst].err_mode != 0 && !(plan[active_burst].err_mode == 6 &&
          int'(eq.sb.cycle) < T_PAYLOAD + plan[active_burst].rde_cycles) &&
          !(plan[active_burst].err_mode >= 5 && int'(eq.sb.cycle) % 16 == 5 &&
          int'(eq.sb.cycle) >= gap_from) && !(plan[active_burst].err_mode == 7 &&
          reseed_count > 0 && cycle - reseed_cycle < 7)) begin
        int dst;
        int mode;
        dst = (cycle + plan[active_burst].err_delay) % RING;
        mode = plan[active_burst].err_mode;
        err_valid_q[dst] = 1;
        err_epoch_q[dst] = int'(eq.sb.epoch);
        err_cycle_q[dst] = int'(eq.sb.cycle);
        for (int g = 0; g < NG; g++) begin
          automatic int l = g * LANE_STEP;
          for (int r = 0; r < 2; r++) begin
            automatic int yr = eq_re_q[slot][r][l];
            automatic int yi = eq_im_q[slot][r][l];
            if (mode == 3) begin
              // an error along the output itself makes the taps grow every step
              err_re_q[dst][r][g] = clip(2.0 * yr, 2047);
              err_im_q[dst][r][g] = clip(2.0 * yi, 2047);
            end else if ((mode == 2 || (mode == 7 && reseed_count == 0)) && r == 1) begin
              err_re_q[dst][r][g] = clip(real'(eq_re_q[slot][0][l] - yr), 2047);
              err_im_q[dst][r][g] = clip(real'(eq_im_q[slot][0][l] - yi), 2047);
            end else if (plan[active_burst].fmt != 0) begin
              err_re_q[dst][r][g] = qam_level(yr) - yr;
              err_im_q[dst][r][g] = qam_level(yi) - yi;
            end else begin
              err_re_q[dst][r][g] = sgn(yr) * QPSK - yr;
              err_im_q[dst][r][g] = sgn(yi) * QPSK - yi;
            end
          end
        end
      end

      // stale errors of an older epoch with large values, after each seed burst
      if (active_burst >= 0 && plan[active_burst].err_mode == 4 && window_cycle >= 1 &&
          window_cycle < 12 && !err_valid_q[slot]) begin
        err_valid_q[slot] = 1;
        err_epoch_q[slot] = (int'(taps.epoch) + 15) % 16;
        err_cycle_q[slot] = 40;
        for (int g = 0; g < NG; g++) begin
          for (int r = 0; r < 2; r++) begin
            err_re_q[slot][r][g] = 2000;
            err_im_q[slot][r][g] = -2000;
          end
        end
      end

      // stale errors named for the switch point, in free slots around it
      if (active_burst >= 0 && eq.valid && eq.sb.active && !err_valid_q[slot]) begin
        for (int d = -1; d <= 1; d++) begin
          if (marked(plan[active_burst].stale_at, int'(eq.sb.cycle), d)) begin
            err_valid_q[slot] = 1;
            err_epoch_q[slot] = (int'(taps.epoch) + 15) % 16;
            err_cycle_q[slot] = int'(eq.sb.cycle) - d;
            for (int g = 0; g < NG; g++) begin
              for (int r = 0; r < 2; r++) begin
                err_re_q[slot][r][g] = 1700;
                err_im_q[slot][r][g] = -900;
              end
            end
            $fwrite(log_file, "stale %0d\n", cycle);
          end
        end
      end

      // stale errors that would pass the window-cycle gate, until the burst's
      // own errors arrive
      if (active_burst >= 0 && plan[active_burst].err_mode >= 5 && window_cycle >= 20 &&
          !err_valid_q[slot] && eq.valid && eq.sb.active) begin
        err_valid_q[slot] = 1;
        err_epoch_q[slot] = (int'(taps.epoch) + 15) % 16;
        err_cycle_q[slot] = stale_cycle;
        for (int g = 0; g < NG; g++) begin
          for (int r = 0; r < 2; r++) begin
            err_re_q[slot][r][g] = -1500;
            err_im_q[slot][r][g] = 1500;
          end
        end
        $fwrite(log_file, "stale %0d\n", cycle);
      end

      err.valid = err_valid_q[slot] != 0;
      err.epoch = EPOCH_W'(err_epoch_q[slot]);
      err.cycle = CYC_W'(err_cycle_q[slot]);
      for (int g = 0; g < NG; g++) begin
        err.x_re[g] = SYM_W'(err_re_q[slot][0][g]);
        err.x_im[g] = SYM_W'(err_im_q[slot][0][g]);
        err.y_re[g] = SYM_W'(err_re_q[slot][1][g]);
        err.y_im[g] = SYM_W'(err_im_q[slot][1][g]);
      end
      if (err.valid) begin
        $fwrite(log_file, "err %0d %0d %0d", cycle, err_epoch_q[slot], err_cycle_q[slot]);
        for (int g = 0; g < NG; g++) begin
          $fwrite(log_file, " %0d %0d %0d %0d", err_re_q[slot][0][g], err_im_q[slot][0][g],
                  err_re_q[slot][1][g], err_im_q[slot][1][g]);
        end
        $fwrite(log_file, "\n");
      end
      err_valid_q[slot] = 0;
    end

    $fdisplay(log_file, "end %0d", cycle);
    $fclose(log_file);
    $finish;
  end

endmodule
