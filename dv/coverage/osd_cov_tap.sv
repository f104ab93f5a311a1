// =============================================================================
// osd_cov_tap.sv : half-symbol trial and re-seed cover points
// =============================================================================

module osd_cov_tap
  import osd_pkg::*;
(
    input logic              clk,
    input logic              rst,
    input logic              decided,
    input logic signed [1:0] shift,
    input logic signed [1:0] candidate,
    input logic              trial_confident,
    input logic              trial_seed,
    input logic              chk_current,
    input logic              chk_singular,
    input logic              chk_diverge,
    input logic              reseed_enable,
    input logic              holding,
    input logic              trigger,
    input logic              match_abort,
    input logic              match_busy,
    input logic              reseed_load,
    input logic              dc_valid,
    input logic              dd_mode,
    input logic              burst_qam,
    input logic              rde_stop,
    input logic              in_payload
);

  // ---------------------------------------------------------------------------
  // Trial outcomes, shift 0 or h for either sign of h
  // ---------------------------------------------------------------------------
  covergroup cg_trial @(posedge clk iff (decided && !rst));
    cp_candidate: coverpoint candidate {bins minus = {-2'sd1}; bins plus = {2'sd1};}
    cp_outcome: coverpoint (shift != 2'sd0) {bins zero = {1'b0}; bins half = {1'b1};}
    x_trial: cross cp_candidate, cp_outcome;
  endgroup

  cg_trial u_trial = new;

  c_trial_unconfident :
  cover property (@(posedge clk) disable iff (rst) trial_seed && !trial_confident);

  // ---------------------------------------------------------------------------
  // Re-seed phases
  // ---------------------------------------------------------------------------
  // loop phase when the check asks for a re-seed
  covergroup cg_reseed @(posedge clk iff (trigger && !rst));
    cp_cause: coverpoint {
      chk_singular, chk_diverge
    } {
      bins singular = {2'b10}; bins diverge = {2'b01};
    }
    cp_phase: coverpoint {
      burst_qam, dd_mode, rde_stop
    } {
      bins qpsk_cma = {3'b000};
      bins qpsk_dd = {3'b010, 3'b011};
      bins qam16_rde = {3'b100};
      bins qam16_dd = {3'b110, 3'b111};
    }
    cp_stored: coverpoint dc_valid {bins none = {1'b0}; bins healthy = {1'b1};}
  endgroup

  cg_reseed u_reseed = new;

  c_reseed_held_off :
  cover property (@(posedge clk) disable iff (rst)
    chk_current && (chk_singular || chk_diverge) && reseed_enable && holding);

  c_reseed_disabled :
  cover property (@(posedge clk) disable iff (rst)
    chk_current && (chk_singular || chk_diverge) && !reseed_enable);

  c_reseed_aborted :
  cover property (@(posedge clk) disable iff (rst) match_busy && match_abort);

  c_reseed_load_preamble :
  cover property (@(posedge clk) disable iff (rst) reseed_load && !in_payload);

  c_reseed_load_payload :
  cover property (@(posedge clk) disable iff (rst) reseed_load && in_payload);

endmodule

bind osd_tap_update osd_cov_tap u_cov_tap (
    .clk            (clk),
    .rst            (rst),
    .decided        (trial.decided),
    .shift          (trial.shift),
    .candidate      (u_half.u_trial.step_q),
    .trial_confident(trial.confident),
    .trial_seed     (trial.seed_valid),
    .chk_current    (chk_current),
    .chk_singular   (chk_singular),
    .chk_diverge    (chk_diverge),
    .reseed_enable  (cfg.cfg.reseed_enable),
    .holding        (hold_q != '0),
    .trigger        (trigger),
    .match_abort    (abort),
    .match_busy     (match_busy),
    .reseed_load    (reseed_load),
    .dc_valid       (dc_valid_q),
    .dd_mode        (dd_mode_q),
    .burst_qam      (burst_qam_q),
    .rde_stop       (rde_stop_q),
    .in_payload     (u_dd16_bound.reseed_cycle >= CYC_W'(T_PAYLOAD))
);
