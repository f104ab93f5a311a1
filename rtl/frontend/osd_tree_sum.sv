// =============================================================================
// osd_tree_sum.sv : pipelined signed adder tree
// =============================================================================

module osd_tree_sum #(
    parameter int N  = 16,
    parameter int IW = 16,
    parameter int OW = IW + $clog2(N)
) (
    input  logic                         clk,
    input  logic        [ N-1:0][IW-1:0] terms,
    output logic signed [OW-1:0]         sum
);

  // A register follows every second level. With an odd level count the last
  // level is left combinational, so the caller can merge it with one adder of
  // its own (typically an accumulator) in its next register stage.
  localparam int LEVELS = $clog2(N);
  localparam int NP = 1 << LEVELS;

  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    logic signed [OW-1:0] node[NP >> l];

    if (l == 0) begin : g_leaf
      for (genvar i = 0; i < NP; i++) begin : g_term
        if (i < N) begin : g_used
          assign node[i] = OW'($signed(terms[i]));
        end else begin : g_pad
          assign node[i] = '0;
        end
      end
    end else if (l % 2 == 0) begin : g_reg
      for (genvar i = 0; i < (NP >> l); i++) begin : g_add
        always_ff @(posedge clk) begin
          node[i] <= g_level[l-1].node[2*i] + g_level[l-1].node[2*i+1];
        end
      end
    end else begin : g_comb
      for (genvar i = 0; i < (NP >> l); i++) begin : g_add
        assign node[i] = g_level[l-1].node[2*i] + g_level[l-1].node[2*i+1];
      end
    end
  end

  assign sum = g_level[LEVELS].node[0];

  if (LEVELS < 2) begin : g_no_reg
    logic unused_clk;
    assign unused_clk = clk;
  end

endmodule
