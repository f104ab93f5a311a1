// =============================================================================
// osd_trial_if.sv : half-symbol trial between sequencer, timing and equalizer
// =============================================================================

interface osd_trial_if;
  import osd_pkg::*;

  // snapshot interpolation, valid in cycles with dly.sb.trial set
  logic        [ GAIN_W-1:0] gain;
  logic        [PHASE_W-1:0] clk_phase;

  // trial seed, one-cycle pulse
  logic                      seed_valid;
  logic signed [JONES_W-1:0] a_re;
  logic signed [JONES_W-1:0] a_im;
  logic signed [JONES_W-1:0] b_re;
  logic signed [JONES_W-1:0] b_im;
  logic                      confident;

  // half-symbol decision, one-cycle pulse
  logic                      decided;
  logic signed [        1:0] shift;

  modport seq(
      output gain,
      output clk_phase,
      output seed_valid,
      output a_re,
      output a_im,
      output b_re,
      output b_im,
      output confident
  );
  modport timing(input gain, input clk_phase, input seed_valid);
  modport tap(
      input seed_valid,
      input a_re,
      input a_im,
      input b_re,
      input b_im,
      input confident,
      output decided,
      output shift
  );
  modport mimo(input decided, input shift);
  modport mon(input decided, input shift);
endinterface
