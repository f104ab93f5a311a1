// =============================================================================
// osd_handover_if.sv : per-burst acquisition results at delay-line output
// =============================================================================

interface osd_handover_if;
  import osd_pkg::*;

  logic     valid;  // with window cycle 0 on the delay-line output bus
  osd_sb_t  sb;
  osd_acq_t acq;

  modport src(output valid, output sb, output acq);
  modport snk(input valid, input sb, input acq);
endinterface
