// =============================================================================
// osd_frontend.sv : ADC conditioning, detector power and burst gain
// =============================================================================

module osd_frontend #(
    parameter int P = 64
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic           [2*P*osd_pkg::ADC_W-1:0] adc_xi,
    input logic           [2*P*osd_pkg::ADC_W-1:0] adc_xq,
    input logic           [2*P*osd_pkg::ADC_W-1:0] adc_yi,
    input logic           [2*P*osd_pkg::ADC_W-1:0] adc_yq,
          osd_cfg_if.unit                          cfg,
          osd_samp_if.src                          live,
          osd_det_if.fe                            det
);
  import osd_pkg::*;

  localparam int NS = 2 * P;
  localparam int NSB = P / SUBBLOCK_SYMS;
  localparam int LANES = 4;
  localparam int XI = 0;
  localparam int XQ = 1;
  localparam int YI = 2;
  localparam int YQ = 3;

  typedef logic [NS-1:0][ADC_W-1:0] adc_lane_t;
  typedef logic [NS-1:0][FE_W-1:0] fe_lane_t;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  adc_lane_t adc_reg[LANES];

  always_ff @(posedge clk) begin
    adc_reg[XI] <= adc_xi;
    adc_reg[XQ] <= adc_xq;
    adc_reg[YI] <= adc_yi;
    adc_reg[YQ] <= adc_yq;
  end

  // ---------------------------------------------------------------------------
  // DC removal
  // ---------------------------------------------------------------------------
  logic signed [   FE_W:0]                   dc      [LANES];
  logic        [LANES-1:0][NS-1:0][FE_W-1:0] dc_free;

  for (genvar l = 0; l < LANES; l++) begin : g_dc
    osd_fe_dc #(
        .P(P)
    ) u_dc (
        .clk    (clk),
        .rst    (rst),
        .enable (cfg.cfg.dc_enable),
        .shift  (cfg.cfg.dc_shift),
        .samples(adc_reg[l]),
        .dc     (dc[l])
    );

    for (genvar k = 0; k < NS; k++) begin : g_lane
      osd_fe_dc_lane u_lane (
          .clk   (clk),
          .dc    (dc[l]),
          .adc   (adc_reg[l][k]),
          .sample(dc_free[l][k])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Skew correction
  // ---------------------------------------------------------------------------
  fe_lane_t deskewed[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_skew
    osd_fe_deskew #(
        .P(P)
    ) u_deskew (
        .clk     (clk),
        .delay   (cfg.cfg.deskew[l]),
        .lane_in (dc_free[l]),
        .lane_out(deskewed[l])
    );
  end

  // ---------------------------------------------------------------------------
  // IQ orthogonalization
  // ---------------------------------------------------------------------------
  fe_lane_t corrected[LANES];

  osd_fe_iq #(
      .P(P)
  ) u_iq_x (
      .clk   (clk),
      .rst   (rst),
      .enable(cfg.cfg.iq_enable),
      .shift (cfg.cfg.iq_shift),
      .in_i  (deskewed[XI]),
      .in_q  (deskewed[XQ]),
      .out_i (corrected[XI]),
      .out_q (corrected[XQ])
  );

  osd_fe_iq #(
      .P(P)
  ) u_iq_y (
      .clk   (clk),
      .rst   (rst),
      .enable(cfg.cfg.iq_enable),
      .shift (cfg.cfg.iq_shift),
      .in_i  (deskewed[YI]),
      .in_q  (deskewed[YQ]),
      .out_i (corrected[YI]),
      .out_q (corrected[YQ])
  );

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  logic [LAT_FE-1:0] fill;

  always_ff @(posedge clk) begin
    if (rst) begin
      fill <= '0;
    end else begin
      fill <= {fill[LAT_FE-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    live.x_re <= corrected[XI];
    live.x_im <= corrected[XQ];
    live.y_re <= corrected[YI];
    live.y_im <= corrected[YQ];
  end

  assign live.valid = fill[LAT_FE-1];
  assign live.sb    = '0;

  // ---------------------------------------------------------------------------
  // Detector power
  // ---------------------------------------------------------------------------
  // Power is taken after DC removal and ahead of skew and IQ correction, which
  // leaves the live-bus alignment intact with a shorter path. Skew correction
  // moves energy by under one sample and the IQ correction keeps I unchanged.
  logic [NSB-1:0][PWR_W-1:0] sub_power;

  osd_fe_power #(
      .P(P)
  ) u_power (
      .clk      (clk),
      .lanes    (dc_free),
      .sub_power(sub_power)
  );

  always_ff @(posedge clk) begin
    det.sub_power <= sub_power;
  end

  assign det.pwr_valid = live.valid;

  // ---------------------------------------------------------------------------
  // Burst gain
  // ---------------------------------------------------------------------------
  logic unused_lane;
  logic unused_cfg;

  assign unused_lane = ^det.agc_lane;
  assign unused_cfg  = ^cfg.cfg;

  osd_fe_agc #(
      .P(P)
  ) u_agc (
      .clk      (clk),
      .rst      (rst),
      .start    (det.agc_start),
      .target   (cfg.cfg.agc_target),
      .sub_power(det.sub_power),
      .done     (det.agc_done),
      .gain     (det.agc_gain),
      .power    (det.agc_power)
  );

endmodule
