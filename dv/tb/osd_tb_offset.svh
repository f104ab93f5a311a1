// =============================================================================
// osd_tb_offset.svh : seed centred on the stored offset of the ONU context
// =============================================================================

localparam int OFFSET_ONU_BASE = 240;
localparam int OFFSET_CASES = 8;
localparam int CTRL_OFFSET_SEED = 10;
localparam int DISP_CFG_ADDR = 12'h06C;
localparam int CTX_WORD1_ADDR = 12'h804;
localparam int CTX_VALID = 31;
localparam real OFFSET_LAMBDA_M = 1550.0e-9;
localparam real OFFSET_LIGHT_M_S = 299792458.0;
// one step of the fine frequency grid, turns per symbol
localparam real OFFSET_FREQ_STEP = 1.0 / 2048.0;
// clock step of the second burst against the first, symbols
localparam real OFFSET_STEP_TOL = 0.05;

// group delay of the dispersion per turn per symbol of offset, Q3.12
function automatic int offset_gd_coef(real cd_ps_nm);
  real rate = CYCLE_HZ * real'(P);
  real coef = OFFSET_LAMBDA_M * OFFSET_LAMBDA_M * cd_ps_nm * 1.0e-3 * rate * rate / OFFSET_LIGHT_M_S;
  return int'(coef * 4096.0);
endfunction

// clock phase step of a stored offset, symbols, signed
function automatic real offset_clk_step(real f_turns, int gd_coef);
  longint code = longint'($floor(f_turns * 4194304.0 + 0.5));
  longint coarse = code >>> 4;
  longint step = (coarse * longint'(gd_coef)) >>> 14;
  return real'(step) / 65536.0;
endfunction

// distance of a phase from a reference, modulo the period
function automatic real offset_wrap(real d, real period);
  return d - period * $floor(d / period + 0.5);
endfunction

// half a symbol of DGD with an even split on the channel of the ONU
function automatic osd_tb_burst offset_burst(int onu, longint win_start, real f_hz, bit upper,
                                             real s2, real frac, bit stored);
  osd_tb_burst b = new_grant(onu, win_start, 8, 128);
  longint      start = ((win_start + 2) * NS + osd_tb_rand::range(0, 3 * NS)) & ~longint'(1);
  add_burst(b, start + longint'(upper), HIGH_ESN0, 0.0, 1'b0, HALF_DGD, frac, 1'b1, f_hz);
  osd_model_set_psp(b.h, 0.0, s2, 0.0);
  osd_model_set_stored_offset(b.h, int'(stored));
  b.psp = PSP_EVEN;
  if (b.predict_lock()) begin
    expect_clean(b);
    b.ber_from_model = 1'b1;
  end else begin
    expect_status(b, ALLOW_OK | ALLOW_LOWC | ALLOW_SYNC);
  end
  b.check_clock_line = 1'b1;
  return b;
endfunction

function automatic void offset_check(osd_tb_burst b);
  real f_model;
  real f_acq;
  if (!b.reported || b.report.status != ST_OK) return;
  if (b.report.flags[FLAG_FREQ_PRI])
    osd_tb_log::error($sformatf("%s FREQ_PRIOR with freq_prior_enable clear", b.name()));
  f_model = osd_model_estimate(b.h, 0);
  f_acq   = mon_freq_acq(b.report);
  if (offset_wrap(f_acq - f_model, 1.0) > OFFSET_FREQ_STEP + 1.0 / 16384.0 ||
      offset_wrap(f_acq - f_model, 1.0) < -OFFSET_FREQ_STEP - 1.0 / 16384.0)
    osd_tb_log::error($sformatf(
                      "%s freq_acq %0.6f, model estimate %0.6f turns per symbol",
                      b.name(),
                      f_acq,
                      f_model
                      ));
endfunction

function automatic string offset_line(osd_tb_burst b);
  return $sformatf(
      "status=%0d flags=%08b clk_phase=%0.4f tau=%0.4f model_tau=%0.4f freq_acq=%0.6f model_freq=%0.6f ber=%0.2e model_errors=%0.0f snr=%0.2f",
      b.report.status,
      b.report.flags,
      real'(b.report.clk_phase) / 65536.0,
      b.truth(2),
      osd_model_estimate(b.h, 2),
      mon_freq_acq(b.report),
      osd_model_estimate(b.h, 0),
      b.ber(),
      osd_model_estimate(b.h, 10),
      mon_snr(b.report)
  );
endfunction

// ---------------------------------------------------------------------------
// Second burst of an ONU at +/-2 GHz, half a symbol of DGD
// ---------------------------------------------------------------------------
// Every ONU sends a first burst, whose context is empty, and after its
// write-back a second burst on the same channel with the same fraction and
// half, so the true clock phase of both is the same and the report of the
// second must be stepped by the group delay of the stored offset. Case i
// takes the upper half for bit 0, -Omega for bit 1 and -2 GHz for bit 2.
task automatic test_offset_seed();
  /* verilator no_inline_task */
  osd_tb_burst first       [OFFSET_CASES];
  osd_tb_burst second      [OFFSET_CASES];
  real         frac        [OFFSET_CASES];
  logic [31:0] word;
  int          gd_coef = offset_gd_coef(ch_cd);
  real         f = PMD_FREQ_HZ * real'(P) / 64.0;
  longint      w;
  longint      limit;
  bit          done;

  setup_receiver();
  reg_write(DISP_CFG_ADDR, 32'(gd_coef));
  reg_read(12'h004, word);
  word[CTRL_OFFSET_SEED] = 1'b1;
  reg_write(12'h004, word);

  // first bursts, empty contexts
  w = now() + 100;
  foreach (first[i]) begin
    frac[i] = osd_tb_rand::uniform(0.2, 0.8);
    first[i] = offset_burst(OFFSET_ONU_BASE + i, w, i[2] ? -f : f, i[0], i[1] ? -1.0 : 1.0,
                            frac[i], 1'b0);
    send(first[i]);
    w = next_window(first[i], 60);
  end
  limit = w + 2000;
  do begin
    @(posedge clk);
    done = 1'b1;
    foreach (first[i]) if (!first[i].reported) done = 1'b0;
  end while (!done && now() < limit);

  // every locked first burst must have left a valid offset
  foreach (first[i]) begin
    reg_read(CTX_WORD1_ADDR + 8 * (OFFSET_ONU_BASE + i), word);
    figure($sformatf("onu %0d stored=%08h", OFFSET_ONU_BASE + i, word));
    if (first[i].reported && first[i].report.flags[FLAG_LOCKED] && !word[CTX_VALID])
      osd_tb_log::error($sformatf("%s locked but its context is not valid", first[i].name()));
  end

  // second bursts on the stored offsets
  w = now() + 100;
  foreach (second[i]) begin
    second[i] = offset_burst(OFFSET_ONU_BASE + i, w, i[2] ? -f : f, i[0], i[1] ? -1.0 : 1.0,
                             frac[i], 1'b1);
    second[i].clk_step = offset_clk_step(second[i].truth(0), gd_coef);
    send(second[i]);
    w = next_window(second[i], 60);
  end
  wait_done(w - now() + 2000);

  foreach (first[i]) begin
    real period = second[i].half ? 0.5 : 1.0;
    real seen;
    offset_check(first[i]);
    offset_check(second[i]);
    figure($sformatf("%0d first %s", i, offset_line(first[i])));
    figure($sformatf("%0d second %s step=%0.4f", i, offset_line(second[i]), second[i].clk_step));
    if (!first[i].reported || !second[i].reported) continue;
    if (first[i].report.flags[FLAG_CLK_FBK] || second[i].report.flags[FLAG_CLK_FBK]) continue;
    seen = real'(second[i].report.clk_phase) / 65536.0 - real'(first[i].report.clk_phase) / 65536.0;
    seen = offset_wrap(seen - second[i].clk_step, period);
    if (seen > OFFSET_STEP_TOL || seen < -OFFSET_STEP_TOL)
      osd_tb_log::error($sformatf(
                        "%s clock phase %0.4f after %0.4f on the first burst, step %0.4f expected",
                        second[i].name(),
                        real'(second[i].report.clk_phase) / 65536.0,
                        real'(first[i].report.clk_phase) / 65536.0,
                        second[i].clk_step
                        ));
  end
  figure($sformatf("gd_coef=%0d", gd_coef));
  summarize_llr();
endtask
