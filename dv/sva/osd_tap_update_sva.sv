// =============================================================================
// osd_tap_update_sva.sv : tap update checker, bound to osd_tap_update
// =============================================================================

module osd_tap_update_sva #(
    // kept so that the bind passes the unit's own parameter list
    /* verilator lint_off UNUSEDPARAM */
    parameter int P = 64
    /* verilator lint_on UNUSEDPARAM */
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
          osd_evt_if.tap      evt,
    // sources taken by the unit, bound by name
    input logic               take_dd,
    input logic               take_cma,
    input logic               take_rde
);

  import osd_pkg::*;

  localparam int GRAD_LAT = 8;  // source at the port to tap write
  localparam int SEED_LAT = 4;  // handover to seed load
  localparam int DECIDE_LAT = T_TRIAL_DECIDE - T_TRIAL_SEED;  // trial seed to decision

  // ---------------------------------------------------------------------------
  // Gradient sources seen at the ports, delayed to their tap write
  // ---------------------------------------------------------------------------
  logic                             step_write;
  logic [ EPOCH_W-1:0]              epoch_prev;
  logic [GRAD_LAT-1:0]              dd_source;
  logic [GRAD_LAT-1:0]              cma_source;
  logic [GRAD_LAT-1:0][EPOCH_W-1:0] dd_epoch;
  logic [GRAD_LAT-1:0][EPOCH_W-1:0] cma_epoch;

  always_ff @(posedge clk) begin
    epoch_prev <= taps.epoch;
    dd_source  <= {dd_source[GRAD_LAT-2:0], err.valid && cfg.cfg.dd_enable};
    cma_source <= {cma_source[GRAD_LAT-2:0], eq.valid && eq.sb.active};
    dd_epoch   <= {dd_epoch[GRAD_LAT-2:0], err.epoch};
    cma_epoch  <= {cma_epoch[GRAD_LAT-2:0], eq.sb.epoch};
  end

  assign step_write = taps.load && taps.epoch == epoch_prev;

  // ---------------------------------------------------------------------------
  // Epoch rules
  // ---------------------------------------------------------------------------
  // A gradient write keeps the epoch, and its source carried that epoch.
  a_no_stale_write :
  assert property (@(posedge clk) disable iff (rst)
    step_write |-> (dd_source[GRAD_LAT-1] && dd_epoch[GRAD_LAT-1] == taps.epoch)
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
  // The burst format and the radius-directed stop are tracked from the ports,
  // changing at the handover seed load as in the unit.
  logic [SEED_LAT-1:0] hov_pipe;
  logic [SEED_LAT-1:0] fmt_pipe;
  logic                burst_qam;
  logic                rde_stopped;

  always_ff @(posedge clk) begin
    if (rst) begin
      hov_pipe    <= '0;
      burst_qam   <= 1'b0;
      rde_stopped <= 1'b0;
    end else begin
      hov_pipe <= {hov_pipe[SEED_LAT-2:0], hov.valid};
      if (take_dd) begin
        rde_stopped <= 1'b1;
      end
      if (hov_pipe[SEED_LAT-2]) begin
        burst_qam   <= fmt_pipe[SEED_LAT-2];
        rde_stopped <= 1'b0;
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
    take_rde |-> burst_qam && eq.sb.cycle >= CYC_W'(T_PAYLOAD) && !rde_stopped);

  a_dd16_start :
  assert property (@(posedge clk) disable iff (rst)
    take_dd && burst_qam |-> err.cycle >= CYC_W'(T_PAYLOAD) + CYC_W'(cfg.cfg.rde_cycles));

  c_rde_source :
  cover property (@(posedge clk) disable iff (rst) take_rde);

  c_rde_to_dd :
  cover property (@(posedge clk) disable iff (rst) take_dd && burst_qam && !rde_stopped);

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
  // Coverage
  // ---------------------------------------------------------------------------
  c_reseed :
  cover property (@(posedge clk) disable iff (rst) evt.tap_reseed);

  c_dd_write :
  cover property (@(posedge clk) disable iff (rst) step_write && dd_source[GRAD_LAT-1]);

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
