// =============================================================================
// osd_cov_reports.sv : report, slot and register traffic cover points
// =============================================================================

module osd_cov_reports
  import osd_pkg::*;
(
    input logic                       clk,
    input logic                       rst,
    input logic                       seq_fill,
    input osd_report_t                seq_report,
    input logic                       mon_fill,
    input osd_report_t                mon_report,
    input logic                       reserve,
    input logic                       pop,
    input logic        [RPT_SLOT_W:0] rpt_level,
    input logic                       access,
    input logic                       pwrite,
    input logic        [  APB_AW-1:0] paddr,
    input logic        [         3:0] pstrb,
    input logic                       pready,
    input logic                       pslverr,
    input logic                       ctx_hit,
    input logic                       ctx_req,
    input logic                       ctx_ack,
    input logic                       wb_valid,
    input logic                       cap_wait,
    input logic        [         2:0] cap_state,
    input logic                       measured,
    input logic        [        31:0] clear_bits,
    input logic                       burst_live,
    input logic        [    NCTX-1:0] ctx_busy,
    input logic                       rpt_tvalid
);

  localparam logic [2:0] CAP_CAPTURING = 3'd2;

  // ---------------------------------------------------------------------------
  // Report fields, sampled once per fill
  // ---------------------------------------------------------------------------
  osd_report_t report;
  logic        prev_fmt;
  logic        prev_known;

  covergroup cg_report;
    cp_status: coverpoint report.status {bins code[] = {[0 : 7]};}
    cp_fmt: coverpoint report.fmt {bins qpsk = {FMT_QPSK}; bins qam16 = {FMT_16QAM};}
    cp_invalid: coverpoint report.invalid {
      bins length = {INV_LENGTH};
      bins window = {INV_WINDOW};
      bins late = {INV_LATE};
      bins overlap = {INV_OVERLAP};
    }
    cp_locked: coverpoint report.flags[FLAG_LOCKED] {bins set = {1'b1};}
    cp_low_conf: coverpoint report.flags[FLAG_LOW_CONF] {bins set = {1'b1};}
    cp_clk_fallback: coverpoint report.flags[FLAG_CLK_FBK] {bins set = {1'b1};}
    cp_trunc: coverpoint report.flags[FLAG_TRUNC] {bins set = {1'b1};}
    cp_collision: coverpoint report.flags[FLAG_COLLISION] {bins set = {1'b1};}
    cp_sync_fail: coverpoint report.flags[FLAG_SYNC_FAIL] {bins set = {1'b1};}
    cp_swap: coverpoint report.flags[FLAG_SWAP] {bins set = {1'b1};}
    cp_freq_prior: coverpoint report.flags[FLAG_FREQ_PRI] {bins set = {1'b1};}
    cp_reseeds: coverpoint report.reseeds {bins none = {0}; bins some = {[1 : $]};}
  endgroup

  // received bursts of both formats back to back, in both orders
  covergroup cg_format_order;
    cp_order: coverpoint {
      prev_fmt, report.fmt
    } {
      bins qpsk_qpsk = {2'b00};
      bins qpsk_qam16 = {2'b01};
      bins qam16_qpsk = {2'b10};
      bins qam16_qam16 = {2'b11};
    }
  endgroup

  cg_report       u_report = new;
  cg_format_order u_order = new;

  // A sequencer fill and a monitor fill can meet in one cycle, so both are
  // sampled in turn.
  always @(posedge clk) begin
    if (rst) begin
      prev_known = 1'b0;
    end else begin
      if (seq_fill) begin
        report = seq_report;
        u_report.sample();
      end
      if (mon_fill) begin
        report = mon_report;
        u_report.sample();
        if (prev_known && report.status == ST_OK) begin
          u_order.sample();
        end
        if (report.status == ST_OK) begin
          prev_fmt   = report.fmt;
          prev_known = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report slots
  // ---------------------------------------------------------------------------
  c_slots_full :
  cover property (@(posedge clk) disable iff (rst) rpt_level == (RPT_SLOT_W + 1)'(RPT_SLOTS));

  c_reserve_pop :
  cover property (@(posedge clk) disable iff (rst) reserve && pop);

  c_fill_both :
  cover property (@(posedge clk) disable iff (rst) seq_fill && mon_fill);

  // ---------------------------------------------------------------------------
  // Register accesses meeting traffic
  // ---------------------------------------------------------------------------
  logic [1:0] rst_q;
  logic       done;

  always_ff @(posedge clk) begin
    rst_q <= {rst_q[0], rst};
  end

  assign done = access && pready;

  // first two cycles after a reset
  c_access_after_reset :
  cover property (@(posedge clk) !rst && rst_q != '0 && access);

  c_reserve_after_reset :
  cover property (@(posedge clk) !rst && rst_q != '0 && reserve);

  c_both_ctx_busy :
  cover property (@(posedge clk) disable iff (rst) ctx_busy == '1);

  c_access_burst_live :
  cover property (@(posedge clk) disable iff (rst) done && burst_live);

  c_write_burst_live :
  cover property (@(posedge clk) disable iff (rst) done && pwrite && burst_live && !ctx_hit);

  c_access_both_ctx :
  cover property (@(posedge clk) disable iff (rst) done && ctx_busy == '1);

  c_access_report_out :
  cover property (@(posedge clk) disable iff (rst) done && rpt_tvalid);

  c_access_reserve :
  cover property (@(posedge clk) disable iff (rst) done && reserve);

  c_access_fill :
  cover property (@(posedge clk) disable iff (rst) done && (seq_fill || mon_fill));

  c_ctx_wait :
  cover property (@(posedge clk) disable iff (rst) access && ctx_hit && !pready);

  c_ctx_write_back :
  cover property (@(posedge clk) disable iff (rst) ctx_req && wb_valid);

  c_ctx_write :
  cover property (@(posedge clk) disable iff (rst) ctx_ack && pwrite);

  c_cap_data_busy :
  cover property (@(posedge clk) disable iff (rst)
    done && !pwrite && paddr == 12'h0F4 && cap_state == CAP_CAPTURING);

  c_cap_data_read :
  cover property (@(posedge clk) disable iff (rst) cap_wait && burst_live);

  c_clear_measured :
  cover property (@(posedge clk) disable iff (rst) clear_bits[4:0] != '0 && measured);

  c_pslverr :
  cover property (@(posedge clk) disable iff (rst) done && pslverr);

  c_partial_strobe :
  cover property (@(posedge clk) disable iff (rst) done && pwrite && pstrb != 4'hF && pstrb != '0);

  c_status_read_live :
  cover property (@(posedge clk) disable iff (rst) done && !pwrite && paddr == 12'h008 && burst_live);

endmodule

bind osd_top osd_cov_reports u_cov_reports (
    .clk       (clk),
    .rst       (rst),
    .seq_fill  (rpt.seq_valid && rpt.seq_ready),
    .seq_report(rpt.seq_report),
    .mon_fill  (rpt.mon_valid && rpt.mon_ready),
    .mon_report(rpt.mon_report),
    .reserve   (u_regfile.reserve),
    .pop       (u_regfile.pop),
    .rpt_level (u_regfile.rpt_level),
    .access    (u_regfile.access),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pstrb     (pstrb),
    .pready    (pready),
    .pslverr   (pslverr),
    .ctx_hit   (u_regfile.ctx_hit),
    .ctx_req   (ctx.req),
    .ctx_ack   (ctx.ack),
    .wb_valid  (wb.valid),
    .cap_wait  (u_regfile.cap_wait),
    .cap_state (mreg.cap_state),
    .measured  (u_regfile.measured),
    .clear_bits(u_regfile.clear_bits),
    .burst_live(stat.burst_live),
    .ctx_busy  (stat.ctx_busy),
    .rpt_tvalid(rpt_tvalid)
);
