// =============================================================================
// osd_stokes_div.sv : iterative U0.16 ratio of two unsigned values
// =============================================================================

module osd_stokes_div #(
    parameter int W = 20
) (
    input  logic         clk,
    input  logic         rst,
    input  logic         start,
    input  logic [W-1:0] num,
    input  logic [W-1:0] den,
    output logic         done,
    output logic [ 15:0] ratio
);

  // ---------------------------------------------------------------------------
  // Restoring division, two quotient bits per cycle
  // ---------------------------------------------------------------------------
  localparam int QBITS = 16;
  localparam int STEPS = QBITS / 2;
  localparam int STEP_W = $clog2(STEPS + 1);

  logic [STEP_W-1:0] count;
  logic              active;
  logic              saturate;
  // The remainder stays below the divisor, so W bits hold it.
  logic [     W-1:0] remainder;
  logic [     W-1:0] divisor;
  logic [ QBITS-1:0] quotient;
  logic [W-1:0] rem_1, rem_2;
  logic [W:0] trial_1, trial_2;
  logic bit_1, bit_2;

  always_comb begin
    trial_1 = {remainder, 1'b0} - {1'b0, divisor};
    bit_1   = !trial_1[W];
    rem_1   = bit_1 ? trial_1[W-1:0] : {remainder[W-2:0], 1'b0};
    trial_2 = {rem_1, 1'b0} - {1'b0, divisor};
    bit_2   = !trial_2[W];
    rem_2   = bit_2 ? trial_2[W-1:0] : {rem_1[W-2:0], 1'b0};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      active <= 1'b0;
      done   <= 1'b0;
      count  <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        active <= 1'b1;
        count  <= '0;
      end else if (active) begin
        count <= count + STEP_W'(1);
        if (count == STEP_W'(STEPS - 1)) begin
          active <= 1'b0;
          done   <= 1'b1;
        end
      end
    end
  end

  // A ratio of one or more, or a zero divisor, reads as full scale.
  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= num;
      divisor   <= den;
      saturate  <= (num >= den);
      quotient  <= '0;
    end else if (active) begin
      remainder <= rem_2;
      quotient  <= {quotient[QBITS-3:0], bit_1, bit_2};
    end
  end

  assign ratio = saturate ? '1 : quotient;

endmodule
