rtl/common/osd_pkg.sv
rtl/frontend/osd_fe_pkg.sv
rtl/burst_seq/osd_burst_seq_pkg.sv
rtl/carrier/osd_car_pkg.sv
rtl/carrier/osd_car_tables_pkg.sv
rtl/tap_update/osd_tap_arith_pkg.sv
rtl/tap_update/osd_tap_pmd_table_pkg.sv
rtl/freq/osd_freq_pkg.sv
rtl/common/osd_acq_if.sv
rtl/common/osd_apb_if.sv
rtl/common/osd_axis_if.sv
rtl/common/osd_cfg_if.sv
rtl/common/osd_ctx_if.sv
rtl/common/osd_dem_if.sv
rtl/common/osd_det_if.sv
rtl/common/osd_err_if.sv
rtl/common/osd_evt_if.sv
rtl/common/osd_ffb_if.sv
rtl/common/osd_handover_if.sv
rtl/common/osd_reseed_if.sv
rtl/common/osd_rot_if.sv
rtl/common/osd_rpt_if.sv
rtl/common/osd_samp_if.sv
rtl/common/osd_stat_if.sv
rtl/common/osd_trial_if.sv
rtl/common/osd_sym_if.sv
rtl/common/osd_tap_if.sv
rtl/common/osd_wb_if.sv
rtl/monitor/osd_monitor_if.sv
rtl/common/osd_ram_1p.sv
rtl/common/osd_ram_1r1w.sv
rtl/frontend/osd_fe_agc.sv
rtl/frontend/osd_fe_dc.sv
rtl/frontend/osd_fe_dc_lane.sv
rtl/frontend/osd_fe_deskew.sv
rtl/frontend/osd_fe_deskew_lane.sv
rtl/frontend/osd_fe_iq.sv
rtl/frontend/osd_fe_iq_lane.sv
rtl/frontend/osd_fe_power.sv
rtl/frontend/osd_fe_power_block.sv
rtl/frontend/osd_frontend.sv
rtl/frontend/osd_lagrange_coef.sv
rtl/frontend/osd_tree_sum.sv
rtl/burst_seq/osd_burst_seq.sv
rtl/burst_seq/osd_burst_seq_ctx.sv
rtl/burst_seq/osd_burst_seq_delay.sv
rtl/burst_seq/osd_burst_seq_detect.sv
rtl/burst_seq/osd_burst_seq_fill.sv
rtl/burst_seq/osd_burst_seq_grant.sv
rtl/burst_seq/osd_burst_seq_run.sv
rtl/burst_seq/osd_burst_seq_table.sv
rtl/timing/osd_timing.sv
rtl/timing/osd_timing_line_lane.sv
rtl/timing/osd_timing_clock.sv
rtl/timing/osd_timing_cordic.sv
rtl/timing/osd_timing_farrow_lane.sv
rtl/timing/osd_timing_farrow.sv
rtl/timing/osd_timing_pmd.sv
rtl/timing/osd_timing_ted_lane.sv
rtl/timing/osd_timing_track.sv
rtl/stokes/osd_stokes.sv
rtl/stokes/osd_stokes_accum.sv
rtl/stokes/osd_stokes_div.sv
rtl/stokes/osd_stokes_jacobi.sv
rtl/stokes/osd_stokes_lane.sv
rtl/stokes/osd_stokes_pdl.sv
rtl/stokes/osd_stokes_pdl_table.sv
rtl/stokes/osd_stokes_seed.sv
rtl/stokes/osd_stokes_solver.sv
rtl/stokes/osd_stokes_tree.sv
rtl/mimo/osd_mimo_lane.sv
rtl/mimo/osd_mimo.sv
rtl/tap_update/osd_tap_acc.sv
rtl/tap_update/osd_tap_centre.sv
rtl/tap_update/osd_tap_cmac.sv
rtl/tap_update/osd_tap_dd16_bound.sv
rtl/tap_update/osd_tap_estimate.sv
rtl/tap_update/osd_tap_grad_lane.sv
rtl/tap_update/osd_tap_grad.sv
rtl/tap_update/osd_tap_half.sv
rtl/tap_update/osd_tap_health.sv
rtl/tap_update/osd_tap_match.sv
rtl/tap_update/osd_tap_regress_bank.sv
rtl/tap_update/osd_tap_regress.sv
rtl/tap_update/osd_tap_scale_table.sv
rtl/tap_update/osd_tap_rotation.sv
rtl/tap_update/osd_tap_seed.sv
rtl/tap_update/osd_tap_step_scale.sv
rtl/tap_update/osd_tap_trial.sv
rtl/tap_update/osd_tap_turn.sv
rtl/tap_update/osd_tap_update.sv
rtl/freq/osd_freq.sv
rtl/freq/osd_freq_coarse.sv
rtl/freq/osd_freq_fine.sv
rtl/freq/osd_freq_lag.sv
rtl/freq/osd_freq_lane.sv
rtl/freq/osd_freq_nco.sv
rtl/freq/osd_freq_nco_lane.sv
rtl/freq/osd_freq_sin_rom.sv
rtl/carrier/osd_car_atan.sv
rtl/carrier/osd_car_bps.sv
rtl/carrier/osd_car_bps_lane.sv
rtl/carrier/osd_car_class.sv
rtl/carrier/osd_car_delay.sv
rtl/carrier/osd_car_derot_lane.sv
rtl/carrier/osd_car_derot.sv
rtl/carrier/osd_car_err_lane.sv
rtl/carrier/osd_car_err.sv
rtl/carrier/osd_car_frame.sv
rtl/carrier/osd_car_known.sv
rtl/carrier/osd_car_known_block.sv
rtl/carrier/osd_car_noise_block.sv
rtl/carrier/osd_car_noise.sv
rtl/carrier/osd_car_pilot.sv
rtl/carrier/osd_car_quad_block.sv
rtl/carrier/osd_car_quad.sv
rtl/carrier/osd_car_sincos.sv
rtl/carrier/osd_car_sync_lane.sv
rtl/carrier/osd_car_sync.sv
rtl/carrier/osd_car_tree.sv
rtl/carrier/osd_car_vv_lane.sv
rtl/carrier/osd_car_vv.sv
rtl/carrier/osd_carrier.sv
rtl/demapper/osd_demapper_lane.sv
rtl/demapper/osd_demapper.sv
rtl/monitor/osd_monitor_dgd.sv
rtl/monitor/osd_monitor_capture.sv
rtl/monitor/osd_monitor.sv
rtl/regfile/osd_regfile.sv
rtl/top/osd_top.sv
