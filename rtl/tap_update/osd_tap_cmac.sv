// =============================================================================
// osd_tap_cmac.sv : 2 x 2 complex products x1 y1 + x2 y2
// =============================================================================

module osd_tap_cmac (
    input  logic                              clk,
    input  logic signed [1:0][1:0][1:0][15:0] x1,
    input  logic signed [1:0][1:0][1:0][15:0] y1,
    input  logic signed [1:0][1:0][1:0][15:0] x2,
    input  logic signed [1:0][1:0][1:0][15:0] y2,
    output logic signed [1:0][1:0][1:0][33:0] sum
);

  import osd_tap_arith_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int PR_W = 32;
  localparam int CX_W = PR_W + 1;
  localparam int SUM_W = PR_W + 2;

  typedef logic signed [PR_W-1:0] pr_t;
  typedef logic signed [CX_W-1:0] cx_t;

  // ---------------------------------------------------------------------------
  // Element products, then complex parts
  // ---------------------------------------------------------------------------
  pr_t [1:0][1:0][7:0] prod_q;
  cx_t [1:0][1:0][1:0] first_q;  // [r][c][re, im]
  cx_t [1:0][1:0][1:0] second_q;

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 2; c++) begin
        prod_q[r][c][0] <= mul16(x1[r][c][0], y1[r][c][0]);
        prod_q[r][c][1] <= mul16(x1[r][c][1], y1[r][c][1]);
        prod_q[r][c][2] <= mul16(x1[r][c][0], y1[r][c][1]);
        prod_q[r][c][3] <= mul16(x1[r][c][1], y1[r][c][0]);
        prod_q[r][c][4] <= mul16(x2[r][c][0], y2[r][c][0]);
        prod_q[r][c][5] <= mul16(x2[r][c][1], y2[r][c][1]);
        prod_q[r][c][6] <= mul16(x2[r][c][0], y2[r][c][1]);
        prod_q[r][c][7] <= mul16(x2[r][c][1], y2[r][c][0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 2; c++) begin
        first_q[r][c][0]  <= CX_W'(prod_q[r][c][0]) - CX_W'(prod_q[r][c][1]);
        first_q[r][c][1]  <= CX_W'(prod_q[r][c][2]) + CX_W'(prod_q[r][c][3]);
        second_q[r][c][0] <= CX_W'(prod_q[r][c][4]) - CX_W'(prod_q[r][c][5]);
        second_q[r][c][1] <= CX_W'(prod_q[r][c][6]) + CX_W'(prod_q[r][c][7]);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 2; c++) begin
        for (int part = 0; part < 2; part++) begin
          sum[r][c][part] = SUM_W'(first_q[r][c][part]) + SUM_W'(second_q[r][c][part]);
        end
      end
    end
  end

endmodule
