// =============================================================================
// osd_tap_if.sv : butterfly taps from tap update to equalizer
// =============================================================================

interface osd_tap_if;
  import osd_pkg::*;

  // filter index 0 xx, 1 xy, 2 yx, 3 yy (output from input)
  logic                                     load;
  logic [  NFILT-1:0][NTAPS-1:0][TAP_W-1:0] re;
  logic [  NFILT-1:0][NTAPS-1:0][TAP_W-1:0] im;
  logic [EPOCH_W-1:0]                       epoch;

  modport src(output load, output re, output im, output epoch);
  modport snk(input load, input re, input im, input epoch);
endinterface
