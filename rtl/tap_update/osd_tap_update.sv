// =============================================================================
// osd_tap_update.sv : butterfly tap seeding, adaptation and re-seeding
// =============================================================================

module osd_tap_update #(
    parameter int P = 64
) (
    input logic               clk,
    input logic               rst,
          osd_cfg_if.unit     cfg,
          osd_handover_if.snk hov,
          osd_samp_if.snk     in,
          osd_sym_if.snk      eq,
          osd_err_if.snk      err,
          osd_reseed_if.snk   reseed,
          osd_trial_if.tap    trial,
          osd_tap_if.src      taps,
          osd_evt_if.tap      evt
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NG = (P < 16) ? P : 16;
  localparam int LSTEP = P / NG;
  localparam int NSPAN = 2 * (NG - 1) * LSTEP + 9;
  localparam int WORD_W = 4 * NSPAN * 8;
  localparam int ACC_W = 24;  // tap accumulator, 1.0 = 2**21
  localparam int DELTA_W = 25;
  localparam int HOLD = 64;  // cycles without re-seed after a load
  localparam int HOLD_W = $clog2(HOLD + 1);

  // jobs of the seed engine
  localparam logic [1:0] JOB_TRIAL = 2'd0;
  localparam logic [1:0] JOB_FULL = 2'd1;
  localparam logic [1:0] JOB_HANDOVER = 2'd2;
  localparam logic [1:0] JOB_RESEED = 2'd3;

  typedef logic signed [JONES_W-1:0] jones_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef jones_t [1:0][1:0][1:0] matrix_t;  // [row][column][re, im]

  function automatic jones_t neg_sat(jones_t value);
    return (value == jones_t'(-(1 << (JONES_W - 1)))) ? jones_t'((1 << (JONES_W - 1)) - 1) : -value;
  endfunction

  // [[a, b], [-conj(b), conj(a)]]
  function automatic matrix_t seed_matrix(jones_t a_re, jones_t a_im, jones_t b_re, jones_t b_im);
    matrix_t m;
    m[0][0][0] = a_re;
    m[0][0][1] = a_im;
    m[0][1][0] = b_re;
    m[0][1][1] = b_im;
    m[1][0][0] = neg_sat(b_re);
    m[1][0][1] = b_im;
    m[1][1][0] = a_re;
    m[1][1][1] = neg_sat(a_im);
    return m;
  endfunction

  localparam jones_t ONE = jones_t'(1 << JONES_FRAC);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                                  live_q;
  logic                                  in_burst_q;
  logic                                  dd_mode_q;
  logic                                  burst_qam_q;
  logic                                  rde_stop_q;
  logic    [  CYC_W-1:0]                 eq_last_q;
  logic    [    CYC_W:0]                 dd16_base_q;
  logic    [EPOCH_W-1:0]                 epoch_q;
  logic    [ HOLD_W-1:0]                 hold_q;
  logic                                  load_q;
  logic                                  reseed_pulse_q;
  acc_t    [  NFILT-1:0][NTAPS-1:0][1:0] acc_q;

  // ---------------------------------------------------------------------------
  // Handover and payload estimates
  // ---------------------------------------------------------------------------
  logic                                  hov_valid_q;
  logic    [EPOCH_W-1:0]                 hov_epoch_q;
  logic                                  hov_fmt_q;
  logic                                  fmt_next_q;
  matrix_t                               hov_seed_q;
  matrix_t                               seed0_q;
  logic                                  rs_valid_q;
  logic    [EPOCH_W-1:0]                 rs_epoch_q;
  matrix_t                               rs_seed_q;
  logic                                  burst_known_q;
  logic    [EPOCH_W-1:0]                 burst_epoch_q;
  logic                                  est_valid_q;
  matrix_t                               est_seed_q;
  logic                                  next_valid_q;
  logic    [EPOCH_W-1:0]                 next_epoch_q;
  matrix_t                               next_seed_q;

  always_ff @(posedge clk) begin
    if (hov.acq.confident) begin
      hov_seed_q <= seed_matrix(hov.acq.a_re, hov.acq.a_im, hov.acq.b_re, hov.acq.b_im);
    end else begin
      hov_seed_q <= seed_matrix(ONE, '0, '0, '0);
    end
    hov_epoch_q <= hov.sb.epoch;
    hov_fmt_q   <= hov.sb.fmt;
    rs_seed_q   <= seed_matrix(reseed.a_re, reseed.a_im, reseed.b_re, reseed.b_im);
    rs_epoch_q  <= reseed.epoch;
    if (hov_valid_q) begin
      seed0_q    <= hov_seed_q;
      fmt_next_q <= hov_fmt_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hov_valid_q <= 1'b0;
      rs_valid_q  <= 1'b0;
    end else begin
      hov_valid_q <= hov.valid;
      rs_valid_q  <= reseed.valid && reseed.confident;
    end
  end

  // An estimate that names a burst not yet in the equalizer waits in the
  // next slot, because the live stream leads the equalizer by the delay line.
  logic [EPOCH_W-1:0] cur_epoch;
  logic               cur_known;

  assign cur_epoch = hov_valid_q ? hov_epoch_q : burst_epoch_q;
  assign cur_known = hov_valid_q || burst_known_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_known_q <= 1'b0;
      est_valid_q   <= 1'b0;
      next_valid_q  <= 1'b0;
    end else begin
      if (hov_valid_q) begin
        burst_known_q <= 1'b1;
        burst_epoch_q <= hov_epoch_q;
        if (next_valid_q && next_epoch_q == hov_epoch_q) begin
          est_valid_q  <= 1'b1;
          est_seed_q   <= next_seed_q;
          next_valid_q <= 1'b0;
        end else begin
          est_valid_q <= 1'b0;
        end
      end
      if (rs_valid_q) begin
        if (cur_known && rs_epoch_q == cur_epoch) begin
          est_valid_q <= 1'b1;
          est_seed_q  <= rs_seed_q;
        end else begin
          next_valid_q <= 1'b1;
          next_epoch_q <= rs_epoch_q;
          next_seed_q  <= rs_seed_q;
        end
      end
    end
  end

  // decision of u_trial below
  logic                                          decided;
  logic signed [    1:0]                         decided_shift;

  // ---------------------------------------------------------------------------
  // Gradient sources, decision-directed errors first
  // ---------------------------------------------------------------------------
  // A CMA source takes cma_fast_shift below window cycle cma_fast_cycles and
  // cma_shift from there on. On a 16QAM burst the radius-directed error
  // follows the preamble, and again each re-seed, until the next error source
  // is taken.
  logic        [   63:0]                         written;
  logic                                          eq_ok;
  logic                                          take_dd;
  logic                                          take_cma;
  logic                                          take_rde;
  logic        [CYC_W:0]                         dd16_first;
  logic        [    3:0]                         src_shift;
  logic        [    8:0]                         src_scale;
  logic        [    8:0]                         scale_q;
  logic        [    8:0]                         scale_cma_q;
  logic signed [    1:0][NG-1:0][1:0][SYM_W-1:0] src_y;
  logic signed [    1:0][NG-1:0][1:0][SYM_W-1:0] src_err;

  // One bit above CYC_W, so a late re-seed never wraps the bound.
  assign dd16_first = dd16_base_q + (CYC_W + 1)'(cfg.cfg.rde_cycles);

  assign eq_ok    = live_q && eq.valid && eq.sb.active && !eq.sb.trunc
                    && eq.sb.epoch == epoch_q && written[eq.sb.cycle[5:0]];
  assign take_dd  = live_q && err.valid && cfg.cfg.dd_enable && err.epoch == epoch_q
                    && written[err.cycle[5:0]]
                    && (!burst_qam_q || (CYC_W + 1)'(err.cycle) >= dd16_first);
  assign take_cma = eq_ok && !take_dd
                    && (eq.sb.cycle < CYC_W'(T_PAYLOAD) || (!burst_qam_q && !cfg.cfg.dd_enable));
  assign take_rde = eq_ok && !take_dd && burst_qam_q && eq.sb.cycle >= CYC_W'(T_PAYLOAD)
                    && !rde_stop_q;

  always_comb begin
    src_scale = scale_q;
    if (take_dd) begin
      src_shift = burst_qam_q ? cfg.cfg.dd16_shift : cfg.cfg.dd_shift;
    end else if (take_rde) begin
      src_shift = cfg.cfg.rde_shift;
    end else if (eq.sb.cycle < CYC_W'(cfg.cfg.cma_fast_cycles)) begin
      src_shift = cfg.cfg.cma_fast_shift;
    end else begin
      src_shift = cfg.cfg.cma_shift;
    end
    if (take_cma && eq.sb.cycle >= CYC_W'(T_PAYLOAD)) begin
      src_scale = scale_cma_q;
    end
    for (int g = 0; g < NG; g++) begin
      src_y[0][g][0]   = eq.x_re[g*LSTEP];
      src_y[0][g][1]   = eq.x_im[g*LSTEP];
      src_y[1][g][0]   = eq.y_re[g*LSTEP];
      src_y[1][g][1]   = eq.y_im[g*LSTEP];
      src_err[0][g][0] = err.x_re[g];
      src_err[0][g][1] = err.x_im[g];
      src_err[1][g][0] = err.y_re[g];
      src_err[1][g][1] = err.y_im[g];
    end
  end

  // ---------------------------------------------------------------------------
  // Input samples and gradient
  // ---------------------------------------------------------------------------
  logic                                                   rd_en;
  logic        [        5:0]                              rd_addr;
  logic        [ WORD_W-1:0]                              rd_data;
  logic                                                   delta_valid;
  logic                                                   delta_dd;
  logic        [EPOCH_W-1:0]                              delta_epoch;
  logic signed [  NFILT-1:0][NTAPS-1:0][1:0][DELTA_W-1:0] delta;
  logic        [  NFILT-1:0][NTAPS-1:0][1:0]              delta_over;
  logic        [  NFILT-1:0][NTAPS-1:0][1:0]              delta_under;

  osd_tap_regress #(
      .P(P)
  ) u_regress (
      .clk          (clk),
      .rst          (rst),
      .in_valid     (in.valid),
      .in_active    (in.sb.active),
      .in_first     (in.sb.first && !in.sb.trial),
      .in_cycle     (in.sb.cycle[5:0]),
      .decided      (decided),
      .decided_shift(decided_shift),
      .in_x_re      (in.x_re),
      .in_x_im      (in.x_im),
      .in_y_re      (in.y_re),
      .in_y_im      (in.y_im),
      .rd_en        (rd_en),
      .rd_addr      (rd_addr),
      .written      (written),
      .rd_data      (rd_data)
  );

  osd_tap_grad #(
      .P(P)
  ) u_grad (
      .clk        (clk),
      .rst        (rst),
      .src_valid  (take_dd || take_cma || take_rde),
      .src_dd     (take_dd),
      .src_rde    (take_rde),
      .src_epoch  (epoch_q),
      .src_addr   (take_dd ? err.cycle[5:0] : eq.sb.cycle[5:0]),
      .src_shift  (src_shift),
      .src_scale  (src_scale),
      .src_y      (src_y),
      .src_err    (src_err),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr),
      .rd_data    (rd_data),
      .delta_valid(delta_valid),
      .delta_dd   (delta_dd),
      .delta_epoch(delta_epoch),
      .delta      (delta),
      .delta_over (delta_over),
      .delta_under(delta_under)
  );

  // ---------------------------------------------------------------------------
  // Half-symbol decision
  // ---------------------------------------------------------------------------
  // Each half of the replay runs on its own trial load, so an output counts
  // only with the epoch of the load for its shift.
  logic                                             trial_load;
  logic        [EPOCH_W-1:0]                        trial_epoch_q;
  logic                                             trial_current;
  logic signed [        1:0][P-1:0][1:0][SYM_W-1:0] trial_y;

  always_ff @(posedge clk) begin
    if (trial_load) begin
      trial_epoch_q <= epoch_q + EPOCH_W'(1);
    end
  end

  assign trial_current = eq.sb.shift == '0 ? eq.sb.epoch == trial_epoch_q
                                           : eq.sb.epoch == trial_epoch_q + EPOCH_W'(1);

  always_comb begin
    for (int l = 0; l < P; l++) begin
      trial_y[0][l][0] = eq.x_re[l];
      trial_y[0][l][1] = eq.x_im[l];
      trial_y[1][l][0] = eq.y_re[l];
      trial_y[1][l][1] = eq.y_im[l];
    end
  end

  osd_tap_trial #(
      .P(P)
  ) u_trial (
      .clk        (clk),
      .rst        (rst),
      .clear      (trial_load),
      .eq_valid   (eq.valid),
      .eq_trial   (eq.sb.trial),
      .eq_current (trial_current),
      .eq_snapshot(eq.sb.cycle[0]),
      .eq_shift   (eq.sb.shift),
      .eq_y       (trial_y),
      .decided    (decided),
      .shift      (decided_shift)
  );

  // ---------------------------------------------------------------------------
  // Health checks and the last healthy response
  // ---------------------------------------------------------------------------
  // With every healthy result the DC response and the energy centre of each
  // path are kept. A re-seed matches its rows to the response and centres
  // each path where the healthy taps held it, so the burst's skew survives.
  logic signed [  NFILT-1:0][NTAPS-1:0][ 1:0][TAP_W-1:0] tap_now;
  logic                                                  chk_valid;
  logic        [EPOCH_W-1:0]                             chk_epoch;
  logic                                                  chk_singular;
  logic                                                  chk_diverge;
  logic                                                  chk_healthy;
  logic signed [  NFILT-1:0][      1:0][15:0]            chk_dc;
  logic signed [  NFILT-1:0][      2:0]                  chk_offset;
  logic signed [  NFILT-1:0][      1:0][15:0]            dc_healthy_q;
  logic signed [  NFILT-1:0][      2:0]                  offset_healthy_q;
  logic                                                  dc_valid_q;
  logic                                                  chk_current;
  matrix_t                                               src_now;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          tap_now[f][k][c] = acc_q[f][k][c][ACC_W-1-:TAP_W];
        end
      end
    end
  end

  assign src_now = est_valid_q ? est_seed_q : seed0_q;

  osd_tap_health u_health (
      .clk         (clk),
      .rst         (rst),
      .tap_valid   (live_q),
      .tap_epoch   (epoch_q),
      .taps        (tap_now),
      .singular_min(cfg.cfg.singular_min),
      .diverge_max (cfg.cfg.diverge_max),
      .chk_valid   (chk_valid),
      .chk_epoch   (chk_epoch),
      .chk_singular(chk_singular),
      .chk_diverge (chk_diverge),
      .chk_healthy (chk_healthy),
      .chk_dc      (chk_dc)
  );

  osd_tap_centre u_centre (
      .clk   (clk),
      .taps  (tap_now),
      .offset(chk_offset)
  );

  assign chk_current = chk_valid && chk_epoch == epoch_q && in_burst_q;

  // ---------------------------------------------------------------------------
  // Burst PMD and the seed's own path centres
  // ---------------------------------------------------------------------------
  // The burst keeps its principal state, DGD and half for its re-seeds. The
  // path centres of its seed, from the first check result of the handover
  // epoch, are the reference for the centres that the taps learn later.
  logic signed [          2:0][JONES_W-1:0] hov_state_q;
  logic        [PMD_TAU_W-1:0]              hov_tau_q;
  logic                                     hov_weak_q;
  logic signed [          2:0][JONES_W-1:0] burst_state_q;
  logic        [PMD_TAU_W-1:0]              burst_tau_q;
  logic                                     burst_filter_q;
  logic                                     burst_minus_q;
  logic signed [    NFILT-1:0][        2:0] seed_offset_q;
  logic                                     seed_offset_wait_q;
  logic                                     trial_on_q;

  always_ff @(posedge clk) begin
    hov_state_q <= {hov.acq.pmd_p3, hov.acq.pmd_p2, hov.acq.pmd_p1};
    hov_tau_q   <= hov.acq.pmd_tau;
    hov_weak_q  <= hov.acq.pmd_weak;
    if (hov_valid_q) begin
      burst_state_q <= hov_state_q;
      burst_tau_q   <= hov_tau_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Half of the handover
  // ---------------------------------------------------------------------------
  // The buffer is chosen HOV_SEED_LAT - 1 cycles after hov.valid, SEL_LEAD
  // cycles before window cycle 0 reaches the equalizer's window stage. A
  // decision is taken by the rule of the equalizer, pending for TRIAL_HOLD
  // cycles, so the buffer and the applied shift always agree.
  localparam int SEL_CYCLE = HOV_SEED_LAT - 1;
  localparam int SEL_LEAD = LAT_TIMING + 2 - SEL_CYCLE;
  localparam int DEC_AGE_MAX = TRIAL_HOLD - 2 - SEL_LEAD;
  localparam int AGE_W = $clog2(TRIAL_HOLD + 1);

  logic [SEL_CYCLE-1:0] hov_pipe_q;
  logic                 hov_select;
  logic                 dec_valid_q;
  logic                 dec_minus_q;
  logic [    AGE_W-1:0] dec_age_q;
  logic                 half_minus;

  assign hov_select = hov_pipe_q[SEL_CYCLE-1];
  assign half_minus = decided ? decided_shift != '0
                    : dec_valid_q && dec_minus_q && dec_age_q <= AGE_W'(DEC_AGE_MAX);

  always_ff @(posedge clk) begin
    if (rst) begin
      hov_pipe_q  <= '0;
      dec_valid_q <= 1'b0;
      dec_minus_q <= 1'b0;
      dec_age_q   <= '0;
    end else begin
      hov_pipe_q <= {hov_pipe_q[SEL_CYCLE-2:0], hov.valid};
      if (dec_age_q != '1) begin
        dec_age_q <= dec_age_q + AGE_W'(1);
      end
      if (decided) begin
        dec_valid_q <= 1'b1;
        dec_minus_q <= decided_shift != '0;
        dec_age_q   <= '0;
      end
      if (trial.start || hov_select) begin
        dec_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Re-seed trigger and matching
  // ---------------------------------------------------------------------------
  // The next burst's trial start, full-seed request or handover ends every
  // re-seed in progress, and a re-seed whose epoch has passed is not loaded.
  logic                           match_busy;
  logic                           match_done;
  matrix_t                        match_out;
  logic                           abort;
  logic                           trigger;
  logic signed [  NFILT-1:0][2:0] offset_q;
  logic        [EPOCH_W-1:0]      reseed_epoch_q;
  logic                           reseed_open_q;
  logic                           job_busy;

  assign abort = trial.start || trial.seed_valid || hov_valid_q;
  assign trigger = chk_current && (chk_singular || chk_diverge) && cfg.cfg.reseed_enable
                   && hold_q == '0 && !match_busy && !match_done && !job_busy && !abort;

  osd_tap_match u_match (
      .clk       (clk),
      .rst       (rst),
      .start     (trigger),
      .abort     (abort),
      .jones_in  (src_now),
      .dc_healthy(dc_healthy_q),
      .dc_valid  (dc_valid_q),
      .precomp   (cfg.cfg.precomp),
      .busy      (match_busy),
      .done      (match_done),
      .jones_out (match_out)
  );

  // path moves learned since the handover seed, limited to two taps
  always_ff @(posedge clk) begin
    if (trigger) begin
      reseed_epoch_q <= chk_epoch;
      for (int f = 0; f < NFILT; f++) begin
        logic signed [3:0] move;
        move = 4'($signed(offset_healthy_q[f])) - 4'($signed(seed_offset_q[f]));
        if (!dc_valid_q) begin
          offset_q[f] <= '0;
        end else if (move > 4'sd2) begin
          offset_q[f] <= 3'sd2;
        end else if (move < -4'sd2) begin
          offset_q[f] <= -3'sd2;
        end else begin
          offset_q[f] <= 3'(move);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Seed engine requests
  // ---------------------------------------------------------------------------
  // Trial, full seed and handover start a job whatever is in progress. A
  // re-seed only finds the engine idle.
  logic                                                     full_req_q;
  logic                                                     job_start;
  logic        [          1:0]                              job_kind;
  logic        [          1:0]                              job_kind_q;
  matrix_t                                                  job_jones;
  logic signed [          2:0][JONES_W-1:0]                 job_state;
  logic        [PMD_TAU_W-1:0]                              job_tau;
  logic                                                     job_filter;
  logic signed [    NFILT-1:0][        2:0]                 job_offset;
  logic                                                     job_ready;
  logic signed [    NFILT-1:0][  NTAPS-1:0][1:0][ACC_W-1:0] buf_plus;
  logic signed [    NFILT-1:0][  NTAPS-1:0][1:0][ACC_W-1:0] buf_minus;
  logic                                                     own_job;
  matrix_t                                                  trial_seed;

  assign own_job = hov_valid_q && !full_req_q;

  always_comb begin
    if (trial.confident) begin
      trial_seed = seed_matrix(trial.a_re, trial.a_im, trial.b_re, trial.b_im);
    end else begin
      trial_seed = seed_matrix(ONE, '0, '0, '0);
    end
  end

  always_comb begin
    job_start  = 1'b1;
    job_kind   = JOB_TRIAL;
    job_jones  = seed_matrix(ONE, '0, '0, '0);
    job_state  = {trial.pmd_p3, trial.pmd_p2, trial.pmd_p1};
    job_tau    = trial.pmd_tau;
    job_filter = !trial.pmd_weak;
    job_offset = '0;
    if (trial.start) begin
      job_kind = JOB_TRIAL;
    end else if (trial.seed_valid) begin
      job_kind   = JOB_FULL;
      job_jones  = trial_seed;
      job_filter = !trial.pmd_weak && trial_on_q;
    end else if (own_job) begin
      job_kind   = JOB_HANDOVER;
      job_jones  = hov_seed_q;
      job_state  = hov_state_q;
      job_tau    = hov_tau_q;
      job_filter = !hov_weak_q && trial_on_q;
    end else begin
      job_start  = match_done && !job_busy;
      job_kind   = JOB_RESEED;
      job_jones  = match_out;
      job_state  = burst_state_q;
      job_tau    = burst_tau_q;
      job_filter = burst_filter_q;
      job_offset = offset_q;
    end
  end

  osd_tap_seed #(
      .ACC_W(ACC_W)
  ) u_seed (
      .clk      (clk),
      .rst      (rst),
      .start    (job_start),
      .offset   (job_offset),
      .jones    (job_jones),
      .state    (job_state),
      .tau      (job_tau),
      .filter_on(job_filter),
      .precomp  (cfg.cfg.precomp),
      .prepare  (trial.prepare),
      .rot_freq (trial.offset),
      .rot_valid(trial.offset_valid),
      .rot_tau  (trial.pmd_tau),
      .rot_weak (trial.pmd_weak),
      .rot_keep (hov_select),
      .rot_kept (job_kind == JOB_RESEED),
      .busy     (job_busy),
      .ready    (job_ready),
      .plus     (buf_plus),
      .minus    (buf_minus)
  );

  always_ff @(posedge clk) begin
    if (job_start) begin
      job_kind_q <= job_kind;
    end
  end

  // ---------------------------------------------------------------------------
  // Seed loads
  // ---------------------------------------------------------------------------
  // The shift h load of the trial follows TRIAL_LOAD_GAP cycles after the
  // shift 0 load, whatever job the engine has started since.
  logic                      seed_load;
  logic                      reseed_load;
  logic                      handover_load;
  logic                      trial_minus_load;
  logic                      load_minus;
  logic [TRIAL_LOAD_GAP-1:0] trial_gap_q;

  assign trial_load = job_ready && job_kind_q == JOB_TRIAL;
  assign trial_minus_load = trial_gap_q[TRIAL_LOAD_GAP-1] && !trial_load;
  assign handover_load    = ((hov_select && full_req_q) || (job_ready && job_kind_q == JOB_HANDOVER))
                            && !trial_load && !trial_minus_load;
  assign reseed_load      = job_ready && job_kind_q == JOB_RESEED && reseed_epoch_q == epoch_q
                            && reseed_open_q && !trial_minus_load && !handover_load;
  assign seed_load = trial_load || trial_minus_load || handover_load || reseed_load;
  assign load_minus       = trial_minus_load || (handover_load && (full_req_q ? half_minus : burst_minus_q))
                            || (reseed_load && burst_minus_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      trial_gap_q        <= '0;
      full_req_q         <= 1'b0;
      trial_on_q         <= 1'b0;
      burst_filter_q     <= 1'b0;
      burst_minus_q      <= 1'b0;
      seed_offset_wait_q <= 1'b0;
    end else begin
      trial_gap_q <= {trial_gap_q[TRIAL_LOAD_GAP-2:0], trial_load};
      if (trial.start) begin
        trial_on_q <= 1'b1;
      end
      if (trial.seed_valid) begin
        full_req_q <= 1'b1;
      end

      // the half is fixed when the buffer is chosen, also for a late own job
      if (hov_select) begin
        burst_minus_q  <= half_minus;
        burst_filter_q <= trial_on_q && !hov_weak_q;
      end

      if (handover_load) begin
        full_req_q         <= 1'b0;
        trial_on_q         <= 1'b0;
        seed_offset_wait_q <= 1'b1;
      end

      if (seed_offset_wait_q && chk_valid && chk_epoch == epoch_q) begin
        seed_offset_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seed_offset_wait_q && chk_valid && chk_epoch == epoch_q) begin
      seed_offset_q <= chk_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Tap accumulators, seed load or gradient step
  // ---------------------------------------------------------------------------
  localparam logic signed [ACC_W+1:0] ACC_MAX = (ACC_W + 2)'((1 << (ACC_W - 1)) - 1);
  localparam logic signed [ACC_W+1:0] ACC_MIN = -(ACC_W + 2)'(1 << (ACC_W - 1));

  logic                               grad_write;
  acc_t   [NFILT-1:0][NTAPS-1:0][1:0] acc_step;
  delta_t [NFILT-1:0][NTAPS-1:0][1:0] delta_s;

  assign grad_write = delta_valid && delta_epoch == epoch_q && !seed_load;
  assign delta_s    = delta;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          logic signed [ACC_W+1:0] sum;
          sum = (ACC_W + 2)'(acc_q[f][k][c]) + (ACC_W + 2)'(delta_s[f][k][c]);
          if (delta_over[f][k][c]) begin
            acc_step[f][k][c] = ACC_MAX[ACC_W-1:0];
          end else if (delta_under[f][k][c]) begin
            acc_step[f][k][c] = ACC_MIN[ACC_W-1:0];
          end else if (sum > ACC_MAX) begin
            acc_step[f][k][c] = ACC_MAX[ACC_W-1:0];
          end else if (sum < ACC_MIN) begin
            acc_step[f][k][c] = ACC_MIN[ACC_W-1:0];
          end else begin
            acc_step[f][k][c] = sum[ACC_W-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seed_load) begin
      acc_q <= load_minus ? buf_minus : buf_plus;
    end else if (grad_write) begin
      acc_q <= acc_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch, burst and mode state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      live_q         <= 1'b0;
      in_burst_q     <= 1'b0;
      dd_mode_q      <= 1'b0;
      burst_qam_q    <= 1'b0;
      rde_stop_q     <= 1'b0;
      epoch_q        <= '0;
      hold_q         <= '0;
      load_q         <= 1'b0;
      reseed_pulse_q <= 1'b0;
      dc_valid_q     <= 1'b0;
      reseed_open_q  <= 1'b0;
    end else begin
      load_q         <= seed_load || grad_write;
      reseed_pulse_q <= reseed_load;

      if (hold_q != '0) begin
        hold_q <= hold_q - HOLD_W'(1);
      end

      // detection stops at the burst's end or its first truncated cycle
      if (eq.valid && eq.sb.active && (eq.sb.last || eq.sb.trunc)) begin
        in_burst_q <= 1'b0;
      end

      if (grad_write && delta_dd) begin
        dd_mode_q <= 1'b1;
      end

      if (take_dd) begin
        rde_stop_q <= 1'b1;
      end

      if (reseed_load) begin
        rde_stop_q <= 1'b0;
      end

      if (chk_current && chk_healthy && !match_busy) begin
        dc_valid_q <= 1'b1;
      end

      if (seed_load) begin
        epoch_q <= epoch_q + EPOCH_W'(1);
        hold_q  <= HOLD_W'(HOLD);
      end

      // A re-seed started before the truncation is still loaded. The window's
      // last cycle and the next burst's requests end it.
      if (eq.valid && eq.sb.active && eq.sb.last) begin
        reseed_open_q <= 1'b0;
      end

      if (trigger) begin
        reseed_open_q <= 1'b1;
      end

      if (abort) begin
        in_burst_q    <= 1'b0;
        reseed_open_q <= 1'b0;
      end

      if (handover_load) begin
        live_q      <= 1'b1;
        in_burst_q  <= 1'b1;
        dd_mode_q   <= 1'b0;
        burst_qam_q <= fmt_next_q;
        rde_stop_q  <= 1'b0;
        dc_valid_q  <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision-directed start after a re-seed
  // ---------------------------------------------------------------------------
  // The bound includes the equalizer cycle seen while taps.load shows the
  // re-seed, so it is registered one cycle after that load. No error of the
  // new epoch reaches the port in that cycle, so the old bound is never used.
  logic             eq_burst;
  logic [CYC_W-1:0] reseed_cycle;

  assign eq_burst     = in_burst_q && eq.valid && eq.sb.active && !eq.sb.trial;
  assign reseed_cycle = eq_burst ? eq.sb.cycle : eq_last_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      eq_last_q   <= '0;
      dd16_base_q <= (CYC_W + 1)'(T_PAYLOAD);
    end else begin
      if (eq_burst) begin
        eq_last_q <= eq.sb.cycle;
      end

      if (reseed_pulse_q) begin
        dd16_base_q <= (reseed_cycle < CYC_W'(T_PAYLOAD)) ? (CYC_W + 1)'(T_PAYLOAD)
                                                           : (CYC_W + 1)'(reseed_cycle);
      end

      if (handover_load) begin
        eq_last_q   <= '0;
        dd16_base_q <= (CYC_W + 1)'(T_PAYLOAD);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chk_current && chk_healthy && !match_busy) begin
      dc_healthy_q     <= chk_dc;
      offset_healthy_q <= chk_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Step scale from the burst's PDL estimate
  // ---------------------------------------------------------------------------
  // The index is the estimate rounded to 1/8 dB and held to 0 to 4 dB. A CMA
  // loop through the payload runs at three quarters of the scale.
  logic signed [16:0] pdl_round;
  logic        [ 5:0] pdl_index;
  logic        [ 8:0] pdl_scale;
  logic        [ 8:0] scale_next_q;
  logic        [ 8:0] scale_cma_next_q;
  logic signed [15:0] hov_pdl_q;

  assign pdl_round = (17'(hov_pdl_q) + 17'sd16) >>> 5;
  assign pdl_index = (pdl_round < 0) ? 6'd0 : (pdl_round > 17'sd32) ? 6'd32 : pdl_round[5:0];

  osd_tap_scale_table u_scale_table (
      .index(pdl_index),
      .scale(pdl_scale)
  );

  always_ff @(posedge clk) begin
    hov_pdl_q <= hov.acq.pdl;
    if (hov_valid_q) begin
      scale_next_q     <= pdl_scale;
      scale_cma_next_q <= pdl_scale - (pdl_scale >> 2);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      scale_q     <= 9'd256;
      scale_cma_q <= 9'd192;
    end else if (handover_load) begin
      scale_q     <= scale_next_q;
      scale_cma_q <= scale_cma_next_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        taps.re[f][k] = tap_now[f][k][0];
        taps.im[f][k] = tap_now[f][k][1];
      end
    end
  end

  assign taps.load      = load_q;
  assign taps.epoch     = epoch_q;
  assign evt.tap_reseed = reseed_pulse_q;
  assign evt.tap_dd     = dd_mode_q;
  assign trial.decided  = decided;
  assign trial.shift    = decided_shift;

  // ---------------------------------------------------------------------------
  // Inputs without a use here
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // The sideband, most handover results and most control fields serve other
  // units and are gathered here only for lint.
  logic unused;
  assign unused = ^{in.sb, eq.sb, hov.sb, hov.acq, reseed.cycle, err.cycle[CYC_W-1:6], cfg.cfg};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
