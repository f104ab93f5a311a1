// =============================================================================
// osd_stokes_tree.sv : pipelined adder tree across lanes
// =============================================================================

module osd_stokes_tree #(
    parameter int N = 32,
    parameter int W = 16,
    localparam int LEVELS = $clog2(N),
    localparam int OW = W + LEVELS
) (
    input  logic                        clk,
    input  logic        [ N-1:0][W-1:0] lanes,
    output logic signed [OW-1:0]        sum
);

  // ---------------------------------------------------------------------------
  // Levels, registered after every second one and after the last
  // ---------------------------------------------------------------------------
  // N must be a power of two. Level l holds N >> l partial sums.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int WIDTH = N >> l;
    logic signed [OW-1:0] node[WIDTH];

    if (l == 0) begin : g_input
      always_comb begin
        for (int k = 0; k < WIDTH; k++) begin
          node[k] = OW'($signed(lanes[k]));
        end
      end
    end else if ((l % 2 == 0) || (l == LEVELS)) begin : g_reg
      always_ff @(posedge clk) begin
        for (int k = 0; k < WIDTH; k++) begin
          node[k] <= g_level[l-1].node[2*k] + g_level[l-1].node[2*k+1];
        end
      end
    end else begin : g_comb
      always_comb begin
        for (int k = 0; k < WIDTH; k++) begin
          node[k] = g_level[l-1].node[2*k] + g_level[l-1].node[2*k+1];
        end
      end
    end
  end

  assign sum = g_level[LEVELS].node[0];

endmodule
