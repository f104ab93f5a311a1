// =============================================================================
// osd_dem_if.sv : recovered symbols with framing, carrier to demapper
// =============================================================================

interface osd_dem_if #(
    parameter int P = 64
);
  import osd_pkg::*;

  logic                       valid;
  logic    [P-1:0][SYM_W-1:0] x_re;
  logic    [P-1:0][SYM_W-1:0] x_im;
  logic    [P-1:0][SYM_W-1:0] y_re;
  logic    [P-1:0][SYM_W-1:0] y_im;
  logic    [P-1:0]            sym_valid;  // payload symbol
  logic    [P-1:0]            pilot;
  logic                       beat_first;  // carries payload symbol 0
  logic                       beat_last;  // carries the last payload symbol
  logic                       zero;  // deliver zero LLRs
  logic    [ 15:0]            llr_scale;  // U8.8
  osd_sb_t                    sb;

  modport src(
      output valid,
      output x_re,
      output x_im,
      output y_re,
      output y_im,
      output sym_valid,
      output pilot,
      output beat_first,
      output beat_last,
      output zero,
      output llr_scale,
      output sb
  );
  modport snk(
      input valid,
      input x_re,
      input x_im,
      input y_re,
      input y_im,
      input sym_valid,
      input pilot,
      input beat_first,
      input beat_last,
      input zero,
      input llr_scale,
      input sb
  );
endinterface
