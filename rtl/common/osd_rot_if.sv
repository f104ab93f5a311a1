// =============================================================================
// osd_rot_if.sv : NCO phase travelling with the derotated stream
// =============================================================================

interface osd_rot_if;
  import osd_pkg::*;

  logic                      step_valid;  // estimate applied from this cycle
  logic        [PHASE_W-1:0] phase;  // phase removed from lane 0
  logic signed [ FREQ_W-1:0] freq;  // phase step per symbol

  modport src(output step_valid, output phase, output freq);
  modport snk(input step_valid, input phase, input freq);
endinterface
