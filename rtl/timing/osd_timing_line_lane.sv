// =============================================================================
// osd_timing_line_lane.sv : line-matrix products of one sample pair
// =============================================================================

module osd_timing_line_lane
  import osd_pkg::*;
(
    input  logic                     clk,
    input  logic signed [  FE_W-1:0] xr,
    input  logic signed [  FE_W-1:0] xi,
    input  logic signed [  FE_W-1:0] yr,
    input  logic signed [  FE_W-1:0] yi,
    input  logic signed [  FE_W-1:0] xr1,
    input  logic signed [  FE_W-1:0] xi1,
    input  logic signed [  FE_W-1:0] yr1,
    input  logic signed [  FE_W-1:0] yi1,
    output logic signed [2*FE_W-1:0] xr_sq,
    output logic signed [2*FE_W-1:0] xi_sq,
    output logic signed [2*FE_W-1:0] yr_sq,
    output logic signed [2*FE_W-1:0] yi_sq,
    output logic signed [2*FE_W-1:0] xr_next,
    output logic signed [2*FE_W-1:0] xi_next,
    output logic signed [2*FE_W-1:0] yr_next,
    output logic signed [2*FE_W-1:0] yi_next,
    output logic signed [2*FE_W-1:0] xy_rr,
    output logic signed [2*FE_W-1:0] xy_ii,
    output logic signed [2*FE_W-1:0] xy_ir,
    output logic signed [2*FE_W-1:0] xy_ri,
    output logic signed [2*FE_W-1:0] xny_rr,
    output logic signed [2*FE_W-1:0] xny_ii,
    output logic signed [2*FE_W-1:0] xny_ir,
    output logic signed [2*FE_W-1:0] xny_ri
);

  always_ff @(posedge clk) begin
    xr_sq   <= xr * xr;
    xi_sq   <= xi * xi;
    yr_sq   <= yr * yr;
    yi_sq   <= yi * yi;
    xr_next <= xr * xr1;
    xi_next <= xi * xi1;
    yr_next <= yr * yr1;
    yi_next <= yi * yi1;
    xy_rr   <= xr * yr;
    xy_ii   <= xi * yi;
    xy_ir   <= xi * yr;
    xy_ri   <= xr * yi;
    xny_rr  <= xr * yr1;
    xny_ii  <= xi * yi1;
    xny_ir  <= xi * yr1;
    xny_ri  <= xr * yi1;
  end

endmodule
