// =============================================================================
// osd_acq_if.sv : live acquisition jobs and their results
// =============================================================================

interface osd_acq_if #(
    parameter int P = 64
);
  import osd_pkg::*;

  localparam int LANEW = $clog2(2 * P);

  // job start, asserted with the t0 cycle on the front-end output bus
  logic                        start;
  logic                        ctx;
  logic        [    LANEW-1:0] lane;  // first burst sample in the t0 cycle

  // live burst window on the front-end output bus
  logic                        live_active;
  logic        [    CYC_W-1:0] live_cycle;  // cycles since t0
  logic        [    LEN_W-1:0] live_length;
  logic        [  EPOCH_W-1:0] live_epoch;

  // clock phase result
  logic                        clk_valid;
  logic                        clk_ctx;
  logic        [  PHASE_W-1:0] clk_phase;
  logic                        clk_weak;

  // first-order PMD result
  logic                        pmd_valid;
  logic                        pmd_ctx;
  logic        [PMD_TAU_W-1:0] pmd_tau;
  logic signed [  JONES_W-1:0] pmd_p1;
  logic signed [  JONES_W-1:0] pmd_p2;
  logic signed [  JONES_W-1:0] pmd_p3;
  logic                        pmd_weak;

  // Stokes result for a preamble job
  logic                        stk_valid;
  logic                        stk_ctx;
  logic signed [  JONES_W-1:0] stk_a_re;
  logic signed [  JONES_W-1:0] stk_a_im;
  logic signed [  JONES_W-1:0] stk_b_re;
  logic signed [  JONES_W-1:0] stk_b_im;
  logic                        stk_confident;
  logic        [         15:0] stk_conf_ratio;
  logic signed [         15:0] stk_pdl;

  modport seq(
      output start,
      output ctx,
      output lane,
      output live_active,
      output live_cycle,
      output live_length,
      output live_epoch,
      input clk_valid,
      input clk_ctx,
      input clk_phase,
      input clk_weak,
      input pmd_valid,
      input pmd_ctx,
      input pmd_tau,
      input pmd_p1,
      input pmd_p2,
      input pmd_p3,
      input pmd_weak,
      input stk_valid,
      input stk_ctx,
      input stk_a_re,
      input stk_a_im,
      input stk_b_re,
      input stk_b_im,
      input stk_confident,
      input stk_conf_ratio,
      input stk_pdl
  );
  modport timing(
      input start,
      input ctx,
      input lane,
      input live_active,
      input live_cycle,
      output clk_valid,
      output clk_ctx,
      output clk_phase,
      output clk_weak,
      output pmd_valid,
      output pmd_ctx,
      output pmd_tau,
      output pmd_p1,
      output pmd_p2,
      output pmd_p3,
      output pmd_weak
  );
  modport stokes(
      input start,
      input ctx,
      input lane,
      input live_active,
      input live_cycle,
      input live_length,
      input live_epoch,
      output stk_valid,
      output stk_ctx,
      output stk_a_re,
      output stk_a_im,
      output stk_b_re,
      output stk_b_im,
      output stk_confident,
      output stk_conf_ratio,
      output stk_pdl
  );
endinterface
