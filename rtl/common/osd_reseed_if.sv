// =============================================================================
// osd_reseed_if.sv : payload Stokes estimates for re-seeding
// =============================================================================

interface osd_reseed_if;
  import osd_pkg::*;

  logic                      valid;
  logic        [EPOCH_W-1:0] epoch;  // live burst epoch
  logic        [  CYC_W-1:0] cycle;  // window cycle where the estimate ends
  logic signed [JONES_W-1:0] a_re;
  logic signed [JONES_W-1:0] a_im;
  logic signed [JONES_W-1:0] b_re;
  logic signed [JONES_W-1:0] b_im;
  logic                      confident;

  modport src(
      output valid,
      output epoch,
      output cycle,
      output a_re,
      output a_im,
      output b_re,
      output b_im,
      output confident
  );
  modport snk(
      input valid,
      input epoch,
      input cycle,
      input a_re,
      input a_im,
      input b_re,
      input b_im,
      input confident
  );
endinterface
