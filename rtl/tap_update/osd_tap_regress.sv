// =============================================================================
// osd_tap_regress.sv : equalizer input samples kept for the gradient
// =============================================================================

module osd_tap_regress #(
    parameter  int P      = 64,
    localparam int NG     = (P < 16) ? P : 16,
    localparam int NSPAN  = 2 * (NG - 1) * (P / NG) + 9,
    localparam int WORD_W = 4 * NSPAN * 8
) (
    input  logic                                  clk,
    input  logic                                  rst,
    input  logic                                  in_valid,
    input  logic [       5:0]                     in_cycle,
    input  logic [   2*P-1:0][osd_pkg::SMP_W-1:0] in_x_re,
    input  logic [   2*P-1:0][osd_pkg::SMP_W-1:0] in_x_im,
    input  logic [   2*P-1:0][osd_pkg::SMP_W-1:0] in_y_re,
    input  logic [   2*P-1:0][osd_pkg::SMP_W-1:0] in_y_im,
    input  logic                                  rd_en,
    input  logic [       5:0]                     rd_addr,
    output logic [      63:0]                     written,
    output logic [WORD_W-1:0]                     rd_data
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Span of samples behind the gradient lanes
  // ---------------------------------------------------------------------------
  localparam int NS = 2 * P;
  localparam int GX_W = 8;
  localparam int DROP = SMP_W - GX_W;
  localparam int DEPTH = 64;
  localparam int AW = 6;

  typedef logic signed [GX_W-1:0] gx_t;

  // ---------------------------------------------------------------------------
  // Truncated input, two cycles deep, with the tail of the cycle before
  // ---------------------------------------------------------------------------
  gx_t  [   3:0][NS-1:0] bus;
  gx_t  [   3:0][NS-1:0] next_q;
  gx_t  [   3:0][NS-1:0] cur_q;
  gx_t  [   3:0][   3:0] tail_q;
  logic                  valid_1;
  logic                  valid_2;
  logic [AW-1:0]         addr_1;
  logic [AW-1:0]         addr_2;

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      bus[0][s] = gx_t'(in_x_re[s] >> DROP);
      bus[1][s] = gx_t'(in_x_im[s] >> DROP);
      bus[2][s] = gx_t'(in_y_re[s] >> DROP);
      bus[3][s] = gx_t'(in_y_im[s] >> DROP);
    end
  end

  always_ff @(posedge clk) begin
    next_q <= bus;
    cur_q  <= next_q;
    for (int c = 0; c < 4; c++) begin
      for (int s = 0; s < 4; s++) begin
        tail_q[c][s] <= cur_q[c][NS-4+s];
      end
    end
    addr_1 <= in_cycle;
    addr_2 <= addr_1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
    end else begin
      valid_1 <= in_valid;
      valid_2 <= valid_1;
    end
  end

  // ---------------------------------------------------------------------------
  // Word assembly, span index j is sample j - 4 of the cycle
  // ---------------------------------------------------------------------------
  gx_t [3:0][NSPAN-1:0] word;

  for (genvar c = 0; c < 4; c++) begin : g_comp
    for (genvar j = 0; j < NSPAN; j++) begin : g_span
      if (j < 4) begin : g_prev
        assign word[c][j] = tail_q[c][j];
      end else if (j - 4 < NS) begin : g_cur
        assign word[c][j] = cur_q[c][j-4];
      end else begin : g_next
        assign word[c][j] = next_q[c][j-4-NS];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store by window cycle
  // ---------------------------------------------------------------------------
  osd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (valid_2),
      .waddr(addr_2),
      .wdata(word),
      .re   (rd_en),
      .raddr(rd_addr),
      .rdata(rd_data)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      written <= '0;
    end else if (valid_2) begin
      written[addr_2] <= 1'b1;
    end
  end

endmodule
