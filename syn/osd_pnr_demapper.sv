// =============================================================================
// osd_pnr_demapper.sv : demapper with flat ports for layout
// =============================================================================

module osd_pnr_demapper
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input  logic                             clk,
    input  logic                             rst,
    // configuration
    input  osd_cfg_t                         cfg_cfg,
    // symbols
    input  logic                             in_valid,
    input  logic     [     P-1:0][SYM_W-1:0] in_x_re,
    input  logic     [     P-1:0][SYM_W-1:0] in_x_im,
    input  logic     [     P-1:0][SYM_W-1:0] in_y_re,
    input  logic     [     P-1:0][SYM_W-1:0] in_y_im,
    input  logic     [     P-1:0]            in_sym_valid,
    input  logic     [     P-1:0]            in_pilot,
    input  logic                             in_beat_first,
    input  logic                             in_beat_last,
    input  logic                             in_zero,
    input  logic     [      15:0]            in_llr_scale,
    input  osd_sb_t                          in_sb,
    // LLR stream
    output logic                             llr_tvalid,
    input  logic                             llr_tready,
    output logic     [  40*P-1:0]            llr_tdata,
    output logic     [2*P+18-1:0]            llr_tuser,
    output logic                             llr_tlast
);

  osd_cfg_if cfg ();
  osd_dem_if #(.P(P)) in ();
  osd_axis_if #(
      .DW(40 * P),
      .UW(2 * P + 18)
  ) llr ();

  // configuration and symbols
  assign cfg.cfg       = cfg_cfg;
  assign in.valid      = in_valid;
  assign in.x_re       = in_x_re;
  assign in.x_im       = in_x_im;
  assign in.y_re       = in_y_re;
  assign in.y_im       = in_y_im;
  assign in.sym_valid  = in_sym_valid;
  assign in.pilot      = in_pilot;
  assign in.beat_first = in_beat_first;
  assign in.beat_last  = in_beat_last;
  assign in.zero       = in_zero;
  assign in.llr_scale  = in_llr_scale;
  assign in.sb         = in_sb;

  // LLR stream
  assign llr_tvalid    = llr.tvalid;
  assign llr.tready    = llr_tready;
  assign llr_tdata     = llr.tdata;
  assign llr_tuser     = llr.tuser;
  assign llr_tlast     = llr.tlast;

  osd_demapper #(
      .P(P)
  ) u_demapper (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .in (in),
      .llr(llr)
  );

endmodule
