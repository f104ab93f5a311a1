// =============================================================================
// osd_pnr_burst_seq.sv : burst sequencer with flat ports for layout
// =============================================================================

module osd_pnr_burst_seq
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                                         clk,
    input  logic                                         rst,
    // configuration
    input  osd_cfg_t                                     cfg_cfg,
    // grants
    input  logic                                         grant_tvalid,
    output logic                                         grant_tready,
    input  logic        [        GRANT_W-1:0]            grant_tdata,
    input  logic        [                0:0]            grant_tuser,
    input  logic                                         grant_tlast,
    output logic        [         TIME_W-1:0]            time_base,
    // live bus
    input  logic                                         live_valid,
    input  logic        [            2*P-1:0][ FE_W-1:0] live_x_re,
    input  logic        [            2*P-1:0][ FE_W-1:0] live_x_im,
    input  logic        [            2*P-1:0][ FE_W-1:0] live_y_re,
    input  logic        [            2*P-1:0][ FE_W-1:0] live_y_im,
    input  osd_sb_t                                      live_sb,
    // detection
    input  logic                                         det_pwr_valid,
    input  logic        [P/SUBBLOCK_SYMS-1:0][PWR_W-1:0] det_sub_power,
    output logic                                         det_agc_start,
    output logic        [    $clog2(2*P)-1:0]            det_agc_lane,
    input  logic                                         det_agc_done,
    input  logic        [         GAIN_W-1:0]            det_agc_gain,
    input  logic        [          PWR_W-1:0]            det_agc_power,
    // acquisition jobs
    output logic                                         acq_start,
    output logic                                         acq_ctx,
    output logic        [    $clog2(2*P)-1:0]            acq_lane,
    output logic                                         acq_live_active,
    output logic        [          CYC_W-1:0]            acq_live_cycle,
    output logic        [          LEN_W-1:0]            acq_live_length,
    output logic        [        EPOCH_W-1:0]            acq_live_epoch,
    input  logic                                         acq_clk_valid,
    input  logic                                         acq_clk_ctx,
    input  logic        [        PHASE_W-1:0]            acq_clk_phase,
    input  logic                                         acq_clk_weak,
    input  logic                                         acq_stk_valid,
    input  logic                                         acq_stk_ctx,
    input  logic signed [        JONES_W-1:0]            acq_stk_a_re,
    input  logic signed [        JONES_W-1:0]            acq_stk_a_im,
    input  logic signed [        JONES_W-1:0]            acq_stk_b_re,
    input  logic signed [        JONES_W-1:0]            acq_stk_b_im,
    input  logic                                         acq_stk_confident,
    input  logic        [               15:0]            acq_stk_conf_ratio,
    input  logic signed [               15:0]            acq_stk_pdl,
    // delay-line bus
    output logic                                         dly_valid,
    output logic        [            2*P-1:0][ FE_W-1:0] dly_x_re,
    output logic        [            2*P-1:0][ FE_W-1:0] dly_x_im,
    output logic        [            2*P-1:0][ FE_W-1:0] dly_y_re,
    output logic        [            2*P-1:0][ FE_W-1:0] dly_y_im,
    output osd_sb_t                                      dly_sb,
    // handover
    output logic                                         hov_valid,
    output osd_sb_t                                      hov_sb,
    output osd_acq_t                                     hov_acq,
    // trial
    output logic        [         GAIN_W-1:0]            trial_gain,
    output logic        [        PHASE_W-1:0]            trial_clk_phase,
    output logic                                         trial_seed_valid,
    output logic signed [        JONES_W-1:0]            trial_a_re,
    output logic signed [        JONES_W-1:0]            trial_a_im,
    output logic signed [        JONES_W-1:0]            trial_b_re,
    output logic signed [        JONES_W-1:0]            trial_b_im,
    output logic                                         trial_confident,
    // write-back
    input  logic                                         wb_valid,
    input  logic        [          ONU_W-1:0]            wb_onu,
    input  logic        [                2:0]            wb_mask,
    input  osd_ctx_t                                     wb_ctx,
    // context table access
    input  logic                                         ctx_req,
    input  logic                                         ctx_we,
    input  logic        [          ONU_W-1:0]            ctx_index,
    input  logic                                         ctx_word,
    input  logic        [               31:0]            ctx_wdata,
    input  logic        [                3:0]            ctx_strb,
    output logic                                         ctx_ack,
    output logic        [               31:0]            ctx_rdata,
    // report queue
    output logic                                         rpt_rsv_valid,
    input  logic                                         rpt_rsv_ready,
    input  logic        [     RPT_SLOT_W-1:0]            rpt_rsv_slot,
    output logic                                         rpt_seq_valid,
    input  logic                                         rpt_seq_ready,
    output logic        [     RPT_SLOT_W-1:0]            rpt_seq_slot,
    output osd_report_t                                  rpt_seq_report,
    // status
    output logic        [                4:0]            stat_grant_level,
    output logic        [           NCTX-1:0]            stat_ctx_busy,
    output logic                                         stat_burst_live,
    output logic                                         stat_detect,
    output logic                                         stat_unmatched
);

  osd_cfg_if cfg ();
  osd_axis_if #(
      .DW(GRANT_W),
      .UW(1)
  ) grant ();
  osd_samp_if #(
      .P(P),
      .W(FE_W)
  ) live ();
  osd_det_if #(.P(P)) det ();
  osd_acq_if #(.P(P)) acq ();
  osd_samp_if #(
      .P(P),
      .W(FE_W)
  ) dly ();
  osd_handover_if hov ();
  osd_trial_if trial ();
  osd_wb_if wb ();
  osd_ctx_if ctx ();
  osd_rpt_if rpt ();
  osd_stat_if stat ();

  // configuration and grants
  assign cfg.cfg            = cfg_cfg;
  assign grant.tvalid       = grant_tvalid;
  assign grant_tready       = grant.tready;
  assign grant.tdata        = grant_tdata;
  assign grant.tuser        = grant_tuser;
  assign grant.tlast        = grant_tlast;

  // live bus
  assign live.valid         = live_valid;
  assign live.x_re          = live_x_re;
  assign live.x_im          = live_x_im;
  assign live.y_re          = live_y_re;
  assign live.y_im          = live_y_im;
  assign live.sb            = live_sb;

  // detection
  assign det.pwr_valid      = det_pwr_valid;
  assign det.sub_power      = det_sub_power;
  assign det_agc_start      = det.agc_start;
  assign det_agc_lane       = det.agc_lane;
  assign det.agc_done       = det_agc_done;
  assign det.agc_gain       = det_agc_gain;
  assign det.agc_power      = det_agc_power;

  // acquisition jobs
  assign acq_start          = acq.start;
  assign acq_ctx            = acq.ctx;
  assign acq_lane           = acq.lane;
  assign acq_live_active    = acq.live_active;
  assign acq_live_cycle     = acq.live_cycle;
  assign acq_live_length    = acq.live_length;
  assign acq_live_epoch     = acq.live_epoch;
  assign acq.clk_valid      = acq_clk_valid;
  assign acq.clk_ctx        = acq_clk_ctx;
  assign acq.clk_phase      = acq_clk_phase;
  assign acq.clk_weak       = acq_clk_weak;
  assign acq.stk_valid      = acq_stk_valid;
  assign acq.stk_ctx        = acq_stk_ctx;
  assign acq.stk_a_re       = acq_stk_a_re;
  assign acq.stk_a_im       = acq_stk_a_im;
  assign acq.stk_b_re       = acq_stk_b_re;
  assign acq.stk_b_im       = acq_stk_b_im;
  assign acq.stk_confident  = acq_stk_confident;
  assign acq.stk_conf_ratio = acq_stk_conf_ratio;
  assign acq.stk_pdl        = acq_stk_pdl;

  // delay-line bus and handover
  assign dly_valid          = dly.valid;
  assign dly_x_re           = dly.x_re;
  assign dly_x_im           = dly.x_im;
  assign dly_y_re           = dly.y_re;
  assign dly_y_im           = dly.y_im;
  assign dly_sb             = dly.sb;
  assign hov_valid          = hov.valid;
  assign hov_sb             = hov.sb;
  assign hov_acq            = hov.acq;

  // trial
  assign trial_gain         = trial.gain;
  assign trial_clk_phase    = trial.clk_phase;
  assign trial_seed_valid   = trial.seed_valid;
  assign trial_a_re         = trial.a_re;
  assign trial_a_im         = trial.a_im;
  assign trial_b_re         = trial.b_re;
  assign trial_b_im         = trial.b_im;
  assign trial_confident    = trial.confident;

  // write-back and context table access
  assign wb.valid           = wb_valid;
  assign wb.onu             = wb_onu;
  assign wb.mask            = wb_mask;
  assign wb.ctx             = wb_ctx;
  assign ctx.req            = ctx_req;
  assign ctx.we             = ctx_we;
  assign ctx.index          = ctx_index;
  assign ctx.word           = ctx_word;
  assign ctx.wdata          = ctx_wdata;
  assign ctx.strb           = ctx_strb;
  assign ctx_ack            = ctx.ack;
  assign ctx_rdata          = ctx.rdata;

  // report queue and status
  assign rpt_rsv_valid      = rpt.rsv_valid;
  assign rpt.rsv_ready      = rpt_rsv_ready;
  assign rpt.rsv_slot       = rpt_rsv_slot;
  assign rpt_seq_valid      = rpt.seq_valid;
  assign rpt.seq_ready      = rpt_seq_ready;
  assign rpt_seq_slot       = rpt.seq_slot;
  assign rpt_seq_report     = rpt.seq_report;
  assign stat_grant_level   = stat.grant_level;
  assign stat_ctx_busy      = stat.ctx_busy;
  assign stat_burst_live    = stat.burst_live;
  assign stat_detect        = stat.detect;
  assign stat_unmatched     = stat.unmatched;

  osd_burst_seq #(
      .P(P)
  ) u_burst_seq (
      .clk      (clk),
      .rst      (rst),
      .cfg      (cfg),
      .grant    (grant),
      .time_base(time_base),
      .live     (live),
      .det      (det),
      .acq      (acq),
      .dly      (dly),
      .hov      (hov),
      .trial    (trial),
      .wb       (wb),
      .ctx      (ctx),
      .rpt      (rpt),
      .stat     (stat)
  );

endmodule
