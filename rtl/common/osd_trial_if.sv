// =============================================================================
// osd_trial_if.sv : half-symbol trial between sequencer, timing and equalizer
// =============================================================================

interface osd_trial_if;
  import osd_pkg::*;

  // snapshot interpolation, valid in cycles with dly.sb.trial set
  logic        [   GAIN_W-1:0] gain;
  logic        [  PHASE_W-1:0] clk_phase;

  // rotation pair request, one-cycle pulse, with the stored offset
  logic                        prepare;
  logic signed [   FREQ_W-1:0] offset;
  logic                        offset_valid;

  // trial start, one-cycle pulse
  logic                        start;

  // PMD of the burst, valid from prepare to seed_valid
  logic        [PMD_TAU_W-1:0] pmd_tau;
  logic signed [  JONES_W-1:0] pmd_p1;
  logic signed [  JONES_W-1:0] pmd_p2;
  logic signed [  JONES_W-1:0] pmd_p3;
  logic                        pmd_weak;

  // full seed request, one-cycle pulse
  logic                        seed_valid;
  logic signed [  JONES_W-1:0] a_re;
  logic signed [  JONES_W-1:0] a_im;
  logic signed [  JONES_W-1:0] b_re;
  logic signed [  JONES_W-1:0] b_im;
  logic                        confident;

  // half-symbol decision, one-cycle pulse
  logic                        decided;
  logic signed [          1:0] shift;

  modport seq(
      output gain,
      output clk_phase,
      output prepare,
      output offset,
      output offset_valid,
      output start,
      output pmd_tau,
      output pmd_p1,
      output pmd_p2,
      output pmd_p3,
      output pmd_weak,
      output seed_valid,
      output a_re,
      output a_im,
      output b_re,
      output b_im,
      output confident
  );
  modport timing(input gain, input clk_phase);
  modport tap(
      input prepare,
      input offset,
      input offset_valid,
      input start,
      input pmd_tau,
      input pmd_p1,
      input pmd_p2,
      input pmd_p3,
      input pmd_weak,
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
