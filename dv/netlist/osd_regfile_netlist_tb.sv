// =============================================================================
// osd_regfile_netlist_tb.sv : register file netlist from X, APB checks
// =============================================================================

`timescale 1ns / 1ps

module osd_regfile_netlist_tb;
  import osd_pkg::*;

  localparam real PERIOD = 2.5;
  localparam int RESET_CYCLES = 4;

  // ---------------------------------------------------------------------------
  // Expected values, register map of the interface specification (10.2)
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_STATUS = 12'h008;
  localparam logic [11:0] ADDR_FE_CFG = 12'h00C;
  localparam logic [11:0] ADDR_DET_CFG = 12'h024;
  localparam logic [11:0] ADDR_STK_CFG = 12'h02C;
  localparam logic [11:0] ADDR_TAP_CFG = 12'h034;
  localparam logic [11:0] ADDR_CAR_CFG = 12'h03C;
  localparam logic [11:0] ADDR_PRECOMP = 12'h044;
  localparam logic [11:0] ADDR_QAM_CFG = 12'h068;
  localparam logic [11:0] ADDR_CNT_DETECT = 12'h0A4;
  localparam logic [11:0] ADDR_CNT_UNMATCHED = 12'h0A8;
  localparam logic [11:0] ADDR_UNMAPPED = 12'h07C;
  localparam logic [11:0] ADDR_CTX_BASE = 12'h800;

  localparam logic [31:0] RESET_ID = 32'h05D0_0001;
  localparam logic [31:0] RESET_CTRL = 32'h0000_03DF;
  localparam logic [31:0] RESET_FE_CFG = 32'h0000_00CC;
  localparam logic [31:0] RESET_DET_CFG = 32'h0002_1002;
  localparam logic [31:0] RESET_STK_CFG_P8 = 32'h6800_999A;
  localparam logic [31:0] RESET_TAP_CFG = 32'h0000_8697;
  localparam logic [31:0] RESET_CAR_CFG = 32'h0408_4000;
  localparam logic [31:0] RESET_PRECOMP_MID = 32'h0000_2000;
  localparam logic [31:0] RESET_QAM_CFG = 32'h000F_0899;

  // ---------------------------------------------------------------------------
  // Netlist ports
  // ---------------------------------------------------------------------------
  logic                         clk = 1'b0;
  logic                         rst = 1'b1;
  logic                         apb_psel = 1'b0;
  logic                         apb_penable = 1'b0;
  logic                         apb_pwrite = 1'b0;
  logic        [    APB_AW-1:0] apb_paddr = '0;
  logic        [    APB_DW-1:0] apb_pwdata = '0;
  logic        [           3:0] apb_pstrb = '0;
  logic        [           2:0] apb_pprot = '0;
  logic        [    APB_DW-1:0] apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  osd_cfg_t                     cfg_cfg;
  logic        [           4:0] stat_grant_level = '0;
  logic        [      NCTX-1:0] stat_ctx_busy = '0;
  logic                         stat_burst_live = 1'b0;
  logic                         stat_detect = 1'b0;
  logic                         stat_unmatched = 1'b0;
  logic                         ctx_req;
  logic                         ctx_we;
  logic        [     ONU_W-1:0] ctx_index;
  logic                         ctx_word;
  logic        [          31:0] ctx_wdata;
  logic        [           3:0] ctx_strb;
  logic                         ctx_ack = 1'b0;
  logic        [          31:0] ctx_rdata = '0;
  logic                         rpt_rsv_valid = 1'b0;
  logic                         rpt_rsv_ready;
  logic        [RPT_SLOT_W-1:0] rpt_rsv_slot;
  logic                         rpt_seq_valid = 1'b0;
  logic                         rpt_seq_ready;
  logic        [RPT_SLOT_W-1:0] rpt_seq_slot = '0;
  osd_report_t                  rpt_seq_report = '0;
  logic                         rpt_mon_valid = 1'b0;
  logic                         rpt_mon_ready;
  logic        [RPT_SLOT_W-1:0] rpt_mon_slot = '0;
  osd_report_t                  rpt_mon_report = '0;
  logic                         rpt_out_tvalid;
  logic                         rpt_out_tready = 1'b1;
  logic        [          63:0] rpt_out_tdata;
  logic                         rpt_out_tuser;
  logic                         rpt_out_tlast;
  logic        [    FREQ_W-1:0] mreg_freq_acq = '0;
  logic                         mreg_cap_arm;
  logic                         mreg_cap_cancel;
  logic        [           1:0] mreg_cap_mode;
  logic        [           7:0] mreg_cap_match;
  logic        [           3:0] mreg_cap_code;
  logic        [           2:0] mreg_cap_state = '0;
  logic        [          10:0] mreg_cap_count = '0;
  logic        [     TAG_W-1:0] mreg_cap_tag = '0;
  logic        [     ONU_W-1:0] mreg_cap_onu = '0;
  logic        [           3:0] mreg_cap_status = '0;
  logic                         mreg_cap_read;
  logic        [          10:0] mreg_cap_index;
  logic        [          31:0] mreg_cap_rdata = '0;

  int                           errors = 0;

  always #(PERIOD / 2) clk = ~clk;

  osd_pnr_regfile dut (
      .clk             (clk),
      .rst             (rst),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .cfg_cfg         (cfg_cfg),
      .stat_grant_level(stat_grant_level),
      .stat_ctx_busy   (stat_ctx_busy),
      .stat_burst_live (stat_burst_live),
      .stat_detect     (stat_detect),
      .stat_unmatched  (stat_unmatched),
      .ctx_req         (ctx_req),
      .ctx_we          (ctx_we),
      .ctx_index       (ctx_index),
      .ctx_word        (ctx_word),
      .ctx_wdata       (ctx_wdata),
      .ctx_strb        (ctx_strb),
      .ctx_ack         (ctx_ack),
      .ctx_rdata       (ctx_rdata),
      .rpt_rsv_valid   (rpt_rsv_valid),
      .rpt_rsv_ready   (rpt_rsv_ready),
      .rpt_rsv_slot    (rpt_rsv_slot),
      .rpt_seq_valid   (rpt_seq_valid),
      .rpt_seq_ready   (rpt_seq_ready),
      .rpt_seq_slot    (rpt_seq_slot),
      .rpt_seq_report  (rpt_seq_report),
      .rpt_mon_valid   (rpt_mon_valid),
      .rpt_mon_ready   (rpt_mon_ready),
      .rpt_mon_slot    (rpt_mon_slot),
      .rpt_mon_report  (rpt_mon_report),
      .rpt_out_tvalid  (rpt_out_tvalid),
      .rpt_out_tready  (rpt_out_tready),
      .rpt_out_tdata   (rpt_out_tdata),
      .rpt_out_tuser   (rpt_out_tuser),
      .rpt_out_tlast   (rpt_out_tlast),
      .mreg_freq_acq   (mreg_freq_acq),
      .mreg_cap_arm    (mreg_cap_arm),
      .mreg_cap_cancel (mreg_cap_cancel),
      .mreg_cap_mode   (mreg_cap_mode),
      .mreg_cap_match  (mreg_cap_match),
      .mreg_cap_code   (mreg_cap_code),
      .mreg_cap_state  (mreg_cap_state),
      .mreg_cap_count  (mreg_cap_count),
      .mreg_cap_tag    (mreg_cap_tag),
      .mreg_cap_onu    (mreg_cap_onu),
      .mreg_cap_status (mreg_cap_status),
      .mreg_cap_read   (mreg_cap_read),
      .mreg_cap_index  (mreg_cap_index),
      .mreg_cap_rdata  (mreg_cap_rdata)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Icarus returns true for $isunknown of a concatenation, so the reduction
  // is used instead.
  function automatic logic unknown(input logic [1023:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("ERROR %t: %s", $realtime, what);
  endtask

  task automatic check_known(input string when);
    if (unknown({apb_prdata, apb_pready, apb_pslverr}))
      fail($sformatf(
           "%s: APB response unknown (prdata %h pready %b pslverr %b)",
           when,
           apb_prdata,
           apb_pready,
           apb_pslverr
           ));
    if (unknown(cfg_cfg)) fail($sformatf("%s: configuration unknown", when));
    if (unknown({ctx_req, ctx_we, ctx_index, ctx_word}))
      fail($sformatf("%s: context request unknown", when));
    if (unknown({rpt_rsv_ready, rpt_rsv_slot, rpt_seq_ready, rpt_mon_ready}))
      fail($sformatf("%s: report queue handshake unknown", when));
    if (unknown({rpt_out_tvalid, rpt_out_tuser, rpt_out_tlast}))
      fail($sformatf("%s: report stream control unknown", when));
    if (unknown(
            {
              mreg_cap_arm,
              mreg_cap_cancel,
              mreg_cap_mode,
              mreg_cap_match,
              mreg_cap_code,
              mreg_cap_read,
              mreg_cap_index
            }
        ))
      fail($sformatf("%s: capture control unknown", when));
  endtask

  // ---------------------------------------------------------------------------
  // APB transfers, inputs driven after the falling edge
  // ---------------------------------------------------------------------------
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata,
                              output logic slverr, output int waits);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    waits       = 0;
    #0.1;
    while (apb_pready !== 1'b1) begin
      if (apb_pready !== 1'b0) fail($sformatf("pready unknown at 0x%03h", addr));
      if (waits > 20) begin
        fail($sformatf("no pready at 0x%03h", addr));
        break;
      end
      @(negedge clk);
      #0.1;
      waits++;
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(posedge clk);
    #0.1;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
  endtask

  task automatic apb_read_expect(input logic [11:0] addr, input logic [31:0] expected,
                                 input string name);
    logic [31:0] rdata;
    logic        slverr;
    int          waits;
    apb_transfer(1'b0, addr, '0, 4'h0, rdata, slverr, waits);
    if (rdata !== expected || slverr !== 1'b0 || waits != 0)
      fail($sformatf(
           "%s read 0x%08h pslverr %b waits %0d, expected 0x%08h",
           name,
           rdata,
           slverr,
           waits,
           expected
           ));
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb, input logic expect_error);
    logic [31:0] rdata;
    logic        slverr;
    int          waits;
    apb_transfer(1'b1, addr, wdata, strb, rdata, slverr, waits);
    if (slverr !== expect_error || waits != 0)
      fail($sformatf("write 0x%03h pslverr %b waits %0d", addr, slverr, waits));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] rdata;
    logic        slverr;
    int          waits;

    $timeformat(-9, 1, " ns", 10);

    // reset from X
    repeat (RESET_CYCLES) @(posedge clk);
    #0.1;
    check_known("in reset");
    @(negedge clk);
    rst = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
    check_known("after reset");
    if (rpt_out_tvalid !== 1'b0 || ctx_req !== 1'b0 || mreg_cap_arm !== 1'b0)
      fail("request raised after reset");

    // reset values
    apb_read_expect(ADDR_ID, RESET_ID, "ID");
    apb_read_expect(ADDR_CTRL, RESET_CTRL, "CTRL");
    apb_read_expect(ADDR_STATUS, 32'h0, "STATUS");
    apb_read_expect(ADDR_FE_CFG, RESET_FE_CFG, "FE_CFG");
    apb_read_expect(ADDR_DET_CFG, RESET_DET_CFG, "DET_CFG");
    apb_read_expect(ADDR_STK_CFG, RESET_STK_CFG_P8, "STK_CFG");
    apb_read_expect(ADDR_TAP_CFG, RESET_TAP_CFG, "TAP_CFG");
    apb_read_expect(ADDR_CAR_CFG, RESET_CAR_CFG, "CAR_CFG");
    apb_read_expect(ADDR_QAM_CFG, RESET_QAM_CFG, "QAM_CFG");
    for (int k = 0; k < 9; k++) begin
      apb_read_expect(ADDR_PRECOMP + 12'(4 * k), (k == 4) ? RESET_PRECOMP_MID : 32'h0, $sformatf(
                      "PRECOMP %0d", k));
    end

    // byte strobes
    apb_write(ADDR_FE_CFG, 32'hA5A5_5A3C, 4'b0001, 1'b0);
    apb_read_expect(ADDR_FE_CFG, 32'h0000_003C, "FE_CFG after a byte-0 write");
    apb_write(ADDR_CTRL, 32'h0000_0200, 4'b0010, 1'b0);
    apb_read_expect(ADDR_CTRL, 32'h0000_02DF, "CTRL after a byte-1 write");

    // read-only and unmapped addresses
    apb_write(ADDR_ID, 32'hFFFF_FFFF, 4'hF, 1'b0);
    apb_read_expect(ADDR_ID, RESET_ID, "ID after a write");
    apb_write(ADDR_UNMAPPED, 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_transfer(1'b0, ADDR_UNMAPPED, '0, 4'h0, rdata, slverr, waits);
    if (rdata !== 32'h0 || slverr !== 1'b1) fail("unmapped read not an error returning zero");

    // status and counters
    @(negedge clk);
    stat_grant_level = 5'd19;
    stat_ctx_busy    = 2'b10;
    stat_burst_live  = 1'b1;
    apb_read_expect(ADDR_STATUS, 32'h0000_0613, "STATUS with grants, busy context and live burst");
    repeat (3) begin
      @(negedge clk);
      stat_detect = 1'b1;
      @(negedge clk);
      stat_detect = 1'b0;
    end
    repeat (2) begin
      @(negedge clk);
      stat_unmatched = 1'b1;
      @(negedge clk);
      stat_unmatched = 1'b0;
    end
    apb_read_expect(ADDR_CNT_DETECT, 32'd3, "CNT_DETECT");
    apb_read_expect(ADDR_CNT_UNMATCHED, 32'd2, "CNT_UNMATCHED");

    // context read with wait states until the table answers
    fork
      apb_transfer(1'b0, ADDR_CTX_BASE + 12'h00C, '0, 4'h0, rdata, slverr, waits);
      begin
        wait (ctx_req === 1'b1);
        if (ctx_index !== ONU_W'(1) || ctx_word !== 1'b1 || ctx_we !== 1'b0)
          fail("context request for ONU 1 word 1 expected");
        repeat (3) @(negedge clk);
        ctx_ack   = 1'b1;
        ctx_rdata = 32'h8001_2345;
        @(negedge clk);
        ctx_ack = 1'b0;
      end
    join
    if (rdata !== 32'h8001_2345 || slverr !== 1'b0 || waits == 0)
      fail($sformatf("context read 0x%08h pslverr %b waits %0d", rdata, slverr, waits));

    // context write carries its strobes
    fork
      apb_transfer(1'b1, ADDR_CTX_BASE + 12'h010, 32'h1234_5678, 4'h6, rdata, slverr, waits);
      begin
        wait (ctx_req === 1'b1);
        if (ctx_index !== ONU_W'(2) || ctx_word !== 1'b0 || ctx_we !== 1'b1
            || ctx_wdata !== 32'h1234_5678 || ctx_strb !== 4'h6)
          fail($sformatf(
               "context write request: ONU %0d word %b we %b wdata 0x%08h strb %h",
               ctx_index,
               ctx_word,
               ctx_we,
               ctx_wdata,
               ctx_strb
               ));
        @(negedge clk);
        ctx_ack = 1'b1;
        @(negedge clk);
        ctx_ack = 1'b0;
      end
    join
    if (slverr !== 1'b0 || waits == 0)
      fail($sformatf("context write pslverr %b waits %0d", slverr, waits));

    repeat (4) @(posedge clk);
    #0.1;
    check_known("at the end");

    if (errors == 0) $display("PASS osd_regfile netlist test");
    else $display("FAIL osd_regfile netlist test: %0d errors", errors);
    $finish;
  end

  initial begin
    #(PERIOD * 2000);
    $display("FAIL osd_regfile netlist test: time-out");
    $finish;
  end

endmodule
