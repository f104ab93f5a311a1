// =============================================================================
// osd_pnr_regfile.sv : register file with flat ports for layout
// =============================================================================

module osd_pnr_regfile
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                         clk,
    input  logic                         rst,
    // APB
    input  logic                         apb_psel,
    input  logic                         apb_penable,
    input  logic                         apb_pwrite,
    input  logic        [    APB_AW-1:0] apb_paddr,
    input  logic        [    APB_DW-1:0] apb_pwdata,
    input  logic        [           3:0] apb_pstrb,
    input  logic        [           2:0] apb_pprot,
    output logic        [    APB_DW-1:0] apb_prdata,
    output logic                         apb_pready,
    output logic                         apb_pslverr,
    // configuration
    output osd_cfg_t                     cfg_cfg,
    // status
    input  logic        [           4:0] stat_grant_level,
    input  logic        [      NCTX-1:0] stat_ctx_busy,
    input  logic                         stat_burst_live,
    input  logic                         stat_detect,
    input  logic                         stat_unmatched,
    // context table access
    output logic                         ctx_req,
    output logic                         ctx_we,
    output logic        [     ONU_W-1:0] ctx_index,
    output logic                         ctx_word,
    output logic        [          31:0] ctx_wdata,
    output logic        [           3:0] ctx_strb,
    input  logic                         ctx_ack,
    input  logic        [          31:0] ctx_rdata,
    // report queue
    input  logic                         rpt_rsv_valid,
    output logic                         rpt_rsv_ready,
    output logic        [RPT_SLOT_W-1:0] rpt_rsv_slot,
    input  logic                         rpt_seq_valid,
    output logic                         rpt_seq_ready,
    input  logic        [RPT_SLOT_W-1:0] rpt_seq_slot,
    input  osd_report_t                  rpt_seq_report,
    input  logic                         rpt_mon_valid,
    output logic                         rpt_mon_ready,
    input  logic        [RPT_SLOT_W-1:0] rpt_mon_slot,
    input  osd_report_t                  rpt_mon_report,
    // report stream
    output logic                         rpt_out_tvalid,
    input  logic                         rpt_out_tready,
    output logic        [          63:0] rpt_out_tdata,
    output logic        [           0:0] rpt_out_tuser,
    output logic                         rpt_out_tlast,
    // monitor registers
    input  logic signed [    FREQ_W-1:0] mreg_freq_acq,
    output logic                         mreg_cap_arm,
    output logic                         mreg_cap_cancel,
    output logic        [           1:0] mreg_cap_mode,
    output logic        [           7:0] mreg_cap_match,
    output logic        [           3:0] mreg_cap_code,
    input  logic        [           2:0] mreg_cap_state,
    input  logic        [          10:0] mreg_cap_count,
    input  logic        [     TAG_W-1:0] mreg_cap_tag,
    input  logic        [     ONU_W-1:0] mreg_cap_onu,
    input  logic        [           3:0] mreg_cap_status,
    output logic                         mreg_cap_read,
    output logic        [          10:0] mreg_cap_index,
    input  logic        [          31:0] mreg_cap_rdata
);

  osd_apb_if apb ();
  osd_cfg_if cfg ();
  osd_stat_if stat ();
  osd_ctx_if ctx ();
  osd_rpt_if rpt ();
  osd_axis_if #(
      .DW(64),
      .UW(1)
  ) rpt_out ();
  osd_monitor_if mreg ();

  // APB
  assign apb.psel         = apb_psel;
  assign apb.penable      = apb_penable;
  assign apb.pwrite       = apb_pwrite;
  assign apb.paddr        = apb_paddr;
  assign apb.pwdata       = apb_pwdata;
  assign apb.pstrb        = apb_pstrb;
  assign apb.pprot        = apb_pprot;
  assign apb_prdata       = apb.prdata;
  assign apb_pready       = apb.pready;
  assign apb_pslverr      = apb.pslverr;

  // configuration and status
  assign cfg_cfg          = cfg.cfg;
  assign stat.grant_level = stat_grant_level;
  assign stat.ctx_busy    = stat_ctx_busy;
  assign stat.burst_live  = stat_burst_live;
  assign stat.detect      = stat_detect;
  assign stat.unmatched   = stat_unmatched;

  // context table access
  assign ctx_req          = ctx.req;
  assign ctx_we           = ctx.we;
  assign ctx_index        = ctx.index;
  assign ctx_word         = ctx.word;
  assign ctx_wdata        = ctx.wdata;
  assign ctx_strb         = ctx.strb;
  assign ctx.ack          = ctx_ack;
  assign ctx.rdata        = ctx_rdata;

  // report queue
  assign rpt.rsv_valid    = rpt_rsv_valid;
  assign rpt_rsv_ready    = rpt.rsv_ready;
  assign rpt_rsv_slot     = rpt.rsv_slot;
  assign rpt.seq_valid    = rpt_seq_valid;
  assign rpt_seq_ready    = rpt.seq_ready;
  assign rpt.seq_slot     = rpt_seq_slot;
  assign rpt.seq_report   = rpt_seq_report;
  assign rpt.mon_valid    = rpt_mon_valid;
  assign rpt_mon_ready    = rpt.mon_ready;
  assign rpt.mon_slot     = rpt_mon_slot;
  assign rpt.mon_report   = rpt_mon_report;

  // report stream
  assign rpt_out_tvalid   = rpt_out.tvalid;
  assign rpt_out.tready   = rpt_out_tready;
  assign rpt_out_tdata    = rpt_out.tdata;
  assign rpt_out_tuser    = rpt_out.tuser;
  assign rpt_out_tlast    = rpt_out.tlast;

  // monitor registers
  assign mreg.freq_acq    = mreg_freq_acq;
  assign mreg_cap_arm     = mreg.cap_arm;
  assign mreg_cap_cancel  = mreg.cap_cancel;
  assign mreg_cap_mode    = mreg.cap_mode;
  assign mreg_cap_match   = mreg.cap_match;
  assign mreg_cap_code    = mreg.cap_code;
  assign mreg.cap_state   = mreg_cap_state;
  assign mreg.cap_count   = mreg_cap_count;
  assign mreg.cap_tag     = mreg_cap_tag;
  assign mreg.cap_onu     = mreg_cap_onu;
  assign mreg.cap_status  = mreg_cap_status;
  assign mreg_cap_read    = mreg.cap_read;
  assign mreg_cap_index   = mreg.cap_index;
  assign mreg.cap_rdata   = mreg_cap_rdata;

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
