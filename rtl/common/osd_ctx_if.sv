// =============================================================================
// osd_ctx_if.sv : register access to the ONU context table
// =============================================================================

interface osd_ctx_if;
  import osd_pkg::*;

  logic             req;  // held until ack
  logic             we;
  logic [ONU_W-1:0] index;
  logic             word;  // 0 gain and clock phase, 1 frequency and valid
  logic [     31:0] wdata;
  logic [      3:0] strb;  // byte strobes of a write
  logic             ack;  // one cycle
  logic [     31:0] rdata;  // with ack

  modport reg_side(
      output req,
      output we,
      output index,
      output word,
      output wdata,
      output strb,
      input ack,
      input rdata
  );
  modport seq(
      input req,
      input we,
      input index,
      input word,
      input wdata,
      input strb,
      output ack,
      output rdata
  );
endinterface
