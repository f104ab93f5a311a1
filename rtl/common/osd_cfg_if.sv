// =============================================================================
// osd_cfg_if.sv : control register values
// =============================================================================

interface osd_cfg_if;
  import osd_pkg::*;

  osd_cfg_t cfg;

  modport reg_side(output cfg);
  modport unit(input cfg);
endinterface
