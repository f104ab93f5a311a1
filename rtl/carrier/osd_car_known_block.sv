// =============================================================================
// osd_car_known_block.sv : sub-block correlation with the known symbols
// =============================================================================

module osd_car_known_block
  import osd_pkg::*;
  import osd_car_pkg::*;
(
    input  logic                                  clk,
    input  logic        [SUB_SYMS-1:0][SYM_W-1:0] z_re,
    input  logic        [SUB_SYMS-1:0][SYM_W-1:0] z_im,
    input  logic        [SUB_SYMS-1:0][      1:0] known,
    output logic signed [   SYM_W+2:0]            blk_re,
    output logic signed [   SYM_W+2:0]            blk_im
);

  localparam int CORR_W = SYM_W + 3;

  // ---------------------------------------------------------------------------
  // z (a - jb) for p = (a + jb) / sqrt(2)
  // ---------------------------------------------------------------------------
  logic signed [CORR_W-1:0] corr_re[SUB_SYMS];
  logic signed [CORR_W-1:0] corr_im[SUB_SYMS];

  always_comb begin
    for (int k = 0; k < SUB_SYMS; k++) begin
      logic signed [CORR_W-1:0] re;
      logic signed [CORR_W-1:0] im;
      re = CORR_W'($signed(z_re[k]));
      im = CORR_W'($signed(z_im[k]));
      case ({
        known[k][1], known[k][0]
      })
        2'b00: begin
          corr_re[k] = re + im;
          corr_im[k] = im - re;
        end
        2'b01: begin
          corr_re[k] = im - re;
          corr_im[k] = -im - re;
        end
        2'b10: begin
          corr_re[k] = re - im;
          corr_im[k] = im + re;
        end
        default: begin
          corr_re[k] = -re - im;
          corr_im[k] = re - im;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Pair and sub-block sums
  // ---------------------------------------------------------------------------
  logic signed [CORR_W-1:0] half_re[2];
  logic signed [CORR_W-1:0] half_im[2];

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      half_re[i] <= corr_re[2*i] + corr_re[2*i+1];
      half_im[i] <= corr_im[2*i] + corr_im[2*i+1];
    end
    blk_re <= half_re[0] + half_re[1];
    blk_im <= half_im[0] + half_im[1];
  end

endmodule
