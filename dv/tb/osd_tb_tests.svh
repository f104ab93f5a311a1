// =============================================================================
// osd_tb_tests.svh : directed and random tests of the top-level testbench
// =============================================================================

localparam real HIGH_ESN0 = 20.0;
localparam real TRACK_ESN0 = 8.0;
localparam real TRACK_RATE = 1.0e6;  // rad/s on the Poincare sphere at P = 64
localparam real TRACK_BER_MAX = 3.0e-2;

// The detector thresholds keep their reset values.
task automatic setup_receiver();
  program_precomp(ch_cd);
endtask

// ---------------------------------------------------------------------------
// Expectation presets
// ---------------------------------------------------------------------------
function automatic void expect_clean(osd_tb_burst b);
  b.allow        = ALLOW_OK;
  b.check_ber    = 1'b1;
  b.max_ber      = 0.0;
  b.check_fields = 1'b1;
  b.expect_lock  = 1'b1;
endfunction

function automatic void expect_status(osd_tb_burst b, bit [7:0] allow);
  b.allow        = allow;
  b.check_ber    = 1'b0;
  b.check_fields = 1'b0;
  b.expect_lock  = 1'b0;
endfunction

// clean burst somewhere inside a window of 8 cycles
function automatic osd_tb_burst clean_burst(int onu, longint win_start, int length,
                                            real power_db = 0.0);
  osd_tb_burst b = grant_burst(
      onu, win_start, 8, length, osd_tb_rand::range(NS, 6 * NS), HIGH_ESN0, power_db
  );
  expect_clean(b);
  return b;
endfunction

// window start for the next grant after a grant of the given span
function automatic longint next_window(osd_tb_burst b, int gap);
  return longint'(b.grant.win_start) + longint'(b.grant.win_width) + longint'(b.grant.length) + gap;
endfunction

task automatic check_counter(int addr, longint expected, string name);
  logic [31:0] value;
  reg_read(addr, value);
  if (longint'(value) != expected)
    osd_tb_log::error($sformatf("%s reads %0d, expected %0d", name, value, expected), "counters");
endtask

// counters against what the ports carried
task automatic check_counters(int detects);
  check_counter(12'h080, grants_accepted, "CNT_GRANT");
  for (int c = 0; c < 8; c++)
    check_counter(12'h084 + 4 * c, rc.status_count[c], $sformatf("CNT_STATUS %0d", c));
  if (detects >= 0) check_counter(12'h0A4, detects, "CNT_DETECT");
endtask

// ---------------------------------------------------------------------------
// smoke: a few clean bursts, every field checked
// ---------------------------------------------------------------------------
task automatic test_smoke();
  /* verilator no_inline_task */
  int          lengths[4] = '{64, 96, 48, 128};
  longint      w;
  osd_tb_burst b;
  setup_receiver();
  w = now() + 100;
  foreach (lengths[i]) begin
    b = clean_burst(i + 1, w, lengths[i], osd_tb_rand::uniform(-3.0, 3.0));
    b.check_monitor = 1'b1;
    send(b);
    w = next_window(b, 40);
  end
  wait_done(w - now() + 2000);
  check_counters(grants.size());
  check_counter(12'h0A8, 0, "CNT_UNMATCHED");
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Status tests
// ---------------------------------------------------------------------------
task automatic test_early();
  /* verilator no_inline_task */
  osd_tb_burst b;
  longint      w;
  setup_receiver();
  w = now() + 100;
  b = new_grant(10, w, 4, 48);
  add_burst(b, (w - 6) * NS + osd_tb_rand::range(0, NS - 1), HIGH_ESN0, 0.0);
  expect_status(b, ALLOW_EARLY);
  send(b);
  b = clean_burst(11, w + 200, 64);
  send(b);
  wait_done(2000);
  summarize_llr();
endtask

task automatic test_missed();
  /* verilator no_inline_task */
  osd_tb_burst b;
  longint      w;
  setup_receiver();
  w = now() + 100;
  b = new_grant(12, w, 8, 64);
  expect_status(b, ALLOW_MISSED);
  send(b);
  b = clean_burst(13, w + 200, 64);
  send(b);
  wait_done(2000);
  check_counter(12'h08C, 1, "CNT_STATUS MISSED");
  summarize_llr();
endtask

task automatic test_truncated();
  /* verilator no_inline_task */
  osd_tb_burst b;
  longint      w;
  int          trunc_n;
  int          loss_symbols = 16 * SUBBLOCK_SYMS;
  setup_receiver();
  w              = now() + 100;
  b              = clean_burst(14, w, 96);
  b.allow        = ALLOW_TRUNC;
  b.trunc_symbol = 60 * P;
  b.check_fields = 1'b0;
  osd_model_truncate(b.h, b.trunc_symbol);
  send(b);
  send(clean_burst(15, next_window(b, 60), 64));
  wait_done(3000);
  trunc_n = b.trunc_symbol - PRE_CYCLES * P;
  if (b.errors2 != 0) osd_tb_log::error($sformatf("%s bit errors before the truncation", b.name()));
  if (b.zero_from < trunc_n - P - 16 || b.zero_from > trunc_n + loss_symbols + 2 * P + 16)
    osd_tb_log::error(
        $sformatf(
        "%s zeros from payload symbol %0d, truncated at %0d", b.name(), b.zero_from, trunc_n));
  if (b.reported && !b.report.flags[FLAG_TRUNC])
    osd_tb_log::error($sformatf("%s TRUNC flag missing", b.name()));
  figure($sformatf("truncated_at=%0d zero_from=%0d", trunc_n, b.zero_from));
  summarize_llr();
endtask

task automatic test_collision_step();
  /* verilator no_inline_task */
  osd_tb_burst b;
  longint      w;
  setup_receiver();
  w = now() + 100;
  b = clean_burst(16, w, 128);
  expect_status(b, ALLOW_COLL);
  b.step_symbol = (PRE_CYCLES + 40) * P;
  osd_model_set_step(b.h, b.step_symbol, 9.0);
  send(b);
  send(clean_burst(17, next_window(b, 60), 64));
  wait_done(3000);
  if (b.reported && !b.report.flags[FLAG_COLLISION])
    osd_tb_log::error($sformatf("%s COLLISION flag missing", b.name()));
  summarize_llr();
endtask

// three starts 56 cycles apart find both contexts busy on the third
task automatic test_collision_context();
  /* verilator no_inline_task */
  osd_tb_burst b [4];
  longint      w;
  setup_receiver();
  reg_write(12'h024, 32'h0002_0202);
  w = now() + 100;
  for (int i = 0; i < 3; i++) begin
    b[i] = grant_burst(18 + i, w + 56 * i, 2, 48, osd_tb_rand::range(0, NS - 1), HIGH_ESN0, 0.0);
    expect_clean(b[i]);
    send(b[i]);
  end
  expect_status(b[2], ALLOW_COLL);
  b[3] = clean_burst(21, w + 500, 64);
  send(b[3]);
  wait_done(3000);
  if (b[2].llr_started)
    osd_tb_log::error($sformatf("%s delivered LLRs without a context", b[2].name()));
  summarize_llr();
endtask

// one grant for each invalid code, between two valid grants
task automatic test_invalid();
  /* verilator no_inline_task */
  osd_tb_burst g1;
  osd_tb_burst g2;
  osd_tb_burst b;
  longint      w;
  setup_receiver();
  w  = now() + 120;
  g1 = clean_burst(30, w, 48);
  send(g1);

  b = new_grant(31, w + 400, 8, 40, 1'b1);
  expect_status(b, ALLOW_INV);
  b.exp_invalid = INV_LENGTH;
  b.send_time   = w - 40;
  send(b);

  b = new_grant(33, w + 400, 0, 64);
  expect_status(b, ALLOW_INV);
  b.exp_invalid = INV_WINDOW;
  b.send_time   = w - 36;
  send(b);

  b = new_grant(34, w - 34 + 8, 8, 64);
  expect_status(b, ALLOW_INV);
  b.exp_invalid = INV_LATE;
  b.send_time   = w - 34;
  send(b);

  b = new_grant(35, w - 1032, 8, 64);
  expect_status(b, ALLOW_INV);
  b.exp_invalid = INV_LATE;
  b.send_time   = w - 32;
  send(b);

  b = new_grant(36, w + 20, 4, 48);
  expect_status(b, ALLOW_INV);
  b.exp_invalid = INV_OVERLAP;
  b.send_time   = w - 30;
  send(b);

  // overlaps only the invalid grant above, so it is valid
  g2 = clean_burst(37, w + 70, 48);
  send(g2);
  wait_done(3000);
  check_counter(12'h098, 5, "CNT_STATUS INVALID");
  summarize_llr();
endtask

// random symbols in place of the whole preamble, so frame sync finds nothing
task automatic test_sync_fail();
  /* verilator no_inline_task */
  osd_tb_burst b;
  longint      w;
  setup_receiver();
  w = now() + 100;
  b = new_grant(40, w, 8, 64);
  add_burst(b, w * NS + osd_tb_rand::range(NS, 6 * NS), HIGH_ESN0, 0.0, 1'b1);
  osd_knobs_scramble(b.h, 0, PRE_CYCLES * P);
  expect_status(b, ALLOW_SYNC);
  send(b);
  send(clean_burst(41, next_window(b, 60), 64));
  wait_done(3000);
  if (!b.llr_done) osd_tb_log::error($sformatf("%s delivered no LLR burst", b.name()));
  if (b.any_nonzero) osd_tb_log::error($sformatf("%s nonzero LLRs after a failed sync", b.name()));
  if (b.reported) begin
    if (!b.report.flags[FLAG_SYNC_FAIL])
      osd_tb_log::error($sformatf("%s SYNC_FAIL flag missing (flags %08b)", b.name(), b.report.flags
                        ));
    if (b.report.flags[FLAG_LOCKED])
      osd_tb_log::error($sformatf("%s LOCKED after a failed frame sync", b.name()));
  end
  figure($sformatf(
         "status=%0d flags=%08b symbols=%0d llr_nonzero=%0d model_sync=%0d",
         b.report.status,
         b.report.flags,
         b.symbols,
         b.any_nonzero,
         osd_knobs_predict(
             b.h, 3
         )
         ));
  summarize_llr();
endtask

// Line and point preambles raise low confidence. A delivered burst must still
// be placed on the right symbol, which the latency check sees, and a lock
// with wrong bits fails.
task automatic test_low_conf();
  /* verilator no_inline_task */
  localparam real LockedBerMax = 1.0e-2;
  osd_tb_burst b [2];
  longint      w;
  setup_receiver();
  w = now() + 100;
  for (int i = 0; i < 2; i++) begin
    b[i] = clean_burst(42 + i, w, 64);
    expect_status(b[i], ALLOW_LOWC | ALLOW_SYNC);
    b[i].check_ber = 1'b1;
    b[i].max_ber = 1.0;
    b[i].mode = i + 1;
    osd_model_set_mode(b[i].h, b[i].mode);
    send(b[i]);
    w = next_window(b[i], 60);
  end
  send(clean_burst(44, w, 64));
  wait_done(3000);
  foreach (b[i]) begin
    if (b[i].reported) begin
      osd_report_t r = b[i].report;
      if (!r.flags[FLAG_LOW_CONF])
        osd_tb_log::error(
            $sformatf("%s mode %0d without LOW_CONF (flags %08b)", b[i].name(), b[i].mode, r.flags
            ));
      if (r.flags[FLAG_LOCKED] && b[i].ber() > LockedBerMax)
        osd_tb_log::error(
            $sformatf(
            "%s mode %0d locked silently with BER %0.2e", b[i].name(), b[i].mode, b[i].ber()));
      figure($sformatf(
             "mode%0d_status=%0d flags=%08b ber=%0.2e latency=%0d..%0d",
             b[i].mode,
             r.status,
             r.flags,
             b[i].ber(),
             b[i].latency,
             b[i].latency_max
             ));
    end
  end
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Window edges, judged in symbol time with 16 symbols of tolerance
// ---------------------------------------------------------------------------
task automatic test_window_edges();
  /* verilator no_inline_task */
  localparam int Width = 4;
  int                shift[6] = '{0, -2, -34, 32, -80, 78};
  bit                late [6] = '{0, 1, 0, 1, 0, 1};
  bit          [7:0] allow[6];
  osd_tb_burst       b    [6];
  longint            w;
  allow = '{
      ALLOW_OK,
      ALLOW_OK,
      ALLOW_EARLY | ALLOW_OK,
      ALLOW_MISSED | ALLOW_OK,
      ALLOW_EARLY,
      ALLOW_MISSED
  };
  setup_receiver();
  w = now() + 100;
  for (int i = 0; i < 6; i++) begin
    longint boundary = late[i] ? (w + Width) * NS : w * NS;
    b[i] = new_grant(50 + i, w, Width, 48);
    add_burst(b[i], boundary + shift[i], HIGH_ESN0, 0.0);
    if (allow[i] == ALLOW_OK) expect_clean(b[i]);
    else expect_status(b[i], allow[i]);
    send(b[i]);
    w += 300;
  end
  wait_done(w - now() + 2000);
  figure($sformatf("early17_status=%0d late17_status=%0d", b[2].report.status, b[3].report.status));
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Late burst chain: only the late grant is lost
// ---------------------------------------------------------------------------
task automatic test_late_chain();
  /* verilator no_inline_task */
  osd_tb_burst a;
  osd_tb_burst b;
  osd_tb_burst c;
  longint      base;
  setup_receiver();
  base = (now() < 900) ? 0 : now();
  a = new_grant(60, base + 1000, 8, 128);
  add_burst(a, (base + 1012) * NS + osd_tb_rand::range(0, NS - 1), HIGH_ESN0, 0.0);
  expect_status(a, ALLOW_MISSED);
  send(a);
  b = grant_burst(61, base + 1160, 8, 128, 3 * NS + osd_tb_rand::range(0, NS - 1), HIGH_ESN0, 0.0);
  expect_clean(b);
  send(b);
  c = grant_burst(62, base + 1320, 8, 128, 3 * NS + osd_tb_rand::range(0, NS - 1), HIGH_ESN0, 0.0);
  expect_clean(c);
  send(c);
  wait_done(base + 1320 - now() + 2000);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Minimum spacing: 48-cycle bursts, 32-cycle guards, every sub-block phase
// ---------------------------------------------------------------------------
task automatic spaced_train(int count, int length, int onu_first, bit same_onu, real power_spread);
  osd_tb_burst b;
  longint      start;
  setup_receiver();
  start = (now() + 100) * NS;
  for (int i = 0; i < count; i++) begin
    longint ws = start / NS - 1;
    b = new_grant(same_onu ? onu_first : onu_first + i, ws, 3, length);
    add_burst(b, start, HIGH_ESN0, osd_tb_rand::uniform(-power_spread, power_spread));
    expect_clean(b);
    send(b);
    // guard of 32 cycles plus one sub-block and three samples
    start += (length + GUARD_MIN) * NS + 2 * SUBBLOCK_SYMS + 3;
  end
  wait_done(start / NS - now() + 2000);
  foreach (grants[i]) begin
    if (grants[i].reported && grants[i].report.flags[FLAG_COLLISION])
      osd_tb_log::error($sformatf("%s COLLISION at legal spacing", grants[i].name()),
                        "collision_flag");
  end
  summarize_llr();
endtask

task automatic test_min_spacing();
  /* verilator no_inline_task */
  spaced_train(16, LEN_MIN, 70, 1'b0, 3.0);
endtask

task automatic test_same_onu();
  /* verilator no_inline_task */
  spaced_train(6, LEN_MIN, 5, 1'b1, 3.0);
endtask

// ---------------------------------------------------------------------------
// Gain: +/-10 dB against the previous burst of the ONU, 20 dB steps
// ---------------------------------------------------------------------------
task automatic test_gain();
  /* verilator no_inline_task */
  int          onu                     [6] = '{7, 7, 7, 8, 9, 10};
  real         power                   [6] = '{-5.0, 5.0, -5.0, -12.0, 8.0, -12.0};
  osd_tb_burst b;
  longint      w;
  string       text = "gain_error_db=";
  setup_receiver();
  w = now() + 100;
  foreach (onu[i]) begin
    b = clean_burst(onu[i], w, 64, power[i]);
    // At -12 dB the ADC floor holds the burst near 12.5 dB Es/N0, where QPSK
    // 0.6 dB from theory gives about 4e-5, so 8,192 bits see one error in a
    // third of the runs. The limit allows four errors there.
    b.max_ber = (power[i] < -10.0) ? 5.0e-4 : 1.0e-4;
    send(b);
    w = next_window(b, 40);
  end
  wait_done(w - now() + 2000);
  foreach (grants[i]) begin
    if (grants[i].reported && grants[i].h >= 0) begin
      real g_true = grants[i].truth(1);
      text = {
        text,
        $sformatf("%0.2f,", 20.0 * $log10((real'(grants[i].report.gain) + 0.5) / (g_true + 0.5)))
      };
    end
  end
  figure(text);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Reset in mid-traffic, then a grant and an APB access in the first cycle
// ---------------------------------------------------------------------------
task automatic test_reset_mid();
  /* verilator no_inline_task */
  osd_tb_burst        b;
  osd_tb_burst        pre        [3];
  osd_tb_burst        post;
  longint             w;
  int                 grant_wait;
  logic        [31:0] id;
  bit                 error;
  int                 waits;

  setup_receiver();
  w = now() + 100;
  for (int i = 0; i < 3; i++) begin
    pre[i] = clean_burst(80 + i, w, 96);
    send(pre[i]);
    w += 140;
  end
  for (int i = 0; i < 4000 && !pre[1].llr_started; i++) @(posedge clk);
  if (!pre[1].llr_started) osd_tb_log::error("no LLRs from the second burst before the reset");
  repeat (10) @(negedge clk);
  if (grant_mb.num() != 0 || grant_busy) osd_tb_log::error("grants still queued at the reset");

  // reset with traffic in flight
  @(negedge clk);
  rst = 1'b1;
  repeat (4) @(negedge clk);
  rc.reset();
  sb.reset();
  grants.delete();
  grants_accepted = 0;
  reports_done    = 0;
  post            = new_grant(90, 300, 8, 64);
  expect_clean(post);
  rst          = 1'b0;
  grant_tvalid = 1'b1;
  grant_tdata  = GRANT_W'(post.grant);
  fork
    begin
      grant_wait = 0;
      do begin
        @(posedge clk);
        grant_wait++;
      end while (!(grant_tvalid && grant_tready));
      post.accepted    = 1'b1;
      post.accept_time = now();
      rc.add(post);
      sb.add(post);
      @(negedge clk);
      grant_tvalid = 1'b0;
    end
    apb_access(1'b0, 12'h000, 32'h0, 4'h0, id, error, waits, 1'b1);
  join
  if (grant_wait > 2)
    osd_tb_log::error($sformatf("first grant after reset accepted after %0d cycles", grant_wait));
  if (id != 32'h05D0_0001 || error || waits != 0)
    osd_tb_log::error($sformatf(
                      "first APB read after reset: %08h error %0d waits %0d", id, error, waits));
  figure($sformatf("grant_accept_cycles=%0d apb_waits=%0d", grant_wait, waits));

  // normal traffic after the reset
  repeat (4) @(posedge clk);
  add_burst(post, 300 * NS + osd_tb_rand::range(NS, 4 * NS), HIGH_ESN0, 0.0);
  setup_receiver();
  b = clean_burst(91, 460, 64);
  send(b);
  wait_done(3000);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Report backpressure fills all 16 slots
// ---------------------------------------------------------------------------
task automatic test_rpt_backpressure();
  /* verilator no_inline_task */
  osd_tb_burst b;
  longint      w;
  setup_receiver();
  sink_stall = 1'b1;
  w = now() + 300;
  for (int i = 0; i < 2; i++) begin
    b = clean_burst(100 + i, w, 64);
    b.send_time = now();
    send(b);
    w = next_window(b, 60);
  end
  for (int i = 0; i < 18; i++) begin
    b = new_grant(110 + i, w + 2000, 8, 40);
    expect_status(b, ALLOW_INV);
    b.exp_invalid = INV_LENGTH;
    b.send_time   = now();
    send(b);
  end
  for (int i = 0; i < 400 && max_outstanding < RPT_SLOTS; i++) @(posedge clk);
  repeat (200) @(posedge clk);
  if (max_outstanding < RPT_SLOTS)
    osd_tb_log::error($sformatf("only %0d report slots filled", max_outstanding));
  if (grant_mb.num() == 0)
    osd_tb_log::error("every grant accepted while the report sink was stalled");
  sink_stall     = 1'b0;
  sink_ready_pct = 30;
  wait_done(4000);
  figure($sformatf("max_outstanding=%0d full_cycles=%0d", max_outstanding, full_cycles));
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------
typedef struct {
  int          addr;
  logic [31:0] reset;
  logic [31:0] mask;   // writable bits, zero for read-only
} reg_desc_t;

task automatic test_registers();
  /* verilator no_inline_task */
  reg_desc_t        regs          [$];
  logic      [31:0] value;
  logic      [31:0] data;
  bit               error;
  int               waits;
  int               ctx_waits = 0;
  int               ctx_count = 0;
  int               unmapped      [5] = '{12'h070, 12'h07C, 12'h0AC, 12'h400, 12'h7FC};
  int               onus          [4] = '{0, 77, 200, 255};

  regs.push_back('{12'h000, 32'h05D0_0001, 32'h0000_0000});
  regs.push_back('{12'h004, 32'h0000_03DF, 32'h0000_07FF});
  regs.push_back('{12'h008, 32'h0000_0000, 32'h0000_0000});
  regs.push_back('{12'h00C, 32'h0000_00CC, 32'h0000_00FF});
  regs.push_back('{12'h010, 32'h0000_0000, 32'hFFFF_FFFF});
  regs.push_back('{12'h014, 32'h0000_0000, 32'hFFFF_FFFF});
  regs.push_back('{12'h018, 32'h0000_0200, 32'h0000_FFFF});
  regs.push_back('{12'h01C, 32'h0000_2000, 32'h00FF_FFFF});
  regs.push_back('{12'h020, 32'h0000_1000, 32'h00FF_FFFF});
  regs.push_back('{12'h024, 32'h0002_1002, 32'h000F_FF0F});
  regs.push_back('{12'h028, 32'h0008_0400, 32'h000F_FFFF});
  regs.push_back('{12'h02C, (P < 64) ? 32'h6800_999A : 32'h6000_C800, 32'hFFFF_FFFF});
  regs.push_back('{12'h030, 32'h0000_0005, 32'h0000_000F});
  regs.push_back('{12'h034, 32'h0000_8697, 32'h0000_FFFF});
  regs.push_back('{12'h038, 32'hC000_1000, 32'hFFFF_FFFF});
  regs.push_back('{12'h03C, 32'h0408_4000, 32'h07FF_FFFF});
  regs.push_back('{12'h040, 32'h0000_0000, 32'h0000_FFFF});
  for (int k = 0; k < NTAPS; k++)
    regs.push_back('{12'h044 + 4 * k, (k == 4) ? 32'h0000_2000 : 32'h0, 32'hFFFF_FFFF});
  regs.push_back('{12'h068, 32'h000F_0899, 32'h000F_FFFF});
  regs.push_back('{12'h06C, 32'h0000_0000, 32'h0000_FFFF});
  for (int a = 12'h080; a <= 12'h0A8; a += 4) regs.push_back('{a, 32'h0, 32'h0});

  // reset values, no wait states
  foreach (regs[i]) begin
    apb_access(1'b0, regs[i].addr, 32'h0, 4'h0, value, error, waits);
    if (error || waits != 0 || value != regs[i].reset)
      osd_tb_log::error(
          $sformatf(
          "reset value of %03h: %08h (error %0d waits %0d)", regs[i].addr, value, error, waits));
  end

  // read and write, read-only registers keep their value without error
  foreach (regs[i]) begin
    data = osd_tb_rand::next();
    apb_access(1'b1, regs[i].addr, data, 4'hF, value, error, waits);
    if (error || waits != 0)
      osd_tb_log::error($sformatf("write to %03h: error %0d waits %0d", regs[i].addr, error, waits
                        ));
    apb_access(1'b0, regs[i].addr, 32'h0, 4'h0, value, error, waits);
    if (regs[i].mask == 0) begin
      if (regs[i].addr == 12'h000 && value != regs[i].reset)
        osd_tb_log::error($sformatf("read-only %03h changed to %08h", regs[i].addr, value));
    end else if ((value & regs[i].mask) != (data & regs[i].mask)) begin
      osd_tb_log::error($sformatf("%03h reads %08h after writing %08h", regs[i].addr, value, data));
    end
  end

  // byte strobes
  reg_write(12'h010, 32'hFFFF_FFFF);
  apb_access(1'b1, 12'h010, 32'h1234_5678, 4'b0101, value, error, waits);
  reg_read(12'h010, value);
  if (value != 32'hFF34_FF78)
    osd_tb_log::error($sformatf("strobed write reads %08h, expected FF34FF78", value));

  // unmapped addresses
  reg_write(12'h040, 32'h0000_1234);
  foreach (unmapped[i]) begin
    apb_access(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, value, error, waits);
    if (!error) osd_tb_log::error($sformatf("no PSLVERR writing %03h", unmapped[i]));
    apb_access(1'b0, unmapped[i], 32'h0, 4'h0, value, error, waits);
    if (!error || value != 0)
      osd_tb_log::error($sformatf("read of unmapped %03h: %08h error %0d", unmapped[i], value, error
                        ));
  end
  reg_read(12'h040, value);
  if (value[15:0] != 16'h1234)
    osd_tb_log::error($sformatf("LLR_CFG changed by unmapped writes: %08h", value));

  // ONU context table
  foreach (onus[i]) begin
    for (int word = 0; word < 2; word++) begin
      apb_access(1'b0, 12'h800 + 8 * onus[i] + 4 * word, 32'h0, 4'h0, value, error, waits);
      ctx_waits += waits;
      ctx_count++;
      if (error || value != 0)
        osd_tb_log::error($sformatf(
                          "ONU %0d word %0d reads %08h before any write", onus[i], word, value));
    end
  end
  foreach (onus[i]) begin
    logic [31:0] words[2];
    words[0] = osd_tb_rand::next();
    words[1] = osd_tb_rand::next() | 32'h8000_0000;
    if (i == 3) begin
      // one word only, the other word keeps the entry's zero
      apb_access(1'b1, 12'h804 + 8 * onus[i], words[1], 4'hF, value, error, waits);
      words[0] = 32'h0;
    end else begin
      for (int word = 0; word < 2; word++)
      apb_access(1'b1, 12'h800 + 8 * onus[i] + 4 * word, words[word], 4'hF, value, error, waits);
    end
    ctx_waits += waits;
    ctx_count++;
    if (error) osd_tb_log::error($sformatf("PSLVERR writing ONU %0d", onus[i]));
    for (int word = 0; word < 2; word++) begin
      logic [31:0] mask = (word == 0) ? 32'hFFFF_FFFF : 32'h800F_FFFF;
      apb_access(1'b0, 12'h800 + 8 * onus[i] + 4 * word, 32'h0, 4'h0, value, error, waits);
      ctx_waits += waits;
      ctx_count++;
      if (error || (value & mask) != (words[word] & mask))
        osd_tb_log::error(
            $sformatf("ONU %0d word %0d reads %08h, wrote %08h", onus[i], word, value, words[word]
            ));
    end
  end
  figure($sformatf("ctx_wait_states_mean=%0.2f", real'(ctx_waits) / real'(ctx_count)));

  // a reset restores every register
  apply_reset(4);
  foreach (regs[i]) begin
    apb_access(1'b0, regs[i].addr, 32'h0, 4'h0, value, error, waits);
    if (value != regs[i].reset)
      osd_tb_log::error($sformatf("%03h reads %08h after the second reset", regs[i].addr, value));
  end
endtask

// ---------------------------------------------------------------------------
// Random burst train at the acquisition or penalty conditions
// ---------------------------------------------------------------------------
task automatic random_train(int count, real esn0_db, real power_spread, int length, int onu_mode,
                            bit fmt = 1'b0);
  osd_tb_burst b;
  longint      start;
  setup_receiver();
  start = (now() + 100) * NS;
  for (int i = 0; i < count; i++) begin
    longint ws = start / NS - 1;
    b = new_grant(onu_mode ? osd_tb_rand::range(0, NONU - 1) : 1, ws, 4, length, fmt);
    add_burst(b, start, esn0_db, osd_tb_rand::uniform(-power_spread, power_spread));
    expect_status(b, ALLOW_OK | ALLOW_LOWC | ALLOW_SYNC);
    b.check_ber = 1'b1;
    b.max_ber   = 1.0;
    send(b);
    start += (length + GUARD_MIN) * NS + osd_tb_rand::range(0, NS - 1);
  end
  wait_done(start / NS - now() + 3000);
endtask

task automatic acquisition_run(real esn0_db, bit fmt);
  int  count = 500;
  int  locked = 0;
  int  predicted = 0;
  int  agree = 0;
  real freq_sq = 0.0;
  real gain_sq = 0.0;
  int  measured = 0;
  int  latency_off = 0;
  void'($value$plusargs("bursts=%d", count));
  ch_dgd_max = 0.5;
  random_train(count, esn0_db, 7.5, 128, 1, fmt);
  foreach (grants[i]) begin
    osd_tb_burst b = grants[i];
    bit ok = b.reported && b.report.status == ST_OK && b.report.flags[FLAG_LOCKED]
               && b.slips == 0 && b.report.slips == 0 && b.llr_done;
    bit model_ok = b.predict_lock();
    if (b.llr_done && b.reported && b.report.status != ST_SYNC_FAIL && !b.latency_ok(
            2.0 * real'(b.report.clk_phase) / 65536.0, b.report.flags[FLAG_CLK_FBK]
        ))
      latency_off++;
    locked += int'(ok);
    predicted += int'(model_ok);
    agree += int'(ok == model_ok);
    if (b.reported && b.report.status == ST_OK) begin
      real df = (freq_turns(b.report) - b.truth(0)) * CYCLE_HZ * real'(P);
      real dg = 20.0 * $log10((real'(b.report.gain) + 0.5) / (b.truth(1) + 0.5));
      freq_sq += df * df;
      gain_sq += dg * dg;
      measured++;
    end
  end
  figure($sformatf(
         "bursts=%0d locked_no_slip=%0d fraction=%0.4f target=0.99",
         count,
         locked,
         real'(locked) / real'(count)
         ));
  figure($sformatf(
         "model_predicted=%0d agreement=%0d latency_off=%0d", predicted, agree, latency_off));
  if (measured > 0)
    figure($sformatf(
           "freq_rms_mhz=%0.1f gain_rms_db=%0.2f",
           $sqrt(
               freq_sq / measured
           ) / 1.0e6,
           $sqrt(
               gain_sq / measured
           )
           ));
  summarize_llr();
  if (real'(locked) < 0.99 * real'(count))
    osd_tb_log::error($sformatf("acquisition %0d of %0d bursts, target 99%%", locked, count),
                      "acquisition_target");
endtask

task automatic test_acquisition();
  /* verilator no_inline_task */
  acquisition_run(7.0, 1'b0);
endtask

// BER at several Es/N0 around the 1e-3 point, judged outside against theory
task automatic penalty_run(real points[$], bit fmt);
  int    per_point = 8;
  string csv = "";
  int    fd;
  void'($value$plusargs("per_point=%d", per_point));
  void'($value$plusargs("penalty_csv=%s", csv));
  foreach (points[k]) begin
    longint bits = 0;
    longint errors2 = 0;
    grants.delete();
    random_train(per_point, points[k], 0.0, 128, 0, fmt);
    foreach (grants[i]) begin
      bits += grants[i].bits;
      errors2 += grants[i].errors2;
    end
    figure($sformatf(
           "esn0_db=%0.1f bits=%0d ber=%0.4e",
           points[k],
           bits,
           (bits == 0) ? 0.0 : real'(errors2) / (2.0 * real'(bits))
           ));
    if (csv != "") begin
      fd = $fopen(csv, (k == 0) ? "w" : "a");
      $fdisplay(fd, "%0.2f %0.6e", points[k],
                (bits == 0) ? 0.0 : real'(errors2) / (2.0 * real'(bits)));
      $fclose(fd);
    end
  end
endtask

task automatic test_penalty();
  /* verilator no_inline_task */
  real points[$];
  for (int k = 0; k < 4; k++) points.push_back(9.0 + real'(k));
  penalty_run(points, 1'b0);
endtask

// ---------------------------------------------------------------------------
// Tracking: polarization rotating at 1 Mrad/s, 1 dB above the acquisition point
// ---------------------------------------------------------------------------
task automatic tracking_run(real esn0_db, bit fmt);
  int          count = 50;
  int          length = LEN_MAX;
  int          held = 0;
  real         rate = TRACK_RATE * real'(P) / 64.0;
  osd_tb_burst b;
  longint      start;
  string       text = "ber=";
  void'($value$plusargs("bursts=%d", count));
  void'($value$plusargs("length=%d", length));
  void'($value$plusargs("rotation=%f", rate));
  ch_dgd_max = 0.5;
  void'($value$plusargs("dgd_max=%f", ch_dgd_max));
  setup_receiver();
  start = (now() + 100) * NS;
  for (int i = 0; i < count; i++) begin
    longint ws = start / NS - 1;
    b = new_grant(osd_tb_rand::range(0, NONU - 1), ws, 4, length, fmt);
    add_burst(b, start, esn0_db, osd_tb_rand::uniform(-7.5, 7.5));
    osd_model_set_rotation(b.h, rate);
    expect_status(b, ALLOW_OK);
    b.check_ber = 1'b1;
    b.max_ber   = TRACK_BER_MAX;
    b.lock_run  = 1'b1;
    send(b);
    start += (length + GUARD_MIN) * NS + osd_tb_rand::range(0, NS - 1);
  end
  wait_done(start / NS - now() + 3000);

  // A burst that loses lock fails hold_lock, and so does its BER above the
  // cap. The cap (ber) judges only the bursts that held lock.
  foreach (grants[i]) begin
    osd_tb_burst g = grants[i];
    bit ok = g.held();
    if (!ok)
      osd_tb_log::error($sformatf(
                        "%s lost under rotation: status %0d flags %08b slip runs %0d reported %0d",
                        g.name(),
                        g.report.status,
                        g.report.flags,
                        g.slips,
                        g.report.slips
                        ), "hold_lock");
    held += int'(ok);
    text = {text, $sformatf("%0.2e,", g.ber())};
  end
  figure($sformatf("bursts=%0d length=%0d rate_rad_s=%0.3e held=%0d", count, length, rate, held));
  figure(text);
  summarize_llr();
endtask

task automatic test_tracking();
  /* verilator no_inline_task */
  tracking_run(TRACK_ESN0, 1'b0);
endtask

// ---------------------------------------------------------------------------
// Long bursts with 3 dB PDL at the reset loop settings
// ---------------------------------------------------------------------------
// Each burst must hold lock to its end with at most one re-seed, and its BER
// of wrong signs must stay within twice that of the model receiver on the
// same samples.
// The second half of each burst is counted apart, so a loop that drifts off
// late in the burst shows in late_ber. A strict run allows no re-seed, and
// its second half must also stay within twice the model's BER.
// A burst that loses lock fails hold_lock alone, because its re-seeds and
// bit errors follow from the loss. The re-seed limit (reseeds) and the BER
// bounds (ber, ber_late) judge the bursts that held lock, so a known loss of
// one burst leaves them to fail on every other burst.
localparam real PDL_LONG_DB = 3.0;
localparam int PDL_LONG_RESEEDS = 1;

task automatic pdl_long_run(real esn0_db, bit fmt, real rate_at_64, bit strict = 1'b0);
  int          count = 10;
  int          length = LEN_MAX;
  int          held = 0;
  int          within_model = 0;
  int          reseeds = 0;
  real         rate = rate_at_64 * real'(P) / 64.0;
  osd_tb_burst b;
  longint      start;
  string       text = "ber_rtl/model/late/reseeds=";
  void'($value$plusargs("bursts=%d", count));
  void'($value$plusargs("length=%d", length));
  ch_pdl = PDL_LONG_DB;
  void'($value$plusargs("pdl=%f", ch_pdl));
  void'($value$plusargs("esn0=%f", esn0_db));
  max_cycles = cycle_count + longint'(count) * (length + GUARD_MIN + 1) + 20000;
  setup_receiver();

  start = (now() + 100) * NS;
  for (int i = 0; i < count; i++) begin
    longint ws = start / NS - 1;
    b = new_grant(osd_tb_rand::range(0, NONU - 1), ws, 4, length, fmt);
    add_burst(b, start, esn0_db, osd_tb_rand::uniform(-7.5, 7.5));
    if (rate != 0.0) osd_model_set_rotation(b.h, rate);
    expect_status(b, ALLOW_OK);
    b.check_ber = 1'b1;
    b.max_ber   = TRACK_BER_MAX;
    b.lock_run  = 1'b1;
    b.late_from = (length - PRE_CYCLES) * P / 2;
    send(b);
    start += (length + GUARD_MIN) * NS + osd_tb_rand::range(0, NS - 1);
  end
  wait_done(start / NS - now() + 3000);

  // lock to the end, no slip, no re-seed storm, BER near the model's
  foreach (grants[i]) begin
    osd_tb_burst g = grants[i];
    real         model_errors = osd_model_estimate(g.h, 10);
    real         model_bits = osd_model_estimate(g.h, 11);
    real         model_ber = (model_bits > 0.0) ? model_errors / model_bits : -1.0;
    bit          ok = g.held();
    if (!ok)
      osd_tb_log::error($sformatf(
                        "%s lost at %0.1f dB PDL: status %0d flags %08b slip runs %0d reported %0d",
                        g.name(),
                        ch_pdl,
                        g.report.status,
                        g.report.flags,
                        g.slips,
                        g.report.slips
                        ), "hold_lock");
    if (g.reported && int'(g.report.reseeds) > (strict ? 0 : PDL_LONG_RESEEDS))
      osd_tb_log::error($sformatf("%s %0d re-seeds", g.name(), g.report.reseeds),
                        ok ? "reseeds" : "hold_lock");
    if (model_bits <= 0.0)
      osd_tb_log::error($sformatf("%s model gives no bit count", g.name()), "model");
    else if (g.hard_ber() > 2.0 * model_ber)
      osd_tb_log::error($sformatf(
                        "%s BER %0.2e, model receiver %0.2e", g.name(), g.hard_ber(), model_ber),
                        ok ? "ber" : "hold_lock");
    else if (strict && g.late_ber() > 2.0 * model_ber)
      osd_tb_log::error($sformatf(
                        "%s BER %0.2e over the second half, model receiver %0.2e",
                        g.name(),
                        g.late_ber(),
                        model_ber
                        ), ok ? "ber_late" : "hold_lock");
    else within_model++;
    held += int'(ok);
    if (g.reported) reseeds += int'(g.report.reseeds);
    text = {
      text,
      $sformatf(
          "%0.2e/%0.2e/%0.2e/%0d,",
          g.hard_ber(),
          model_ber,
          g.late_ber(),
          g.reported ? g.report.reseeds : 0
      )
    };
  end
  figure($sformatf(
         "bursts=%0d length=%0d esn0_db=%0.1f pdl_db=%0.1f rate_rad_s=%0.3e",
         count,
         length,
         esn0_db,
         ch_pdl,
         rate
         ));
  figure($sformatf(
         "held=%0d within_model=%0d reseeds=%0d", held, within_model, reseeds));
  figure(text);
  summarize_llr();
endtask

task automatic test_pdl_long();
  /* verilator no_inline_task */
  pdl_long_run(TRACK_ESN0, 1'b0, 0.0);
endtask

task automatic test_pdl_long_rot();
  /* verilator no_inline_task */
  pdl_long_run(TRACK_ESN0, 1'b0, TRACK_RATE);
endtask

// Decisions are nearly all right at 20 dB, so the decision-directed loop
// runs at its full gain, which 8 dB hides.
task automatic test_pdl_long_high();
  /* verilator no_inline_task */
  pdl_long_run(HIGH_ESN0, 1'b0, 0.0);
endtask

// CMA through the whole DP-QPSK payload with dd_enable low, at reset steps
task automatic test_pdl_long_cma();
  /* verilator no_inline_task */
  set_dd_enable(1'b0);
  pdl_long_run(HIGH_ESN0, 1'b0, 0.0, 1'b1);
endtask

// ---------------------------------------------------------------------------
// dd_enable in CTRL and in the model receiver
// ---------------------------------------------------------------------------
localparam int CTRL_DD_ENABLE = 6;

task automatic set_dd_enable(bit enable);
  logic [31:0] ctrl;
  reg_read(12'h004, ctrl);
  ctrl[CTRL_DD_ENABLE] = enable;
  reg_write(12'h004, ctrl);
  osd_model_set_dd_enable(int'(enable));
endtask

// ---------------------------------------------------------------------------
// Stale verdicts: truncated 48-cycle burst, next burst at the tightest spacing
// ---------------------------------------------------------------------------
// Every check is made singular from the truncated burst's last window cycles
// until shortly after the next burst's handover, so verdicts on the old taps
// reach the tap update after the next burst's trial and handover loads. They
// carry the old epoch and must be dropped. The limit is restored well before
// the 64-cycle hold-off of the next burst ends, so a re-seed in the next
// burst can only come from a stale verdict.
localparam int STALE_PAIRS = 3;
localparam int STALE_FORCE_FROM = 200;  // cycles after the truncated burst's start
localparam int STALE_FORCE_UNTIL = 185;  // cycles after the next burst's start

task automatic test_stale_verdict();
  /* verilator no_inline_task */
  osd_tb_burst        cut                                  [STALE_PAIRS];
  osd_tb_burst        next                                 [STALE_PAIRS];
  logic        [31:0] limits;
  longint             start;
  longint             cut_cycle;
  longint             next_cycle;
  int                 loss_cycles = 16 * SUBBLOCK_SYMS / P;
  string              text = "reseeds_cut/next=";

  max_cycles = cycle_count + STALE_PAIRS * 400 + 20000;
  setup_receiver();
  reg_read(12'h038, limits);
  start = (now() + 100) * NS;
  for (int i = 0; i < STALE_PAIRS; i++) begin
    // truncated so that the loss is seen before the grant's end
    cut[i] = new_grant(140 + i, start / NS - 1, 3, LEN_MIN);
    add_burst(cut[i], start, HIGH_ESN0, osd_tb_rand::uniform(-3.0, 3.0));
    expect_clean(cut[i]);
    cut[i].allow        = ALLOW_TRUNC;
    cut[i].check_fields = 1'b0;
    cut[i].trunc_symbol = (LEN_MIN - loss_cycles - 4 - 2 * i) * P;
    osd_model_truncate(cut[i].h, cut[i].trunc_symbol);
    send(cut[i]);
    cut_cycle = start / NS;

    // guard of 32 cycles plus one sub-block and three samples
    start += (LEN_MIN + GUARD_MIN) * NS + 2 * SUBBLOCK_SYMS + 3;
    next[i] = new_grant(150 + i, start / NS - 1, 3, LEN_MIN);
    add_burst(next[i], start, HIGH_ESN0, osd_tb_rand::uniform(-3.0, 3.0));
    expect_clean(next[i]);
    send(next[i]);
    next_cycle = start / NS;

    while (now() < cut_cycle + STALE_FORCE_FROM) @(posedge clk);
    reg_write(12'h038, {limits[31:16], 16'hFFFF});
    while (now() < next_cycle + STALE_FORCE_UNTIL) @(posedge clk);
    reg_write(12'h038, limits);
    start += 400 * NS;
  end
  wait_done(start / NS - now() + 3000);

  foreach (next[i]) begin
    if (cut[i].reported && !cut[i].report.flags[FLAG_TRUNC])
      osd_tb_log::error($sformatf("%s TRUNC flag missing", cut[i].name()));
    if (next[i].reported && next[i].report.reseeds != 0)
      osd_tb_log::error(
          $sformatf(
          "%s %0d re-seeds after the truncated burst", next[i].name(), next[i].report.reseeds));
    text = {text, $sformatf("%0d/%0d,", cut[i].report.reseeds, next[i].report.reseeds)};
  end
  figure(text);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Forced singularity in mid-payload and re-seed from the payload estimate
// ---------------------------------------------------------------------------
// Raising singular_min to its maximum makes every check singular, so the tap
// update re-seeds once. It is restored before the 64-cycle hold-off ends, so
// a second re-seed would show a fault.
task automatic test_reseed();
  /* verilator no_inline_task */
  osd_tb_burst        b;
  osd_tb_burst        after;
  logic        [31:0] limits;
  longint             w;
  setup_receiver();
  w = now() + 100;
  b = clean_burst(120, w, 512);
  b.max_ber = 1.0e-3;
  send(b);
  after = clean_burst(121, next_window(b, 60), 64);
  send(after);
  for (int i = 0; i < 4000 && !b.llr_started; i++) @(posedge clk);
  repeat (100) @(posedge clk);
  reg_read(12'h038, limits);
  reg_write(12'h038, {limits[31:16], 16'hFFFF});
  repeat (24) @(posedge clk);
  reg_write(12'h038, limits);
  wait_done(next_window(after, 0) - now() + 2000);
  if (b.reported) begin
    if (b.report.reseeds != 8'd1)
      osd_tb_log::error($sformatf("%s %0d re-seeds, expected 1", b.name(), b.report.reseeds));
    if (b.slips != 0)
      osd_tb_log::error($sformatf("%s %0d slip runs after the re-seed", b.name(), b.slips));
    figure($sformatf(
           "reseeds=%0d slips_reported=%0d swap=%0d ber=%0.2e",
           b.report.reseeds,
           b.report.slips,
           b.report.flags[FLAG_SWAP],
           b.ber()
           ));
  end
  summarize_llr();
endtask

`include "osd_tb_monitor.svh"

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------
task automatic run_test(string name);
  case (name)
    "smoke":               test_smoke();
    "early":               test_early();
    "missed":              test_missed();
    "truncated":           test_truncated();
    "collision_step":      test_collision_step();
    "collision_context":   test_collision_context();
    "invalid":             test_invalid();
    "sync_fail":           test_sync_fail();
    "low_conf":            test_low_conf();
    "window_edges":        test_window_edges();
    "late_chain":          test_late_chain();
    "min_spacing":         test_min_spacing();
    "same_onu":            test_same_onu();
    "gain":                test_gain();
    "reset_mid":           test_reset_mid();
    "rpt_backpressure":    test_rpt_backpressure();
    "registers":           test_registers();
    "acquisition":         test_acquisition();
    "penalty":             test_penalty();
    "tracking":            test_tracking();
    "acquisition16":       test_acquisition16();
    "penalty16":           test_penalty16();
    "tracking16":          test_tracking16();
    "pdl_long":            test_pdl_long();
    "pdl_long_rot":        test_pdl_long_rot();
    "pdl_long_high":       test_pdl_long_high();
    "pdl_long16":          test_pdl_long16();
    "pdl_long16_rot":      test_pdl_long16_rot();
    "pdl_long_cma":        test_pdl_long_cma();
    "pdl_long16_cma":      test_pdl_long16_cma();
    "pdl_long16_high_rot": test_pdl_long16_high_rot();
    "stale_verdict":       test_stale_verdict();
    "qam_clean":           test_qam_clean();
    "qam_mixed":           test_qam_mixed();
    "qam_same_onu":        test_qam_same_onu();
    "reseed":              test_reseed();
    "half_even":           test_half_even();
    "half_skew":           test_half_skew();
    "half_spacing":        test_half_spacing();
    "half_limits":         test_half_limits();
    "half_reseed":         test_half_reseed();
    "half_reset":          test_half_reset();
    "half_solver":         test_half_solver();
    "payload_degenerate":  test_payload_degenerate();
    "collision_late":      test_collision_late();
    "monitor_short":       test_monitor_short();
    "monitor_long":        test_monitor_long();
    "cap_onu":             test_cap_onu();
    "cap_tag":             test_cap_tag();
    "cap_status":          test_cap_status();
    "cap_next":            test_cap_next();
    "cap_read_busy":       test_cap_read_busy();
    "cap_rearm":           test_cap_rearm();
    "cap_reset":           test_cap_reset();
    "mon_clear_race":      test_mon_clear_race();
    "late_edge":           test_late_edge();
    "ctx_prior":           test_ctx_prior();
    "monitor_dgd":         test_monitor_dgd();
    "monitor_freq":        test_monitor_freq();
    "qam_llr":             test_qam_llr();
    "gain_high":           test_gain_high();
    "gain_strong":         test_gain_strong();
    "det_place":           test_det_place();
    "pmd_estimate":        test_pmd_estimate();
    "status_traffic":      test_status_traffic();
    "pmd_even":            test_pmd_even();
    "pmd_zero":            test_pmd_zero();
    "pmd_pdl":             test_pmd_pdl();
    "pmd_weak":            test_pmd_weak();
    "pmd_offset":          test_pmd_offset();
    "pmd_reseed":          test_pmd_reseed();
    "pmd_solver":          test_pmd_solver();
    "pmd_trunc":           test_pmd_trunc();
    "pmd_reset":           test_pmd_reset();
    "pmd_notrial":         test_pmd_notrial();
    "pmd_decided":         test_pmd_decided();
    "pmd_reset_early":     test_pmd_reset_early();
    "pmd_collide":         test_pmd_collide();
    "pmd_lowconf":         test_pmd_lowconf();
    "offset_seed":         test_offset_seed();
    "reset_pulse_beats":   test_reset_pulse_beats();
    "reset_pulse_after":   test_reset_pulse_after();
    "reset_two_cycles":    test_reset_two_cycles();
    "ctx_fwd_match":       test_ctx_fwd_match();
    "ctx_fwd_handover":    test_ctx_fwd_handover();
    "ctx_fwd_writeback":   test_ctx_fwd_writeback();
    "ctx_strobe":          test_ctx_strobe();
    "dc_offset":           test_dc_offset();
    "dc_step":             test_dc_step();
    default:               osd_tb_log::error($sformatf("unknown test %s", name), "unknown_test");
  endcase
endtask
