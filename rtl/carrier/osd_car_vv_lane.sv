// =============================================================================
// osd_car_vv_lane.sv : fourth power of one symbol
// =============================================================================

module osd_car_vv_lane
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int POW_W = 12
) (
    input  logic                    clk,
    input  logic        [SYM_W-1:0] z_re,
    input  logic        [SYM_W-1:0] z_im,
    output logic signed [POW_W-1:0] pw_re,
    output logic signed [POW_W-1:0] pw_im
);

  function automatic logic [POW_W-1:0] saturate(logic signed [2*POW_W:0] value, int shift);
    logic signed [2*POW_W:0] s;
    s = value >>> shift;
    if (s > (2 ** (POW_W - 1) - 1)) begin
      return POW_W'(2 ** (POW_W - 1) - 1);
    end else if (s < -(2 ** (POW_W - 1))) begin
      return POW_W'(-(2 ** (POW_W - 1)));
    end
    return s[POW_W-1:0];
  endfunction

  logic signed [2*SYM_W-1:0] sq_rr;
  logic signed [2*SYM_W-1:0] sq_ii;
  logic signed [2*SYM_W-1:0] sq_ri;
  logic signed [  POW_W-1:0] sq_re;
  logic signed [  POW_W-1:0] sq_im;
  logic signed [2*POW_W-1:0] qd_rr;
  logic signed [2*POW_W-1:0] qd_ii;
  logic signed [2*POW_W-1:0] qd_ri;

  // square 1.0 = 256, fourth power 1.0 = 64
  always_ff @(posedge clk) begin
    sq_rr <= $signed(z_re) * $signed(z_re);
    sq_ii <= $signed(z_im) * $signed(z_im);
    sq_ri <= $signed(z_re) * $signed(z_im);
    sq_re <= saturate((2 * POW_W + 1)'(sq_rr) - (2 * POW_W + 1)'(sq_ii), 10);
    sq_im <= saturate((2 * POW_W + 1)'(sq_ri), 9);
    qd_rr <= sq_re * sq_re;
    qd_ii <= sq_im * sq_im;
    qd_ri <= sq_re * sq_im;
    pw_re <= saturate((2 * POW_W + 1)'(qd_rr) - (2 * POW_W + 1)'(qd_ii), 10);
    pw_im <= saturate((2 * POW_W + 1)'(qd_ri), 9);
  end

endmodule
