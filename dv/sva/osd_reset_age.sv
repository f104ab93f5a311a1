// =============================================================================
// osd_reset_age.sv : cycles since reset, for the checkers
// =============================================================================

// In the n-th cycle after a reset age holds n - 1, so $past(x, d) samples x
// after the reset exactly when age >= d.
module osd_reset_age #(
    parameter int AGE_W = 8
) (
    input  logic             clk,
    input  logic             rst,
    output logic [AGE_W-1:0] age
);

  always_ff @(posedge clk) begin
    if (rst) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + AGE_W'(1);
    end
  end

endmodule
