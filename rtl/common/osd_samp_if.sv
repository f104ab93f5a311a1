// =============================================================================
// osd_samp_if.sv : half-symbol sample stream, both polarizations
// =============================================================================

interface osd_samp_if #(
    parameter int P = 64,
    parameter int W = osd_pkg::FE_W
);
  import osd_pkg::*;

  localparam int NS = 2 * P;

  logic                    valid;
  logic    [NS-1:0][W-1:0] x_re;
  logic    [NS-1:0][W-1:0] x_im;
  logic    [NS-1:0][W-1:0] y_re;
  logic    [NS-1:0][W-1:0] y_im;
  osd_sb_t                 sb;

  modport src(output valid, output x_re, output x_im, output y_re, output y_im, output sb);
  modport snk(input valid, input x_re, input x_im, input y_re, input y_im, input sb);
endinterface
