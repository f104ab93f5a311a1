// =============================================================================
// osd_tap_regress_bank.sv : one column bank of the regression store
// =============================================================================

module osd_tap_regress_bank #(
    parameter int WIDTH = 576
) (
    input  logic             clk,
    input  logic             we,
    input  logic [      5:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             rd_dd,
    input  logic [      5:0] rd_dd_addr,
    input  logic             rd_eq,
    input  logic [      5:0] rd_eq_addr,
    output logic [WIDTH-1:0] rdata
);

  // The read request of an error token arrives late in its cycle. Each bank
  // selects its own read address, so that the select drives the macros of
  // one bank and not those of the whole store.
  logic       re;
  logic [5:0] raddr;

  assign re    = rd_dd || rd_eq;
  assign raddr = rd_dd ? rd_dd_addr : rd_eq_addr;

  osd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(64)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

endmodule
