// =============================================================================
// osd_pnr_freq.sv : frequency estimator with flat ports for layout
// =============================================================================

module osd_pnr_freq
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
    // equalized symbols
    input logic eq_valid,
    input logic [P-1:0][SYM_W-1:0] eq_x_re,
    input logic [P-1:0][SYM_W-1:0] eq_x_im,
    input logic [P-1:0][SYM_W-1:0] eq_y_re,
    input logic [P-1:0][SYM_W-1:0] eq_y_im,
    input osd_sb_t eq_sb,
    // frequency feedback
    input logic ffb_valid,
    input logic [EPOCH_W-1:0] ffb_epoch,
    input logic signed [FREQ_W-1:0] ffb_delta,
    // output
    output logic out_valid,
    output logic [P-1:0][SYM_W-1:0] out_x_re,
    output logic [P-1:0][SYM_W-1:0] out_x_im,
    output logic [P-1:0][SYM_W-1:0] out_y_re,
    output logic [P-1:0][SYM_W-1:0] out_y_im,
    output osd_sb_t out_sb,
    // derotation
    output logic rot_step_valid,
    output logic [PHASE_W-1:0] rot_phase,
    output logic signed [FREQ_W-1:0] rot_freq,
    // events
    output logic evt_frq_valid,
    output logic signed [FREQ_W-1:0] evt_frq_value
);

  osd_cfg_if cfg ();
  osd_handover_if hov ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) eq ();
  osd_ffb_if ffb ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) out ();
  osd_rot_if rot ();
  osd_evt_if evt ();

  // configuration
  assign cfg.cfg = cfg_cfg;

  // handover
  assign hov.valid = hov_valid;
  assign hov.sb = hov_sb;
  assign hov.acq = hov_acq;

  // equalized symbols
  assign eq.valid = eq_valid;
  assign eq.x_re = eq_x_re;
  assign eq.x_im = eq_x_im;
  assign eq.y_re = eq_y_re;
  assign eq.y_im = eq_y_im;
  assign eq.sb = eq_sb;

  // frequency feedback
  assign ffb.valid = ffb_valid;
  assign ffb.epoch = ffb_epoch;
  assign ffb.delta = ffb_delta;

  // output
  assign out_valid = out.valid;
  assign out_x_re = out.x_re;
  assign out_x_im = out.x_im;
  assign out_y_re = out.y_re;
  assign out_y_im = out.y_im;
  assign out_sb = out.sb;

  // derotation
  assign rot_step_valid = rot.step_valid;
  assign rot_phase = rot.phase;
  assign rot_freq = rot.freq;

  // events
  assign evt_frq_valid = evt.frq_valid;
  assign evt_frq_value = evt.frq_value;

  osd_freq #(
      .P(P)
  ) u_freq (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .hov(hov),
      .eq (eq),
      .ffb(ffb),
      .out(out),
      .rot(rot),
      .evt(evt)
  );

endmodule
