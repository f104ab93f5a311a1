// =============================================================================
// osd_trial_watch.sv : open trial and its age, for the trial checkers
// =============================================================================

module osd_trial_watch #(
    parameter int AGE_W = 6
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             start,
    input  logic             decided,
    output logic             open,
    output logic [AGE_W-1:0] age
);

  always_ff @(posedge clk) begin
    if (rst) begin
      open <= 1'b0;
      age  <= '0;
    end else begin
      if (age != '1) begin
        age <= age + AGE_W'(1);
      end
      if (start) begin
        open <= 1'b1;
        age  <= '0;
      end else if (decided) begin
        open <= 1'b0;
      end
    end
  end

endmodule
