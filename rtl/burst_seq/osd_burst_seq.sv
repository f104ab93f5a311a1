// =============================================================================
// osd_burst_seq.sv : burst sequencer
// =============================================================================

module osd_burst_seq
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                            clk,
    input  logic                            rst,
           osd_cfg_if.unit                  cfg,
           osd_axis_if.rx                   grant,
    output logic               [TIME_W-1:0] time_base,
           osd_samp_if.snk                  live,
           osd_det_if.seq                   det,
           osd_acq_if.seq                   acq,
           osd_samp_if.src                  dly,
           osd_handover_if.src              hov,
           osd_trial_if.seq                 trial,
           osd_wb_if.snk                    wb,
           osd_ctx_if.seq                   ctx,
           osd_rpt_if.seq                   rpt,
           osd_stat_if.seq                  stat
);

  localparam int NSB = P / SUBBLOCK_SYMS;
  localparam int LANEW = $clog2(2 * P);

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      time_base <= '0;
    end else begin
      time_base <= time_base + TIME_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Grant queue
  // ---------------------------------------------------------------------------
  logic                      pop_match;
  logic                      match_nocontext;
  logic                      start_before;
  logic                      head_valid;
  osd_bs_grant_t             head;
  logic                      head_armed;
  osd_ctx_t                  head_entry;
  logic          [2*NSB-1:0] head_before;
  logic          [2*NSB-1:0] head_inside;
  logic                      arm_req;
  logic          [ONU_W-1:0] arm_onu;
  logic                      arm_grant;
  logic                      arm_rsp_valid;
  osd_ctx_t                  arm_rsp;
  logic                      fwd_valid;
  logic          [ONU_W-1:0] fwd_onu;
  osd_ctx_t                  fwd_entry;
  logic                      fill_head_valid;
  osd_bs_fill_t              fill_head;
  logic                      fill_grant_valid;
  osd_bs_fill_t              fill_grant;

  osd_burst_seq_grant #(
      .P(P)
  ) u_grant (
      .clk             (clk),
      .rst             (rst),
      .time_base       (time_base),
      .grant_valid     (grant.tvalid),
      .grant_data      (osd_grant_t'(grant.tdata)),
      .grant_ready     (grant.tready),
      .rsv_ready       (rpt.rsv_ready),
      .rsv_slot        (rpt.rsv_slot),
      .rsv_valid       (rpt.rsv_valid),
      .pop_match       (pop_match),
      .match_nocontext (match_nocontext),
      .start_before    (start_before),
      .head_valid      (head_valid),
      .head            (head),
      .head_armed      (head_armed),
      .head_entry      (head_entry),
      .head_before     (head_before),
      .head_inside     (head_inside),
      .arm_req         (arm_req),
      .arm_onu         (arm_onu),
      .arm_grant       (arm_grant),
      .arm_rsp_valid   (arm_rsp_valid),
      .arm_rsp         (arm_rsp),
      .fwd_valid       (fwd_valid),
      .fwd_onu         (fwd_onu),
      .fwd_entry       (fwd_entry),
      .fill_head_valid (fill_head_valid),
      .fill_head       (fill_head),
      .fill_grant_valid(fill_grant_valid),
      .fill_grant      (fill_grant),
      .level           (stat.grant_level)
  );

  // ---------------------------------------------------------------------------
  // Detector and matching
  // ---------------------------------------------------------------------------
  logic          [  NCTX-1:0]      ctx_busy;
  logic          [  NCTX-1:0]      ctx_free;
  logic          [  NCTX-1:0][7:0] ctx_age;
  logic                            event_full;
  logic                            alloc_valid;
  logic                            alloc_ctx;
  logic          [ SEQ_W-1:0]      alloc_seq;
  logic          [ ONU_W-1:0]      alloc_onu;
  osd_ctx_t                        alloc_entry;
  logic          [       1:0]      alloc_age;
  osd_bs_event_t                   alloc_event;
  logic          [ SEQ_W-1:0]      upd_seq;
  logic                            upd_trunc;
  logic          [TIME_W-1:0]      upd_trunc_cycle;
  logic                            upd_trunc_early;
  logic                            upd_collision;
  logic                            job_start;
  logic          [ LANEW-1:0]      job_lane;

  assign ctx_free = ~ctx_busy;

  osd_burst_seq_detect #(
      .P(P)
  ) u_detect (
      .clk            (clk),
      .rst            (rst),
      .time_base      (time_base),
      .rx_enable      (cfg.cfg.rx_enable),
      .det_on         (cfg.cfg.det_on),
      .det_off        (cfg.cfg.det_off),
      .det_count      (cfg.cfg.det_count),
      .loss_count     (cfg.cfg.loss_count),
      .step_shift     (cfg.cfg.step_shift),
      .pwr_valid      (det.pwr_valid),
      .sub_power      (det.sub_power),
      .agc_done       (det.agc_done),
      .agc_power      (det.agc_power),
      .head_valid     (head_valid),
      .head           (head),
      .head_armed     (head_armed),
      .head_entry     (head_entry),
      .head_before    (head_before),
      .head_inside    (head_inside),
      .pop_match      (pop_match),
      .match_nocontext(match_nocontext),
      .start_before   (start_before),
      .ctx_free       (ctx_free),
      .event_full     (event_full),
      .alloc_valid    (alloc_valid),
      .alloc_ctx      (alloc_ctx),
      .alloc_seq      (alloc_seq),
      .alloc_onu      (alloc_onu),
      .alloc_entry    (alloc_entry),
      .alloc_age      (alloc_age),
      .alloc_event    (alloc_event),
      .job_start      (job_start),
      .job_ctx        (acq.ctx),
      .job_lane       (job_lane),
      .live_active    (acq.live_active),
      .live_cycle     (acq.live_cycle),
      .live_length    (acq.live_length),
      .live_epoch     (acq.live_epoch),
      .upd_seq        (upd_seq),
      .upd_trunc      (upd_trunc),
      .upd_trunc_cycle(upd_trunc_cycle),
      .upd_trunc_early(upd_trunc_early),
      .upd_collision  (upd_collision),
      .stat_detect    (stat.detect),
      .stat_unmatched (stat.unmatched)
  );

  assign acq.start     = job_start;
  assign acq.lane      = job_lane;
  assign det.agc_start = job_start;
  assign det.agc_lane  = job_lane;

  // ---------------------------------------------------------------------------
  // Acquisition contexts
  // ---------------------------------------------------------------------------
  logic                                take_valid;
  logic     [ SEQ_W-1:0]               take_seq;
  logic                                take_ctx;
  logic                                take_trunc_early;
  logic                                take_collision;
  logic     [TIME_W-1:0]               take_t_detect;
  osd_acq_t                            take_acq;

  logic                                snap_valid;
  logic                                snap_index;
  logic     [       3:0][2*P*FE_W-1:0] snap_word;

  osd_burst_seq_ctx #(
      .P(P)
  ) u_ctx (
      .clk              (clk),
      .rst              (rst),
      .freq_prior_enable(cfg.cfg.freq_prior_enable),
      .trial_enable     (cfg.cfg.trial_enable),
      .offset_enable    (cfg.cfg.offset_seed_enable),
      .gd_coef          (cfg.cfg.gd_coef),
      .alloc_valid      (alloc_valid),
      .alloc_ctx        (alloc_ctx),
      .alloc_seq        (alloc_seq),
      .alloc_onu        (alloc_onu),
      .alloc_entry      (alloc_entry),
      .alloc_age        (alloc_age),
      .alloc_event      (alloc_event),
      .live_word        ({live.y_im, live.y_re, live.x_im, live.x_re}),
      .upd_seq          (upd_seq),
      .upd_trunc        (upd_trunc),
      .upd_trunc_early  (upd_trunc_early),
      .agc_done         (det.agc_done),
      .agc_gain         (det.agc_gain),
      .clk_valid        (acq.clk_valid),
      .clk_ctx          (acq.clk_ctx),
      .clk_phase        (acq.clk_phase),
      .clk_weak         (acq.clk_weak),
      .pmd_valid        (acq.pmd_valid),
      .pmd_ctx          (acq.pmd_ctx),
      .pmd_tau          (acq.pmd_tau),
      .pmd_p1           (acq.pmd_p1),
      .pmd_p2           (acq.pmd_p2),
      .pmd_p3           (acq.pmd_p3),
      .pmd_weak         (acq.pmd_weak),
      .stk_valid        (acq.stk_valid),
      .stk_ctx          (acq.stk_ctx),
      .stk_a_re         (acq.stk_a_re),
      .stk_a_im         (acq.stk_a_im),
      .stk_b_re         (acq.stk_b_re),
      .stk_b_im         (acq.stk_b_im),
      .stk_confident    (acq.stk_confident),
      .stk_conf_ratio   (acq.stk_conf_ratio),
      .stk_pdl          (acq.stk_pdl),
      .fwd_valid        (fwd_valid),
      .fwd_onu          (fwd_onu),
      .fwd_entry        (fwd_entry),
      .take_valid       (take_valid),
      .take_seq         (take_seq),
      .take_ctx         (take_ctx),
      .take_trunc_early (take_trunc_early),
      .take_collision   (take_collision),
      .take_t_detect    (take_t_detect),
      .take_acq         (take_acq),
      .snap_valid       (snap_valid),
      .snap_index       (snap_index),
      .snap_word        (snap_word),
      .trial_gain       (trial.gain),
      .trial_clk_phase  (trial.clk_phase),
      .trial_prepare    (trial.prepare),
      .trial_offset     (trial.offset),
      .trial_use_offset (trial.offset_valid),
      .trial_start      (trial.start),
      .trial_pmd_tau    (trial.pmd_tau),
      .trial_pmd_p1     (trial.pmd_p1),
      .trial_pmd_p2     (trial.pmd_p2),
      .trial_pmd_p3     (trial.pmd_p3),
      .trial_pmd_weak   (trial.pmd_weak),
      .seed_valid       (trial.seed_valid),
      .seed_a_re        (trial.a_re),
      .seed_a_im        (trial.a_im),
      .seed_b_re        (trial.b_re),
      .seed_b_im        (trial.b_im),
      .seed_confident   (trial.confident),
      .busy             (ctx_busy),
      .age              (ctx_age)
  );

  assign stat.ctx_busy   = ctx_busy;
  assign stat.burst_live = acq.live_active;

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  logic ram_read;
  logic ram_write;
  logic ram_read_written;

  osd_burst_seq_delay #(
      .P(P)
  ) u_delay (
      .clk             (clk),
      .rst             (rst),
      .time_base       (time_base),
      .live_valid      (live.valid),
      .live_x_re       (live.x_re),
      .live_x_im       (live.x_im),
      .live_y_re       (live.y_re),
      .live_y_im       (live.y_im),
      .snap_valid      (snap_valid),
      .snap_index      (snap_index),
      .snap_word       (snap_word),
      .dly_valid       (dly.valid),
      .dly_x_re        (dly.x_re),
      .dly_x_im        (dly.x_im),
      .dly_y_re        (dly.y_re),
      .dly_y_im        (dly.y_im),
      .dly_sb          (dly.sb),
      .event_push      (alloc_valid),
      .event_data      (alloc_event),
      .event_full      (event_full),
      .upd_seq         (upd_seq),
      .upd_trunc       (upd_trunc),
      .upd_trunc_cycle (upd_trunc_cycle),
      .upd_trunc_early (upd_trunc_early),
      .upd_collision   (upd_collision),
      .take_valid      (take_valid),
      .take_seq        (take_seq),
      .take_ctx        (take_ctx),
      .take_trunc_early(take_trunc_early),
      .take_collision  (take_collision),
      .take_t_detect   (take_t_detect),
      .take_acq        (take_acq),
      .hov_valid       (hov.valid),
      .hov_sb          (hov.sb),
      .hov_acq         (hov.acq),
      .ram_read        (ram_read),
      .ram_write       (ram_write),
      .ram_read_written(ram_read_written)
  );

  // ---------------------------------------------------------------------------
  // ONU context table
  // ---------------------------------------------------------------------------
  logic wb_overflow;

  osd_burst_seq_table u_table (
      .clk          (clk),
      .rst          (rst),
      .wb_valid     (wb.valid),
      .wb_onu       (wb.onu),
      .wb_entry     (wb.ctx),
      .arm_req      (arm_req),
      .arm_onu      (arm_onu),
      .arm_grant    (arm_grant),
      .arm_rsp_valid(arm_rsp_valid),
      .arm_rsp      (arm_rsp),
      .reg_req      (ctx.req),
      .reg_we       (ctx.we),
      .reg_index    (ctx.index),
      .reg_word     (ctx.word),
      .reg_wdata    (ctx.wdata),
      .reg_strb     (ctx.strb),
      .reg_ack      (ctx.ack),
      .reg_rdata    (ctx.rdata),
      .fwd_valid    (fwd_valid),
      .fwd_onu      (fwd_onu),
      .fwd_entry    (fwd_entry),
      .wb_overflow  (wb_overflow)
  );

  // ---------------------------------------------------------------------------
  // Reports without data
  // ---------------------------------------------------------------------------
  logic fill_overflow;

  osd_burst_seq_fill u_fill (
      .clk       (clk),
      .rst       (rst),
      .push_a    (fill_head_valid),
      .fill_a    (fill_head),
      .push_b    (fill_grant_valid),
      .fill_b    (fill_grant),
      .seq_valid (rpt.seq_valid),
      .seq_ready (rpt.seq_ready),
      .seq_slot  (rpt.seq_slot),
      .seq_report(rpt.seq_report),
      .overflow  (fill_overflow)
  );

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  // The write-back always carries a full entry, so its field mask is not
  // needed. The overflow flags and context ages are read by the checkers.
  logic unused;
  assign unused = ^{grant.tuser, grant.tlast, wb.mask, live.sb, cfg.cfg, ctx_age,
                    wb_overflow, fill_overflow, ram_read, ram_write, ram_read_written};

endmodule
