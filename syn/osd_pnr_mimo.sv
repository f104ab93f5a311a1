// =============================================================================
// osd_pnr_mimo.sv : equalizer with flat ports for layout
// =============================================================================

module osd_pnr_mimo
  import osd_pkg::*;
#(
    parameter  int P  = 64,
    localparam int NS = 2 * P
) (
    input logic clk,
    input logic rst,
    // input
    input logic in_valid,
    input logic [NS-1:0][SMP_W-1:0] in_x_re,
    input logic [NS-1:0][SMP_W-1:0] in_x_im,
    input logic [NS-1:0][SMP_W-1:0] in_y_re,
    input logic [NS-1:0][SMP_W-1:0] in_y_im,
    input osd_sb_t in_sb,
    // taps
    input logic taps_load,
    input logic [NFILT-1:0][NTAPS-1:0][TAP_W-1:0] taps_re,
    input logic [NFILT-1:0][NTAPS-1:0][TAP_W-1:0] taps_im,
    input logic [EPOCH_W-1:0] taps_epoch,
    // trial decision
    input logic trial_decided,
    input logic signed [1:0] trial_shift,
    // output
    output logic out_valid,
    output logic [P-1:0][SYM_W-1:0] out_x_re,
    output logic [P-1:0][SYM_W-1:0] out_x_im,
    output logic [P-1:0][SYM_W-1:0] out_y_re,
    output logic [P-1:0][SYM_W-1:0] out_y_im,
    output osd_sb_t out_sb
);

  osd_samp_if #(
      .P(P),
      .W(SMP_W)
  ) in ();
  osd_tap_if taps ();
  osd_trial_if trial ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) out ();

  // input
  assign in.valid = in_valid;
  assign in.x_re = in_x_re;
  assign in.x_im = in_x_im;
  assign in.y_re = in_y_re;
  assign in.y_im = in_y_im;
  assign in.sb = in_sb;

  // taps
  assign taps.load = taps_load;
  assign taps.re = taps_re;
  assign taps.im = taps_im;
  assign taps.epoch = taps_epoch;

  // trial decision
  assign trial.decided = trial_decided;
  assign trial.shift = trial_shift;

  // output
  assign out_valid = out.valid;
  assign out_x_re = out.x_re;
  assign out_x_im = out.x_im;
  assign out_y_re = out.y_re;
  assign out_y_im = out.y_im;
  assign out_sb = out.sb;

  osd_mimo #(
      .P(P)
  ) u_mimo (
      .clk(clk),
      .rst(rst),
      .in(in),
      .taps(taps),
      .trial(trial),
      .out(out)
  );

endmodule
