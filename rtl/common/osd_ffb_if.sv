// =============================================================================
// osd_ffb_if.sv : residual frequency feedback from carrier to NCO
// =============================================================================

interface osd_ffb_if;
  import osd_pkg::*;

  logic                      valid;
  logic        [EPOCH_W-1:0] epoch;
  logic signed [ FREQ_W-1:0] delta;

  modport src(output valid, output epoch, output delta);
  modport snk(input valid, input epoch, input delta);
endinterface
