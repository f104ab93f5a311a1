// =============================================================================
// osd_wb_if.sv : ONU context write-back at burst end
// =============================================================================

interface osd_wb_if;
  import osd_pkg::*;

  logic                 valid;
  logic     [ONU_W-1:0] onu;
  logic     [      2:0] mask;  // bit 0 gain, 1 clock phase, 2 frequency
  osd_ctx_t             ctx;

  modport src(output valid, output onu, output mask, output ctx);
  modport snk(input valid, input onu, input mask, input ctx);
endinterface
