// =============================================================================
// osd_top.sv : burst coherent receiver top level
// =============================================================================

module osd_top
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input logic clk,
    input logic rst,

    // ADC lanes
    input logic [2*P*ADC_W-1:0] adc_xi,
    input logic [2*P*ADC_W-1:0] adc_xq,
    input logic [2*P*ADC_W-1:0] adc_yi,
    input logic [2*P*ADC_W-1:0] adc_yq,

    // time base
    output logic [TIME_W-1:0] time_base,

    // grants
    input  logic               grant_tvalid,
    output logic               grant_tready,
    input  logic [GRANT_W-1:0] grant_tdata,

    // LLR stream
    output logic            llr_tvalid,
    output logic [40*P-1:0] llr_tdata,
    output logic [2*P+17:0] llr_tuser,
    output logic            llr_tlast,

    // report stream
    output logic        rpt_tvalid,
    input  logic        rpt_tready,
    output logic [63:0] rpt_tdata,
    output logic        rpt_tlast,

    // APB4
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [APB_AW-1:0] paddr,
    input  logic [APB_DW-1:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [APB_DW-1:0] prdata,
    output logic              pready,
    output logic              pslverr
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  osd_cfg_if cfg ();
  osd_stat_if stat ();
  osd_apb_if apb ();
  osd_axis_if #(
      .DW(GRANT_W),
      .UW(1)
  ) grant ();
  osd_axis_if #(
      .DW(40 * P),
      .UW(2 * P + 18)
  ) llr ();
  osd_axis_if #(
      .DW(64),
      .UW(1)
  ) rpt_out ();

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
  osd_samp_if #(
      .P(P),
      .W(SMP_W)
  ) smp ();
  osd_tap_if taps ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) eq ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) nco ();
  osd_rot_if rot ();
  osd_err_if #(.P(P)) err ();
  osd_ffb_if ffb ();
  osd_reseed_if reseed ();
  osd_dem_if #(.P(P)) dem ();
  osd_evt_if evt ();
  osd_wb_if wb ();
  osd_rpt_if rpt ();
  osd_monitor_if mreg ();
  osd_ctx_if ctx ();

  // ---------------------------------------------------------------------------
  // Flat ports
  // ---------------------------------------------------------------------------
  assign grant.tvalid   = grant_tvalid;
  assign grant.tdata    = grant_tdata;
  assign grant.tuser    = 1'b0;
  assign grant.tlast    = 1'b1;
  assign grant_tready   = grant.tready;

  // The output flops come up undefined before the first reset edge, so the
  // stream is held idle while rst is high.
  assign llr_tvalid     = llr.tvalid && !rst;
  assign llr_tdata      = llr.tdata;
  assign llr_tuser      = llr.tuser;
  assign llr_tlast      = llr.tlast;
  assign llr.tready     = 1'b1;

  assign rpt_tvalid     = rpt_out.tvalid;
  assign rpt_tdata      = rpt_out.tdata;
  assign rpt_tlast      = rpt_out.tlast;
  assign rpt_out.tready = rpt_tready;

  assign apb.psel       = psel;
  assign apb.penable    = penable;
  assign apb.pwrite     = pwrite;
  assign apb.paddr      = paddr;
  assign apb.pwdata     = pwdata;
  assign apb.pstrb      = pstrb;
  assign apb.pprot      = pprot;
  assign prdata         = apb.prdata;
  assign pready         = apb.pready;
  assign pslverr        = apb.pslverr;

  // ---------------------------------------------------------------------------
  // Live path and acquisition
  // ---------------------------------------------------------------------------
  osd_frontend #(
      .P(P)
  ) u_frontend (
      .clk   (clk),
      .rst   (rst),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .cfg   (cfg),
      .live  (live),
      .det   (det)
  );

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

  osd_stokes #(
      .P(P)
  ) u_stokes (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg),
      .live  (live),
      .acq   (acq),
      .reseed(reseed)
  );

  // ---------------------------------------------------------------------------
  // Main path
  // ---------------------------------------------------------------------------
  osd_timing #(
      .P(P)
  ) u_timing (
      .clk (clk),
      .rst (rst),
      .cfg (cfg),
      .live(live),
      .acq (acq),
      .dly  (dly),
      .hov  (hov),
      .trial(trial),
      .out  (smp)
  );

  osd_mimo #(
      .P(P)
  ) u_mimo (
      .clk (clk),
      .rst (rst),
      .in   (smp),
      .taps (taps),
      .trial(trial),
      .out  (eq)
  );

  osd_tap_update #(
      .P(P)
  ) u_tap_update (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg),
      .hov   (hov),
      .in    (smp),
      .eq    (eq),
      .err   (err),
      .reseed(reseed),
      .trial (trial),
      .taps  (taps),
      .evt   (evt)
  );

  osd_freq #(
      .P(P)
  ) u_freq (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .hov(hov),
      .eq (eq),
      .ffb(ffb),
      .out(nco),
      .rot(rot),
      .evt(evt)
  );

  osd_carrier #(
      .P(P)
  ) u_carrier (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .in (nco),
      .rot(rot),
      .out(dem),
      .err(err),
      .ffb(ffb),
      .evt(evt)
  );

  osd_demapper #(
      .P(P)
  ) u_demapper (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .in (dem),
      .llr(llr)
  );

  // ---------------------------------------------------------------------------
  // Periphery
  // ---------------------------------------------------------------------------
  osd_monitor #(
      .P(P)
  ) u_monitor (
      .clk (clk),
      .rst (rst),
      .cfg (cfg),
      .hov (hov),
      .dem (dem),
      .evt (evt),
      .taps (taps),
      .trial(trial),
      .rpt  (rpt),
      .wb   (wb),
      .mreg (mreg)
  );

  osd_regfile #(
      .P(P)
  ) u_regfile (
      .clk    (clk),
      .rst    (rst),
      .apb    (apb),
      .cfg    (cfg),
      .stat   (stat),
      .ctx    (ctx),
      .rpt    (rpt),
      .rpt_out(rpt_out),
      .mreg   (mreg)
  );

endmodule
