// =============================================================================
// osd_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module osd_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // The layout build defines OSD_RAM_MACROS, and every array over 4,096 bits
  // then goes to the cheapest tiling of fakeregfile macros by library area.
  localparam int NKIND = 2;

  localparam int KIND_DEPTH[NKIND] = '{64, 128};
  localparam int KIND_WIDTH[NKIND] = '{64, 64};
  localparam int KIND_AREA[NKIND] = '{229324, 275188};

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
  // change it in any other cycle. Callers register what they need later. A
  // read of the address written in the same cycle returns the old word, so
  // callers that need the new one must forward it themselves.
  if (!MAPPED) begin : g_flops

    // behavioural model of a register-file macro without write mask
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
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

    logic [M_ADDR-1:0]             tile_waddr;
    logic [M_ADDR-1:0]             tile_raddr;
    logic [ ROW_W-1:0]             write_row;
    logic [ ROW_W-1:0]             row;
    logic [ ROW_W-1:0]             read_row;
    logic [FULL_W-1:0]             full_wdata;
    logic [  ROWS-1:0][FULL_W-1:0] row_rdata;

    if (ROWS > 1) begin : g_rows
      assign tile_waddr = waddr[M_ADDR-1:0];
      assign tile_raddr = raddr[M_ADDR-1:0];
      assign write_row  = ROW_W'(waddr >> M_ADDR);
      assign row        = ROW_W'(raddr >> M_ADDR);
    end else begin : g_row
      assign tile_waddr = M_ADDR'(waddr);
      assign tile_raddr = M_ADDR'(raddr);
      assign write_row  = '0;
      assign row        = '0;
    end

    assign full_wdata = FULL_W'(wdata);

    // row of the read, selects the output
    always_ff @(posedge clk) begin
      if (re) begin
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
    // The write mask is tied high because every write covers the whole word.
    for (genvar r = 0; r < ROWS; r++) begin : g_row_tiles
      logic row_we;
      logic row_re;

      assign row_we = we && (write_row == ROW_W'(r));
      assign row_re = re && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col_tiles
        logic [M_WIDTH-1:0] tile_wdata;
        logic [M_WIDTH-1:0] tile_rdata;

        assign tile_wdata                       = full_wdata[c*M_WIDTH+:M_WIDTH];
        assign row_rdata[r][c*M_WIDTH+:M_WIDTH] = tile_rdata;

        if (KIND == 0) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ({M_WIDTH{1'b1}}),
              .rdata_out(tile_rdata)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ({M_WIDTH{1'b1}}),
              .rdata_out(tile_rdata)
          );
        end
      end
    end

  end

endmodule
