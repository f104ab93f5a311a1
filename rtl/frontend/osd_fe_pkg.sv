// =============================================================================
// osd_fe_pkg.sv : front-end sample saturation
// =============================================================================

package osd_fe_pkg;
  import osd_pkg::*;

  localparam int FE_WIDE_W = FE_W + 18;

  // A value that does not fit FE_W bits is clipped to the nearer full scale
  function automatic logic [FE_W-1:0] fe_clip(input logic signed [FE_WIDE_W-1:0] value);
    if (&value[FE_WIDE_W-1:FE_W-1] || ~|value[FE_WIDE_W-1:FE_W-1]) begin
      return value[FE_W-1:0];
    end
    return value[FE_WIDE_W-1] ? {1'b1, {(FE_W - 1) {1'b0}}} : {1'b0, {(FE_W - 1) {1'b1}}};
  endfunction

endpackage
