// =============================================================================
// osd_tb_pmd.svh : first-order PMD seed and trial tests
// =============================================================================

localparam real PMD_PDL_DB = 3.0;
localparam real PMD_BER_MAX = 1.0e-4;
localparam real PMD_PDL_BER_MAX = 1.0e-3;
localparam real PMD_FREQ_HZ = 2.0e9;  // at P = 64, the same per symbol at P = 8
localparam real PMD_DGD_OFF = 0.3;  // symbols, below HALF_DGD_MIN
localparam int PMD_FORCE_CYCLES = 24;
localparam logic [31:0] CTRL_RESET = 32'h0000_03DF;
localparam int CTRL_TRIAL = 9;
localparam int PMD_MODE_POINT = 2;  // model preamble mode, one symbol repeated
// trial start and decision against t0, from the trial's timeline
localparam int PMD_TRIAL_START = 136;
localparam int PMD_TRIAL_DECIDE = 169;
// end of the stale-verdict window against the next burst's t0, after the
// previous burst's last check result and before the next burst's first
localparam int PMD_STALE_END = 170;
// a grant accepted in the first cycle after reset may open its window 16
// cycles later, and the first cycle after reset has time base 1
localparam int PMD_EARLIEST_WINDOW = 18;

// dgd bound of the monitor in symbols, per build
function automatic real pmd_dgd_bound();
  return (P >= 64) ? 0.10 : 0.15;
endfunction

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
// Omega along a unit Stokes vector in the frame of the transmitted
// polarizations, DGD in symbols.
// The clock phase lies in the lower or the upper half as in half_burst.
function automatic osd_tb_burst pmd_burst(int onu, longint win_start, int win_width, int length,
                                          longint first_sample, real dgd, real s1, real s2, real s3,
                                          bit upper);
  osd_tb_burst b = new_grant(onu, win_start, win_width, length);
  longint      start = (first_sample & ~longint'(1)) + longint'(upper);
  add_burst(b, start, HIGH_ESN0, 0.0, 1'b0, dgd, osd_tb_rand::uniform(0.2, 0.8));
  osd_model_set_psp(b.h, s1, s2, s3);
  b.psp = PSP_RANDOM;
  if (s1 == 0.0) b.psp = PSP_EVEN;
  else if (s1 == 1.0) b.psp = PSP_X_LATE;
  else if (s1 == -1.0) b.psp = PSP_Y_LATE;
  expect_clean(b);
  b.max_ber          = PMD_BER_MAX;
  b.check_clock_line = 1'b1;
  return b;
endfunction

// first live-bus cycle of a burst, where t0 is counted
function automatic longint pmd_t0(osd_tb_burst b);
  return longint'($floor((real'(b.start_sample) + b.frac) / real'(NS))) + FE_CYCLES;
endfunction

task automatic pmd_wait_until(longint cycle);
  while (now() < cycle) @(posedge clk);
endtask

task automatic pmd_set_trial(bit enable);
  logic [31:0] ctrl;
  reg_read(12'h004, ctrl);
  ctrl[CTRL_TRIAL] = enable;
  reg_write(12'h004, ctrl);
endtask

// diverge_max at zero, so every check result of the window is divergent
task automatic pmd_force_divergent(int cycles);
  logic [31:0] limits;
  reg_read(12'h038, limits);
  reg_write(12'h038, {16'h0000, limits[15:0]});
  repeat (cycles) @(posedge clk);
  reg_write(12'h038, limits);
endtask

// Report dgd against the model's DGD. At least 95 % of the locked OK
// bursts of a run, rounded down, must be within the bound.
function automatic void pmd_dgd_check();
  int    counted = 0;
  int    outside = 0;
  string text = "dgd_error=";
  foreach (grants[i]) begin
    osd_tb_burst b = grants[i];
    real         error;
    if (b.h < 0 || !b.reported || b.report.status != ST_OK || !b.report.flags[FLAG_LOCKED])
      continue;
    error = real'(b.report.dgd) / 4096.0 - b.truth(7);
    counted++;
    if (error > pmd_dgd_bound() || error < -pmd_dgd_bound()) outside++;
    text = {text, $sformatf("%0.3f,", error)};
  end
  figure(text);
  if (outside > counted / 20)
    osd_tb_log::error(
        $sformatf(
        "report dgd outside +/-%0.2f symbol on %0d of %0d bursts", pmd_dgd_bound(), outside, counted
        ));
endfunction

function automatic void pmd_figures();
  foreach (grants[i]) begin
    osd_tb_burst b = grants[i];
    if (b.h >= 0 && b.reported)
      figure($sformatf(
             "%0d dgd=%0.3f psp=%0.2f,%0.2f,%0.2f clk_phase=%0.3f tau=%0.3f status=%0d flags=%08b reseeds=%0d dgd_report=%0.3f ber=%0.2e",
             i,
             b.truth(
                 7
             ),
             b.truth(
                 9
             ),
             b.truth(
                 10
             ),
             b.truth(
                 11
             ),
             real'(b.report.clk_phase) / 65536.0,
             b.truth(
                 2
             ),
             b.report.status,
             b.report.flags,
             b.report.reseeds,
             real'(b.report.dgd) / 4096.0,
             b.ber()
             ));
  end
endfunction

// Without a valid context entry there is no phase to fall back to, so
// CLK_FALLBACK must stay clear whatever the line.
function automatic void pmd_no_fallback_check(osd_tb_burst b);
  if (!b.reported || !osd_tb_report_checker::has_data(b.report)) return;
  if (b.report.flags[FLAG_CLK_FBK])
    osd_tb_log::error(
        $sformatf(
        "%s CLK_FALLBACK without a valid context entry (flags %08b)", b.name(), b.report.flags));
endfunction

function automatic void pmd_reseed_count(osd_tb_burst b, int expected);
  if (!b.reported) return;
  if (int'(b.report.reseeds) != expected)
    osd_tb_log::error(
        $sformatf(
        "%s %0d re-seeds in its report, expected %0d", b.name(), b.report.reseeds, expected));
endfunction

// ---------------------------------------------------------------------------
// Half a symbol, even split, both signs of Omega at both clock halves
// ---------------------------------------------------------------------------
task automatic test_pmd_even();
  /* verilator no_inline_task */
  real axis[6][3] = '{
      '{0.0, 1.0, 0.0},
      '{0.0, 1.0, 0.0},
      '{0.0, -1.0, 0.0},
      '{0.0, -1.0, 0.0},
      '{0.0, 0.0, 1.0},
      '{0.0, 0.0, -1.0}
  };
  osd_tb_burst b;
  longint w;
  setup_receiver();
  w = now() + 100;
  foreach (axis[i]) begin
    b = pmd_burst(
        180 + i,
        w,
        8,
        128,
        (w + 2) * NS + osd_tb_rand::range(
            0, 3 * NS
        ),
        HALF_DGD,
        axis[i][0],
        axis[i][1],
        axis[i][2],
        i[0]
    );
    send(b);
    w = next_window(b, 60);
  end
  send(clean_burst(186, w, 64));
  wait_done(w - now() + 2000);
  pmd_dgd_check();
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// No DGD, random polarization, both halves
// ---------------------------------------------------------------------------
task automatic test_pmd_zero();
  /* verilator no_inline_task */
  real axis[4][3] = '{'{0.0, 1.0, 0.0}, '{1.0, 0.0, 0.0}, '{0.0, 0.0, -1.0}, '{-0.6, 0.0, 0.8}};
  osd_tb_burst b;
  longint w;
  setup_receiver();
  w = now() + 100;
  foreach (axis[i]) begin
    b = pmd_burst(
        187 + i,
        w,
        8,
        128,
        (w + 2) * NS + osd_tb_rand::range(
            0, 3 * NS
        ),
        0.0,
        axis[i][0],
        axis[i][1],
        axis[i][2],
        i[0]
    );
    send(b);
    w = next_window(b, 60);
  end
  wait_done(w - now() + 2000);
  pmd_dgd_check();
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// 3 dB PDL at half a symbol and below
// ---------------------------------------------------------------------------
task automatic test_pmd_pdl();
  /* verilator no_inline_task */
  real         dgd[4] = '{HALF_DGD, HALF_DGD, PMD_DGD_OFF, HALF_DGD};
  osd_tb_burst b;
  longint      w;
  setup_receiver();
  ch_pdl = PMD_PDL_DB;
  w = now() + 100;
  foreach (dgd[i]) begin
    real s2 = i[1] ? -0.8 : 0.8;
    b = pmd_burst(191 + i, w, 8, 128, (w + 2) * NS + osd_tb_rand::range(0, 3 * NS), dgd[i], 0.0, s2,
                  0.6, i[0]);
    b.max_ber = PMD_PDL_BER_MAX;
    send(b);
    w = next_window(b, 60);
  end
  wait_done(w - now() + 2000);
  ch_pdl = 0.0;
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Weak clock lines: the estimate falls back to Omega = 0
// ---------------------------------------------------------------------------
// With clk_line_min at its maximum every line is weak, because rho cannot
// reach one. In that stretch the third burst's ONU has no valid context
// entry, so it keeps its measured phase without CLK_FALLBACK, and the fourth
// burst's entry holds the model's clock phase, which must be used with
// CLK_FALLBACK. The point preamble's ONU has no entry either, and the
// half-symbol bursts around the stretch must keep their own Omega.
localparam logic [31:0] TIM_CFG_WEAK = 32'h0008_FFFF;
localparam logic [31:0] TIM_CFG_RESET = 32'h0008_0400;
localparam int PMD_CFG_AT = 60;  // cycles after the previous t0

// valid context entry with the model's gain and clock phase, frequency zero
task automatic pmd_write_context(osd_tb_burst b, output logic [15:0] phase);
  real gain = b.truth(1);
  phase = 16'(longint'($floor(b.truth(2) * 65536.0 + 0.5)));
  if (gain > 65535.0) gain = 65535.0;
  reg_write(12'h800 + 8 * int'(b.grant.onu), {phase, 16'(int'(gain))});
  reg_write(12'h804 + 8 * int'(b.grant.onu), 32'h8000_0000);
endtask

task automatic test_pmd_weak();
  /* verilator no_inline_task */
  osd_tb_burst        b     [6];
  longint             w;
  logic        [15:0] phase;
  real                dgd   [6] = '{HALF_DGD, HALF_DGD, PMD_DGD_OFF, HALF_DGD, HALF_DGD, HALF_DGD};
  setup_receiver();
  w = now() + 100;
  foreach (b[i]) begin
    b[i] = pmd_burst(
        195 + i,
        w,
        8,
        128,
        (w + 2) * NS + osd_tb_rand::range(
            0, 3 * NS
        ),
        dgd[i],
        0.0,
        i[0] ? -1.0 : 1.0,
        0.0,
        i[1]
    );
    if (i >= 1 && i <= 3) expect_status(b[i], ALLOW_OK | ALLOW_LOWC | ALLOW_SYNC);
    if (i == 3) pmd_write_context(b[i], phase);
    send(b[i]);
    w = next_window(b[i], 60);
  end
  b[1].mode = PMD_MODE_POINT;
  osd_model_set_mode(b[1].h, b[1].mode);
  pmd_wait_until(pmd_t0(b[1]) + PMD_CFG_AT);
  reg_write(12'h028, TIM_CFG_WEAK);
  pmd_wait_until(pmd_t0(b[3]) + PMD_CFG_AT);
  reg_write(12'h028, TIM_CFG_RESET);
  wait_done(w - now() + 2000);

  // no valid entry, then a valid one with every line weak
  foreach (b[i]) if (i != 3) pmd_no_fallback_check(b[i]);
  if (b[3].reported && osd_tb_report_checker::has_data(b[3].report)) begin
    if (!b[3].report.flags[FLAG_CLK_FBK])
      osd_tb_log::error($sformatf(
                        "%s no CLK_FALLBACK with clk_line_min 0xFFFF and a valid entry (flags %08b)",
                        b[3].name(),
                        b[3].report.flags
                        ));
    else if (b[3].report.clk_phase != phase)
      osd_tb_log::error(
          $sformatf(
          "%s clock phase %04h, context entry %04h", b[3].name(), b[3].report.clk_phase, phase));
  end
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// +/-2 GHz with half a symbol of DGD
// ---------------------------------------------------------------------------
task automatic test_pmd_offset();
  /* verilator no_inline_task */
  osd_tb_burst b;
  longint      w;
  real         f = PMD_FREQ_HZ * real'(P) / 64.0;
  setup_receiver();
  w = now() + 100;
  for (int i = 0; i < 4; i++) begin
    longint start = ((w + 2) * NS + osd_tb_rand::range(0, 3 * NS)) & ~longint'(1);
    b = new_grant(200 + i, w, 8, 128);
    add_burst(b, start + longint'(i[0]), HIGH_ESN0, 0.0, 1'b0, HALF_DGD, osd_tb_rand::uniform(
              0.2, 0.8), 1'b1, i[1] ? -f : f);
    osd_model_set_psp(b.h, 0.0, i[0] ? 1.0 : -1.0, 0.0);
    b.psp = PSP_EVEN;
    expect_clean(b);
    b.max_ber          = PMD_BER_MAX;
    b.check_clock_line = 1'b1;
    send(b);
    w = next_window(b, 60);
  end
  wait_done(w - now() + 2000);
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Re-seed in a burst with half a symbol of DGD, even split
// ---------------------------------------------------------------------------
// The re-seed must keep the shift and Omega, so the bits after it are held
// to the re-seed bound and the burst takes no slip.
localparam int PMD_RESEED_AT = 300;

task automatic test_pmd_reseed();
  /* verilator no_inline_task */
  osd_tb_burst b     [2];
  osd_tb_burst after;
  longint      w;
  setup_receiver();
  w = now() + 100;
  foreach (b[i]) begin
    b[i] = pmd_burst(
        204 + i,
        w,
        8,
        512,
        (w + 2) * NS + osd_tb_rand::range(
            0, 3 * NS
        ),
        HALF_DGD,
        0.0,
        i[0] ? -0.6 : 0.6,
        0.8,
        i[0]
    );
    b[i].late_from = (PMD_RESEED_AT + 40) * P;
    b[i].max_ber = RESEED_BER_MAX;
    send(b[i]);
    w = next_window(b[i], 300);
  end
  after = clean_burst(206, w, 64);
  send(after);
  foreach (b[i]) begin
    for (int k = 0; k < 6000 && !b[i].llr_started; k++) @(posedge clk);
    repeat (PMD_RESEED_AT) @(posedge clk);
    force_singular(PMD_FORCE_CYCLES);
  end
  wait_done(next_window(after, 0) - now() + 2000);
  foreach (b[i]) begin
    check_single_reseed(b[i]);
    if (b[i].late_ber() > RESEED_BER_MAX)
      osd_tb_log::error($sformatf(
                        "%s BER %0.2e after the re-seed, above %0.1e",
                        b[i].name(),
                        b[i].late_ber(),
                        RESEED_BER_MAX
                        ));
    figure($sformatf("%0d ber_after_reseed=%0.2e", i, b[i].late_ber()));
  end
  pmd_reseed_count(after, 0);
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Two re-seeded half-symbol bursts at the minimum guard, solver at its latest
// ---------------------------------------------------------------------------
// 128-cycle bursts at the minimum guard keep a payload window of each burst
// in the solver when the next preamble job enters, so the Stokes result and
// the full seed come at their latest. The first two bursts are re-seeded.
localparam int PMD_SOLVER_FORCE = 0;  // cycles after the first LLR beat

task automatic test_pmd_solver();
  /* verilator no_inline_task */
  osd_tb_burst b     [4];
  longint      start;
  setup_receiver();
  start = (now() + 100) * NS;
  foreach (b[i]) begin
    b[i] = pmd_burst(207 + i, start / NS - 1, 3, 128, start, HALF_DGD, 0.0, i[1] ? 1.0 : -1.0, 0.0,
                     i[0]);
    if (i < 2) b[i].max_ber = RESEED_BER_MAX;
    send(b[i]);
    start = b[i].start_sample + (128 + GUARD_MIN) * NS + 1;
  end
  for (int i = 0; i < 2; i++) begin
    for (int k = 0; k < 6000 && !b[i].llr_started; k++) @(posedge clk);
    repeat (PMD_SOLVER_FORCE) @(posedge clk);
    force_singular(PMD_FORCE_CYCLES);
  end
  wait_done(start / NS - now() + 2000);
  foreach (b[i]) begin
    if (b[i].reported && b[i].report.flags[FLAG_COLLISION])
      osd_tb_log::error($sformatf("%s COLLISION at legal spacing", b[i].name()));
    if (i < 2) check_single_reseed(b[i]);
    else pmd_reseed_count(b[i], 0);
  end
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Truncated 48-cycle burst, next burst at the tightest spacing
// ---------------------------------------------------------------------------
// The verdicts on the first burst's noise tail arrive after the next
// handover and must be dropped. In the second pair diverge_max is zero from
// the truncation until the next burst's t0 + 170, so a stale verdict is
// certain. Loss is declared after two quiet sub-blocks.
task automatic test_pmd_trunc();
  /* verilator no_inline_task */
  osd_tb_burst first [2];
  osd_tb_burst next  [2];
  longint      start;
  setup_receiver();
  reg_write(12'h024, 32'h0002_0202);
  start = (now() + 100) * NS;
  foreach (first[i]) begin
    first[i] =
        pmd_burst(211 + 2 * i, start / NS - 1, 3, LEN_MIN, start, HALF_DGD, 0.0, 1.0, 0.0, i[0]);
    expect_status(first[i], ALLOW_TRUNC);
    first[i].trunc_symbol = (PRE_CYCLES + 4) * P;
    osd_model_truncate(first[i].h, first[i].trunc_symbol);
    send(first[i]);
    start = first[i].start_sample + (LEN_MIN + GUARD_MIN) * NS + 1;
    next[i] =
        pmd_burst(212 + 2 * i, start / NS - 1, 3, LEN_MIN, start, HALF_DGD, 0.0, -1.0, 0.0, ~i[0]);
    send(next[i]);
    start = next[i].start_sample + (LEN_MIN + 400) * NS;
  end
  pmd_wait_until(pmd_t0(first[1]) + PRE_CYCLES + 4);
  pmd_force_divergent(int'(pmd_t0(next[1]) + PMD_STALE_END - now()));
  wait_done(start / NS - now() + 2000);
  foreach (next[i]) pmd_reseed_count(next[i], 0);
  foreach (first[i]) begin
    if (first[i].reported && !first[i].report.flags[FLAG_TRUNC])
      osd_tb_log::error($sformatf("%s TRUNC flag missing", first[i].name()));
  end
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Reset during the PMD trial, then a half-symbol burst at once
// ---------------------------------------------------------------------------
// The reset falls after the trial start, at the trial loads, with the full
// seed in the buffers and after the decision.
task automatic test_pmd_reset();
  /* verilator no_inline_task */
  int          offsets                       [4] = '{138, 153, 166, 170};
  osd_tb_burst b;
  osd_tb_burst post;
  int          grant_wait;
  string       text = "grant_accept_cycles=";
  foreach (offsets[k]) begin
    longint w;
    setup_receiver();
    w = now() + 100;
    b = pmd_burst(
        215,
        w,
        8,
        128,
        (w + 3) * NS + osd_tb_rand::range(
            0, NS - 1
        ),
        HALF_DGD,
        0.0,
        k[1] ? -1.0 : 1.0,
        0.0,
        k[0]
    );
    send(b);
    pmd_wait_until(pmd_t0(b) + offsets[k] - 1);
    if (b.reported || b.llr_started)
      osd_tb_log::error($sformatf("%s reported before its trial ended", b.name()));
    post = new_grant(216, 300, 8, 128);
    expect_clean(post);
    reset_with_grant(post, grant_wait);
    text = {text, $sformatf("%0d,", grant_wait)};
    repeat (4) @(posedge clk);
    setup_receiver();
    add_burst(post, 302 * NS + 2 * osd_tb_rand::range(0, NS / 2 - 1) + longint'(~k[0]), HIGH_ESN0,
              0.0, 1'b0, HALF_DGD, osd_tb_rand::uniform(0.2, 0.8));
    osd_model_set_psp(post.h, 0.0, k[1] ? 1.0 : -1.0, 0.0);
    post.psp              = PSP_EVEN;
    post.max_ber          = PMD_BER_MAX;
    post.check_clock_line = 1'b1;
    wait_done(3000);
    pmd_figures();
  end
  figure(text);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Trial off: a re-seed of one burst must not land in the next
// ---------------------------------------------------------------------------
// 128-cycle bursts at the minimum guard with trial_enable clear. Every check
// result is divergent for a window that ends at the next burst's t0 + 130,
// t0 + 145 and t0 + 158, so the previous burst's re-seed meets the next
// handover. The next burst must report no re-seed and lock.
task automatic test_pmd_notrial();
  /* verilator no_inline_task */
  int          window_end[3] = '{130, 145, 158};
  osd_tb_burst b         [6];
  longint      start;
  setup_receiver();
  pmd_set_trial(1'b0);
  start = (now() + 100) * NS;
  foreach (b[i]) begin
    b[i] = pmd_burst(220 + i, start / NS - 1, 3, 128, start, PMD_DGD_OFF, 0.0, i[1] ? 0.6 : -0.6,
                     0.8, i[0]);
    if (!i[0]) expect_status(b[i], ALLOW_OK);
    send(b[i]);
    start = b[i].start_sample + (128 + (i[0] ? 200 : GUARD_MIN)) * NS + 1;
  end
  foreach (window_end[k]) begin
    longint t0_next = pmd_t0(b[2*k+1]);
    pmd_wait_until(t0_next + window_end[k] - 28);
    pmd_force_divergent(28);
  end
  wait_done(start / NS - now() + 2000);
  foreach (window_end[k]) pmd_reseed_count(b[2*k+1], 0);
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// A burst without a trial after one that decided
// ---------------------------------------------------------------------------
// Each half-symbol burst is followed by one at 0.3 symbol of DGD along the
// same axis. Without a trial of its own it must run at shift 0 on a seed
// without PMD, and the previous decision's minus seed would leave twice its
// DGD. In the first two rounds trial_enable is cleared
// between them. In the third the second burst follows after a 16-cycle
// guard, so the first window is still in the delay line at its t0 + 135 and
// its trial is skipped.
localparam int PMD_SHORT_GUARD = 16;

task automatic test_pmd_decided();
  /* verilator no_inline_task */
  osd_tb_burst a [3];
  osd_tb_burst b [3];
  longint      w;
  setup_receiver();
  reg_write(12'h024, 32'h0002_0202);
  w = now() + 100;
  foreach (a[i]) begin
    a[i] = pmd_burst(
        226 + 2 * i,
        w,
        (i < 2) ? 8 : 2,
        128,
        (w + i / 2) * NS + osd_tb_rand::range(
            0, (i < 2) ? 3 * NS : NS - 1
        ),
        HALF_DGD,
        0.0,
        1.0,
        0.0,
        i[0]
    );
    send(a[i]);
    w = next_window(a[i], (i < 2) ? 60 : PMD_SHORT_GUARD);
    b[i] = pmd_burst(
        227 + 2 * i,
        w,
        8,
        128,
        (w + 2) * NS + osd_tb_rand::range(
            0, 3 * NS
        ),
        PMD_DGD_OFF,
        0.0,
        1.0,
        0.0,
        ~i[0]
    );
    send(b[i]);
    w = next_window(b[i], 200);
  end
  for (int i = 0; i < 2; i++) begin
    pmd_wait_until(pmd_t0(a[i]) + PMD_TRIAL_DECIDE + 8);
    pmd_set_trial(1'b0);
    pmd_wait_until(pmd_t0(b[i]) + PMD_TRIAL_START + 8);
    pmd_set_trial(1'b1);
  end
  wait_done(w - now() + 2000);
  pmd_dgd_check();
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Reset in mid-traffic, then a burst as early as the grant rules allow
// ---------------------------------------------------------------------------
// The reset falls while the first burst's window is in the equalizer and
// its LLRs are leaving, after its last sample has left the ADC, so no power
// of it reaches the detector after the reset. The next burst's trial then
// loads taps before the first handover after reset.
localparam int PMD_RESET_AT = 200;  // cycles after t0

task automatic test_pmd_reset_early();
  /* verilator no_inline_task */
  osd_tb_burst b;
  osd_tb_burst post;
  int          grant_wait;
  longint      w;
  setup_receiver();
  w = now() + 100;
  b = pmd_burst(232, w, 8, 128, (w + 2) * NS + osd_tb_rand::range(0, 3 * NS), HALF_DGD, 0.0, 1.0,
                0.0, 1'b0);
  send(b);
  pmd_wait_until(pmd_t0(b) + PMD_RESET_AT);
  post = new_grant(233, PMD_EARLIEST_WINDOW, 4, 128);
  expect_clean(post);
  reset_with_grant(post, grant_wait);

  // The ADC driver renders a burst only from the cycle it is added in, so
  // the burst goes in before the register writes of the setup.
  if (now() >= PMD_EARLIEST_WINDOW)
    osd_tb_log::error($sformatf("burst added at cycle %0d, after its window opened", now()));
  add_burst(post, (PMD_EARLIEST_WINDOW + 2) * NS + osd_tb_rand::range(0, NS - 1), HIGH_ESN0, 0.0,
            1'b0, HALF_DGD, osd_tb_rand::uniform(0.2, 0.8));
  osd_model_set_psp(post.h, 0.0, -1.0, 0.0);
  post.psp              = PSP_EVEN;
  post.max_ber          = PMD_BER_MAX;
  post.check_clock_line = 1'b1;
  setup_receiver();
  wait_done(3000);
  figure($sformatf("grant_accept_cycles=%0d t0=%0d", grant_wait, pmd_t0(post)));
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Starts closer than the PMD estimate: the first burst keeps Omega = 0
// ---------------------------------------------------------------------------
// A half-symbol burst along +s2 comes first, so stale PMD fields in the next
// burst (0.3 symbol along -s2) would leave 0.8 symbol. The third burst of
// each round starts 56 or 64 cycles after it, inside its PMD estimate and
// as close as the overlap rule for grants allows at P = 8.
task automatic test_pmd_collide();
  /* verilator no_inline_task */
  int          spacing[2] = '{56, 64};
  osd_tb_burst b;
  osd_tb_burst a;
  longint      w;
  setup_receiver();
  reg_write(12'h024, 32'h0002_0202);
  w = now() + 100;
  foreach (spacing[i]) begin
    b = pmd_burst(
        234 + 3 * i,
        w,
        8,
        128,
        (w + 2) * NS + osd_tb_rand::range(
            0, 3 * NS
        ),
        HALF_DGD,
        0.0,
        1.0,
        0.0,
        i[0]
    );
    send(b);
    w = next_window(b, 100);
    a = new_grant(235 + 3 * i, w, 2, LEN_MIN);
    add_burst(a, w * NS + osd_tb_rand::range(0, NS - 1), HIGH_ESN0, 0.0, 1'b0, PMD_DGD_OFF);
    osd_model_set_psp(a.h, 0.0, -1.0, 0.0);
    expect_clean(a);
    a.max_ber = PMD_BER_MAX;
    send(a);
    b = grant_burst(236 + 3 * i, w + spacing[i], 2, LEN_MIN, osd_tb_rand::range(0, NS - 1),
                    HIGH_ESN0, 0.0);
    expect_clean(b);
    send(b);
    w = w + spacing[i] + LEN_MIN + 200;
  end
  wait_done(w - now() + 2000);
  pmd_figures();
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Low-confidence seed with Omega = 0, then a re-seed from the payload
// ---------------------------------------------------------------------------
// A line-confined preamble gives the identity seed, and its DGD of 0.05
// symbol gives table entry 0 or close to it, so the seed's cross paths are
// empty. CMA builds them, and the singular verdict forced near payload
// cycle 300 re-seeds from a confident payload estimate, which must land the
// cross paths where the healthy taps hold them.
localparam int PMD_MODE_LINE = 1;

task automatic test_pmd_lowconf();
  /* verilator no_inline_task */
  osd_tb_burst b     [2];
  osd_tb_burst after;
  longint      w;
  setup_receiver();
  w = now() + 100;
  foreach (b[i]) begin
    b[i] = pmd_burst(240 + i, w, 8, 512, (w + 2) * NS + osd_tb_rand::range(0, 3 * NS), 0.05, 0.0,
                     1.0, 0.0, i[0]);
    set_jones(b[i], 0.7071, 0.0, 0.3536, 0.6124);
    expect_status(b[i], ALLOW_LOWC | ALLOW_SYNC);
    b[i].check_ber = 1'b1;
    b[i].max_ber = 1.0;
    b[i].late_from = (PMD_RESEED_AT + 40) * P;
    b[i].mode = PMD_MODE_LINE;
    osd_model_set_mode(b[i].h, b[i].mode);
    send(b[i]);
    w = next_window(b[i], 300);
  end
  after = clean_burst(242, w, 64);
  send(after);
  foreach (b[i]) begin
    for (int k = 0; k < 6000 && !b[i].llr_started; k++) @(posedge clk);
    repeat (PMD_RESEED_AT) @(posedge clk);
    force_singular(PMD_FORCE_CYCLES);
  end
  wait_done(next_window(after, 0) - now() + 2000);
  foreach (b[i]) begin
    if (!b[i].reported) continue;
    if (!b[i].report.flags[FLAG_LOW_CONF])
      osd_tb_log::error($sformatf("%s without LOW_CONF (flags %08b)", b[i].name(), b[i].report.flags
                        ));
    check_single_reseed(b[i]);
    // a failed frame sync delivers zero LLRs, so only a received burst is judged
    if (b[i].report.status == ST_LOW_CONF && b[i].late_ber() > RESEED_BER_MAX)
      osd_tb_log::error($sformatf(
                        "%s BER %0.2e after the re-seed, above %0.1e",
                        b[i].name(),
                        b[i].late_ber(),
                        RESEED_BER_MAX
                        ));
    figure($sformatf("%0d ber_after_reseed=%0.2e", i, b[i].late_ber()));
  end
  pmd_figures();
  summarize_llr();
endtask
