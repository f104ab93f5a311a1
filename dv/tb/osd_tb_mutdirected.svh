// =============================================================================
// osd_tb_mutdirected.svh : directed tests for surviving mutants
// =============================================================================

// ---------------------------------------------------------------------------
// Strong bursts: sub-block power in the top bits of the gain window
// ---------------------------------------------------------------------------
// At 11 to 12 dB a sub-block of the gain window can reach 2^22 while the ADC
// clips too rarely to move the gain away from the model's unclipped value.
// The test fails when no window sub-block reaches that power, because the
// gain check alone would then pass with the top bits unused.
task automatic test_gain_strong();
  /* verilator no_inline_task */
  localparam int Top = osd_pkg::PWR_W - 2;
  real         power                   [4] = '{11.0, 11.5, 12.0, 12.0};
  osd_tb_burst b                       [4];
  longint      w;
  int          reached = 0;
  int          seen = 0;
  bit          stop = 1'b0;
  string       text = "gain_error_db=";
  setup_receiver();

  // window sub-block powers, for coverage only
  fork
    while (!stop) begin
      @(posedge clk);
      if (u_dut.u_frontend.u_agc.win_on) begin
        for (int s = 0; s < P / osd_pkg::SUBBLOCK_SYMS; s++) begin
          seen++;
          if (u_dut.u_frontend.u_agc.sub_power[s] >= (osd_pkg::PWR_W)'(1 << Top)) reached++;
        end
      end
    end
  join_none

  w = now() + 100;
  foreach (power[i]) begin
    b[i] = grant_burst(100 + i, w, 8, 64, osd_tb_rand::range(NS, 6 * NS), HIGH_ESN0, power[i]);
    expect_status(b[i], ALLOW_OK | ALLOW_LOWC | ALLOW_SYNC);
    send(b[i]);
    w = next_window(b[i], 40);
  end
  wait_done(w - now() + 2000);
  stop = 1'b1;

  foreach (b[i]) begin
    real g_true;
    real g_error;
    if (!b[i].reported || b[i].report.status == ST_SYNC_FAIL) begin
      osd_tb_log::error($sformatf("%s at %0.1f dB not received", b[i].name(), power[i]));
      continue;
    end
    g_true  = b[i].truth(1);
    g_error = 20.0 * $log10((real'(b[i].report.gain) + 0.5) / (g_true + 0.5));
    text    = {text, $sformatf("%0.2f,", g_error)};
    if (g_error > GAIN_TOL_DB || g_error < -GAIN_TOL_DB)
      osd_tb_log::error(
          $sformatf(
          "%s gain %0d, model %0.1f at %0.1f dB", b[i].name(), b[i].report.gain, g_true, power[i]));
  end

  if (reached == 0)
    osd_tb_log::error($sformatf("no window sub-block of %0d reached 2^%0d", seen, Top));
  figure(text);
  figure($sformatf("window_subblocks=%0d reached=%0d", seen, reached));
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// First-order PMD estimate of the timing unit
// ---------------------------------------------------------------------------
// No other test reads the estimate, whose errors the equalizer can hide. The
// DGD is judged against the channel's within 0.1 symbol, five times the rms
// error of the model's accuracy study at 14 dB. The principal state is judged
// against the model's estimate of the same burst as a line, because either
// clock half may be chosen, within 30 degrees, above the study's 99% state
// error at 14 dB.
task automatic test_pmd_estimate();
  /* verilator no_inline_task */
  localparam real DgdTol = 0.1;  // symbols
  localparam real StateTol = 30.0;  // degrees
  localparam real Unit = real'(1 << osd_pkg::JONES_FRAC);
  real dgd[6] = '{0.15, 0.25, 0.35, 0.45, 0.3, 0.4};
  osd_tb_burst b[6];
  logic [osd_pkg::PMD_TAU_W-1:0] tau[$];
  real state[$][3];
  bit marked[$];
  longint w;
  bit stop = 1'b0;
  string text = "dgd,rtl,state_deg=";
  setup_receiver();

  // estimates in the order of the bursts
  fork
    while (!stop) begin
      @(posedge clk);
      if (u_dut.acq.pmd_valid) begin
        tau.push_back(u_dut.acq.pmd_tau);
        state.push_back('{real'(u_dut.acq.pmd_p1) / Unit, real'(u_dut.acq.pmd_p2) / Unit,
                        real'(u_dut.acq.pmd_p3) / Unit});
        marked.push_back(u_dut.acq.pmd_weak);
      end
    end
  join_none

  w = now() + 100;
  foreach (dgd[i]) begin
    b[i] = new_grant(150 + i, w, 8, 128);
    add_burst(b[i], w * NS + osd_tb_rand::range(NS, 6 * NS), HIGH_ESN0, 0.0, 1'b0, dgd[i]);
    expect_status(b[i], ALLOW_OK | ALLOW_LOWC | ALLOW_SYNC);
    send(b[i]);
    w = next_window(b[i], 60);
  end
  wait_done(w - now() + 2000);
  stop = 1'b1;

  if (tau.size() != $size(dgd)) begin
    osd_tb_log::error($sformatf("%0d PMD estimates for %0d bursts", tau.size(), $size(dgd)));
    return;
  end

  foreach (b[i]) begin
    real rtl_dgd = real'(tau[i]) / 256.0;
    real model_state[3];
    real dot = 0.0;
    real angle;
    for (int k = 0; k < 3; k++) model_state[k] = osd_model_estimate(b[i].h, 14 + k) / Unit;
    for (int k = 0; k < 3; k++) dot += state[i][k] * model_state[k];
    dot   = dot < 0.0 ? -dot : dot;
    angle = $acos(dot > 1.0 ? 1.0 : dot) * 180.0 / 3.14159265358979;
    text  = {text, $sformatf("%0.2f/%0.3f/%0.1f,", dgd[i], rtl_dgd, angle)};
    if (marked[i]) osd_tb_log::error($sformatf("%s PMD estimate marked weak", b[i].name()));
    if (rtl_dgd > dgd[i] + DgdTol || rtl_dgd < dgd[i] - DgdTol)
      osd_tb_log::error($sformatf("%s DGD %0.3f, channel %0.2f", b[i].name(), rtl_dgd, dgd[i]));
    if (angle > StateTol)
      osd_tb_log::error($sformatf(
                        "%s principal state %0.1f degrees from the model's", b[i].name(), angle));
  end
  figure(text);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// Detection cycle against the model's detector
// ---------------------------------------------------------------------------
// Each burst starts half a sub-block into a cycle, so the sub-block that
// holds its start carries about half the burst power and the one before it
// only the pulse tail. The model places the start by the same rule on the
// same samples, and t_detect must name the model's cycle exactly.
//
// Odd bursts start in the last sub-block of their cycle instead of the first.
// Where a cycle holds several sub-blocks (P = 64), a start placed one
// sub-block early then leaves the cycle on even bursts and one placed late
// leaves it on odd bursts. At P = 8 both placements are the same.
task automatic test_det_place();
  /* verilator no_inline_task */
  localparam int Count = 6;
  localparam int HalfSub = osd_pkg::SUBBLOCK_SYMS;  // samples
  localparam int LastSub = NS - 2 * HalfSub;  // samples
  real         power                    [Count] = '{-6.0, -4.0, -3.0, -2.0, -1.0, 0.0};
  osd_tb_burst b                        [Count];
  longint      placed_cycle             [Count];
  longint      w;
  string       text = "t_detect,model=";
  setup_receiver();

  w = now() + 100;
  foreach (b[i]) begin
    longint start = (w + 2 + i % 3) * NS + (i % 2 == 1 ? LastSub : 0) + HalfSub;
    b[i] = new_grant(170 + i, w, 8, 64);
    add_burst(b[i], start, HIGH_ESN0, power[i]);
    expect_clean(b[i]);
    send(b[i]);
    w = next_window(b[i], 40);
  end

  // model placement in samples of the model's time base
  foreach (b[i]) begin
    real placed = osd_model_estimate(b[i].h, 8);
    placed_cycle[i] = placed < 0.0 ? -1 : longint'($floor(2.0 * placed / real'(NS))) - tb_offset;
  end
  wait_done(w - now() + 2000);

  foreach (b[i]) begin
    text = {text, $sformatf("%0d/%0d,", b[i].report.t_detect, placed_cycle[i])};
    if (placed_cycle[i] < 0)
      osd_tb_log::error($sformatf("%s not detected by the model", b[i].name()));
    else if (!b[i].reported) osd_tb_log::error($sformatf("%s not reported", b[i].name()));
    else if (longint'(b[i].report.t_detect) != placed_cycle[i])
      osd_tb_log::error($sformatf(
                        "%s t_detect %0d, model's detector %0d",
                        b[i].name(),
                        b[i].report.t_detect,
                        placed_cycle[i]
                        ));
  end
  figure(text);
  summarize_llr();
endtask
