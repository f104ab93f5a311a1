// =============================================================================
// osd_stokes_sva.sv : bound checker for the Stokes estimator
// =============================================================================

// P is kept so the checker binds with the parameter list of its unit
/* verilator lint_off UNUSEDPARAM */
module osd_stokes_sva #(
    parameter int P = 64
) (
    input logic                               clk,
    input logic                               rst,
    input logic                               acq_start,
    input logic                               acq_ctx,
    input logic                               stk_valid,
    input logic                               stk_ctx,
    input logic signed [osd_pkg::JONES_W-1:0] stk_a_re,
    input logic signed [osd_pkg::JONES_W-1:0] stk_a_im,
    input logic signed [osd_pkg::JONES_W-1:0] stk_b_re,
    input logic signed [osd_pkg::JONES_W-1:0] stk_b_im,
    input logic                               stk_confident,
    input logic                               reseed_valid,
    input logic                               reseed_confident,
    input logic signed [osd_pkg::JONES_W-1:0] reseed_a_re,
    input logic signed [osd_pkg::JONES_W-1:0] reseed_a_im,
    input logic signed [osd_pkg::JONES_W-1:0] reseed_b_re,
    input logic signed [osd_pkg::JONES_W-1:0] reseed_b_im,
    input logic                               solver_in_valid,
    input logic                               solver_in_kind,
    input logic                               solver_a_start,
    input logic                               solver_a_busy,
    input logic                               solver_a_done,
    input logic                               solver_b_busy,
    input logic                               solver_drop
);
  /* verilator lint_on UNUSEDPARAM */
  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------
  // acq_start comes with t0 + T_JOB_START and the result is due by
  // t0 + T_STK_DONE. The solver takes a preamble job into its first engine two
  // cycles after the moments close, and each engine is held for at most
  // SOLVER_II cycles.
  localparam int DELIVERY_MAX = T_STK_DONE - T_JOB_START;
  localparam int SOLVER_II = 76;
  localparam int AGE_W = 8;
  localparam int UNIT_SQ = 1 << (2 * JONES_FRAC);
  localparam int DET_TOL = 8 << JONES_FRAC;

  // ---------------------------------------------------------------------------
  // Pending preamble jobs per context
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0] pending;
  logic [AGE_W-1:0] age[NCTX];

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
      for (int c = 0; c < NCTX; c++) begin
        age[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NCTX; c++) begin
        if (acq_start && acq_ctx == 1'(c)) begin
          pending[c] <= 1'b1;
          age[c]     <= AGE_W'(1);
        end else if (stk_valid && stk_ctx == 1'(c)) begin
          pending[c] <= 1'b0;
        end else if (pending[c] && age[c] != '1) begin
          age[c] <= age[c] + AGE_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delivery
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_delivery_bound :
    assert property (@(posedge clk) disable iff (rst) pending[c] |-> age[c] <= AGE_W'(DELIVERY_MAX))
    else $error("Stokes result of context %0d later than t0 + %0d", c, T_STK_DONE);

    a_context_free :
    assert property (@(posedge clk) disable iff (rst) acq_start && acq_ctx == 1'(c) |-> !pending[c])
    else $error("context %0d restarted before its Stokes result", c);
  end

  a_result_expected :
  assert property (@(posedge clk) disable iff (rst) stk_valid |-> pending[stk_ctx])
  else $error("Stokes result without a pending preamble job");

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------
  function automatic int energy(logic signed [JONES_W-1:0] a_re, logic signed [JONES_W-1:0] a_im,
                                logic signed [JONES_W-1:0] b_re, logic signed [JONES_W-1:0] b_im);
    return int'(a_re) * int'(a_re) + int'(a_im) * int'(a_im) + int'(b_re) * int'(b_re)
           + int'(b_im) * int'(b_im);
  endfunction

  a_seed_unitary :
  assert property (@(posedge clk) disable iff (rst) stk_valid |-> (energy(
      stk_a_re, stk_a_im, stk_b_re, stk_b_im
  ) <= UNIT_SQ + DET_TOL) && (energy(
      stk_a_re, stk_a_im, stk_b_re, stk_b_im
  ) >= UNIT_SQ - DET_TOL))
  else $error("seed |a|^2 + |b|^2 off by more than 8 LSB");

  a_low_confidence_identity :
  assert property (@(posedge clk) disable iff (rst)
    stk_valid && !stk_confident |-> stk_a_re == JONES_W'(1 << JONES_FRAC)
                                            && stk_a_im == '0 && stk_b_re == '0
                                            && stk_b_im == '0)
  else $error("low-confidence Stokes result is not the identity");

  a_reseed_unitary :
  assert property (@(posedge clk) disable iff (rst) reseed_valid |-> (energy(
      reseed_a_re, reseed_a_im, reseed_b_re, reseed_b_im
  ) <= UNIT_SQ + DET_TOL) && (energy(
      reseed_a_re, reseed_a_im, reseed_b_re, reseed_b_im
  ) >= UNIT_SQ - DET_TOL))
  else $error("payload seed |a|^2 + |b|^2 off by more than 8 LSB");

  // ---------------------------------------------------------------------------
  // Solver occupancy and preemption
  // ---------------------------------------------------------------------------
  logic [AGE_W-1:0] engine_age;

  always_ff @(posedge clk) begin
    if (rst || !solver_a_busy) begin
      engine_age <= '0;
    end else if (engine_age != '1) begin
      engine_age <= engine_age + AGE_W'(1);
    end
  end

  a_solver_interval :
  assert property (@(posedge clk) disable iff (rst) engine_age < AGE_W'(SOLVER_II))
  else $error("first solver engine held longer than %0d cycles", SOLVER_II);

  a_preamble_starts :
  assert property (@(posedge clk) disable iff (rst)
    solver_in_valid && !solver_in_kind |-> ##2 solver_a_start)
  else $error("preamble job did not enter the solver within two cycles");

  a_second_engine_free :
  assert property (@(posedge clk) disable iff (rst) solver_a_done |-> !solver_b_busy)
  else $error("second solver engine busy at handover");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_preempted :
  cover property (@(posedge clk) disable iff (rst) solver_drop);

  c_reseed_confident :
  cover property (@(posedge clk) disable iff (rst) reseed_valid && reseed_confident);

  c_low_confidence :
  cover property (@(posedge clk) disable iff (rst) stk_valid && !stk_confident);

endmodule
