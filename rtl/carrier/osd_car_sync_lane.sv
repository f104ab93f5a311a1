// =============================================================================
// osd_car_sync_lane.sv : differential product and magnitude of one symbol
// =============================================================================

module osd_car_sync_lane
  import osd_pkg::*;
#(
    parameter int DR_W = 10
) (
    input  logic                    clk,
    input  logic signed [SYM_W-1:0] cur_re,
    input  logic signed [SYM_W-1:0] cur_im,
    input  logic signed [SYM_W-1:0] old_re,
    input  logic signed [SYM_W-1:0] old_im,
    input  logic                    mask,
    output logic        [ DR_W-1:0] dr_re,
    output logic        [ DR_W-1:0] dr_im,
    output logic        [ DR_W+1:0] dr_mag
);

  localparam int EMAG_W = DR_W + 1;

  // ---------------------------------------------------------------------------
  // Differential product z[k] conj(z[k-1])
  // ---------------------------------------------------------------------------
  logic signed [2*SYM_W-1:0] prod_rr;
  logic signed [2*SYM_W-1:0] prod_ii;
  logic signed [2*SYM_W-1:0] prod_ir;
  logic signed [2*SYM_W-1:0] prod_ri;
  logic                      mask_s1;

  always_ff @(posedge clk) begin
    mask_s1 <= mask;
    prod_rr <= cur_re * old_re;
    prod_ii <= cur_im * old_im;
    prod_ir <= cur_im * old_re;
    prod_ri <= cur_re * old_im;
  end

  function automatic logic [DR_W-1:0] scale_dr(logic signed [2*SYM_W:0] value);
    logic signed [2*SYM_W:0] shifted;
    shifted = value >>> 12;
    if (shifted > (2 ** (DR_W - 1) - 1)) begin
      return DR_W'(2 ** (DR_W - 1) - 1);
    end else if (shifted < -(2 ** (DR_W - 1) - 1)) begin
      return DR_W'(-(2 ** (DR_W - 1) - 1));
    end
    return shifted[DR_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (mask_s1) begin
      dr_re <= scale_dr((2 * SYM_W + 1)'(prod_rr) + (2 * SYM_W + 1)'(prod_ii));
      dr_im <= scale_dr((2 * SYM_W + 1)'(prod_ir) - (2 * SYM_W + 1)'(prod_ri));
    end else begin
      dr_re <= '0;
      dr_im <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitude for the energy
  // ---------------------------------------------------------------------------
  logic [EMAG_W-1:0] dr_abs_re;
  logic [EMAG_W-1:0] dr_abs_im;

  function automatic logic [EMAG_W-1:0] magnitude_of(logic [DR_W-1:0] value);
    logic signed [DR_W-1:0] s;
    s = value;
    return (s < 0) ? EMAG_W'(-s) : EMAG_W'(s);
  endfunction

  always_ff @(posedge clk) begin
    dr_abs_re <= magnitude_of(dr_re);
    dr_abs_im <= magnitude_of(dr_im);
    if (dr_abs_re >= dr_abs_im) begin
      dr_mag <= (EMAG_W + 1)'(dr_abs_re) + (EMAG_W + 1)'(dr_abs_im >> 1);
    end else begin
      dr_mag <= (EMAG_W + 1)'(dr_abs_im) + (EMAG_W + 1)'(dr_abs_re >> 1);
    end
  end

endmodule
