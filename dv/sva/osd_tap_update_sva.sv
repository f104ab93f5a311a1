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
  localparam int RESEED_LAT = 21;  // re-seed start to its load
  localparam int SEED_LAT = 4;  // handover to seed load
  localparam int DECIDE_LAT = T_TRIAL_DECIDE - T_TRIAL_SEED;  // trial seed to decision

  // ---------------------------------------------------------------------------
  // Gradient sources seen at the ports, delayed to their tap write
  // ---------------------------------------------------------------------------
  logic                             step_write;
  logic [ EPOCH_W-1:0]              epoch_prev;
  logic [ ERR_LAT-1:0]              dd_source;
  logic [GRAD_LAT-1:0]              cma_source;
  logic [ ERR_LAT-1:0][EPOCH_W-1:0] dd_epoch;
  logic [GRAD_LAT-1:0][EPOCH_W-1:0] cma_epoch;

  always_ff @(posedge clk) begin
    epoch_prev <= taps.epoch;
    dd_source  <= {dd_source[ERR_LAT-2:0], err.valid && cfg.cfg.dd_enable};
    cma_source <= {cma_source[GRAD_LAT-2:0], eq.valid && eq.sb.active};
    dd_epoch   <= {dd_epoch[ERR_LAT-2:0], err.epoch};
    cma_epoch  <= {cma_epoch[GRAD_LAT-2:0], eq.sb.epoch};
  end

  assign step_write = taps.load && taps.epoch == epoch_prev;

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
    hov.valid |-> ##SEED_LAT taps.load && taps.epoch == $past(
      taps.epoch
  ) + EPOCH_W'(1));

  a_epoch_with_load :
  assert property (@(posedge clk) disable iff (rst) taps.epoch != $past(taps.epoch) |-> taps.load);

  a_reseed_loads :
  assert property (@(posedge clk) disable iff (rst)
    evt.tap_reseed |-> taps.load && taps.epoch != $past(
      taps.epoch
  ));

  a_dd_on_write :
  assert property (@(posedge clk) disable iff (rst) $rose(evt.tap_dd) |-> step_write);

  // ---------------------------------------------------------------------------
  // Source schedule
  // ---------------------------------------------------------------------------
  // The burst format, the radius-directed stop and the first decision-directed
  // cycle are tracked from the ports. The format changes at the handover seed
  // load, and the stop and the bound at every handover or re-seed load.
  logic [SEED_LAT-1:0] hov_pipe;
  logic [SEED_LAT-1:0] fmt_pipe;
  logic                burst_qam;
  logic                rde_stopped;
  logic                rde_stop_now;
  logic                eq_burst;
  logic [   CYC_W-1:0] eq_last;
  logic [   CYC_W-1:0] reseed_cycle;
  logic [     CYC_W:0] dd16_base;
  logic [     CYC_W:0] dd16_base_now;
  logic [     CYC_W:0] dd16_first;

  assign eq_burst = eq.valid && eq.sb.active && !eq.sb.trial;
  assign reseed_cycle = eq_burst ? eq.sb.cycle : eq_last;
  assign rde_stop_now = rde_stopped && !evt.tap_reseed;
  assign dd16_base_now = !evt.tap_reseed ? dd16_base
                       : (reseed_cycle < CYC_W'(T_PAYLOAD)) ? (CYC_W + 1)'(T_PAYLOAD)
                       : (CYC_W + 1)'(reseed_cycle);
  assign dd16_first = dd16_base_now + (CYC_W + 1)'(cfg.cfg.rde_cycles);

  always_ff @(posedge clk) begin
    if (rst) begin
      hov_pipe    <= '0;
      burst_qam   <= 1'b0;
      rde_stopped <= 1'b0;
      eq_last     <= '0;
      dd16_base   <= (CYC_W + 1)'(T_PAYLOAD);
    end else begin
      hov_pipe <= {hov_pipe[SEED_LAT-2:0], hov.valid};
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
      if (hov_pipe[SEED_LAT-2]) begin
        burst_qam   <= fmt_pipe[SEED_LAT-2];
        rde_stopped <= 1'b0;
        eq_last     <= '0;
        dd16_base   <= (CYC_W + 1)'(T_PAYLOAD);
      end
    end
  end

  always_ff @(posedge clk) begin
    fmt_pipe <= {fmt_pipe[SEED_LAT-2:0], hov.sb.fmt};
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
  a_trial_load :
  assert property (@(posedge clk) disable iff (rst)
    trial.seed_valid |-> ##TRIAL_SEED_LAT taps.load && taps.epoch == $past(
      taps.epoch
  ) + EPOCH_W'(1));

  // the decision is never later than its fixed cycle after the trial seed
  a_trial_deadline :
  assert property (@(posedge clk) disable iff (rst) trial.decided |-> $past(
      trial.seed_valid, DECIDE_LAT
  ));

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
    end else if (hov_pipe[SEED_LAT-2]) begin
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
  assert property (@(posedge clk) disable iff (rst) evt.tap_reseed |-> $past(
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
                    trial.confident};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
