// =============================================================================
// osd_pnr_monitor.sv : monitor with flat ports for layout
// =============================================================================

module osd_pnr_monitor
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input logic clk,
    input logic rst,
    // configuration
    input osd_cfg_t cfg_cfg,
    // handover
    input logic hov_valid,
    input osd_sb_t hov_sb,
    input osd_acq_t hov_acq,
    // symbols
    input logic dem_valid,
    input logic [P-1:0][SYM_W-1:0] dem_x_re,
    input logic [P-1:0][SYM_W-1:0] dem_x_im,
    input logic [P-1:0][SYM_W-1:0] dem_y_re,
    input logic [P-1:0][SYM_W-1:0] dem_y_im,
    input logic [P-1:0] dem_sym_valid,
    input logic [P-1:0] dem_pilot,
    input logic dem_beat_first,
    input logic dem_beat_last,
    input logic dem_zero,
    input logic [15:0] dem_llr_scale,
    input osd_sb_t dem_sb,
    // events
    input logic evt_car_sync_done,
    input logic evt_car_sync_ok,
    input logic evt_car_swap,
    input logic evt_car_slip,
    input logic evt_car_noise_valid,
    input logic [15:0] evt_car_noise,
    input logic evt_car_locked,
    input logic [1:0] evt_car_skew,
    input logic evt_tap_reseed,
    input logic evt_tap_dd,
    input logic evt_frq_valid,
    input logic signed [FREQ_W-1:0] evt_frq_value,
    // taps
    input logic taps_load,
    input logic [NFILT-1:0][NTAPS-1:0][TAP_W-1:0] taps_re,
    input logic [NFILT-1:0][NTAPS-1:0][TAP_W-1:0] taps_im,
    input logic [EPOCH_W-1:0] taps_epoch,
    // trial decision
    input logic trial_decided,
    input logic signed [1:0] trial_shift,
    // report fill
    output logic rpt_mon_valid,
    input logic rpt_mon_ready,
    output logic [RPT_SLOT_W-1:0] rpt_mon_slot,
    output osd_report_t rpt_mon_report,
    // write-back
    output logic wb_valid,
    output logic [ONU_W-1:0] wb_onu,
    output logic [2:0] wb_mask,
    output osd_ctx_t wb_ctx,
    // monitor registers
    output logic signed [FREQ_W-1:0] mreg_freq_acq,
    input logic mreg_cap_arm,
    input logic mreg_cap_cancel,
    input logic [1:0] mreg_cap_mode,
    input logic [7:0] mreg_cap_match,
    input logic [3:0] mreg_cap_code,
    output logic [2:0] mreg_cap_state,
    output logic [10:0] mreg_cap_count,
    output logic [TAG_W-1:0] mreg_cap_tag,
    output logic [ONU_W-1:0] mreg_cap_onu,
    output logic [3:0] mreg_cap_status,
    input logic mreg_cap_read,
    input logic [10:0] mreg_cap_index,
    output logic [31:0] mreg_cap_rdata
);

  osd_cfg_if cfg ();
  osd_handover_if hov ();
  osd_dem_if #(.P(P)) dem ();
  osd_evt_if evt ();
  osd_tap_if taps ();
  osd_trial_if trial ();
  osd_rpt_if rpt ();
  osd_wb_if wb ();
  osd_monitor_if mreg ();

  // configuration and handover
  assign cfg.cfg             = cfg_cfg;
  assign hov.valid           = hov_valid;
  assign hov.sb              = hov_sb;
  assign hov.acq             = hov_acq;

  // symbols
  assign dem.valid           = dem_valid;
  assign dem.x_re            = dem_x_re;
  assign dem.x_im            = dem_x_im;
  assign dem.y_re            = dem_y_re;
  assign dem.y_im            = dem_y_im;
  assign dem.sym_valid       = dem_sym_valid;
  assign dem.pilot           = dem_pilot;
  assign dem.beat_first      = dem_beat_first;
  assign dem.beat_last       = dem_beat_last;
  assign dem.zero            = dem_zero;
  assign dem.llr_scale       = dem_llr_scale;
  assign dem.sb              = dem_sb;

  // events
  assign evt.car_sync_done   = evt_car_sync_done;
  assign evt.car_sync_ok     = evt_car_sync_ok;
  assign evt.car_swap        = evt_car_swap;
  assign evt.car_slip        = evt_car_slip;
  assign evt.car_noise_valid = evt_car_noise_valid;
  assign evt.car_noise       = evt_car_noise;
  assign evt.car_locked      = evt_car_locked;
  assign evt.car_skew        = evt_car_skew;
  assign evt.tap_reseed      = evt_tap_reseed;
  assign evt.tap_dd          = evt_tap_dd;
  assign evt.frq_valid       = evt_frq_valid;
  assign evt.frq_value       = evt_frq_value;

  // taps and trial decision
  assign taps.load           = taps_load;
  assign taps.re             = taps_re;
  assign taps.im             = taps_im;
  assign taps.epoch          = taps_epoch;
  assign trial.decided       = trial_decided;
  assign trial.shift         = trial_shift;

  // report fill and write-back
  assign rpt_mon_valid       = rpt.mon_valid;
  assign rpt.mon_ready       = rpt_mon_ready;
  assign rpt_mon_slot        = rpt.mon_slot;
  assign rpt_mon_report      = rpt.mon_report;
  assign wb_valid            = wb.valid;
  assign wb_onu              = wb.onu;
  assign wb_mask             = wb.mask;
  assign wb_ctx              = wb.ctx;

  // monitor registers
  assign mreg_freq_acq       = mreg.freq_acq;
  assign mreg.cap_arm        = mreg_cap_arm;
  assign mreg.cap_cancel     = mreg_cap_cancel;
  assign mreg.cap_mode       = mreg_cap_mode;
  assign mreg.cap_match      = mreg_cap_match;
  assign mreg.cap_code       = mreg_cap_code;
  assign mreg_cap_state      = mreg.cap_state;
  assign mreg_cap_count      = mreg.cap_count;
  assign mreg_cap_tag        = mreg.cap_tag;
  assign mreg_cap_onu        = mreg.cap_onu;
  assign mreg_cap_status     = mreg.cap_status;
  assign mreg.cap_read       = mreg_cap_read;
  assign mreg.cap_index      = mreg_cap_index;
  assign mreg_cap_rdata      = mreg.cap_rdata;

  osd_monitor #(
      .P(P)
  ) u_monitor (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg),
      .hov  (hov),
      .dem  (dem),
      .evt  (evt),
      .taps (taps),
      .trial(trial),
      .rpt  (rpt),
      .wb   (wb),
      .mreg (mreg)
  );

endmodule
