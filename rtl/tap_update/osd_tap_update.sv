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
  import osd_tap_arith_pkg::*;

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

  typedef logic signed [ACC_W-1:0] acc_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                                  live_q;
  logic                                  in_burst_q;
  logic                                  dd_mode_q;
  logic                                  burst_qam_q;
  logic                                  rde_stop_q;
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
  logic                                  fmt_next_q;
  matrix_t                               hov_seed_q;
  matrix_t                               src_now;

  osd_tap_estimate u_estimate (
      .clk      (clk),
      .rst      (rst),
      .hov      (hov),
      .reseed   (reseed),
      .hov_valid(hov_valid_q),
      .fmt_next (fmt_next_q),
      .hov_seed (hov_seed_q),
      .source   (src_now)
  );

  // decision of u_half below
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
    // The payload CMA scale is chosen on the conditions of a payload CMA
    // source alone, without the late source decision, because the gradient
    // lanes multiply by it in this cycle. A cycle without a source leaves
    // its scale unused.
    if (!burst_qam_q && !cfg.cfg.dd_enable && eq.sb.cycle >= CYC_W'(T_PAYLOAD)) begin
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
  logic                                                   rd_dd;
  logic        [        5:0]                              rd_dd_addr;
  logic                                                   rd_eq;
  logic        [        5:0]                              rd_eq_addr;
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
      .rd_dd        (rd_dd),
      .rd_dd_addr   (rd_dd_addr),
      .rd_eq        (rd_eq),
      .rd_eq_addr   (rd_eq_addr),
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
      .rd_dd      (rd_dd),
      .rd_dd_addr (rd_dd_addr),
      .rd_eq      (rd_eq),
      .rd_eq_addr (rd_eq_addr),
      .rd_data    (rd_data),
      .delta_valid(delta_valid),
      .delta_dd   (delta_dd),
      .delta_epoch(delta_epoch),
      .delta      (delta),
      .delta_over (delta_over),
      .delta_under(delta_under)
  );

  // ---------------------------------------------------------------------------
  // Half-symbol decision and the handover's buffer
  // ---------------------------------------------------------------------------
  logic trial_load;
  logic hov_select;
  logic half_minus;

  osd_tap_half #(
      .P(P)
  ) u_half (
      .clk          (clk),
      .rst          (rst),
      .eq           (eq),
      .hov_valid    (hov.valid),
      .trial_start  (trial.start),
      .trial_load   (trial_load),
      .epoch        (epoch_q),
      .decided      (decided),
      .decided_shift(decided_shift),
      .hov_select   (hov_select),
      .half_minus   (half_minus)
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

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          tap_now[f][k][c] = acc_q[f][k][c][ACC_W-1-:TAP_W];
        end
      end
    end
  end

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
  // Re-seed trigger and matching
  // ---------------------------------------------------------------------------
  // The next burst's trial start, full-seed request or handover ends every
  // re-seed in progress, and a re-seed whose epoch has passed is not loaded.
  logic                            match_busy;
  logic                            match_done;
  matrix_t                         match_out;
  logic signed [        1:0][15:0] match_precomp_dc;
  logic                            abort;
  logic                            trigger;
  logic signed [  NFILT-1:0][ 2:0] offset_q;
  logic        [EPOCH_W-1:0]       reseed_epoch_q;
  logic                            reseed_open_q;
  logic                            job_busy;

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
      .jones_out (match_out),
      .precomp_dc(match_precomp_dc)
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
      trial_seed = seed_matrix(JONES_ONE, '0, '0, '0);
    end
  end

  always_comb begin
    job_start  = 1'b1;
    job_kind   = JOB_TRIAL;
    job_jones  = seed_matrix(JONES_ONE, '0, '0, '0);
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
  // Turned healthy tap set
  // ---------------------------------------------------------------------------
  logic                                               turn_kept;
  logic                                               turn_start;
  logic                                               turn_busy;
  logic                                               turn_used_q;
  logic signed [NFILT-1:0][NTAPS-1:0][1:0][ACC_W-1:0] buf_turn;

  osd_tap_turn #(
      .ACC_W(ACC_W)
  ) u_turn (
      .clk       (clk),
      .rst       (rst),
      .taps      (tap_now),
      .chk_keep  (chk_current && chk_healthy),
      .chk_dc    (chk_dc),
      .hold      (match_busy || match_done || turn_busy),
      .clear     (handover_load),
      .start     (turn_start),
      .jones_new (match_out),
      .precomp_dc(match_precomp_dc),
      .kept      (turn_kept),
      .busy      (turn_busy),
      .turned    (buf_turn)
  );

  // The seed engine still builds the centred seed beside the turn, and the
  // load takes the turned set whenever a healthy one was kept.
  assign turn_start = job_start && job_kind == JOB_RESEED;

  always_ff @(posedge clk) begin
    if (turn_start) begin
      turn_used_q <= turn_kept;
    end
  end

  // ---------------------------------------------------------------------------
  // Tap accumulators, seed load or gradient step
  // ---------------------------------------------------------------------------
  logic grad_write;

  assign grad_write = delta_valid && delta_epoch == epoch_q && !seed_load;

  osd_tap_acc #(
      .ACC_W  (ACC_W),
      .DELTA_W(DELTA_W)
  ) u_acc (
      .clk        (clk),
      .turn_load  (reseed_load && turn_used_q),
      .seed_load  (seed_load),
      .load_minus (load_minus),
      .grad_write (grad_write),
      .buf_turn   (buf_turn),
      .buf_plus   (buf_plus),
      .buf_minus  (buf_minus),
      .delta      (delta),
      .delta_over (delta_over),
      .delta_under(delta_under),
      .acc        (acc_q)
  );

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
  logic eq_burst;

  assign eq_burst = in_burst_q && eq.valid && eq.sb.active && !eq.sb.trial;

  osd_tap_dd16_bound u_dd16_bound (
      .clk          (clk),
      .rst          (rst),
      .eq_burst     (eq_burst),
      .eq_cycle     (eq.sb.cycle),
      .reseed_pulse (reseed_pulse_q),
      .handover_load(handover_load),
      .base         (dd16_base_q)
  );

  always_ff @(posedge clk) begin
    if (chk_current && chk_healthy && !match_busy) begin
      dc_healthy_q     <= chk_dc;
      offset_healthy_q <= chk_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Step scale from the burst's PDL estimate
  // ---------------------------------------------------------------------------
  osd_tap_step_scale u_step_scale (
      .clk          (clk),
      .rst          (rst),
      .pdl          (hov.acq.pdl),
      .hov_valid    (hov_valid_q),
      .handover_load(handover_load),
      .scale        (scale_q),
      .scale_cma    (scale_cma_q)
  );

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
