// =============================================================================
// osd_pnr_timing.sv : timing recovery with flat ports for layout
// =============================================================================

module osd_pnr_timing
  import osd_pkg::*;
#(
    parameter int P = 64,
    localparam int NS = 2 * P,
    localparam int LANEW = $clog2(2 * P)
) (
    input logic clk,
    input logic rst,
    // configuration
    input osd_cfg_t cfg_cfg,
    // live samples
    input logic live_valid,
    input logic [NS-1:0][FE_W-1:0] live_x_re,
    input logic [NS-1:0][FE_W-1:0] live_x_im,
    input logic [NS-1:0][FE_W-1:0] live_y_re,
    input logic [NS-1:0][FE_W-1:0] live_y_im,
    input osd_sb_t live_sb,
    // acquisition
    input logic acq_start,
    input logic acq_ctx,
    input logic [LANEW-1:0] acq_lane,
    input logic acq_live_active,
    input logic [CYC_W-1:0] acq_live_cycle,
    output logic acq_clk_valid,
    output logic acq_clk_ctx,
    output logic [PHASE_W-1:0] acq_clk_phase,
    output logic acq_clk_weak,
    output logic acq_pmd_valid,
    output logic acq_pmd_ctx,
    output logic [PMD_TAU_W-1:0] acq_pmd_tau,
    output logic signed [JONES_W-1:0] acq_pmd_p1,
    output logic signed [JONES_W-1:0] acq_pmd_p2,
    output logic signed [JONES_W-1:0] acq_pmd_p3,
    output logic acq_pmd_weak,
    // delayed samples
    input logic dly_valid,
    input logic [NS-1:0][FE_W-1:0] dly_x_re,
    input logic [NS-1:0][FE_W-1:0] dly_x_im,
    input logic [NS-1:0][FE_W-1:0] dly_y_re,
    input logic [NS-1:0][FE_W-1:0] dly_y_im,
    input osd_sb_t dly_sb,
    // handover
    input logic hov_valid,
    input osd_sb_t hov_sb,
    input osd_acq_t hov_acq,
    // trial decision
    input logic [GAIN_W-1:0] trial_gain,
    input logic [PHASE_W-1:0] trial_clk_phase,
    // output
    output logic out_valid,
    output logic [NS-1:0][SMP_W-1:0] out_x_re,
    output logic [NS-1:0][SMP_W-1:0] out_x_im,
    output logic [NS-1:0][SMP_W-1:0] out_y_re,
    output logic [NS-1:0][SMP_W-1:0] out_y_im,
    output osd_sb_t out_sb
);

  osd_cfg_if cfg ();
  osd_samp_if #(
      .P(P),
      .W(FE_W)
  ) live ();
  osd_acq_if #(.P(P)) acq ();
  osd_samp_if #(
      .P(P),
      .W(FE_W)
  ) dly ();
  osd_handover_if hov ();
  osd_trial_if trial ();
  osd_samp_if #(
      .P(P),
      .W(SMP_W)
  ) out ();

  // configuration
  assign cfg.cfg = cfg_cfg;

  // live samples
  assign live.valid = live_valid;
  assign live.x_re = live_x_re;
  assign live.x_im = live_x_im;
  assign live.y_re = live_y_re;
  assign live.y_im = live_y_im;
  assign live.sb = live_sb;

  // acquisition
  assign acq.start = acq_start;
  assign acq.ctx = acq_ctx;
  assign acq.lane = acq_lane;
  assign acq.live_active = acq_live_active;
  assign acq.live_cycle = acq_live_cycle;
  assign acq_clk_valid = acq.clk_valid;
  assign acq_clk_ctx = acq.clk_ctx;
  assign acq_clk_phase = acq.clk_phase;
  assign acq_clk_weak = acq.clk_weak;
  assign acq_pmd_valid = acq.pmd_valid;
  assign acq_pmd_ctx = acq.pmd_ctx;
  assign acq_pmd_tau = acq.pmd_tau;
  assign acq_pmd_p1 = acq.pmd_p1;
  assign acq_pmd_p2 = acq.pmd_p2;
  assign acq_pmd_p3 = acq.pmd_p3;
  assign acq_pmd_weak = acq.pmd_weak;

  // delayed samples
  assign dly.valid = dly_valid;
  assign dly.x_re = dly_x_re;
  assign dly.x_im = dly_x_im;
  assign dly.y_re = dly_y_re;
  assign dly.y_im = dly_y_im;
  assign dly.sb = dly_sb;

  // handover
  assign hov.valid = hov_valid;
  assign hov.sb = hov_sb;
  assign hov.acq = hov_acq;

  // trial decision
  assign trial.gain = trial_gain;
  assign trial.clk_phase = trial_clk_phase;

  // output
  assign out_valid = out.valid;
  assign out_x_re = out.x_re;
  assign out_x_im = out.x_im;
  assign out_y_re = out.y_re;
  assign out_y_im = out.y_im;
  assign out_sb = out.sb;

  osd_timing #(
      .P(P)
  ) u_timing (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg),
      .live (live),
      .acq  (acq),
      .dly  (dly),
      .hov  (hov),
      .trial(trial),
      .out  (out)
  );

endmodule
