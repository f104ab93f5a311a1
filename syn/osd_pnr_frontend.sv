// =============================================================================
// osd_pnr_frontend.sv : front end with flat ports for layout
// =============================================================================

module osd_pnr_frontend
  import osd_pkg::*;
#(
    parameter int P = 64,
    localparam int NS = 2 * P,
    localparam int NSB = P / SUBBLOCK_SYMS,
    localparam int LANEW = $clog2(2 * P)
) (
    input logic clk,
    input logic rst,
    // ADC lanes
    input logic [2*P*ADC_W-1:0] adc_xi,
    input logic [2*P*ADC_W-1:0] adc_xq,
    input logic [2*P*ADC_W-1:0] adc_yi,
    input logic [2*P*ADC_W-1:0] adc_yq,
    // configuration
    input osd_cfg_t cfg_cfg,
    // live samples
    output logic live_valid,
    output logic [NS-1:0][FE_W-1:0] live_x_re,
    output logic [NS-1:0][FE_W-1:0] live_x_im,
    output logic [NS-1:0][FE_W-1:0] live_y_re,
    output logic [NS-1:0][FE_W-1:0] live_y_im,
    output osd_sb_t live_sb,
    // detection
    output logic det_pwr_valid,
    output logic [NSB-1:0][PWR_W-1:0] det_sub_power,
    input logic det_agc_start,
    input logic [LANEW-1:0] det_agc_lane,
    output logic det_agc_done,
    output logic [GAIN_W-1:0] det_agc_gain,
    output logic [PWR_W-1:0] det_agc_power
);

  osd_cfg_if cfg ();
  osd_samp_if #(
      .P(P),
      .W(FE_W)
  ) live ();
  osd_det_if #(.P(P)) det ();

  // configuration
  assign cfg.cfg = cfg_cfg;

  // live samples
  assign live_valid = live.valid;
  assign live_x_re = live.x_re;
  assign live_x_im = live.x_im;
  assign live_y_re = live.y_re;
  assign live_y_im = live.y_im;
  assign live_sb = live.sb;

  // detection
  assign det_pwr_valid = det.pwr_valid;
  assign det_sub_power = det.sub_power;
  assign det.agc_start = det_agc_start;
  assign det.agc_lane = det_agc_lane;
  assign det_agc_done = det.agc_done;
  assign det_agc_gain = det.agc_gain;
  assign det_agc_power = det.agc_power;

  osd_frontend #(
      .P(P)
  ) u_frontend (
      .clk(clk),
      .rst(rst),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .cfg(cfg),
      .live(live),
      .det(det)
  );

endmodule
