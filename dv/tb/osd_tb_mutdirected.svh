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
