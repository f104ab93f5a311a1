// =============================================================================
// osd_axis_if.sv : AXI4-Stream channel
// =============================================================================

interface osd_axis_if #(
    parameter int DW = 64,
    parameter int UW = 1
);
  logic          tvalid;
  logic          tready;
  logic [DW-1:0] tdata;
  logic [UW-1:0] tuser;
  logic          tlast;

  modport tx(output tvalid, input tready, output tdata, output tuser, output tlast);
  modport rx(input tvalid, output tready, input tdata, input tuser, input tlast);
endinterface
