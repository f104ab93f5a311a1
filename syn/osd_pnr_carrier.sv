// =============================================================================
// osd_pnr_carrier.sv : carrier recovery with flat ports for layout
// =============================================================================

module osd_pnr_carrier
  import osd_pkg::*;
#(
    parameter  int P  = 64,
    localparam int NG = (P < 16) ? P : 16
) (
    input logic clk,
    input logic rst,
    // configuration
    input osd_cfg_t cfg_cfg,
    // input
    input logic in_valid,
    input logic [P-1:0][SYM_W-1:0] in_x_re,
    input logic [P-1:0][SYM_W-1:0] in_x_im,
    input logic [P-1:0][SYM_W-1:0] in_y_re,
    input logic [P-1:0][SYM_W-1:0] in_y_im,
    input osd_sb_t in_sb,
    // derotation
    input logic rot_step_valid,
    input logic [PHASE_W-1:0] rot_phase,
    input logic signed [FREQ_W-1:0] rot_freq,
    // output
    output logic out_valid,
    output logic [P-1:0][SYM_W-1:0] out_x_re,
    output logic [P-1:0][SYM_W-1:0] out_x_im,
    output logic [P-1:0][SYM_W-1:0] out_y_re,
    output logic [P-1:0][SYM_W-1:0] out_y_im,
    output logic [P-1:0] out_sym_valid,
    output logic [P-1:0] out_pilot,
    output logic out_beat_first,
    output logic out_beat_last,
    output logic out_zero,
    output logic [15:0] out_llr_scale,
    output osd_sb_t out_sb,
    // errors
    output logic err_valid,
    output logic [EPOCH_W-1:0] err_epoch,
    output logic [CYC_W-1:0] err_cycle,
    output logic [NG-1:0][SYM_W-1:0] err_x_re,
    output logic [NG-1:0][SYM_W-1:0] err_x_im,
    output logic [NG-1:0][SYM_W-1:0] err_y_re,
    output logic [NG-1:0][SYM_W-1:0] err_y_im,
    // frequency feedback
    output logic ffb_valid,
    output logic [EPOCH_W-1:0] ffb_epoch,
    output logic signed [FREQ_W-1:0] ffb_delta,
    // events
    output logic evt_car_sync_done,
    output logic evt_car_sync_ok,
    output logic evt_car_swap,
    output logic evt_car_slip,
    output logic evt_car_noise_valid,
    output logic [15:0] evt_car_noise,
    output logic evt_car_locked,
    output logic [1:0] evt_car_skew
);

  osd_cfg_if cfg ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) in ();
  osd_rot_if rot ();
  osd_dem_if #(.P(P)) out ();
  osd_err_if #(.P(P)) err ();
  osd_ffb_if ffb ();
  osd_evt_if evt ();

  // configuration
  assign cfg.cfg = cfg_cfg;

  // input
  assign in.valid = in_valid;
  assign in.x_re = in_x_re;
  assign in.x_im = in_x_im;
  assign in.y_re = in_y_re;
  assign in.y_im = in_y_im;
  assign in.sb = in_sb;

  // derotation
  assign rot.step_valid = rot_step_valid;
  assign rot.phase = rot_phase;
  assign rot.freq = rot_freq;

  // output
  assign out_valid = out.valid;
  assign out_x_re = out.x_re;
  assign out_x_im = out.x_im;
  assign out_y_re = out.y_re;
  assign out_y_im = out.y_im;
  assign out_sym_valid = out.sym_valid;
  assign out_pilot = out.pilot;
  assign out_beat_first = out.beat_first;
  assign out_beat_last = out.beat_last;
  assign out_zero = out.zero;
  assign out_llr_scale = out.llr_scale;
  assign out_sb = out.sb;

  // errors
  assign err_valid = err.valid;
  assign err_epoch = err.epoch;
  assign err_cycle = err.cycle;
  assign err_x_re = err.x_re;
  assign err_x_im = err.x_im;
  assign err_y_re = err.y_re;
  assign err_y_im = err.y_im;

  // frequency feedback
  assign ffb_valid = ffb.valid;
  assign ffb_epoch = ffb.epoch;
  assign ffb_delta = ffb.delta;

  // events
  assign evt_car_sync_done = evt.car_sync_done;
  assign evt_car_sync_ok = evt.car_sync_ok;
  assign evt_car_swap = evt.car_swap;
  assign evt_car_slip = evt.car_slip;
  assign evt_car_noise_valid = evt.car_noise_valid;
  assign evt_car_noise = evt.car_noise;
  assign evt_car_locked = evt.car_locked;
  assign evt_car_skew = evt.car_skew;

  osd_carrier #(
      .P(P)
  ) u_carrier (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .in (in),
      .rot(rot),
      .out(out),
      .err(err),
      .ffb(ffb),
      .evt(evt)
  );

endmodule
