// =============================================================================
// osd_tap_regress.sv : equalizer input samples kept for the gradient
// =============================================================================

module osd_tap_regress #(
    parameter  int P      = 64,
    localparam int NG     = (P < 16) ? P : 16,
    localparam int NSPAN  = 2 * (NG - 1) * (P / NG) + 9,
    localparam int WORD_W = 4 * NSPAN * 8
) (
    input  logic                                         clk,
    input  logic                                         rst,
    input  logic                                         in_valid,
    input  logic                                         in_active,
    input  logic                                         in_first,
    input  logic        [       5:0]                     in_cycle,
    input  logic                                         decided,
    input  logic signed [       1:0]                     decided_shift,
    input  logic        [   2*P-1:0][osd_pkg::SMP_W-1:0] in_x_re,
    input  logic        [   2*P-1:0][osd_pkg::SMP_W-1:0] in_x_im,
    input  logic        [   2*P-1:0][osd_pkg::SMP_W-1:0] in_y_re,
    input  logic        [   2*P-1:0][osd_pkg::SMP_W-1:0] in_y_im,
    input  logic                                         rd_dd,
    input  logic        [       5:0]                     rd_dd_addr,
    input  logic                                         rd_eq,
    input  logic        [       5:0]                     rd_eq_addr,
    output logic        [      63:0]                     written,
    output logic        [WORD_W-1:0]                     rd_data
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Span of samples behind the gradient lanes
  // ---------------------------------------------------------------------------
  localparam int NS = 2 * P;
  localparam int GX_W = 8;
  localparam int DROP = SMP_W - GX_W;
  localparam int AW = 6;
  localparam int BANK_W = 576;  // nine macro columns
  localparam int BANKS = (WORD_W + BANK_W - 1) / BANK_W;

  typedef logic signed [GX_W-1:0] gx_t;

  // ---------------------------------------------------------------------------
  // Truncated input, two cycles deep, with the tail of the cycle before
  // ---------------------------------------------------------------------------
  localparam int TAIL = 5;
  localparam int REACH = NSPAN + 2;  // span at every shift, sample -5 on

  gx_t  [   3:0][  NS-1:0] bus;
  gx_t  [   3:0][  NS-1:0] next_q;
  gx_t  [   3:0][  NS-1:0] cur_q;
  gx_t  [   3:0][TAIL-1:0] tail_q;
  logic                    valid_1;
  logic                    first_1;
  logic                    first_2;
  logic                    valid_2;
  logic [AW-1:0]           addr_1;
  logic [AW-1:0]           addr_2;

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
      for (int s = 0; s < TAIL; s++) begin
        tail_q[c][s] <= cur_q[c][NS-TAIL+s];
      end
    end
    addr_1 <= in_cycle;
    addr_2 <= addr_1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      first_1 <= 1'b0;
      first_2 <= 1'b0;
    end else begin
      valid_1 <= in_valid && in_active;
      valid_2 <= valid_1;
      first_1 <= in_valid && in_active && in_first;
      first_2 <= first_1;
    end
  end

  // ---------------------------------------------------------------------------
  // Half-symbol shift of the burst
  // ---------------------------------------------------------------------------
  // The equalizer applies a decision in its window stage, two cycles after
  // the input port. The same rule runs here at the word write, so the RAM
  // holds the samples each output lane was filtered from.
  localparam int PEND_W = $clog2(TRIAL_HOLD);

  typedef logic signed [1:0] shift_t;

  logic                pend_q;
  logic   [PEND_W-1:0] pend_left_q;
  shift_t              pend_shift_q;
  shift_t              burst_shift_q;
  logic                pend_now;
  shift_t              pend_shift;
  shift_t              shift_2;

  assign pend_now   = decided || pend_q;
  assign pend_shift = decided ? decided_shift : pend_shift_q;
  assign shift_2    = first_2 ? (pend_now ? pend_shift : '0) : burst_shift_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_q        <= 1'b0;
      pend_left_q   <= '0;
      pend_shift_q  <= '0;
      burst_shift_q <= '0;
    end else begin
      if (first_2) begin
        burst_shift_q <= shift_2;
        pend_q        <= 1'b0;
      end else if (decided) begin
        pend_q       <= 1'b1;
        pend_left_q  <= PEND_W'(TRIAL_HOLD - 2);
        pend_shift_q <= decided_shift;
      end else if (pend_q) begin
        pend_q      <= pend_left_q != '0;
        pend_left_q <= pend_left_q - PEND_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word assembly at the burst's shift
  // ---------------------------------------------------------------------------
  // Reach index m is sample m - 5 of the cycle, and word index j takes sample
  // j - 4 + shift, so the gradient reads the samples the equalizer used.
  gx_t [3:0][REACH-1:0] reach;
  gx_t [3:0][NSPAN-1:0] word;

  for (genvar c = 0; c < 4; c++) begin : g_comp
    for (genvar m = 0; m < REACH; m++) begin : g_reach
      if (m < TAIL) begin : g_prev
        assign reach[c][m] = tail_q[c][m];
      end else if (m - TAIL < NS) begin : g_cur
        assign reach[c][m] = cur_q[c][m-TAIL];
      end else begin : g_next
        assign reach[c][m] = next_q[c][m-TAIL-NS];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int j = 0; j < NSPAN; j++) begin
        case (shift_2)
          -2'sd1:  word[c][j] = reach[c][j];
          2'sd1:   word[c][j] = reach[c][j+2];
          default: word[c][j] = reach[c][j+1];
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store by window cycle, in column banks
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] word_bits;

  assign word_bits = word;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int LOW = b * BANK_W;
    localparam int WIDTH = (WORD_W - LOW < BANK_W) ? WORD_W - LOW : BANK_W;

    osd_tap_regress_bank #(
        .WIDTH(WIDTH)
    ) u_bank (
        .clk       (clk),
        .we        (valid_2),
        .waddr     (addr_2),
        .wdata     (word_bits[LOW+:WIDTH]),
        .rd_dd     (rd_dd),
        .rd_dd_addr(rd_dd_addr),
        .rd_eq     (rd_eq),
        .rd_eq_addr(rd_eq_addr),
        .rdata     (rd_data[LOW+:WIDTH])
    );
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      written <= '0;
    end else if (valid_2) begin
      written[addr_2] <= 1'b1;
    end
  end

endmodule
