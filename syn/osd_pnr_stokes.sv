// =============================================================================
// osd_pnr_stokes.sv : Stokes estimator with flat ports for layout
// =============================================================================

module osd_pnr_stokes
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
    input logic [LEN_W-1:0] acq_live_length,
    input logic [EPOCH_W-1:0] acq_live_epoch,
    output logic acq_stk_valid,
    output logic acq_stk_ctx,
    output logic signed [JONES_W-1:0] acq_stk_a_re,
    output logic signed [JONES_W-1:0] acq_stk_a_im,
    output logic signed [JONES_W-1:0] acq_stk_b_re,
    output logic signed [JONES_W-1:0] acq_stk_b_im,
    output logic acq_stk_confident,
    output logic [15:0] acq_stk_conf_ratio,
    output logic signed [15:0] acq_stk_pdl,
    // re-seed
    output logic reseed_valid,
    output logic [EPOCH_W-1:0] reseed_epoch,
    output logic [CYC_W-1:0] reseed_cycle,
    output logic signed [JONES_W-1:0] reseed_a_re,
    output logic signed [JONES_W-1:0] reseed_a_im,
    output logic signed [JONES_W-1:0] reseed_b_re,
    output logic signed [JONES_W-1:0] reseed_b_im,
    output logic reseed_confident
);

  osd_cfg_if cfg ();
  osd_samp_if #(
      .P(P),
      .W(FE_W)
  ) live ();
  osd_acq_if #(.P(P)) acq ();
  osd_reseed_if reseed ();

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
  assign acq.live_length = acq_live_length;
  assign acq.live_epoch = acq_live_epoch;
  assign acq_stk_valid = acq.stk_valid;
  assign acq_stk_ctx = acq.stk_ctx;
  assign acq_stk_a_re = acq.stk_a_re;
  assign acq_stk_a_im = acq.stk_a_im;
  assign acq_stk_b_re = acq.stk_b_re;
  assign acq_stk_b_im = acq.stk_b_im;
  assign acq_stk_confident = acq.stk_confident;
  assign acq_stk_conf_ratio = acq.stk_conf_ratio;
  assign acq_stk_pdl = acq.stk_pdl;

  // re-seed
  assign reseed_valid = reseed.valid;
  assign reseed_epoch = reseed.epoch;
  assign reseed_cycle = reseed.cycle;
  assign reseed_a_re = reseed.a_re;
  assign reseed_a_im = reseed.a_im;
  assign reseed_b_re = reseed.b_re;
  assign reseed_b_im = reseed.b_im;
  assign reseed_confident = reseed.confident;

  osd_stokes #(
      .P(P)
  ) u_stokes (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .live(live),
      .acq(acq),
      .reseed(reseed)
  );

endmodule
