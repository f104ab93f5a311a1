// =============================================================================
// osd_tb_qam.svh : DP-16QAM tests and target runs
// =============================================================================

localparam real QAM_ESN0 = 22.0;
localparam real QAM_ACQ_ESN0 = 14.0;
localparam real QAM_TRACK_ESN0 = 15.0;
localparam int QAM_SCALE_MAN = 5428;  // LLR_CFG, U8.8
localparam int QAM_ONE_OVER_SQRT5 = 29309;  // U0.16
localparam int LLR_CFG_ADDR = 12'h040;
localparam int CTRL_ADDR = 12'h004;
localparam logic [31:0] CTRL_FREQ_PRIOR = 32'h0000_03FF;

// ---------------------------------------------------------------------------
// Expectations and bounds
// ---------------------------------------------------------------------------
function automatic void expect_qam(osd_tb_burst b);
  expect_clean(b);
  b.ber_from_model = 1'b1;
  b.check_monitor  = 1'b1;
  b.check_bounds   = 1'b1;
endfunction

// |L0| + L2 of one dimension at a fixed LLR_CFG scale, from the demapper's
// fixed point: s16 = round(s / sqrt(5)) and LLR = round(g s16 / 2^17)
function automatic real qam_llr_sum(int scale_man);
  longint s16 = (longint'(scale_man) * QAM_ONE_OVER_SQRT5 + 32768) >>> 16;
  return real'(QAM_G_SUM) * real'(s16) / 131072.0;
endfunction

// estimate bounds of a burst reported OK with LOCKED set
function automatic bit qam_in_bounds(osd_tb_burst b, output string why, output mon_bad_t bad);
  osd_report_t r = b.report;
  real pdl_t = b.truth(6);
  real ratio = $pow(10.0, -pdl_t / 20.0);
  real pdl_tol = MON_PDL_REL * pdl_t + MON_PDL_TOL;
  real low;
  real high;
  real evm_snr;
  real err[4];

  low = b.esn0_db - MON_SNR_LOSS - mon_db((1.0 + ratio * ratio) ** 2 / (4.0 * ratio * ratio));
  high = b.esn0_db + MON_SNR_GAIN;
  evm_snr = -20.0 * $log10((real'(mon_evm_code(r)) + 1.0e-3) / 65536.0);
  err[0] = mon_dgd(r) - b.truth(7);
  err[1] = mon_pdl(r) - pdl_t;
  err[2] = mon_freq_acq(r) - b.truth(0);
  err[3] = mon_freq_end(r) - b.truth(0);
  bad[0] = err[0] > MON_DGD_TOL || err[0] < -MON_DGD_TOL;
  bad[1] = err[1] > pdl_tol || err[1] < -pdl_tol;
  bad[2] = err[2] > MON_FREQ_TOL || err[2] < -MON_FREQ_TOL;
  bad[3] = err[3] > MON_FREQ_TOL || err[3] < -MON_FREQ_TOL;
  bad[4] = mon_snr(r) < low || mon_snr(r) > high;
  bad[5] = evm_snr < low || evm_snr > high;

  why = {
    $sformatf(
        "dgd error %0.3f pdl error %0.2f freq_acq error %0.5f freq error %0.5f",
        err[0],
        err[1],
        err[2],
        err[3]
    ),
    $sformatf(" snr %0.2f evm_snr %0.2f bounds %0.2f to %0.2f dB", mon_snr(r), evm_snr, low, high)
  };
  return !(bad[0] || bad[1] || bad[2] || bad[3] || bad[4] || bad[5]);
endfunction

// At least 95% of the judged bursts, rounded down, within every bound
task automatic qam_judge_bounds(string label);
  int       judged = 0;
  int       in_bounds = 0;
  int       bound_met[6] = '{0, 0, 0, 0, 0, 0};
  string    why;
  mon_bad_t bad;
  foreach (grants[i]) begin
    osd_tb_burst b = grants[i];
    if (!b.check_bounds || !b.reported) continue;
    if (mon_status(b.report) != ST_OK || !mon_locked(b.report)) continue;
    judged++;
    if (qam_in_bounds(b, why, bad)) in_bounds++;
    else $display("OUTSIDE %s %s", b.name(), why);
    bound_count(bad, bound_met);
  end
  figure($sformatf(
         "%s judged=%0d in_bounds=%0d required=%0d",
         label,
         judged,
         in_bounds,
         (MON_WITHIN_PCT * judged) / 100
         ));
  if (judged == 0)
    osd_tb_log::error($sformatf("%s: no 16QAM burst OK with LOCKED to judge", label),
                      "bounds_judged");
  else bound_judge(label, judged, bound_met);
endtask

// RTL BER and zero LLRs next to the model receiver's errors and bits, per
// 16QAM burst
function automatic void qam_ber_figures();
  string text = "ber_rtl/zeros/model_errors:bits=";
  foreach (grants[i]) begin
    osd_tb_burst b = grants[i];
    if (!b.qam() || b.h < 0) continue;
    text = {
      text,
      b.llr_done ? $sformatf("%0.1e/%0d", b.hard_ber(), b.zeros) : "none",
      $sformatf("/%0.0f:%0.0f,", osd_model_estimate(b.h, 10), osd_model_estimate(b.h, 11))
    };
  end
  figure(text);
endfunction

// ---------------------------------------------------------------------------
// qam_clean: 16QAM bursts at high Es/N0, then at a fixed LLR scale
// ---------------------------------------------------------------------------
function automatic osd_tb_burst qam_clean_burst(int onu, longint win_start, int length);
  int          offset = osd_tb_rand::range(NS, 6 * NS);
  real         power = osd_tb_rand::uniform(-3.0, 3.0);
  osd_tb_burst b = grant_burst(onu, win_start, 8, length, offset, QAM_ESN0, power, 1'b1);
  expect_qam(b);
  return b;
endfunction

// ---------------------------------------------------------------------------
// Capture probe of one grant, kept off the random sequence
// ---------------------------------------------------------------------------
// With +capture_grant=N the buffer is armed on grant N's tag once the grant
// is queued, and read back at the end of the test as CAPWORD lines
// (word, real, imaginary). Quiet accesses keep every burst where it was.
int probe_grant = -1;

task automatic probe_arm();
  logic [31:0] rdata;
  if (probe_grant < 0 || probe_grant >= grants.size()) return;
  if (grants[probe_grant].llr_started) return;
  quiet_access(1'b1, CAP_CTRL_ADDR, cap_ctrl_word(CAP_MODE_TAG, grants[probe_grant].grant.tag, 0),
               rdata);
endtask

task automatic probe_dump();
  logic [31:0] value;
  int          index;
  if (probe_grant < 0 || probe_grant >= grants.size()) return;
  index = mon_llr_find(grants[probe_grant]);
  quiet_access(1'b0, CAP_STATUS_ADDR, 32'h0, value);
  $display("CAPSTATE %s state %0d count %0d lane0 %0d", grants[probe_grant].name(), value[2:0],
           value[26:16], (index < 0) ? -1 : mon_llr_lane0[index]);
  if (value[2:0] != 3'(CAP_FILLED)) return;
  quiet_access(1'b1, CAP_INDEX_ADDR, 32'h0, value);
  for (int i = 0; i < CAP_WORDS; i++) begin
    int re;
    int im;
    quiet_access(1'b0, CAP_DATA_ADDR, 32'h0, value);
    re = int'($signed(value[11:0]));
    im = int'($signed(value[27:16]));
    $display("CAPWORD %0d %0d %0d", i, re, im);
  end
endtask

task automatic test_qam_clean();
  /* verilator no_inline_task */
  int          lengths     [6] = '{64, 128, 96, 48, 96, 64};
  longint      w;
  osd_tb_burst b;
  int          checked = 0;
  void'($value$plusargs("capture_grant=%d", probe_grant));
  setup_receiver();

  // the burst's own scale
  w = now() + 100;
  for (int i = 0; i < 4; i++) begin
    b = qam_clean_burst(i + 1, w, lengths[i]);
    send(b);
    w = next_window(b, 40);
  end
  if (probe_grant < 4) probe_arm();
  wait_done(w - now() + 2000);

  // fixed scale, so the sign and level LLRs can be compared
  reg_write(LLR_CFG_ADDR, QAM_SCALE_MAN);
  w = now() + 100;
  for (int i = 4; i < 6; i++) begin
    b = qam_clean_burst(i + 1, w, lengths[i]);
    b.llr_sum = qam_llr_sum(QAM_SCALE_MAN);
    send(b);
    w = next_window(b, 40);
  end
  if (probe_grant >= 4) probe_arm();
  wait_done(w - now() + 2000);
  reg_write(LLR_CFG_ADDR, 32'h0);

  foreach (grants[i]) checked += grants[i].llr_sum_checked;
  figure($sformatf("llr_pairs_checked=%0d expected_sum=%0.2f", checked, qam_llr_sum(QAM_SCALE_MAN)
         ));
  check_counters(grants.size());
  check_counter(12'h0A8, 0, "CNT_UNMATCHED");
  qam_judge_bounds("bounds");
  qam_ber_figures();
  summarize_llr();
  probe_dump();
endtask

// ---------------------------------------------------------------------------
// qam_mixed: QPSK and 16QAM in random order at 32-cycle guards
// ---------------------------------------------------------------------------
task automatic test_qam_mixed();
  /* verilator no_inline_task */
  localparam int Count = 12;
  bit          fmt   [Count];
  osd_tb_burst b;
  longint      start;
  setup_receiver();
  foreach (fmt[i]) fmt[i] = i % 2;
  for (int i = Count - 1; i > 0; i--) begin
    int j = osd_tb_rand::range(0, i);
    bit t = fmt[i];
    fmt[i] = fmt[j];
    fmt[j] = t;
  end

  start = (now() + 100) * NS;
  foreach (fmt[i]) begin
    longint ws = start / NS - 1;
    int     length = osd_tb_rand::range(LEN_MIN, 128);
    b = new_grant(50 + i, ws, 3, length, fmt[i]);
    add_burst(b, start, fmt[i] ? QAM_ESN0 : HIGH_ESN0, osd_tb_rand::uniform(-3.0, 3.0));
    if (fmt[i]) expect_qam(b);
    else expect_clean(b);
    send(b);
    start += (length + GUARD_MIN) * NS + osd_tb_rand::range(0, NS - 1);
  end
  wait_done(start / NS - now() + 2000);

  foreach (grants[i]) begin
    if (grants[i].reported && grants[i].report.flags[FLAG_COLLISION])
      osd_tb_log::error($sformatf("%s COLLISION at legal spacing", grants[i].name()),
                        "collision_flag");
  end
  qam_judge_bounds("bounds");
  qam_ber_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// qam_same_onu: QPSK then 16QAM bursts of one ONU at the minimum guard
// ---------------------------------------------------------------------------
// The third burst is armed before the first one writes its context back and
// takes its frequency at handover, after that write-back. With
// freq_prior_enable set, FREQ_PRIOR on it shows the forwarded entry, because
// the entry was not valid when the grant was armed.
task automatic test_qam_same_onu();
  /* verilator no_inline_task */
  localparam int Onu = 90;
  int                 lengths[3] = '{64, 96, 64};
  bit                 fmt    [3] = '{1'b0, 1'b1, 1'b1};
  real                power  [3] = '{4.0, -4.0, 0.0};
  osd_tb_burst        b      [3];
  longint             start;
  real                freq;
  logic        [31:0] word   [2];
  setup_receiver();
  reg_write(CTRL_ADDR, CTRL_FREQ_PRIOR);
  freq  = osd_tb_rand::uniform(-0.75 * ch_freq_max, 0.75 * ch_freq_max);
  start = (now() + 100) * NS;
  foreach (b[i]) begin
    longint ws = start / NS - 1;
    b[i] = new_grant(Onu, ws, 3, lengths[i], fmt[i]);
    add_burst(b[i], start, fmt[i] ? QAM_ESN0 : HIGH_ESN0, power[i], 1'b0, -1.0, -1.0, 1'b1,
              freq + osd_tb_rand::uniform(-20.0e6, 20.0e6) * real'(P) / 64.0);
    if (fmt[i]) expect_qam(b[i]);
    else expect_clean(b[i]);
    send(b[i]);
    start += (lengths[i] + GUARD_MIN) * NS + osd_tb_rand::range(0, NS - 1);
  end
  wait_done(start / NS - now() + 2000);

  // context use seen in the flags
  if (b[0].reported && b[0].report.flags[FLAG_FREQ_PRI])
    osd_tb_log::error($sformatf("%s FREQ_PRIOR from an entry not written since reset", b[0].name()
                      ), "freq_prior");
  if (b[2].reported && !b[2].report.flags[FLAG_FREQ_PRI])
    osd_tb_log::error($sformatf(
                      "%s without FREQ_PRIOR, the forwarded write-back was not used", b[2].name()),
                      "freq_prior");

  // the last write-back is the third burst's
  for (int k = 0; k < 2; k++) reg_read(12'h800 + 8 * Onu + 4 * k, word[k]);
  if (!word[1][31]) begin
    osd_tb_log::error($sformatf("ONU %0d context not valid after three locked bursts", Onu),
                      "context");
  end else begin
    real g_true = b[2].truth(1);
    real g_err = 20.0 * $log10((real'(word[0][15:0]) + 0.5) / (g_true + 0.5));
    real d = real'(word[0][31:16]) / 65536.0 - b[2].truth(2);
    real f = real'(int'({{12{word[1][19]}}, word[1][19:0]})) / 4194304.0;
    real f_tol = FREQ_TOL_HZ / (CYCLE_HZ * 64.0);
    d = d - $floor(d + 0.5);
    if (g_err > GAIN_TOL_DB || g_err < -GAIN_TOL_DB)
      osd_tb_log::error(
          $sformatf(
          "ONU %0d context gain %0d, last burst's model gain %0.1f", Onu, word[0][15:0], g_true),
          "context");
    if (!b[2].report.flags[FLAG_CLK_FBK] && (d > PHASE_TOL || d < -PHASE_TOL))
      osd_tb_log::error($sformatf(
                        "ONU %0d context clock phase %0.3f, model %0.3f",
                        Onu,
                        real'(word[0][31:16]) / 65536.0,
                        b[2].truth(
                            2
                        )
                        ), "context");
    if (f - b[2].truth(0) > f_tol || b[2].truth(0) - f > f_tol)
      osd_tb_log::error($sformatf(
                        "ONU %0d context frequency %0.6f, model %0.6f", Onu, f, b[2].truth(0)),
                        "context");
  end
  figure($sformatf(
         "freq_prior=%0d%0d%0d context=%08h_%08h",
         b[0].report.flags[FLAG_FREQ_PRI],
         b[1].report.flags[FLAG_FREQ_PRI],
         b[2].report.flags[FLAG_FREQ_PRI],
         word[1],
         word[0]
         ));
  qam_judge_bounds("bounds");
  qam_ber_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Target runs
// ---------------------------------------------------------------------------
task automatic test_acquisition16();
  /* verilator no_inline_task */
  acquisition_run(QAM_ACQ_ESN0, 1'b1);
endtask

// around the 16QAM theory point of 16.5 dB at BER 1e-3
task automatic test_penalty16();
  /* verilator no_inline_task */
  real points[$];
  for (int k = 0; k < 5; k++) points.push_back(16.0 + real'(k));
  penalty_run(points, 1'b1);
endtask

task automatic test_tracking16();
  /* verilator no_inline_task */
  tracking_run(QAM_TRACK_ESN0, 1'b1);
endtask

task automatic test_pdl_long16();
  /* verilator no_inline_task */
  pdl_long_run(QAM_TRACK_ESN0, 1'b1, 0.0);
endtask

task automatic test_pdl_long16_rot();
  /* verilator no_inline_task */
  pdl_long_run(QAM_TRACK_ESN0, 1'b1, TRACK_RATE);
endtask

// At 22 dB the decision-directed loop runs at its full gain under rotation
task automatic test_pdl_long16_high_rot();
  /* verilator no_inline_task */
  pdl_long_run(QAM_ESN0, 1'b1, TRACK_RATE, 1'b1);
endtask

// radius-directed loop through the whole payload with dd_enable low
task automatic test_pdl_long16_cma();
  /* verilator no_inline_task */
  set_dd_enable(1'b0);
  pdl_long_run(HIGH_ESN0, 1'b1, 0.0, 1'b1);
endtask
