// =============================================================================
// osd_car_tree.sv : pipelined signed adder tree, two levels a stage
// =============================================================================

module osd_car_tree #(
    parameter int N     = 8,
    parameter int WIDTH = 12,
    parameter int SUM_W = 16
) (
    input  logic                               clk,
    input  logic        [    N-1:0][WIDTH-1:0] din,
    output logic signed [SUM_W-1:0]            sum
);

  localparam int LEVELS = $clog2(N);
  localparam int SPAN = 2 ** LEVELS;

  // level 0, padded to a power of two
  logic signed [SUM_W-1:0] leaf[SPAN];

  for (genvar i = 0; i < SPAN; i++) begin : g_leaf
    if (i < N) begin : g_in
      assign leaf[i] = SUM_W'($signed(din[i]));
    end else begin : g_pad
      assign leaf[i] = '0;
    end
  end

  if (LEVELS == 0) begin : g_single
    always_ff @(posedge clk) begin
      sum <= leaf[0];
    end
  end else begin : g_tree
    for (genvar l = 1; l <= LEVELS; l++) begin : g_level
      localparam int WIDE = SPAN >> l;
      localparam bit REG = (l % 2 == 0) || (l == LEVELS);
      logic signed [SUM_W-1:0] node[WIDE];

      for (genvar i = 0; i < WIDE; i++) begin : g_node
        logic signed [SUM_W-1:0] left;
        logic signed [SUM_W-1:0] right;

        if (l == 1) begin : g_from_leaf
          assign left  = leaf[2*i];
          assign right = leaf[2*i+1];
        end else begin : g_from_level
          assign left  = g_level[l-1].node[2*i];
          assign right = g_level[l-1].node[2*i+1];
        end

        if (REG) begin : g_reg
          always_ff @(posedge clk) begin
            node[i] <= left + right;
          end
        end else begin : g_comb
          assign node[i] = left + right;
        end
      end
    end

    assign sum = g_tree.g_level[LEVELS].node[0];
  end

endmodule
