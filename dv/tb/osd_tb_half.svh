// =============================================================================
// osd_tb_half.svh : half-symbol trial and late corner-case tests
// =============================================================================

localparam real HALF_DGD = 0.5;  // symbols
localparam real HALF_BER_MAX = 1.0e-4;
localparam real RESEED_BER_MAX = 1.0e-3;
localparam int FE_CYCLES = 8;  // ADC port to live bus, where t0 is counted

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
// Half a symbol of DGD with the first preamble centre near first_sample. The
// clock phase lies in [0.1, 0.4] symbol for the lower half and in [0.6, 0.9]
// for the upper half, so the trial shift is +1 or -1 sample.
function automatic osd_tb_burst half_burst(int onu, longint win_start, int win_width, int length,
                                           longint first_sample, osd_tb_psp_e psp, bit upper,
                                           bit knob = 1'b0);
  osd_tb_burst b = new_grant(onu, win_start, win_width, length);
  longint      start = (first_sample & ~longint'(1)) + longint'(upper);
  add_burst(b, start, HIGH_ESN0, 0.0, knob, HALF_DGD, osd_tb_rand::uniform(0.2, 0.8));
  set_psp(b, psp);
  expect_clean(b);
  b.max_ber          = HALF_BER_MAX;
  b.check_clock_line = 1'b1;
  return b;
endfunction

function automatic void half_figures();
  foreach (grants[i]) begin
    osd_tb_burst b = grants[i];
    if (b.h >= 0 && b.half && b.reported)
      figure($sformatf(
             "%0d psp=%s tau=%0.3f clk_phase=%0.3f grid_offset=%0.2f (99 none) fit=%0.2f..%0.2f status=%0d flags=%08b ber=%0.2e",
             i,
             b.psp.name(),
             b.truth(
                 2
             ),
             real'(b.report.clk_phase) / 65536.0,
             b.grid_offset,
             b.grid_low,
             b.grid_high,
             b.report.status,
             b.report.flags,
             b.ber()
             ));
  end
endfunction

// singular_min at its maximum for a while, as in the reseed test
task automatic force_singular(int cycles);
  logic [31:0] limits;
  reg_read(12'h038, limits);
  reg_write(12'h038, {limits[31:16], 16'hFFFF});
  repeat (cycles) @(posedge clk);
  reg_write(12'h038, limits);
endtask

task automatic check_single_reseed(osd_tb_burst b);
  if (!b.reported) return;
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
endtask

// Reset for four cycles, then a grant and an ID read in the first cycle with
// rst low. The grant must be accepted by the end of the next cycle.
task automatic reset_with_grant(osd_tb_burst post, output int grant_wait);
  logic [31:0] id;
  bit          error;
  int          waits;
  @(negedge clk);
  rst = 1'b1;
  repeat (4) @(negedge clk);
  rc.reset();
  sb.reset();
  grants.delete();
  grants.push_back(post);
  post.index      = 0;
  grants_accepted = 0;
  reports_done    = 0;
  rst             = 1'b0;
  grant_tvalid    = 1'b1;
  grant_tdata     = GRANT_W'(post.grant);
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
endtask

// ---------------------------------------------------------------------------
// Half a symbol of DGD, principal states split evenly, both clock halves
// ---------------------------------------------------------------------------
task automatic test_half_even();
  /* verilator no_inline_task */
  osd_tb_burst b;
  longint      w;
  setup_receiver();
  w = now() + 100;
  for (int i = 0; i < 2; i++) begin
    b = half_burst(130 + i, w, 8, 128, (w + 2) * NS + osd_tb_rand::range(0, 3 * NS), PSP_EVEN,
                   i[0]);
    send(b);
    w = next_window(b, 60);
  end
  send(clean_burst(132, w, 64));
  wait_done(w - now() + 2000);
  half_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Half a symbol of DGD on the transmitted polarizations (one-symbol skew)
// ---------------------------------------------------------------------------
task automatic test_half_skew();
  /* verilator no_inline_task */
  osd_tb_psp_e psp[4] = '{PSP_X_LATE, PSP_X_LATE, PSP_Y_LATE, PSP_Y_LATE};
  osd_tb_burst b;
  longint      w;
  setup_receiver();
  w = now() + 100;
  foreach (psp[i]) begin
    b = half_burst(133 + i, w, 8, 128, (w + 2) * NS + osd_tb_rand::range(0, 3 * NS), psp[i], i[0]);
    send(b);
    w = next_window(b, 60);
  end
  send(clean_burst(137, w, 64));
  wait_done(w - now() + 2000);
  half_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Half-symbol bursts at the minimum length and guard
// ---------------------------------------------------------------------------
task automatic test_half_spacing();
  /* verilator no_inline_task */
  osd_tb_psp_e psp   [3] = '{PSP_EVEN, PSP_X_LATE, PSP_Y_LATE};
  osd_tb_burst b;
  longint      start;
  setup_receiver();
  start = (now() + 100) * NS;
  foreach (psp[i]) begin
    b = half_burst(138 + i, start / NS - 1, 3, LEN_MIN, start, psp[i], i[0]);
    send(b);
    // the parity step only ever widens the guard
    start = b.start_sample + (LEN_MIN + GUARD_MIN) * NS + 1;
  end
  b = new_grant(141, start / NS - 1, 3, LEN_MIN);
  add_burst(b, start, HIGH_ESN0, 0.0);
  expect_clean(b);
  send(b);
  wait_done(start / NS - now() + 2000);
  foreach (grants[i]) begin
    if (grants[i].reported && grants[i].report.flags[FLAG_COLLISION])
      osd_tb_log::error($sformatf("%s COLLISION at legal spacing", grants[i].name()));
  end
  half_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Skewed half placed at both ends of the 16-symbol placement tolerance
// ---------------------------------------------------------------------------
// A sub-block boundary B is chosen. For an early placement the burst starts
// just before B and noise 6 dB below it fills the 15 symbols ahead, so the
// start is placed at B - 32 samples. For a late one the burst starts just
// after B and its first 16 symbols are 30 dB down, so the start is placed at
// B + 32 samples. Either way the placement is 15 to 16 symbols off.
task automatic test_half_limits();
  /* verilator no_inline_task */
  osd_tb_burst b;
  longint      w;
  longint      boundary;
  string       text = "placement_symbols=";
  setup_receiver();
  w = now() + 100;
  for (int i = 0; i < 4; i++) begin
    bit late = i[1];
    bit upper = i[0];
    boundary = (w + 4) * NS + SUBBLOCK_SYMS * 2 * osd_tb_rand::range(0, NS / 16 - 1);
    b = half_burst(
        142 + i,
        w,
        8,
        128,
        late ? boundary : boundary - 2,
        upper ? PSP_Y_LATE : PSP_X_LATE,
        upper,
        1'b1
    );
    if (late) osd_knobs_dim(b.h, int'(boundary + 32 - b.start_sample), 30.0);
    else osd_knobs_lead_in(b.h, int'(b.start_sample - (boundary - 31)), -6.0);
    text = {
      text,
      $sformatf(
          "%0.1f,",
          (real'(late ? boundary + 32 : boundary - 32) - real'(b.start_sample) - b.frac) / 2.0
      )
    };
    send(b);
    w = next_window(b, 80);
  end
  send(clean_burst(146, w, 64));
  wait_done(w - now() + 2000);
  figure(text);
  half_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Re-seed in a burst whose half-symbol shift is set
// ---------------------------------------------------------------------------
// The burst starts as a skewed half and its principal states turn to an even
// split over payload cycles 20 to 260. The singular verdict is forced near
// payload cycle 380, after the turn, as in the reseed test. The BER bound
// holds from payload cycle 300 on, because the turn is faster than the
// tracking target.
localparam int TURN_FIRST = 20;
localparam int TURN_LAST = 260;
localparam int RESEED_AT = 380;

task automatic test_half_reseed();
  /* verilator no_inline_task */
  osd_tb_burst b;
  osd_tb_burst after;
  longint      w;
  setup_receiver();
  w = now() + 100;
  b = half_burst(150, w, 8, 512, (w + 2) * NS + osd_tb_rand::range(0, 3 * NS), PSP_X_LATE, 1'b0,
                 1'b1);
  b.max_ber = 1.0;
  b.late_from = (TURN_LAST + 40) * P;
  osd_knobs_turn_psp(b.h, 0.0, 1.0, 0.0, (PRE_CYCLES + TURN_FIRST) * P,
                     (PRE_CYCLES + TURN_LAST) * P);
  send(b);
  after = clean_burst(151, next_window(b, 60), 64);
  send(after);
  for (int i = 0; i < 4000 && !b.llr_started; i++) @(posedge clk);
  repeat (RESEED_AT) @(posedge clk);
  force_singular(24);
  wait_done(next_window(after, 0) - now() + 2000);
  check_single_reseed(b);
  if (b.late_ber() > RESEED_BER_MAX)
    osd_tb_log::error(
        $sformatf("%s BER %0.2e after the turn, above %0.1e", b.name(), b.late_ber(), RESEED_BER_MAX
        ));
  figure($sformatf("ber_after_turn=%0.2e", b.late_ber()));
  half_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Reset during the trial, then a grant and an APB read in the first cycle
// ---------------------------------------------------------------------------
// t0 is counted on the live bus, FE_CYCLES after the ADC ports, and the
// trial runs from t0 + 138 at the latest to t0 + 171.
task automatic test_half_reset();
  /* verilator no_inline_task */
  int          offsets                       [4] = '{141, 150, 160, 168};
  osd_tb_burst b;
  osd_tb_burst post;
  longint      w;
  longint      first_cycle;
  int          grant_wait;
  string       text = "grant_accept_cycles=";
  foreach (offsets[k]) begin
    setup_receiver();
    w = now() + 100;
    b = half_burst(152, w, 8, 128, (w + 3) * NS + osd_tb_rand::range(0, NS - 1), PSP_X_LATE, k[0]);
    send(b);
    first_cycle = longint'($floor((real'(b.start_sample) + b.frac) / real'(NS)));
    while (now() < first_cycle + FE_CYCLES + offsets[k] - 1) @(posedge clk);
    if (b.reported || b.llr_started)
      osd_tb_log::error($sformatf("%s reported before its trial ended", b.name()));

    post = new_grant(153, 300, 8, 128);
    expect_clean(post);
    reset_with_grant(post, grant_wait);
    text = {text, $sformatf("%0d,", grant_wait)};
    repeat (4) @(posedge clk);
    setup_receiver();
    add_burst(post, 302 * NS + 2 * osd_tb_rand::range(0, NS / 2 - 1) + longint'(~k[0]), HIGH_ESN0,
              0.0, 1'b0, HALF_DGD, osd_tb_rand::uniform(0.2, 0.8));
    set_psp(post, PSP_EVEN);
    post.max_ber          = HALF_BER_MAX;
    post.check_clock_line = 1'b1;
    wait_done(3000);
    half_figures();
  end
  figure($sformatf("reset_after_t0=%0d,%0d,%0d,%0d", offsets[0], offsets[1], offsets[2], offsets[3]
         ));
  figure(text);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Minimum guard with payload and preamble jobs in the solver together
// ---------------------------------------------------------------------------
// With 128-cycle bursts a payload window of each burst is solved while the
// next burst's preamble job enters, so its Stokes result and trial seed come
// at their latest.
task automatic test_half_solver();
  /* verilator no_inline_task */
  osd_tb_psp_e psp   [3] = '{PSP_EVEN, PSP_X_LATE, PSP_Y_LATE};
  osd_tb_burst b;
  longint      start;
  setup_receiver();
  start = (now() + 100) * NS;
  for (int i = 0; i < 6; i++) begin
    b = half_burst(160 + i, start / NS - 1, 3, 128, start, psp[i%3], i[0]);
    send(b);
    start = b.start_sample + (128 + GUARD_MIN) * NS + 1;
  end
  wait_done(start / NS - now() + 2000);
  foreach (grants[i]) begin
    if (grants[i].reported && grants[i].report.flags[FLAG_COLLISION])
      osd_tb_log::error($sformatf("%s COLLISION at legal spacing", grants[i].name()));
  end
  half_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Degenerate payload windows must not seed a re-seed
// ---------------------------------------------------------------------------
// The payload is line-shaped from payload cycle 40 to 400, pilots kept, and
// the Jones matrix mixes X and Y at 45 degrees, so an identity re-seed would
// show. The singular verdict is forced near payload cycle 300, where every
// newer payload window is degenerate.
task automatic test_payload_degenerate();
  /* verilator no_inline_task */
  osd_tb_burst b;
  osd_tb_burst after;
  longint      w;
  setup_receiver();
  w = now() + 100;
  b = new_grant(170, w, 8, 512);
  add_burst(b, (w + 2) * NS + osd_tb_rand::range(0, 3 * NS), HIGH_ESN0, 0.0, 1'b1);
  set_jones(b, 0.7071, 0.0, 0.3536, 0.6124);
  osd_knobs_degenerate(b.h, (PRE_CYCLES + 40) * P, 360 * P, 1);
  expect_clean(b);
  b.max_ber = RESEED_BER_MAX;
  send(b);
  after = clean_burst(171, next_window(b, 60), 64);
  send(after);
  for (int i = 0; i < 4000 && !b.llr_started; i++) @(posedge clk);
  repeat (300) @(posedge clk);
  force_singular(24);
  wait_done(next_window(after, 0) - now() + 2000);
  check_single_reseed(b);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Power step after window cycle 0 has left the delay line
// ---------------------------------------------------------------------------
task automatic test_collision_late();
  /* verilator no_inline_task */
  int          step_cycle[2] = '{200, 300};
  osd_tb_burst b         [2];
  longint      w;
  setup_receiver();
  w = now() + 100;
  foreach (b[i]) begin
    b[i] = clean_burst(172 + i, w, 384);
    expect_status(b[i], ALLOW_COLL);
    b[i].step_symbol = step_cycle[i] * P;
    osd_model_set_step(b[i].h, b[i].step_symbol, 9.0);
    send(b[i]);
    w = next_window(b[i], 60);
  end
  send(clean_burst(174, w, 64));
  wait_done(w - now() + 2000);
  foreach (b[i]) begin
    if (b[i].reported && !b[i].report.flags[FLAG_COLLISION])
      osd_tb_log::error($sformatf(
                        "%s step at burst cycle %0d without COLLISION flag (flags %08b)",
                        b[i].name(),
                        step_cycle[i],
                        b[i].report.flags
                        ));
    figure(
        $sformatf(
        "step_cycle=%0d status=%0d flags=%08b", step_cycle[i], b[i].report.status, b[i].report.flags
        ));
  end
  summarize_llr();
endtask
