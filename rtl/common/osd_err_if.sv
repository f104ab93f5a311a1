// =============================================================================
// osd_err_if.sv : decision-directed errors for the tap gradient
// =============================================================================

interface osd_err_if #(
    parameter int P = 64
);
  import osd_pkg::*;

  localparam int NG = (P < 16) ? P : 16;

  logic                          valid;
  logic [EPOCH_W-1:0]            epoch;
  logic [  CYC_W-1:0]            cycle;  // window cycle of the outputs
  logic [     NG-1:0][SYM_W-1:0] x_re;
  logic [     NG-1:0][SYM_W-1:0] x_im;
  logic [     NG-1:0][SYM_W-1:0] y_re;
  logic [     NG-1:0][SYM_W-1:0] y_im;

  modport src(
      output valid,
      output epoch,
      output cycle,
      output x_re,
      output x_im,
      output y_re,
      output y_im
  );
  modport snk(
      input valid,
      input epoch,
      input cycle,
      input x_re,
      input x_im,
      input y_re,
      input y_im
  );
endinterface
