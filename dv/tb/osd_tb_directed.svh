// =============================================================================
// osd_tb_directed.svh : directed matching, context and DGD tests
// =============================================================================

// ---------------------------------------------------------------------------
// Late edge: starts just past the late tolerance
// ---------------------------------------------------------------------------
// A start placed after the window is never remembered against the grant, so
// the grant is reported MISSED, or OK when the start is placed inside the
// tolerance. The offsets sweep the late edge in steps of two symbols, so at
// least one start is placed while the grant is still the head.
task automatic test_late_edge();
  /* verilator no_inline_task */
  localparam int Width = 4;
  localparam int Count = 12;
  int          det_count[2] = '{2, 1};
  osd_tb_burst b        [2]           [Count];
  longint      w;
  setup_receiver();
  w = now() + 100;
  foreach (det_count[d]) begin
    // With one sub-block per start, a P = 8 start can also fall in the
    // cycle in which the window closes. The change waits for the line to
    // be idle.
    while (now() < w - 100) @(posedge clk);
    reg_write(12'h024, 32'h0002_1000 | 32'(det_count[d]));
    for (int i = 0; i < Count; i++) begin
      longint late_symbols = 18 + 2 * i;
      b[d][i] = new_grant(80 + i, w, Width, 48);
      add_burst(b[d][i], (w + Width) * NS + 2 * late_symbols, HIGH_ESN0, 0.0);
      expect_status(b[d][i], ALLOW_MISSED | ALLOW_OK);
      send(b[d][i]);
      w += 200;
    end
  end
  wait_done(w - now() + 2000);
  foreach (b[d, i]) begin
    if (b[d][i].reported && b[d][i].report.status == ST_EARLY)
      osd_tb_log::error($sformatf("%s EARLY for a start after its window", b[d][i].name()));
  end
  foreach (det_count[d])
    figure($sformatf(
           "det_count=%0d late_status=%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d",
           det_count[d],
           b[d][0].report.status,
           b[d][1].report.status,
           b[d][2].report.status,
           b[d][3].report.status,
           b[d][4].report.status,
           b[d][5].report.status,
           b[d][6].report.status,
           b[d][7].report.status,
           b[d][8].report.status,
           b[d][9].report.status,
           b[d][10].report.status,
           b[d][11].report.status
           ));
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Context prior: an APB entry reaches the burst, an empty one does not
// ---------------------------------------------------------------------------
// The second grant is armed while the first burst is still acquiring, so the
// table's read port then returns the empty entry of the second ONU.
task automatic test_ctx_prior();
  /* verilator no_inline_task */
  localparam int OnuPrior = 30;
  localparam int OnuEmpty = 31;
  osd_tb_burst first;
  osd_tb_burst second;
  longint      w;
  int          code;
  setup_receiver();
  reg_write(12'h004, 32'h0000_03FF);

  w     = now() + 200;
  first = clean_burst(OnuPrior, w, 64);
  code  = int'(first.truth(0) * 4194304.0);
  reg_write(12'h804 + 8 * OnuPrior, {1'b1, 11'h000, 20'(code)});
  send(first);
  second = clean_burst(OnuEmpty, w + 110, 64);
  send(second);
  wait_done(w + 110 - now() + 2000);

  if (!first.reported || !first.report.flags[FLAG_FREQ_PRI])
    osd_tb_log::error($sformatf("%s FREQ_PRIOR clear with a valid context entry", first.name()),
                      "freq_prior");
  if (!second.reported || second.report.flags[FLAG_FREQ_PRI])
    osd_tb_log::error($sformatf("%s FREQ_PRIOR set with an empty context entry", second.name()),
                      "freq_prior");
  figure($sformatf(
         "prior_code=%0d first_flags=%08b second_flags=%08b",
         code,
         first.report.flags,
         second.report.flags
         ));
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// DGD estimate against its bound only
// ---------------------------------------------------------------------------
// The channels of the monitor train, judged on the DGD alone. The SNR and
// EVM bounds are left to monitor_short.
task automatic test_monitor_dgd();
  /* verilator no_inline_task */
  localparam int Count = 20;
  osd_tb_burst b;
  longint      start;
  int          first;
  int          judged = 0;
  int          in_bound = 0;
  real         square_sum = 0.0;

  max_cycles = cycle_count + longint'(Count) * (128 + GUARD_MIN + 4) + 20000;
  ch_dgd_max = 0.5;
  setup_receiver();
  first = grants.size();

  start = (now() + 100) * NS;
  for (int i = 0; i < Count; i++) begin
    longint ws = start / NS - 1;
    b = new_grant(osd_tb_rand::range(0, NONU - 1), ws, 4, 128);
    ch_pdl = osd_tb_rand::uniform(0.0, 3.0);
    add_burst(b, start, osd_tb_rand::uniform(7.0, 20.0), osd_tb_rand::uniform(-7.5, 7.5));
    expect_status(b, ALLOW_OK | ALLOW_LOWC | ALLOW_SYNC);
    b.check_ber     = 1'b1;
    b.max_ber       = 1.0;
    b.check_latency = 1'b0;
    send(b);
    start += (128 + GUARD_MIN) * NS + osd_tb_rand::range(0, NS - 1);
  end
  ch_pdl = 0.0;
  wait_done(start / NS - now() + 3000);

  for (int i = first; i < first + Count; i++) begin
    osd_report_t r;
    real         error;
    b = grants[i];
    r = b.report;
    if (!b.reported || mon_status(r) != ST_OK || !mon_locked(r)) continue;
    judged++;
    error = mon_dgd(r) - osd_model_true(b.h, 7);
    square_sum += error * error;
    if (error <= MON_DGD_TOL && error >= -MON_DGD_TOL) in_bound++;
    else $display("OUTSIDE %s dgd %0.3f true %0.3f", b.name(), mon_dgd(r), osd_model_true(b.h, 7));
  end

  figure($sformatf(
         "bursts=%0d judged=%0d in_bound=%0d required=%0d",
         Count,
         judged,
         in_bound,
         (MON_WITHIN_PCT * judged) / 100
         ));
  if (judged > 0) figure($sformatf("rms_error dgd_sym=%0.4f", $sqrt(square_sum / judged)));
  if (judged == 0)
    osd_tb_log::error("no burst reported OK with LOCKED, no DGD judged", "bounds_judged");
  else if (in_bound < (MON_WITHIN_PCT * judged) / 100)
    osd_tb_log::error($sformatf(
                      "%0d of %0d bursts within the DGD bound, %0d required",
                      in_bound,
                      judged,
                      (MON_WITHIN_PCT * judged) / 100
                      ), "dgd_bound");
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Gain above the usable range: clipped bursts against the model's gain
// ---------------------------------------------------------------------------
// Only here does a sub-block power reach the top bit of its field, so only
// the gain is judged. The expected code is the model receiver's gain on the
// same clipped samples. The analytic gain of the unclipped signal (truth
// code 1) is lower by the clipping loss and is given as a figure only.
//
// Clipping can also move the half-symbol choice of the clock phase to the
// wrong half, in the model as in the design. Where the model's phase is half
// a symbol from the true one, the symbol grid may sit a sample off the true
// centre, as it may near half a symbol of DGD.
task automatic test_gain_high();
  /* verilator no_inline_task */
  real         power                                [3] = '{16.0, 18.0, 20.0};
  osd_tb_burst b                                    [3];
  longint      w;
  string       text = "gain_error_db=";
  string       clip_text = "clip_loss_db=";
  string       phase_text = "clk_phase,true,model=";
  real         model_phase                          [3];
  setup_receiver();
  w = now() + 100;
  foreach (power[i]) begin
    real miss;
    b[i] = grant_burst(90 + i, w, 8, 64, osd_tb_rand::range(NS, 6 * NS), HIGH_ESN0, power[i]);
    expect_status(b[i], ALLOW_OK | ALLOW_LOWC | ALLOW_SYNC);

    // model receiver's clock phase with its half-symbol shift
    model_phase[i] = osd_model_estimate(b[i].h, 2) + osd_model_estimate(b[i].h, 9) / 2.0;
    model_phase[i] = model_phase[i] - $floor(model_phase[i]);
    miss = model_phase[i] - b[i].truth(2);
    miss = miss - $floor(miss + 0.5);
    if (miss > 0.25 || miss < -0.25) b[i].half = 1'b1;
    send(b[i]);
    w = next_window(b[i], 40);
  end
  wait_done(w - now() + 2000);

  foreach (b[i]) begin
    real g_model;
    real g_error;
    real clip_loss;
    real phase;
    if (!b[i].reported || b[i].report.status == ST_SYNC_FAIL) begin
      osd_tb_log::error($sformatf("%s at %0.1f dB not received", b[i].name(), power[i]));
      continue;
    end
    g_model = osd_model_estimate(b[i].h, 1);
    g_error = 20.0 * $log10((real'(b[i].report.gain) + 0.5) / (g_model + 0.5));
    clip_loss = 20.0 * $log10((g_model + 0.5) / (b[i].truth(1) + 0.5));
    phase = real'(b[i].report.clk_phase) / 65536.0;
    text = {text, $sformatf("%0.2f,", g_error)};
    clip_text = {clip_text, $sformatf("%0.2f,", clip_loss)};
    phase_text = {
      phase_text, $sformatf("%0.3f/%0.3f/%0.3f,", phase, b[i].truth(2), model_phase[i])
    };
    if (g_error > GAIN_TOL_DB || g_error < -GAIN_TOL_DB)
      osd_tb_log::error(
          $sformatf(
          "%s gain %0d, model %0.1f at %0.1f dB", b[i].name(), b[i].report.gain, g_model, power[i]
          ));
  end
  figure(text);
  figure(clip_text);
  figure(phase_text);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Frequency estimates against their bounds only
// ---------------------------------------------------------------------------
// The channels of monitor_dgd, judged on freq_acq and freq alone.
task automatic test_monitor_freq();
  /* verilator no_inline_task */
  localparam int Count = 40;
  osd_tb_burst b;
  longint      start;
  int          first;
  int          judged = 0;
  int          in_bound = 0;
  real         square_sum   [2] = '{0.0, 0.0};

  max_cycles = cycle_count + longint'(Count) * (128 + GUARD_MIN + 4) + 20000;
  ch_dgd_max = 0.5;
  setup_receiver();
  first = grants.size();

  start = (now() + 100) * NS;
  for (int i = 0; i < Count; i++) begin
    longint ws = start / NS - 1;
    b = new_grant(osd_tb_rand::range(0, NONU - 1), ws, 4, 128);
    ch_pdl = osd_tb_rand::uniform(0.0, 3.0);
    add_burst(b, start, osd_tb_rand::uniform(7.0, 20.0), osd_tb_rand::uniform(-7.5, 7.5));
    expect_status(b, ALLOW_OK | ALLOW_LOWC | ALLOW_SYNC);
    b.check_ber     = 1'b1;
    b.max_ber       = 1.0;
    b.check_latency = 1'b0;
    send(b);
    start += (128 + GUARD_MIN) * NS + osd_tb_rand::range(0, NS - 1);
  end
  ch_pdl = 0.0;
  wait_done(start / NS - now() + 3000);

  for (int i = first; i < first + Count; i++) begin
    osd_report_t r;
    real         estimate       [2];
    real         truth;
    bit          outside = 1'b0;
    b = grants[i];
    r = b.report;
    if (!b.reported || mon_status(r) != ST_OK || !mon_locked(r)) continue;
    judged++;
    estimate[0] = mon_freq_acq(r);
    estimate[1] = mon_freq_end(r);
    truth = b.truth(0);
    foreach (estimate[k]) begin
      real error = estimate[k] - truth;
      square_sum[k] += error * error;
      if (error > MON_FREQ_TOL || error < -MON_FREQ_TOL) outside = 1'b1;
    end
    if (!outside) in_bound++;
    else
      $display(
          "OUTSIDE %s freq_acq %0.5f freq %0.5f true %0.5f",
          b.name(),
          estimate[0],
          estimate[1],
          truth
      );
  end

  figure($sformatf(
         "bursts=%0d judged=%0d in_bound=%0d required=%0d",
         Count,
         judged,
         in_bound,
         (MON_WITHIN_PCT * judged) / 100
         ));
  if (judged > 0) begin
    real rms[2];
    foreach (rms[k]) rms[k] = $sqrt(square_sum[k] / judged);
    figure($sformatf("rms_error freq_acq=%0.5f freq=%0.5f turns_per_symbol", rms[0], rms[1]));
  end
  if (judged == 0)
    osd_tb_log::error("no burst reported OK with LOCKED, no frequency judged", "bounds_judged");
  else if (in_bound < (MON_WITHIN_PCT * judged) / 100)
    osd_tb_log::error($sformatf(
                      "%0d of %0d bursts within both frequency bounds, %0d required",
                      in_bound,
                      judged,
                      (MON_WITHIN_PCT * judged) / 100
                      ), "freq_bound");
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// DP-16QAM LLRs and reports without the estimate bounds
// ---------------------------------------------------------------------------
// The bursts of qam_clean and qam_mixed at a lower Es/N0. The model receiver
// makes errors in every 16QAM burst there, so its BER limit is not zero and
// the receiver floor does not decide the result.
localparam real QAM_LLR_ESN0 = 16.0;

function automatic void expect_qam_llr(osd_tb_burst b);
  expect_clean(b);
  b.ber_from_model = 1'b1;
  b.check_monitor  = 1'b1;
endfunction

task automatic test_qam_llr();
  /* verilator no_inline_task */
  localparam int Count = 12;
  int          lengths     [    6] = '{64, 128, 96, 48, 96, 64};
  bit          fmt         [Count];
  longint      w;
  longint      start;
  osd_tb_burst b;
  int          checked = 0;
  setup_receiver();

  // own scale, then the fixed scale
  w = now() + 100;
  foreach (lengths[i]) begin
    int  offset = osd_tb_rand::range(NS, 6 * NS);
    real power = osd_tb_rand::uniform(-3.0, 3.0);
    if (i == 4) begin
      wait_done(w - now() + 2000);
      reg_write(LLR_CFG_ADDR, QAM_SCALE_MAN);
      w = now() + 100;
    end
    b = grant_burst(i + 1, w, 8, lengths[i], offset, QAM_LLR_ESN0, power, 1'b1);
    expect_qam_llr(b);
    if (i >= 4) b.llr_sum = qam_llr_sum(QAM_SCALE_MAN);
    send(b);
    w = next_window(b, 40);
  end
  wait_done(w - now() + 2000);
  reg_write(LLR_CFG_ADDR, 32'h0);

  // both formats in random order at the minimum guard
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
    add_burst(b, start, fmt[i] ? QAM_LLR_ESN0 : HIGH_ESN0, osd_tb_rand::uniform(-3.0, 3.0));
    if (fmt[i]) expect_qam_llr(b);
    else expect_clean(b);
    send(b);
    start += (length + GUARD_MIN) * NS + osd_tb_rand::range(0, NS - 1);
  end
  wait_done(start / NS - now() + 2000);

  foreach (grants[i]) begin
    if (grants[i].reported && grants[i].report.flags[FLAG_COLLISION])
      osd_tb_log::error($sformatf("%s COLLISION at legal spacing", grants[i].name()),
                        "collision_flag");
    checked += grants[i].llr_sum_checked;
  end
  figure($sformatf("llr_pairs_checked=%0d expected_sum=%0.2f", checked, qam_llr_sum(QAM_SCALE_MAN)
         ));
  check_counters(grants.size());
  check_counter(12'h0A8, 0, "CNT_UNMATCHED");
  qam_ber_figures();
  summarize_llr();
endtask
