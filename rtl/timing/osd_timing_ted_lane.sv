// =============================================================================
// osd_timing_ted_lane.sv : Gardner detector term of one symbol
// =============================================================================

module osd_timing_ted_lane
  import osd_pkg::*;
#(
    parameter bit WRAP = 1'b0
) (
    input  logic             clk,
    input  logic [SMP_W-1:0] early,
    input  logic [SMP_W-1:0] mid,
    input  logic [SMP_W-1:0] late,
    output logic [2*SMP_W:0] term
);

  localparam int DIFF_W = SMP_W + 1;

  // ---------------------------------------------------------------------------
  // Samples of the previous cycle
  // ---------------------------------------------------------------------------
  logic [SMP_W-1:0] prev_early;
  logic [SMP_W-1:0] prev_mid;
  logic [SMP_W-1:0] late_sample;

  always_ff @(posedge clk) begin
    prev_early <= early;
    prev_mid   <= mid;
  end

  // The late sample of a wrapping symbol is output 0 of the current cycle and
  // is taken without the register.
  if (WRAP) begin : g_wrap
    assign late_sample = late;
  end else begin : g_inside
    logic [SMP_W-1:0] prev_late;

    always_ff @(posedge clk) begin
      prev_late <= late;
    end

    assign late_sample = prev_late;
  end

  // ---------------------------------------------------------------------------
  // Swing and product
  // ---------------------------------------------------------------------------
  logic [DIFF_W-1:0] swing;
  logic [ SMP_W-1:0] middle;

  always_ff @(posedge clk) begin
    swing  <= DIFF_W'($signed(late_sample)) - DIFF_W'($signed(prev_early));
    middle <= prev_mid;
  end

  always_ff @(posedge clk) begin
    term <= $signed(middle) * $signed(swing);
  end

endmodule
