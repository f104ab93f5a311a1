// =============================================================================
// osd_pnr_tap_update.sv : tap update with flat ports for layout
// =============================================================================

module osd_pnr_tap_update
  import osd_pkg::*;
#(
    parameter  int P  = 64,
    localparam int NS = 2 * P,
    localparam int NG = (P < 16) ? P : 16
) (
    input logic clk,
    input logic rst,
    // configuration
    input osd_cfg_t cfg_cfg,
    // handover
    input logic hov_valid,
    input osd_sb_t hov_sb,
    input osd_acq_t hov_acq,
    // input
    input logic in_valid,
    input logic [NS-1:0][SMP_W-1:0] in_x_re,
    input logic [NS-1:0][SMP_W-1:0] in_x_im,
    input logic [NS-1:0][SMP_W-1:0] in_y_re,
    input logic [NS-1:0][SMP_W-1:0] in_y_im,
    input osd_sb_t in_sb,
    // equalized symbols
    input logic eq_valid,
    input logic [P-1:0][SYM_W-1:0] eq_x_re,
    input logic [P-1:0][SYM_W-1:0] eq_x_im,
    input logic [P-1:0][SYM_W-1:0] eq_y_re,
    input logic [P-1:0][SYM_W-1:0] eq_y_im,
    input osd_sb_t eq_sb,
    // errors
    input logic err_valid,
    input logic [EPOCH_W-1:0] err_epoch,
    input logic [CYC_W-1:0] err_cycle,
    input logic [NG-1:0][SYM_W-1:0] err_x_re,
    input logic [NG-1:0][SYM_W-1:0] err_x_im,
    input logic [NG-1:0][SYM_W-1:0] err_y_re,
    input logic [NG-1:0][SYM_W-1:0] err_y_im,
    // re-seed
    input logic reseed_valid,
    input logic [EPOCH_W-1:0] reseed_epoch,
    input logic [CYC_W-1:0] reseed_cycle,
    input logic signed [JONES_W-1:0] reseed_a_re,
    input logic signed [JONES_W-1:0] reseed_a_im,
    input logic signed [JONES_W-1:0] reseed_b_re,
    input logic signed [JONES_W-1:0] reseed_b_im,
    input logic reseed_confident,
    // trial decision
    input logic trial_prepare,
    input logic signed [FREQ_W-1:0] trial_offset,
    input logic trial_offset_valid,
    input logic trial_start,
    input logic [PMD_TAU_W-1:0] trial_pmd_tau,
    input logic signed [JONES_W-1:0] trial_pmd_p1,
    input logic signed [JONES_W-1:0] trial_pmd_p2,
    input logic signed [JONES_W-1:0] trial_pmd_p3,
    input logic trial_pmd_weak,
    input logic trial_seed_valid,
    input logic signed [JONES_W-1:0] trial_a_re,
    input logic signed [JONES_W-1:0] trial_a_im,
    input logic signed [JONES_W-1:0] trial_b_re,
    input logic signed [JONES_W-1:0] trial_b_im,
    input logic trial_confident,
    output logic trial_decided,
    output logic signed [1:0] trial_shift,
    // taps
    output logic taps_load,
    output logic [NFILT-1:0][NTAPS-1:0][TAP_W-1:0] taps_re,
    output logic [NFILT-1:0][NTAPS-1:0][TAP_W-1:0] taps_im,
    output logic [EPOCH_W-1:0] taps_epoch,
    // events
    output logic evt_tap_reseed,
    output logic evt_tap_dd
);

  osd_cfg_if cfg ();
  osd_handover_if hov ();
  osd_samp_if #(
      .P(P),
      .W(SMP_W)
  ) in ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) eq ();
  osd_err_if #(.P(P)) err ();
  osd_reseed_if reseed ();
  osd_trial_if trial ();
  osd_tap_if taps ();
  osd_evt_if evt ();

  // configuration
  assign cfg.cfg = cfg_cfg;

  // handover
  assign hov.valid = hov_valid;
  assign hov.sb = hov_sb;
  assign hov.acq = hov_acq;

  // input
  assign in.valid = in_valid;
  assign in.x_re = in_x_re;
  assign in.x_im = in_x_im;
  assign in.y_re = in_y_re;
  assign in.y_im = in_y_im;
  assign in.sb = in_sb;

  // equalized symbols
  assign eq.valid = eq_valid;
  assign eq.x_re = eq_x_re;
  assign eq.x_im = eq_x_im;
  assign eq.y_re = eq_y_re;
  assign eq.y_im = eq_y_im;
  assign eq.sb = eq_sb;

  // errors
  assign err.valid = err_valid;
  assign err.epoch = err_epoch;
  assign err.cycle = err_cycle;
  assign err.x_re = err_x_re;
  assign err.x_im = err_x_im;
  assign err.y_re = err_y_re;
  assign err.y_im = err_y_im;

  // re-seed
  assign reseed.valid = reseed_valid;
  assign reseed.epoch = reseed_epoch;
  assign reseed.cycle = reseed_cycle;
  assign reseed.a_re = reseed_a_re;
  assign reseed.a_im = reseed_a_im;
  assign reseed.b_re = reseed_b_re;
  assign reseed.b_im = reseed_b_im;
  assign reseed.confident = reseed_confident;

  // trial decision
  assign trial.prepare = trial_prepare;
  assign trial.offset = trial_offset;
  assign trial.offset_valid = trial_offset_valid;
  assign trial.start = trial_start;
  assign trial.pmd_tau = trial_pmd_tau;
  assign trial.pmd_p1 = trial_pmd_p1;
  assign trial.pmd_p2 = trial_pmd_p2;
  assign trial.pmd_p3 = trial_pmd_p3;
  assign trial.pmd_weak = trial_pmd_weak;
  assign trial.seed_valid = trial_seed_valid;
  assign trial.a_re = trial_a_re;
  assign trial.a_im = trial_a_im;
  assign trial.b_re = trial_b_re;
  assign trial.b_im = trial_b_im;
  assign trial.confident = trial_confident;
  assign trial_decided = trial.decided;
  assign trial_shift = trial.shift;

  // taps
  assign taps_load = taps.load;
  assign taps_re = taps.re;
  assign taps_im = taps.im;
  assign taps_epoch = taps.epoch;

  // events
  assign evt_tap_reseed = evt.tap_reseed;
  assign evt_tap_dd = evt.tap_dd;

  osd_tap_update #(
      .P(P)
  ) u_tap_update (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .hov(hov),
      .in(in),
      .eq(eq),
      .err(err),
      .reseed(reseed),
      .trial(trial),
      .taps(taps),
      .evt(evt)
  );

endmodule
