// =============================================================================
// osd_tap_update_sva.sv : tap update checker, bound to osd_tap_update
// =============================================================================

module osd_tap_update_sva #(
    // kept so that the bind passes the unit's own parameter list
    /* verilator lint_off UNUSEDPARAM */
    parameter int P = 64
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                                      clk,
    input logic                                      rst,
          osd_cfg_if.unit                            cfg,
          osd_handover_if.snk                        hov,
          osd_samp_if.snk                            in,
          osd_sym_if.snk                             eq,
          osd_err_if.snk                             err,
          osd_reseed_if.snk                          reseed,
          osd_trial_if.tap                           trial,
          osd_tap_if.src                             taps,
          osd_evt_if.tap                             evt,
    // sources taken by the unit, bound by name
    input logic                                      take_dd,
    input logic                                      take_cma,
    input logic                                      take_rde,
    // seed loads of the unit, bound by name
    input logic                                      handover_load,
    input logic                                      load_minus,
    input logic                                      full_req_q,
    // health verdicts and the re-seed start, bound by name
    input logic                                      trigger,
    input logic                                      chk_valid,
    input logic               [osd_pkg::EPOCH_W-1:0] chk_epoch,
    input logic                                      chk_singular,
    input logic                                      chk_diverge
);

  import osd_pkg::*;

  localparam int GRAD_LAT = 7;  // equalizer source at the port to tap write
  localparam int ERR_LAT = 5;  // error source at the port to tap write
  localparam int RESEED_LAT = 34;  // re-seed start to its load
  localparam int DECIDE_LAT = T_TRIAL_DECIDE - T_TRIAL_START;  // trial start to decision
  localparam int WINDOW_LAT = 40;  // trial start to its own window cycle 0, at most
  localparam int AGE_W = 6;
  localparam int RESET_AGE_W = 8;

  // ---------------------------------------------------------------------------
  // Cycles since reset
  // ---------------------------------------------------------------------------
  // A reset clears the epoch without a load, and every check whose history
  // reaches into a reset is held off by the reset age.
  logic [RESET_AGE_W-1:0] reset_age;

  osd_reset_age #(
      .AGE_W(RESET_AGE_W)
  ) u_reset_age (
      .clk(clk),
      .rst(rst),
      .age(reset_age)
  );

  // ---------------------------------------------------------------------------
  // Gradient sources seen at the ports, delayed to their tap write
  // ---------------------------------------------------------------------------
  logic                             step_write;
  logic                             epoch_step;
  logic                             dd_prev;
  logic [ EPOCH_W-1:0]              epoch_prev;
  logic [ ERR_LAT-1:0]              dd_source;
  logic [GRAD_LAT-1:0]              cma_source;
  logic [ ERR_LAT-1:0][EPOCH_W-1:0] dd_epoch;
  logic [GRAD_LAT-1:0][EPOCH_W-1:0] cma_epoch;

  // sources seen before a reset never count
  always_ff @(posedge clk) begin
    if (rst) begin
      dd_source  <= '0;
      cma_source <= '0;
      dd_prev    <= 1'b0;
    end else begin
      dd_source  <= {dd_source[ERR_LAT-2:0], err.valid && cfg.cfg.dd_enable};
      cma_source <= {cma_source[GRAD_LAT-2:0], eq.valid && eq.sb.active};
      dd_prev    <= evt.tap_dd;
    end
    epoch_prev <= taps.epoch;
    dd_epoch   <= {dd_epoch[ERR_LAT-2:0], err.epoch};
    cma_epoch  <= {cma_epoch[GRAD_LAT-2:0], eq.sb.epoch};
  end

  assign epoch_step = reset_age != '0 && taps.epoch != epoch_prev;
  assign step_write = taps.load && !epoch_step;

  // ---------------------------------------------------------------------------
  // Epoch rules
  // ---------------------------------------------------------------------------
  // A gradient write keeps the epoch, and its source carried that epoch.
  a_no_stale_write :
  assert property (@(posedge clk) disable iff (rst)
    step_write |-> (dd_source[ERR_LAT-1] && dd_epoch[ERR_LAT-1] == taps.epoch)
                   || (cma_source[GRAD_LAT-1] && cma_epoch[GRAD_LAT-1] == taps.epoch));

  a_seed_after_handover :
  assert property (@(posedge clk) disable iff (rst)
    hov.valid && full_req_q |-> ##HOV_SEED_LAT taps.load && taps.epoch == $past(
      taps.epoch
  ) + EPOCH_W'(1));

  a_epoch_with_load :
  assert property (@(posedge clk) disable iff (rst) epoch_step |-> taps.load);

  a_reseed_loads :
  assert property (@(posedge clk) disable iff (rst) evt.tap_reseed |-> taps.load && epoch_step);

  a_dd_on_write :
  assert property (@(posedge clk) disable iff (rst) evt.tap_dd && !dd_prev |-> step_write);

  // ---------------------------------------------------------------------------
  // Source schedule
  // ---------------------------------------------------------------------------
  // The burst format, the radius-directed stop and the first decision-directed
  // cycle are tracked from the ports and the unit's handover load. The format
  // changes at the handover seed load, and the stop and the bound at every
  // handover or re-seed load.
  logic             hov_fmt;
  logic             burst_qam;
  logic             rde_stopped;
  logic             rde_stop_now;
  logic             eq_burst;
  logic [CYC_W-1:0] eq_last;
  logic [CYC_W-1:0] reseed_cycle;
  logic [  CYC_W:0] dd16_base;
  logic [  CYC_W:0] dd16_base_now;
  logic [  CYC_W:0] dd16_first;

  assign eq_burst = eq.valid && eq.sb.active && !eq.sb.trial;
  assign reseed_cycle = eq_burst ? eq.sb.cycle : eq_last;
  assign rde_stop_now = rde_stopped && !evt.tap_reseed;
  assign dd16_base_now = !evt.tap_reseed ? dd16_base
                       : (reseed_cycle < CYC_W'(T_PAYLOAD)) ? (CYC_W + 1)'(T_PAYLOAD)
                       : (CYC_W + 1)'(reseed_cycle);
  assign dd16_first = dd16_base_now + (CYC_W + 1)'(cfg.cfg.rde_cycles);

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_qam   <= 1'b0;
      rde_stopped <= 1'b0;
      eq_last     <= '0;
      dd16_base   <= (CYC_W + 1)'(T_PAYLOAD);
    end else begin
      if (take_dd) begin
        rde_stopped <= 1'b1;
      end
      if (eq_burst) begin
        eq_last <= eq.sb.cycle;
      end
      if (evt.tap_reseed) begin
        rde_stopped <= 1'b0;
        dd16_base   <= dd16_base_now;
      end
      if (handover_load) begin
        burst_qam   <= hov_fmt;
        rde_stopped <= 1'b0;
        eq_last     <= '0;
        dd16_base   <= (CYC_W + 1)'(T_PAYLOAD);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hov.valid) begin
      hov_fmt <= hov.sb.fmt;
    end
  end

  a_one_source :
  assert property (@(posedge clk) disable iff (rst) $onehot0({take_dd, take_cma, take_rde}));

  a_cma_window :
  assert property (@(posedge clk) disable iff (rst)
    take_cma |-> eq.sb.cycle < CYC_W'(T_PAYLOAD) || (!burst_qam && !cfg.cfg.dd_enable));

  a_rde_window :
  assert property (@(posedge clk) disable iff (rst)
    take_rde |-> burst_qam && eq.sb.cycle >= CYC_W'(T_PAYLOAD) && !rde_stop_now);

  a_dd16_start :
  assert property (@(posedge clk) disable iff (rst)
    take_dd && burst_qam |-> (CYC_W + 1)'(err.cycle) >= dd16_first);

  c_rde_source :
  cover property (@(posedge clk) disable iff (rst) take_rde);

  c_rde_to_dd :
  cover property (@(posedge clk) disable iff (rst) take_dd && burst_qam && !rde_stopped);

  c_reseed_rde :
  cover property (@(posedge clk) disable iff (rst) take_rde && dd16_base != (CYC_W + 1)'(T_PAYLOAD));

  c_reseed_to_dd16 :
  cover property (@(posedge clk) disable iff (rst)
    take_dd && burst_qam && dd16_base != (CYC_W + 1)'(T_PAYLOAD));

  // ---------------------------------------------------------------------------
  // Half-symbol trial
  // ---------------------------------------------------------------------------
  // two loads, each with the next epoch
  a_trial_load :
  assert property (@(posedge clk) disable iff (rst)
    trial.start |-> ##TRIAL_LOAD_LAT taps.load && taps.epoch == $past(
      taps.epoch
  ) + EPOCH_W'(1) ##TRIAL_LOAD_GAP taps.load && taps.epoch == $past(
      taps.epoch
  ) + EPOCH_W'(1));

  // the decision comes at its fixed cycle after the trial start
  a_trial_deadline :
  assert property (@(posedge clk) disable iff (rst)
    trial.decided |-> reset_age >= RESET_AGE_W'(DECIDE_LAT) && $past(
      trial.start, DECIDE_LAT
  ));

  // Window cycle 0 reaches the equalizer input at least two cycles after the
  // decision of its own trial, which is then never outstanding.
  logic             trial_open;
  logic [AGE_W-1:0] trial_age;
  logic             in_window_first;

  assign in_window_first = in.valid && in.sb.active && in.sb.first && !in.sb.trial;

  osd_trial_watch #(
      .AGE_W(AGE_W)
  ) u_trial_watch (
      .clk    (clk),
      .rst    (rst),
      .start  (trial.start),
      .decided(trial.decided),
      .open   (trial_open),
      .age    (trial_age)
  );

  a_decided_before_window :
  assert property (@(posedge clk) disable iff (rst)
    in_window_first |-> !(trial_open && trial_age <= AGE_W'(WINDOW_LAT)) && !trial.decided
                        && (reset_age == '0 || !$past(
      trial.decided
  )));

  // The handover load took the minus buffer exactly when the equalizer runs
  // the burst at shift h.
  logic handover_seen;
  logic handover_minus;

  always_ff @(posedge clk) begin
    if (rst) begin
      handover_seen <= 1'b0;
    end else if (handover_load) begin
      handover_seen  <= 1'b1;
      handover_minus <= load_minus;
    end
  end

  a_handover_half :
  assert property (@(posedge clk) disable iff (rst)
    eq.valid && eq.sb.active && eq.sb.first && !eq.sb.trial && handover_seen
    |-> (eq.sb.shift != '0) == handover_minus);

  a_trial_shift_range :
  assert property (@(posedge clk) disable iff (rst) trial.decided |-> trial.shift != -2'sd2);

  c_trial_decided :
  cover property (@(posedge clk) disable iff (rst) trial.decided && trial.shift != '0);

  // ---------------------------------------------------------------------------
  // Health verdicts and re-seeds
  // ---------------------------------------------------------------------------
  // Truncation is tracked from the port, from the first truncated equalizer
  // cycle of a burst to the next handover seed load.
  logic truncated;

  always_ff @(posedge clk) begin
    if (rst) begin
      truncated <= 1'b0;
    end else if (handover_load) begin
      truncated <= 1'b0;
    end else if (eq.valid && eq.sb.active && eq.sb.trunc) begin
      truncated <= 1'b1;
    end
  end

  a_verdict_current :
  assert property (@(posedge clk) disable iff (rst)
    trigger |-> chk_valid && (chk_singular || chk_diverge) && chk_epoch == taps.epoch
                && !truncated);

  // the load replaces exactly the taps whose verdict started it
  a_no_reseed_after_stale :
  assert property (@(posedge clk) disable iff (rst)
    evt.tap_reseed |-> reset_age >= RESET_AGE_W'(RESEED_LAT) && $past(
      trigger, RESEED_LAT
  ) && $past(
      chk_epoch, RESEED_LAT
  ) == epoch_prev);

  c_stale_verdict :
  cover property (@(posedge clk) disable iff (rst)
    chk_valid && (chk_singular || chk_diverge) && chk_epoch != taps.epoch);

  c_truncated_verdict :
  cover property (@(posedge clk) disable iff (rst)
    chk_valid && (chk_singular || chk_diverge) && truncated);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_reseed :
  cover property (@(posedge clk) disable iff (rst) evt.tap_reseed);

  c_dd_write :
  cover property (@(posedge clk) disable iff (rst) step_write && dd_source[ERR_LAT-1]);

  c_stale_error :
  cover property (@(posedge clk) disable iff (rst) err.valid && err.epoch != taps.epoch);

  // ---------------------------------------------------------------------------
  // Inputs that no property reads
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // The checker takes every port of the unit, with the unit's own modports
  // because a bind cannot change them, and most of them carry data that these
  // properties do not look at. The checker drives nothing.
  logic unused;
  assign unused = ^{in.valid, in.x_re, in.x_im, in.y_re, in.y_im, in.sb, eq.x_re, eq.x_im,
                    eq.y_re, eq.y_im, eq.sb, err.x_re, err.x_im, err.y_re,
                    err.y_im, reseed.valid, reseed.epoch, reseed.cycle, reseed.a_re,
                    reseed.a_im, reseed.b_re, reseed.b_im, reseed.confident, hov.sb, hov.acq,
                    taps.re, taps.im, cfg.cfg, trial.a_re, trial.a_im, trial.b_re, trial.b_im,
                    trial.confident, trial.seed_valid, trial.pmd_tau, trial.pmd_p1, trial.pmd_p2,
                    trial.pmd_p3, trial.pmd_weak};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
