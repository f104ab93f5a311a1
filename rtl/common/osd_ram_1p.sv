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
  input  logic [WIDTH-1:0]         wdata,
  output logic [WIDTH-1:0]         rdata
);

  // Behavioural model of a one-port macro without write mask. Read data
  // appears the cycle after a read and holds until the next read, and a write
  // leaves the read data unchanged, as on the macros.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
