// =============================================================================
// osd_car_frame.sv : payload positions, pilots and beat framing
// =============================================================================

module osd_car_frame
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter  int P     = 64,
    localparam int LOG_P = $clog2(P)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // the burst control is shared, and some of its fields serve other stages
    input  osd_car_ctl_t             ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [OFF_W-1:0] sync_offset,
    output logic         [    P-1:0] pay_valid,
    output logic         [    P-1:0] pay_pilot,
    output logic                     pay_first,
    output logic                     pay_last,
    output logic                     pilot_here,
    output logic         [LOG_P-1:0] pilot_lane
);

  localparam int POS_W = CYC_W + LOG_P + 2;

  // Window position j holds payload symbol j - q0 - 32P, and q0 + 2 is the
  // sync offset.
  logic signed [POS_W-1:0] pay_base;
  logic signed [POS_W-1:0] pay_count;

  assign pay_base  = POS_W'(ctl.cycle) * POS_W'(P) - POS_W'(sync_offset)
      + POS_W'(OFF_BIAS) - POS_W'(PRE_CYCLES * P);
  assign pay_count = (POS_W'(ctl.length) - POS_W'(PRE_CYCLES)) * POS_W'(P);

  always_comb begin
    pilot_here = 1'b0;
    pilot_lane = '0;
    for (int k = 0; k < P; k++) begin
      logic signed [POS_W-1:0] index;
      index        = pay_base + POS_W'(k);
      pay_valid[k] = ctl.live && (index >= 0) && (index < pay_count);
      pay_pilot[k] = pay_valid[k] && (index[5:0] == 6'd0);
      if (pay_pilot[k] && !pilot_here) begin
        pilot_here = 1'b1;
        pilot_lane = LOG_P'(k);
      end
    end
    pay_first = ctl.live && (pay_base <= 0) && (pay_base + POS_W'(P) > 0);
    pay_last  = ctl.live && (pay_base <= pay_count - 1) && (pay_base + POS_W'(P) > pay_count - 1);
  end

endmodule
