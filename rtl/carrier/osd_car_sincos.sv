// =============================================================================
// osd_car_sincos.sv : cosine and sine of a phase from the quarter table
// =============================================================================

module osd_car_sincos
  import osd_pkg::*;
  import osd_car_pkg::*;
  import osd_car_tables_pkg::*;
(
    input  logic                      clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // bits below the table step are rounded away
    input  logic        [PHASE_W-1:0] phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [  COS_W-1:0] cosine,
    output logic signed [  COS_W-1:0] sine
);

  logic [PHASE_W-1:6] rounded;
  logic [        1:0] quarter;
  logic [        7:0] index;
  logic [  COS_W-1:0] near;
  logic [  COS_W-1:0] far;

  assign rounded = phase[PHASE_W-1:6] + (PHASE_W - 6)'(phase[5]);
  assign quarter = rounded[15:14];
  assign index   = rounded[13:6];
  assign near    = COS_W'(SIN_QUARTER[index]);
  assign far     = COS_W'(SIN_QUARTER[9'd256-{1'b0, index}]);

  always_ff @(posedge clk) begin
    case (quarter)
      2'd0: begin
        cosine <= far;
        sine   <= near;
      end
      2'd1: begin
        cosine <= -near;
        sine   <= far;
      end
      2'd2: begin
        cosine <= -far;
        sine   <= -near;
      end
      default: begin
        cosine <= near;
        sine   <= -far;
      end
    endcase
  end

endmodule
