// =============================================================================
// osd_tb_top.sv : top-level testbench of osd_top
// =============================================================================

module osd_tb_top #(
    parameter int P = 64
);

  import osd_pkg::*;
  import osd_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int NS = 2 * P;
  localparam int ADC_BITS = ADC_W * NS;
  localparam int LLR_DW = LLR_W * LLR_BITS * NS;
  localparam int LLR_UW = 2 * P + 18;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst = 1'b1;
  logic [ADC_BITS-1:0] adc_xi;
  logic [ADC_BITS-1:0] adc_xq;
  logic [ADC_BITS-1:0] adc_yi;
  logic [ADC_BITS-1:0] adc_yq;
  logic [  TIME_W-1:0] time_base;
  logic                grant_tvalid = 1'b0;
  logic                grant_tready;
  logic [ GRANT_W-1:0] grant_tdata = '0;
  logic                llr_tvalid;
  logic [  LLR_DW-1:0] llr_tdata;
  logic [  LLR_UW-1:0] llr_tuser;
  logic                llr_tlast;
  logic                rpt_tvalid;
  logic                rpt_tready = 1'b0;
  logic [        63:0] rpt_tdata;
  logic                rpt_tlast;
  logic                psel = 1'b0;
  logic                penable = 1'b0;
  logic                pwrite = 1'b0;
  logic [  APB_AW-1:0] paddr = '0;
  logic [  APB_DW-1:0] pwdata = '0;
  logic [         3:0] pstrb = '0;
  logic [         2:0] pprot = '0;
  logic [  APB_DW-1:0] prdata;
  logic                pready;
  logic                pslverr;

  always #1 clk = ~clk;

  osd_top #(
      .P(P)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .adc_xi      (adc_xi),
      .adc_xq      (adc_xq),
      .adc_yi      (adc_yi),
      .adc_yq      (adc_yq),
      .time_base   (time_base),
      .grant_tvalid(grant_tvalid),
      .grant_tready(grant_tready),
      .grant_tdata (grant_tdata),
      .llr_tvalid  (llr_tvalid),
      .llr_tdata   (llr_tdata),
      .llr_tuser   (llr_tuser),
      .llr_tlast   (llr_tlast),
      .rpt_tvalid  (rpt_tvalid),
      .rpt_tready  (rpt_tready),
      .rpt_tdata   (rpt_tdata),
      .rpt_tlast   (rpt_tlast),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string                               test_name;
  longint                              max_cycles = 60000;
  longint                              cycle_count;
  osd_tb_scoreboard                    sb = new(P);
  osd_tb_report_checker                rc = new(P);
  osd_tb_burst                         grants                 [$];
  mailbox #(osd_tb_burst)              grant_mb = new();
  bit                                  grant_busy;
  int                                  tag_next;
  string                               figures                [$];

  // report slots in use, as seen at the ports
  longint                              grants_accepted;
  longint                              reports_done;
  int                                  max_outstanding;
  int                                  full_cycles;

  // sink behaviour
  bit                                  sink_stall;
  int                                  sink_ready_pct = 70;

  // channel defaults for add_burst
  real                                 ch_freq_max = 2.0e9;
  real                                 ch_linewidth = 500.0e3;
  real                                 ch_dgd_max = 0.25;
  real                                 ch_pdl = 0.0;
  real                                 ch_cd = 340.0;
  int                                  disp_gd_coef;  // DISP_CFG as programmed
  bit                                  onu_sent        [NONU];  // ONUs sent since reset
  real                                 ch_floor = 1.0;

  // ---------------------------------------------------------------------------
  // ADC driver and time base check
  // ---------------------------------------------------------------------------
  // Lanes are driven at the falling edge from the time base of the same
  // cycle. The model time never restarts, so a reset only moves the offset.
  longint                              model_cycle;
  longint                              tb_offset;
  logic                   [TIME_W-1:0] time_prev;
  int                                  rst_hist = 2;
  bit                     [    1023:0] adc_word               [4];

  always @(negedge clk) begin
    osd_model_adc(model_cycle, adc_word[0], adc_word[1], adc_word[2], adc_word[3]);
    osd_knobs_adc(model_cycle, adc_word[0], adc_word[1], adc_word[2], adc_word[3]);
    adc_xi <= adc_word[0][ADC_BITS-1:0];
    adc_xq <= adc_word[1][ADC_BITS-1:0];
    adc_yi <= adc_word[2][ADC_BITS-1:0];
    adc_yq <= adc_word[3][ADC_BITS-1:0];
    if (rst_hist == 0 && time_base != time_prev + 1'b1)
      osd_tb_log::error($sformatf("time base %0d after %0d", time_base, time_prev), "time_base");
    if (rst_hist == 1 && time_base > 1)
      osd_tb_log::error($sformatf("time base %0d in the first cycle after reset", time_base),
                        "time_base");
    rst_hist  = rst ? 2 : (rst_hist > 0 ? rst_hist - 1 : 0);
    time_prev = time_base;
    tb_offset = model_cycle - longint'(time_base);
    model_cycle++;
  end

  // ---------------------------------------------------------------------------
  // Port monitors
  // ---------------------------------------------------------------------------
  bit [63:0] rpt_beat      [RPT_BEATS];
  int        rpt_index;
  bit        rpt_waiting;
  bit [63:0] rpt_held;
  bit        rpt_held_last;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > max_cycles) finish_test($sformatf("watchdog after %0d cycles", max_cycles));

    if (rst) begin
      if (grant_tready || pready || llr_tvalid || rpt_tvalid)
        osd_tb_log::error($sformatf(
                          "port active in reset (tready %0d pready %0d llr %0d rpt %0d)",
                          grant_tready,
                          pready,
                          llr_tvalid,
                          rpt_tvalid
                          ), "reset_ports");
      rpt_index   = 0;
      rpt_waiting = 1'b0;
    end else begin
      // report stream
      if (rpt_waiting && (!rpt_tvalid || rpt_tdata != rpt_held || rpt_tlast != rpt_held_last))
        osd_tb_log::error("report beat changed before it was accepted", "report_stream");
      if (rpt_tvalid && rpt_tready) begin
        rpt_beat[rpt_index] = rpt_tdata;
        if (rpt_tlast != (rpt_index == RPT_BEATS - 1))
          osd_tb_log::error($sformatf("report tlast %0d on beat %0d", rpt_tlast, rpt_index),
                            "report_stream");
        if (rpt_tlast || rpt_index == RPT_BEATS - 1) begin
          rc.report(osd_report_t'({rpt_beat[3], rpt_beat[2], rpt_beat[1], rpt_beat[0]}));
          reports_done++;
          rpt_index = 0;
        end else begin
          rpt_index++;
        end
        rpt_waiting = 1'b0;
      end else begin
        rpt_waiting   = rpt_tvalid;
        rpt_held      = rpt_tdata;
        rpt_held_last = rpt_tlast;
      end

      // grant stream and report slots
      if (grants_accepted - reports_done >= RPT_SLOTS) begin
        full_cycles++;
        if (grant_tvalid && grant_tready)
          osd_tb_log::error(
              $sformatf(
              "grant accepted with %0d report slots reserved", grants_accepted - reports_done),
                            "report_slots");
      end
      if (grant_tvalid && grant_tready) begin
        grants_accepted++;
        if (int'(grants_accepted - reports_done) > max_outstanding)
          max_outstanding = int'(grants_accepted - reports_done);
      end

      // LLR stream
      if (llr_tvalid)
        sb.beat(longint'(time_base), LLR_DW_MAX'(llr_tdata), LLR_UW_MAX'(llr_tuser), llr_tlast);
    end
  end

  // report sink with seeded random backpressure
  always @(posedge clk) begin
    rpt_tready <= !sink_stall && (osd_tb_rand::range(0, 99) < sink_ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Grant bus-functional model
  // ---------------------------------------------------------------------------
  // Inputs are driven with blocking assignments at the falling edge, where
  // they cannot race the rising edge that samples them.
  task automatic grant_driver();
    osd_tb_burst b;
    forever begin
      grant_mb.get(b);
      grant_busy = 1'b1;
      @(negedge clk);
      while (rst || $signed(time_base - b.send_time[TIME_W-1:0]) < 0) @(negedge clk);
      grant_tvalid = 1'b1;
      grant_tdata  = GRANT_W'(b.grant);
      do @(posedge clk); while (!(grant_tvalid && grant_tready && !rst));
      b.accepted    = 1'b1;
      b.accept_time = longint'(time_base);
      rc.add(b);
      sb.add(b);
      @(negedge clk);
      grant_tvalid = 1'b0;
      grant_busy   = 1'b0;
    end
  endtask

  initial grant_driver();

  // ---------------------------------------------------------------------------
  // APB4 bus-functional model
  // ---------------------------------------------------------------------------
  task automatic apb_access(input bit write, input int addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                            output int waits, input bit at_negedge = 1'b0, input bit quiet = 1'b0);
    if (!at_negedge) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_AW'(addr);
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0000;
    // A quiet access leaves the random sequence alone, so a probe added to
    // a test does not move its bursts.
    pprot   = quiet ? 3'b000 : 3'(osd_tb_rand::range(0, 7));
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 2000) begin
        osd_tb_log::error($sformatf("APB access to %03h never completes", addr), "apb");
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input int addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    int          waits;
    apb_access(1'b1, addr, data, 4'hF, rdata, error, waits);
    if (error) osd_tb_log::error($sformatf("PSLVERR writing %03h", addr), "apb");
  endtask

  task automatic reg_read(input int addr, output logic [31:0] data);
    bit error;
    int waits;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, error, waits);
    if (error) osd_tb_log::error($sformatf("PSLVERR reading %03h", addr), "apb");
  endtask

  task automatic quiet_access(input bit write, input int addr, input logic [31:0] wdata,
                              output logic [31:0] rdata);
    bit error;
    int waits;
    apb_access(write, addr, wdata, 4'hF, rdata, error, waits, 1'b0, 1'b1);
    if (error) osd_tb_log::error($sformatf("PSLVERR at %03h", addr), "apb");
  endtask

  // ---------------------------------------------------------------------------
  // Reset and scheduling helpers
  // ---------------------------------------------------------------------------
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rc.reset();
    sb.reset();
    grants_accepted = 0;
    reports_done    = 0;
    onu_sent        = '{default: 1'b0};
    disp_gd_coef    = 0;
    rst = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  function automatic osd_tb_burst new_grant(int onu, longint win_start, int win_width, int length,
                                            bit fmt = 1'b0);
    osd_tb_burst b = new();
    b.index           = grants.size();
    b.grant           = '0;
    b.grant.onu       = ONU_W'(onu);
    b.grant.tag       = TAG_W'(tag_next);
    b.grant.win_start = TIME_W'(win_start);
    b.grant.win_width = WIN_W'(win_width);
    b.grant.length    = LEN_W'(length);
    b.grant.fmt       = fmt;
    b.send_time       = win_start - 48;
    b.allow           = ALLOW_OK;
    tag_next          = (tag_next + 1) % 256;
    grants.push_back(b);
    return b;
  endfunction

  // Burst with its first preamble centre at start_sample of this time base,
  // drawn by the model or by the stimulus knobs. A negative DGD or fraction
  // is drawn at random, and so is the offset unless freq_given is set.
  function automatic void add_burst(osd_tb_burst b, longint start_sample, real esn0_db,
                                    real power_db, bit knob = 1'b0, real dgd = -1.0,
                                    real frac = -1.0, bit freq_given = 1'b0, real freq_hz = 0.0);
    longint      model_start = start_sample + tb_offset * NS;
    int unsigned burst_seed;
    b.start_sample = start_sample;
    b.frac         = osd_tb_rand::uniform(0.0, 1.0);
    b.esn0_db      = esn0_db;
    b.power_db     = power_db;
    b.freq_hz      = osd_tb_rand::uniform(-ch_freq_max, ch_freq_max);
    b.dgd          = osd_tb_rand::uniform(0.0, ch_dgd_max);
    burst_seed     = osd_tb_rand::next();
    if (frac >= 0.0) b.frac = frac;
    if (dgd >= 0.0) b.dgd = dgd;
    if (freq_given) b.freq_hz = freq_hz;
    b.half = b.dgd >= HALF_DGD_MIN;
    b.knob = knob;
    if (knob && b.qam())
      osd_tb_log::error($sformatf("%s: the stimulus knobs draw QPSK only", b.name()), "stimulus");
    if (knob)
      b.h = osd_knobs_add_burst(
          model_start,
          b.frac,
          int'(b.grant.length),
          esn0_db,
          power_db,
          b.freq_hz,
          ch_linewidth,
          b.dgd,
          ch_cd,
          burst_seed
      );
    else
      b.h = osd_model_add_burst(
          model_start,
          b.frac,
          int'(b.grant.length),
          int'(b.grant.fmt),
          esn0_db,
          power_db,
          b.freq_hz,
          ch_linewidth,
          b.dgd,
          ch_pdl,
          ch_cd,
          burst_seed
      );
  endfunction

  // principal states of the DGD in the frame of the transmitted polarizations
  function automatic void set_psp(osd_tb_burst b, osd_tb_psp_e psp);
    real s[3];
    case (psp)
      PSP_EVEN:   s = '{0.0, 1.0, 0.0};
      PSP_X_LATE: s = '{1.0, 0.0, 0.0};
      PSP_Y_LATE: s = '{-1.0, 0.0, 0.0};
      default:    return;
    endcase
    b.psp = psp;
    if (b.knob) osd_knobs_set_psp(b.h, s[0], s[1], s[2]);
    else osd_model_set_psp(b.h, s[0], s[1], s[2]);
  endfunction

  function automatic void set_jones(osd_tb_burst b, real a_re, real a_im, real b_re, real b_im);
    if (b.knob) osd_knobs_set_jones(b.h, a_re, a_im, b_re, b_im);
    else osd_model_set_jones(b.h, a_re, a_im, b_re, b_im);
  endfunction

  // grant with a burst at a symbol offset from its window start
  function automatic osd_tb_burst grant_burst(int onu, longint win_start, int win_width, int length,
                                              int offset_samples, real esn0_db, real power_db,
                                              bit fmt = 1'b0);
    osd_tb_burst b = new_grant(onu, win_start, win_width, length, fmt);
    add_burst(b, win_start * NS + offset_samples, esn0_db, power_db);
    return b;
  endfunction

  // A later burst of an ONU may find its context written back, and then its
  // clock phase holds the group delay of the stored offset.
  function automatic void send(osd_tb_burst b);
    if (b.h >= 0 && onu_sent[b.grant.onu])
      b.gd_shift = 2.0 * real'(disp_gd_coef) / 4096.0 * b.truth(0);
    onu_sent[b.grant.onu] = 1'b1;
    void'(grant_mb.try_put(b));
  endfunction

  function automatic void figure(string text);
    figures.push_back(text);
  endfunction

  function automatic longint now();
    return longint'(time_base);
  endfunction

  // program the pre-compensation for the channel dispersion
  task automatic program_precomp(real cd_ps_nm);
    for (int k = 0; k < NTAPS; k++) begin
      int re = osd_model_precomp(cd_ps_nm, k, 0);
      int im = osd_model_precomp(cd_ps_nm, k, 1);
      reg_write(12'h044 + 4 * k, {im[15:0], re[15:0]});
    end
  endtask

  // DISP_CFG for the channel dispersion. The default setup leaves it at its
  // reset value, because any extra access moves the bursts of every test.
  task automatic program_group_delay(real cd_ps_nm);
    disp_gd_coef = osd_model_gd_coef(cd_ps_nm);
    reg_write(12'h06C, 32'(disp_gd_coef) & 32'h0000_FFFF);
  endtask

  // wait until every grant is reported and its LLRs are complete
  task automatic wait_done(longint timeout);
    longint start = cycle_count;
    forever begin
      bit done = (grant_mb.num() == 0) && !grant_busy && sb.idle();
      foreach (grants[i]) if (!grants[i].reported) done = 1'b0;
      if (done) break;
      if (cycle_count - start > timeout) begin
        int missing = 0;
        foreach (grants[i]) if (!grants[i].reported) missing++;
        osd_tb_log::error($sformatf("hang: %0d reports missing after %0d cycles", missing, timeout
                          ), "hang");
        break;
      end
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    foreach (grants[i]) begin
      if (grants[i].reported) rc.cross_check(grants[i]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Summaries
  // ---------------------------------------------------------------------------
  function automatic void summarize_llr();
    longint bits = 0;
    longint errors2 = 0;
    int     slips = 0;
    int     lat_low = 1000;
    int     lat_high = -1;
    foreach (grants[i]) begin
      if (grants[i].llr_done) begin
        bits += grants[i].bits;
        errors2 += grants[i].errors2;
        slips += grants[i].slips;
        if (grants[i].reported && grants[i].report.status != ST_SYNC_FAIL &&
            grants[i].latency >= 0) begin
          if (grants[i].latency < lat_low) lat_low = grants[i].latency;
          if (grants[i].latency_max > lat_high) lat_high = grants[i].latency_max;
        end
      end
    end
    if (lat_high >= 0) figure($sformatf("latency=%0d..%0d", lat_low, lat_high));
    figure($sformatf(
           "bits=%0d ber=%0.3e slip_runs=%0d",
           bits,
           (bits == 0) ? 0.0 : real'(errors2) / (2.0 * real'(bits)),
           slips
           ));
  endfunction

  task automatic finish_test(string reason = "");
    string line;
    if (reason != "") osd_tb_log::error(reason);
    foreach (figures[i]) $display("FIGURE %s %s", test_name, figures[i]);
    if (osd_tb_log::errors == 0) line = $sformatf("TEST %s PASS", test_name);
    else
      line = $sformatf(
          "TEST %s FAIL %s (%0d errors) checks=%s",
          test_name,
          osd_tb_log::first,
          osd_tb_log::errors,
          osd_tb_log::checks()
      );
    $display("%s", line);
    $finish;
  endtask

  `include "osd_tb_tests.svh"
  `include "osd_tb_half.svh"
  `include "osd_tb_qam.svh"
  `include "osd_tb_directed.svh"
  `include "osd_tb_mutdirected.svh"
  `include "osd_tb_cover.svh"
  `include "osd_tb_pmd.svh"
  `include "osd_tb_offset.svh"
  `include "osd_tb_reset.svh"
  `include "osd_tb_ctxfwd.svh"
  `include "osd_tb_dc.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("seed=%d", seed));
    if (test_name == "acquisition") max_cycles = 300000;
    if (test_name == "acquisition16") max_cycles = 300000;
    if (test_name == "tracking" || test_name == "tracking16") max_cycles = 600000;
    if (test_name.substr(0, 7) == "pdl_long") max_cycles = 600000;
    if ($test$plusargs("list_errors")) osd_tb_scoreboard::list_errors = 1'b1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    // offsets and linewidth scale with the symbol rate, so P = 8 keeps the
    // per-symbol figures of the product build
    ch_freq_max  = ch_freq_max * real'(P) / 64.0;
    ch_linewidth = ch_linewidth * real'(P) / 64.0;
    osd_tb_rand::seed(seed);
    osd_tb_log::clear();
    osd_model_init(P, seed);
    osd_model_set_floor(ch_floor);
    osd_knobs_init(P, seed, ch_floor);
    figure($sformatf("P=%0d seed=%0d", P, seed));
    apply_reset(16);
    run_test(test_name);
    finish_test();
  end

endmodule
