// =============================================================================
// osd_tap_arith_pkg.sv : signed products and seed matrices of the tap update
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

  typedef logic signed [osd_pkg::JONES_W-1:0] jones_t;
  typedef jones_t [1:0][1:0][1:0] matrix_t;  // [row][column][re, im]

  localparam jones_t JONES_ONE = jones_t'(1 << osd_pkg::JONES_FRAC);

  function automatic jones_t neg_sat(jones_t value);
    return (value == jones_t'(-(1 << (osd_pkg::JONES_W - 1)))) ? jones_t'((1 << (osd_pkg::JONES_W - 1)) - 1)
                                                              : -value;
  endfunction

  // [[a, b], [-conj(b), conj(a)]]
  function automatic matrix_t seed_matrix(jones_t a_re, jones_t a_im, jones_t b_re, jones_t b_im);
    matrix_t m;
    m[0][0][0] = a_re;
    m[0][0][1] = a_im;
    m[0][1][0] = b_re;
    m[0][1][1] = b_im;
    m[1][0][0] = neg_sat(b_re);
    m[1][0][1] = b_im;
    m[1][1][0] = a_re;
    m[1][1][1] = neg_sat(a_im);
    return m;
  endfunction

endpackage
