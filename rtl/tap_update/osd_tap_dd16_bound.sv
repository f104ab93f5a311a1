// =============================================================================
// osd_tap_dd16_bound.sv : first DP-16QAM error cycle after a re-seed
// =============================================================================

module osd_tap_dd16_bound (
    input  logic                      clk,
    input  logic                      rst,
    input  logic                      eq_burst,
    input  logic [osd_pkg::CYC_W-1:0] eq_cycle,
    input  logic                      reseed_pulse,
    input  logic                      handover_load,
    output logic [  osd_pkg::CYC_W:0] base
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Decision-directed start after a re-seed
  // ---------------------------------------------------------------------------
  // The bound includes the equalizer cycle seen while taps.load shows the
  // re-seed, so it is registered one cycle after that load. No error of the
  // new epoch reaches the port in that cycle, so the old bound is never used.
  logic [CYC_W-1:0] eq_last_q;
  logic [CYC_W-1:0] reseed_cycle;

  assign reseed_cycle = eq_burst ? eq_cycle : eq_last_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      eq_last_q <= '0;
      base      <= (CYC_W + 1)'(T_PAYLOAD);
    end else begin
      if (eq_burst) begin
        eq_last_q <= eq_cycle;
      end

      if (reseed_pulse) begin
        base <= (reseed_cycle < CYC_W'(T_PAYLOAD)) ? (CYC_W + 1)'(T_PAYLOAD)
                                                    : (CYC_W + 1)'(reseed_cycle);
      end

      if (handover_load) begin
        eq_last_q <= '0;
        base      <= (CYC_W + 1)'(T_PAYLOAD);
      end
    end
  end

endmodule
