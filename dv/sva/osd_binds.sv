// =============================================================================
// osd_binds.sv : checker binds into the top level
// =============================================================================

// Every checker is bound at the top, where each interface is seen whole.

bind osd_top osd_burst_seq_sva #(
    .P(P)
) u_burst_seq_sva (
    .clk             (clk),
    .rst             (rst),
    .rsv_valid       (rpt.rsv_valid && rpt.rsv_ready),
    .rsv_slot        (rpt.rsv_slot),
    .seq_valid       (rpt.seq_valid),
    .seq_ready       (rpt.seq_ready),
    .seq_slot        (rpt.seq_slot),
    .mon_valid       (rpt.mon_valid),
    .mon_ready       (rpt.mon_ready),
    .mon_slot        (rpt.mon_slot),
    .acq_start       (acq.start),
    .acq_ctx         (acq.ctx),
    .stk_valid       (acq.stk_valid),
    .stk_ctx         (acq.stk_ctx),
    .match_nocontext (u_burst_seq.match_nocontext),
    .ctx_busy        (u_burst_seq.ctx_busy),
    .alloc_age       (u_burst_seq.alloc_age),
    .hov_valid       (hov.valid),
    .dly_active      (dly.sb.active),
    .dly_first       (dly.sb.first),
    .dly_last        (dly.sb.last),
    .dly_cycle       (dly.sb.cycle),
    .dly_trial       (dly.sb.trial),
    .trial_prepare   (trial.prepare),
    .trial_start     (trial.start),
    .seed_valid      (trial.seed_valid),
    .trial_enable    (cfg.cfg.trial_enable),
    .ram_read        (u_burst_seq.ram_read),
    .ram_write       (u_burst_seq.ram_write),
    .ram_read_written(u_burst_seq.ram_read_written),
    .fill_overflow   (u_burst_seq.fill_overflow),
    .wb_overflow     (u_burst_seq.wb_overflow),
    .ctx_req         (ctx.req),
    .ctx_ack         (ctx.ack),
    .ctx_we          (ctx.we),
    .ctx_index       (ctx.index),
    .ctx_word        (ctx.word),
    .ctx_wdata       (ctx.wdata),
    .wb_valid        (wb.valid),
    .wb_onu          (wb.onu),
    .wb_entry        (wb.ctx),
    .time_base       (u_burst_seq.time_base),
    .rsv_ready       (rpt.rsv_ready),
    .grant_ready     (grant.tready),
    .head_valid      (u_burst_seq.head_valid),
    .head_slot       (u_burst_seq.head.slot),
    .head_onu        (u_burst_seq.head.onu),
    .head_win_end    (u_burst_seq.head.win_end),
    .head_armed      (u_burst_seq.head_armed),
    .head_entry      (u_burst_seq.head_entry),
    .grant_level     (u_burst_seq.stat.grant_level),
    .pop_match       (u_burst_seq.pop_match),
    .fill_head_valid (u_burst_seq.fill_head_valid),
    .fill_head_slot  (u_burst_seq.fill_head.slot),
    .fill_grant_valid(u_burst_seq.fill_grant_valid),
    .fill_grant_slot (u_burst_seq.fill_grant.slot),
    .fill_push_a     (u_burst_seq.fill_head_valid),
    .fill_slot_a     (u_burst_seq.fill_head.slot),
    .fill_push_b     (u_burst_seq.fill_grant_valid),
    .fill_slot_b     (u_burst_seq.fill_grant.slot),
    .ctx_strb        (ctx.strb),
    .ctx_rdata       (ctx.rdata),
    .fwd_valid       (u_burst_seq.fwd_valid),
    .fwd_onu         (u_burst_seq.fwd_onu),
    .fwd_entry       (u_burst_seq.fwd_entry),
    .alloc_valid     (u_burst_seq.alloc_valid),
    .alloc_ctx       (u_burst_seq.alloc_ctx),
    .ctx_age         (u_burst_seq.ctx_age),
    .ctx_onu         ({u_burst_seq.u_ctx.ctx[1].onu, u_burst_seq.u_ctx.ctx[0].onu}),
    .ctx_gain        ({u_burst_seq.u_ctx.ctx[1].gain_ctx, u_burst_seq.u_ctx.ctx[0].gain_ctx}),
    .ctx_clk         ({u_burst_seq.u_ctx.ctx[1].clk_ctx, u_burst_seq.u_ctx.ctx[0].clk_ctx}),
    .ctx_clk_valid   ({u_burst_seq.u_ctx.ctx[1].clk_ctx_valid, u_burst_seq.u_ctx.ctx[0].clk_ctx_valid}),
    .ctx_clk_done    ({u_burst_seq.u_ctx.ctx[1].clk_done, u_burst_seq.u_ctx.ctx[0].clk_done}),
    .clk_valid       (acq.clk_valid),
    .clk_ctx         (acq.clk_ctx),
    .move            (u_burst_seq.u_ctx.move),
    .move_ctx        (u_burst_seq.u_ctx.move_ctx),
    .take_now        (u_burst_seq.u_ctx.take_hold || u_burst_seq.u_ctx.take_live),
    .take_from_hold  (u_burst_seq.u_ctx.take_hold),
    .take_ctx        (u_burst_seq.take_ctx),
    .take_onu        (u_burst_seq.u_ctx.src.onu),
    .take_freq       (u_burst_seq.take_acq.freq_prior),
    .take_freq_valid (u_burst_seq.take_acq.freq_prior_valid),
    .freq_prior_enable(cfg.cfg.freq_prior_enable)
);

bind osd_top osd_regfile_sva u_regfile_sva (
    .clk      (clk),
    .rst      (rst),
    .psel     (psel),
    .penable  (penable),
    .pready   (pready),
    .rsv_valid(rpt.rsv_valid),
    .rsv_ready(rpt.rsv_ready),
    .rsv_slot (rpt.rsv_slot),
    .seq_valid(rpt.seq_valid && rpt.seq_ready),
    .seq_slot (rpt.seq_slot),
    .mon_valid(rpt.mon_valid && rpt.mon_ready),
    .mon_slot (rpt.mon_slot),
    .tvalid   (rpt_tvalid),
    .tready   (rpt_tready),
    .tdata    (rpt_tdata),
    .tlast    (rpt_tlast),
    .cap_read (mreg.cap_read)
);

bind osd_top osd_monitor_sva u_monitor_sva (
    .clk       (clk),
    .rst       (rst),
    .hov_valid (hov.valid),
    .dem_valid (dem.valid),
    .dem_active(dem.sb.active),
    .dem_first (dem.sb.first),
    .dem_last  (dem.sb.last),
    .mon_valid (rpt.mon_valid),
    .mon_ready (rpt.mon_ready),
    .wb_valid  (wb.valid),
    .dgd_busy  (u_monitor.dgd_wait),
    .report_dgd(rpt.mon_report.dgd),
    .cap_state (mreg.cap_state),
    .cap_count (mreg.cap_count),
    .cap_read  (mreg.cap_read)
);

bind osd_top osd_frontend_sva #(
    .P(P)
) u_frontend_sva (
    .clk       (clk),
    .rst       (rst),
    .live_valid(live.valid),
    .pwr_valid (det.pwr_valid),
    .live_sb   (live.sb),
    .agc_start (det.agc_start),
    .agc_done  (det.agc_done)
);

bind osd_top osd_timing_sva #(
    .P(P)
) u_timing_sva (
    .clk            (clk),
    .rst            (rst),
    .acq_start      (acq.start),
    .acq_ctx        (acq.ctx),
    .clk_valid      (acq.clk_valid),
    .pmd_valid      (acq.pmd_valid),
    .pmd_ctx        (acq.pmd_ctx),
    .pmd_tau        (acq.pmd_tau),
    .pmd_p1         (acq.pmd_p1),
    .pmd_p2         (acq.pmd_p2),
    .pmd_p3         (acq.pmd_p3),
    .pmd_weak       (acq.pmd_weak),
    .pmd_pass       (u_timing.pass_valid),
    .clk_cordic_busy(u_timing.u_clock.post[2]),
    .dly_valid      (dly.valid),
    .dly_sb         (dly.sb),
    .hov_valid      (hov.valid),
    .out_valid      (smp.valid),
    .out_sb         (smp.sb),
    .track_offset   (u_timing.offset),
    .track_centre   (u_timing.centre)
);

bind osd_top osd_stokes_sva #(
    .P(P)
) u_stokes_sva (
    .clk             (clk),
    .rst             (rst),
    .acq_start       (acq.start),
    .acq_ctx         (acq.ctx),
    .stk_valid       (acq.stk_valid),
    .stk_ctx         (acq.stk_ctx),
    .stk_a_re        (acq.stk_a_re),
    .stk_a_im        (acq.stk_a_im),
    .stk_b_re        (acq.stk_b_re),
    .stk_b_im        (acq.stk_b_im),
    .stk_confident   (acq.stk_confident),
    .reseed_valid    (reseed.valid),
    .reseed_confident(reseed.confident),
    .reseed_a_re     (reseed.a_re),
    .reseed_a_im     (reseed.a_im),
    .reseed_b_re     (reseed.b_re),
    .reseed_b_im     (reseed.b_im),
    .solver_in_valid (u_stokes.u_solver.in_valid),
    .solver_in_kind  (u_stokes.u_solver.in_kind),
    .solver_a_start  (u_stokes.u_solver.a_start),
    .solver_a_busy   (u_stokes.u_solver.a_busy),
    .solver_a_done   (u_stokes.u_solver.a_done),
    .solver_b_busy   (u_stokes.u_solver.b_busy),
    .solver_drop     (u_stokes.u_solver.drop_payload)
);

bind osd_top osd_mimo_sva u_mimo_sva (
    .clk          (clk),
    .rst          (rst),
    .in_valid     (smp.valid),
    .in_sb        (smp.sb),
    .taps_load    (taps.load),
    .taps_epoch   (taps.epoch),
    .taps_re      (taps.re),
    .use_re       (u_mimo.tap_use_re),
    .trial_start  (trial.start),
    .trial_decided(trial.decided),
    .trial_shift  (trial.shift),
    .out_valid    (eq.valid),
    .out_sb       (eq.sb)
);

bind osd_top osd_freq_sva u_freq_sva (
    .clk           (clk),
    .rst           (rst),
    .eq_valid      (eq.valid),
    .eq_sb         (eq.sb),
    .out_valid     (nco.valid),
    .out_sb        (nco.sb),
    .rot_step_valid(rot.step_valid),
    .evt_frq_valid (evt.frq_valid)
);

bind osd_top osd_demapper_sva #(
    .P(P)
) u_demapper_sva (
    .clk          (clk),
    .rst          (rst),
    .in_valid     (dem.valid),
    .in_sym_valid (dem.sym_valid),
    .in_beat_first(dem.beat_first),
    .in_beat_last (dem.beat_last),
    .llr_tvalid   (llr_tvalid),
    .llr_tlast    (llr_tlast),
    .llr_tuser    (llr_tuser),
    .llr_tdata    (llr_tdata)
);

bind osd_tap_update osd_tap_update_sva #(.P(P)) u_tap_update_sva (.*);

bind osd_burst_seq_delay osd_burst_seq_delay_sva #(
    .NFIELD     (NFIELD),
    .NGROUP     (NGROUP),
    .NVALID     (NVALID),
    .ADDR_W     (ADDR_W),
    .VALID_ROW_W(VALID_ROW_W)
) u_delay_sva (.*);

bind osd_burst_seq_ctx osd_burst_seq_snap_sva #(.SNAP_NGROUP(SNAP_NGROUP)) u_snap_sva (.*);

bind osd_top osd_carrier_sva #(
    .P(P)
) u_carrier_sva (
    .clk            (clk),
    .rst            (rst),
    .in_valid       (nco.valid),
    .in_sb          (nco.sb),
    .out_valid      (dem.valid),
    .out_sb         (dem.sb),
    .out_sym_valid  (dem.sym_valid),
    .out_pilot      (dem.pilot),
    .out_beat_first (dem.beat_first),
    .out_beat_last  (dem.beat_last),
    .evt_sync_done  (evt.car_sync_done),
    .evt_sync_ok    (evt.car_sync_ok),
    .evt_noise_valid(evt.car_noise_valid),
    .evt_locked     (evt.car_locked),
    .evt_skew       (evt.car_skew),
    .ffb_valid      (ffb.valid),
    .ffb_delta      (ffb.delta),
    .sync_done      (u_carrier.sync_done),
    .quad_done      (u_carrier.quad_done),
    .vv_phase_valid (u_carrier.vv_phase_valid),
    .vv_phase_x     (u_carrier.vv_phase_x),
    .vv_phase_y     (u_carrier.vv_phase_y)
);
