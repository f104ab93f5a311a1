// =============================================================================
// osd_tap_arith_pkg.sv : signed products of the tap update
// =============================================================================

package osd_tap_arith_pkg;

  // The operands are sign-extended by hand. With signed typed operands some
  // products came out unsigned in Verilator 5.052.
  function automatic logic signed [31:0] mul16(logic [15:0] left, logic [15:0] right);
    logic signed [31:0] left_wide;
    logic signed [31:0] right_wide;
    left_wide  = {{16{left[15]}}, left};
    right_wide = {{16{right[15]}}, right};
    return left_wide * right_wide;
  endfunction

endpackage
