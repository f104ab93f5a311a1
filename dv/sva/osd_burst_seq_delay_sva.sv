// =============================================================================
// osd_burst_seq_delay_sva.sv : delay line macro controls, bound to osd_burst_seq_delay
// =============================================================================

module osd_burst_seq_delay_sva #(
    parameter int NFIELD      = 4,
    parameter int NGROUP      = 4,
    parameter int NVALID      = 10,
    parameter int ADDR_W      = 7,
    parameter int VALID_ROW_W = 3
) (
    input logic                                           clk,
    input logic                                           rst,
    input logic                                           ram_read,
    input logic                                           ram_write,
    input logic [ADDR_W-1:0]                              wr_addr,
    input logic [ADDR_W-1:0]                              rd_addr,
    input logic                                           odd,
    input logic                                           rdata_ok,
    input logic [$clog2(NVALID)-1:0]                      valid_read_sel,
    // registered controls, bound by name
    input logic [NFIELD-1:0][     NGROUP-1:0]             port_en,
    input logic [NFIELD-1:0][     NGROUP-1:0]             port_we,
    input logic [NFIELD-1:0][     NGROUP-1:0][ADDR_W-1:0] port_addr,
    input logic [NVALID-1:0]                              valid_en,
    input logic [NVALID-1:0]                              valid_we,
    input logic [NVALID-1:0][VALID_ROW_W-1:0]             valid_addr
);

  localparam int VALID_SEL_W = $clog2(NVALID);

  // Every macro must see the controls of one unregistered port: enabled for
  // a read or a write, written on writes, at the write address or else the
  // read address.
  logic              access;
  logic [ADDR_W-1:0] addr;

  assign access = ram_read || ram_write;
  assign addr   = ram_write ? wr_addr : rd_addr;

  // Read data is valid only in the cycle after its read. The delay line
  // takes it in odd cycles with rdata_ok set and nowhere else, so every macro
  // it comes from must have been read in the cycle before.
  logic read_taken;

  assign read_taken = odd && rdata_ok;

  // ---------------------------------------------------------------------------
  // Data macros
  // ---------------------------------------------------------------------------
  for (genvar f = 0; f < NFIELD; f++) begin : g_bank
    for (genvar g = 0; g < NGROUP; g++) begin : g_group
      a_data_enable :
      assert property (@(posedge clk) (port_en[f][g] && !rst) == access);
      a_data_port :
      assert property (@(posedge clk)
        access |-> port_we[f][g] == ram_write && port_addr[f][g] == addr);
      a_data_read_fresh :
      assert property (@(posedge clk) disable iff (rst)
        read_taken |-> $past(port_en[f][g] && !port_we[f][g] && !rst));
    end
  end

  // ---------------------------------------------------------------------------
  // Valid store
  // ---------------------------------------------------------------------------
  for (genvar v = 0; v < NVALID; v++) begin : g_valid
    logic selected;

    assign selected = access && addr[ADDR_W-1:VALID_ROW_W] == (ADDR_W - VALID_ROW_W)'(v);

    a_valid_enable :
    assert property (@(posedge clk) (valid_en[v] && !rst) == selected);
    a_valid_port :
    assert property (@(posedge clk)
      selected |-> valid_we[v] == ram_write && valid_addr[v] == addr[VALID_ROW_W-1:0]);
    a_valid_read_fresh :
    assert property (@(posedge clk) disable iff (rst)
      read_taken && valid_read_sel == VALID_SEL_W'(v)
      |-> $past(valid_en[v] && !valid_we[v] && !rst));
  end

endmodule
