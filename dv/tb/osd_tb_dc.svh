// =============================================================================
// osd_tb_dc.svh : ADC offsets and the front end's DC removal
// =============================================================================

localparam int FE_CFG_ADDR = 12'h00C;
localparam int CNT_UNMATCHED_ADDR = 12'h0A8;
localparam int CTRL_DC_ENABLE = 1;
localparam int DC_SHIFT_RESET = 12;
localparam int DC_SHIFT_MIN = 4;
localparam int DC_DET_ON = 32'h2000;  // reset value
localparam int DC_SETTLE_TC = 8;  // time constants from a change to the next window
localparam int DC_STEP_GAP = 48;  // cycles after a grant's span before a step
localparam int DC_CLEAR_CYCLES = 64;
// The model receiver measures the gain on the same channel without the
// offsets, so after the loop has settled only the rounding of the samples
// and the estimate's own noise tell the two gains apart.
localparam real DC_GAIN_TOL_DB = 0.1;
// A residual offset adds a tone to every lane, which lowers the SNR well
// before it moves the gain. At dc_shift 4 the loop also follows the
// signal's own low-frequency content, so the SNR is compared only at the
// reset setting. The margin covers the RTL's SNR falling up to 0.55 dB
// below the model receiver's at P = 64 on the same samples without offsets.
localparam real DC_SNR_TOL_DB = 1.0;

real         dc_now      [4];  // offsets on the ADC, LSB
real         dc_removed  [4];  // what a settled loop subtracts, LSB
int          dc_starts;  // unmatched starts expected from the steps
osd_tb_burst dc_bursts   [$];
string       dc_text;

// ---------------------------------------------------------------------------
// Offsets and the starts they place
// ---------------------------------------------------------------------------
// A step leaves the difference to the estimate on the live bus until the
// loop has followed it, and the detector sees that power like a burst's.
// A sub-block holds 16 samples of 4 FE LSB per ADC LSB on each lane. Every
// step of these tests is far above DET_ON or far below it.
function automatic void dc_expect_start(real residual[4], string what);
  real power = 0.0;
  foreach (residual[l]) power += 256.0 * residual[l] * residual[l];
  if (power > 4.0 * real'(DC_DET_ON)) dc_starts++;
  else if (power > 0.5 * real'(DC_DET_ON))
    osd_tb_log::error($sformatf("%s: residual power %0.0f too near DET_ON", what, power),
                      "stimulus");
endfunction

function automatic void dc_set(real offsets[4], string what);
  real residual[4];
  foreach (offsets[l]) begin
    residual[l] = offsets[l] - dc_removed[l];
    dc_now[l] = offsets[l];
    dc_removed[l] = offsets[l];
    osd_model_set_dc(l, offsets[l]);
  end
  dc_expect_start(residual, what);
  dc_text = {
    dc_text,
    $sformatf("%s=%0.2f/%0.2f/%0.2f/%0.2f ", what, offsets[0], offsets[1], offsets[2], offsets[3])
  };
endfunction

task automatic dc_write_shift(int shift);
  logic [31:0] word;
  reg_read(FE_CFG_ADDR, word);
  word[3:0] = 4'(shift);
  reg_write(FE_CFG_ADDR, word);
endtask

task automatic dc_write_enable(bit enable);
  logic [31:0] word;
  reg_read(CTRL_ADDR, word);
  word[CTRL_DC_ENABLE] = enable;
  reg_write(CTRL_ADDR, word);
endtask

// ---------------------------------------------------------------------------
// Bursts and their checks
// ---------------------------------------------------------------------------
function automatic osd_tb_burst dc_burst(int onu, longint win_start, int length, real power_db);
  osd_tb_burst b = clean_burst(onu, win_start, length, power_db);
  b.check_monitor = 1'b1;
  dc_bursts.push_back(b);
  send(b);
  return b;
endfunction

// wait until a grant's span and the detector's loss have passed
task automatic dc_wait_idle(osd_tb_burst b);
  while (now() < next_window(b, DC_STEP_GAP)) @(posedge clk);
endtask

// gain and SNR against the model receiver, counters against the ports
task automatic dc_check(int settle, bit check_snr);
  string text = "gain_db_model/truth snr_db/model=";
  foreach (dc_bursts[i]) begin
    osd_tb_burst b = dc_bursts[i];
    real         g_model;
    real         err_model;
    real         snr_model;
    if (!b.reported || b.report.status != ST_OK) continue;
    g_model   = osd_model_estimate(b.h, 1);
    err_model = 20.0 * $log10((real'(b.report.gain) + 0.5) / (g_model + 0.5));
    if (err_model > DC_GAIN_TOL_DB || err_model < -DC_GAIN_TOL_DB)
      osd_tb_log::error($sformatf(
                        "%s gain %0d, model receiver %0.1f (%0.3f dB) at %0.1f dB",
                        b.name(),
                        b.report.gain,
                        g_model,
                        err_model,
                        b.power_db
                        ), "dc_gain");
    snr_model = osd_model_estimate(b.h, 12);
    if (check_snr && q8_8(b.report.snr) < snr_model - DC_SNR_TOL_DB)
      osd_tb_log::error($sformatf(
                        "%s SNR %0.2f dB, model receiver %0.2f dB at %0.1f dB",
                        b.name(),
                        q8_8(b.report.snr),
                        snr_model,
                        b.power_db
                        ), "dc_snr");
    text = {
      text,
      $sformatf(
          "%0.3f/%0.2f %0.2f/%0.2f,",
          err_model,
          20.0 * $log10((real'(b.report.gain) + 0.5) / (b.truth(1) + 0.5)),
          q8_8(b.report.snr),
          snr_model
      )
    };
  end
  check_counters(grants.size() + dc_starts);
  check_counter(CNT_UNMATCHED_ADDR, dc_starts, "CNT_UNMATCHED");
  figure(dc_text);
  figure($sformatf(
         "settle_cycles=%0d unmatched_starts_expected=%0d cycles=%0d", settle, dc_starts, cycle_count
         ));
  figure(text);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// dc_offset: static offsets at the reset loop settings
// ---------------------------------------------------------------------------
// The offsets are on the lanes through a second reset, so the loop starts
// from its reset estimate with the whole offset in front of it.
task automatic test_dc_offset();
  /* verilator no_inline_task */
  real         offsets[4] = '{24.5, -31.25, 12.75, -38.0};
  real         power  [4] = '{0.0, -6.0, 1.0, -3.0};
  int          lengths[4] = '{64, 128, 96, 48};
  int          settle = DC_SETTLE_TC << DC_SHIFT_RESET;
  osd_tb_burst b;
  longint      w;

  dc_set(offsets, "offsets");
  apply_reset(16);
  setup_receiver();

  w = now() + settle;
  foreach (lengths[i]) begin
    b = dc_burst(160 + i, w, lengths[i], power[i]);
    w = next_window(b, 40);
  end
  wait_done(w - now() + 2000);
  dc_check(settle, 1'b1);
endtask

// ---------------------------------------------------------------------------
// dc_step: offsets stepped between bursts at the fastest loop setting
// ---------------------------------------------------------------------------
// Each change is followed by two bursts, the first window opening the
// settle time after the change. The second change reverses every lane, the
// fourth removes the offsets, and the last clears and sets dc_enable, which
// restarts the loop from a zero estimate.
task automatic test_dc_step();
  /* verilator no_inline_task */
  real         steps  [5] [4] = '{
      '{18.0, -27.5, 35.25, -9.0},
      '{-31.0, 22.75, -36.5, 14.0},
      '{40.0, 6.5, -12.25, -41.0},
      '{0.0, 0.0, 0.0, 0.0},
      '{-22.0, 33.0, 9.5, -28.75}
  };
  real         power  [2] = '{0.0, -6.0};
  int          lengths[2] = '{64, 96};
  int          settle = DC_SETTLE_TC << DC_SHIFT_MIN;
  osd_tb_burst b;
  longint      w;

  setup_receiver();
  dc_write_shift(DC_SHIFT_MIN);

  foreach (steps[s]) begin
    dc_set(steps[s], $sformatf("step%0d", s));
    w = now() + settle;
    foreach (lengths[i]) begin
      b = dc_burst(170 + 2 * s + i, w, lengths[i], power[i]);
      w = next_window(b, 40);
    end
    dc_wait_idle(b);
  end

  // dc_enable low leaves the offsets on the live bus, and the estimate
  // starts from zero when it is set again
  dc_write_enable(1'b0);
  dc_expect_start(dc_now, "dc_enable clear");
  repeat (DC_CLEAR_CYCLES) @(posedge clk);
  dc_write_enable(1'b1);
  w = now() + settle;
  b = dc_burst(180, w, 64, -6.0);
  w = next_window(b, 40);

  wait_done(w - now() + 2000);
  dc_check(settle, 1'b0);
endtask
