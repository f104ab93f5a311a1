// =============================================================================
// osd_ram_1p.sv : one-port RAM wrapper
// =============================================================================

module osd_ram_1p #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // The layout build defines OSD_RAM_MACROS, and every array over 4,096 bits
  // then goes to the cheapest tiling of fakeram macros by library area. Ties
  // keep the earlier entry, so wide shallow arrays avoid a row multiplexer.
  localparam int NKIND = 5;

  localparam int KIND_DEPTH[NKIND] = '{256, 128, 64, 256, 2048};
  localparam int KIND_WIDTH[NKIND] = '{32, 64, 256, 256, 39};
  localparam int KIND_AREA[NKIND] = '{343985, 343985, 1517411, 2751883, 3353857};

  function automatic int best_kind();
    int     best;
    int     tiles;
    longint best_area;
    longint area;
    best      = 0;
    best_area = 0;
    for (int k = 0; k < NKIND; k++) begin
      tiles = ((DEPTH + KIND_DEPTH[k] - 1) / KIND_DEPTH[k])
            * ((WIDTH + KIND_WIDTH[k] - 1) / KIND_WIDTH[k]);
      area = longint'(tiles) * longint'(KIND_AREA[k]);
      if (k == 0 || area < best_area) begin
        best      = k;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef OSD_RAM_MACROS
  localparam int FLOP_MAX = 4096;
  localparam bit MAPPED = WIDTH * DEPTH > FLOP_MAX;
`else
  localparam bit MAPPED = 1'b0;
`endif

  // Read data is valid only in the cycle after a read, because a macro can
  // change it in any other cycle. Callers register what they need later.
  if (!MAPPED) begin : g_flops

    // behavioural model of a one-port macro without write mask
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macro

    // -------------------------------------------------------------------------
    // Tiling
    // -------------------------------------------------------------------------
    localparam int KIND = best_kind();
    localparam int M_DEPTH = KIND_DEPTH[KIND];
    localparam int M_WIDTH = KIND_WIDTH[KIND];
    localparam int M_ADDR = $clog2(M_DEPTH);
    localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_W = COLS * M_WIDTH;

    logic [M_ADDR-1:0]             tile_addr;
    logic [ ROW_W-1:0]             row;
    logic [ ROW_W-1:0]             read_row;
    logic [FULL_W-1:0]             full_wdata;
    logic [  ROWS-1:0][FULL_W-1:0] row_rdata;

    if (ROWS > 1) begin : g_rows
      assign tile_addr = addr[M_ADDR-1:0];
      assign row       = ROW_W'(addr >> M_ADDR);
    end else begin : g_row
      assign tile_addr = M_ADDR'(addr);
      assign row       = '0;
    end

    assign full_wdata = FULL_W'(wdata);

    // row of the read, selects the output
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // Padding columns past WIDTH are written with zeros and never read.
    logic [FULL_W-1:0] full_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign full_rdata = row_rdata[read_row];
    assign rdata      = full_rdata[WIDTH-1:0];

    // -------------------------------------------------------------------------
    // Macros
    // -------------------------------------------------------------------------
    for (genvar r = 0; r < ROWS; r++) begin : g_row_tiles
      logic row_en;

      assign row_en = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col_tiles
        logic [M_WIDTH-1:0] tile_wdata;
        logic [M_WIDTH-1:0] tile_rdata;

        assign tile_wdata                       = full_wdata[c*M_WIDTH+:M_WIDTH];
        assign row_rdata[r][c*M_WIDTH+:M_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

  end

endmodule
