// =============================================================================
// osd_tap_seed.sv : seed taps from a Jones matrix and precomp
// =============================================================================

module osd_tap_seed #(
    parameter int ACC_W = 24
) (
    input logic clk,
    input logic rst,
    input logic start,
    input logic start_reseed,
    input logic signed [1:0][1:0][1:0][osd_pkg::JONES_W-1:0] jones,
    input logic signed [osd_pkg::NTAPS-1:0][1:0][osd_pkg::TAP_W-1:0] precomp,
    output logic done,
    output logic done_reseed,
    output logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][ACC_W-1:0] seed
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int PR_W = JONES_W + TAP_W;  // 1.0 = 2**27
  localparam int CX_W = PR_W + 1;
  localparam int DROP = JONES_FRAC + TAP_FRAC - (ACC_W - 3);
  localparam logic signed [CX_W-1:0] ACC_MAX = CX_W'((1 << (ACC_W - 1)) - 1) <<< DROP;
  localparam logic signed [CX_W-1:0] ACC_MIN = -(CX_W'(1 << (ACC_W - 1)) <<< DROP);

  typedef logic signed [JONES_W-1:0] jones_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [PR_W-1:0] pr_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  jones_t [1:0][1:0][1:0] m;
  tap_t [NTAPS-1:0][1:0] pre;

  assign m   = jones;
  assign pre = precomp;

  // ---------------------------------------------------------------------------
  // Element products, row f / 2 and column f % 2 of the matrix
  // ---------------------------------------------------------------------------
  logic                             valid_1;
  logic                             reseed_1;
  pr_t  [NFILT-1:0][NTAPS-1:0][3:0] prod_1;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        prod_1[f][k][0] <= PR_W'(m[f/2][f%2][0] * pre[k][0]);
        prod_1[f][k][1] <= PR_W'(m[f/2][f%2][1] * pre[k][1]);
        prod_1[f][k][2] <= PR_W'(m[f/2][f%2][0] * pre[k][1]);
        prod_1[f][k][3] <= PR_W'(m[f/2][f%2][1] * pre[k][0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Complex sums to the accumulator format, floor and saturation
  // ---------------------------------------------------------------------------
  acc_t [NFILT-1:0][NTAPS-1:0][1:0] tap;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          logic signed [CX_W-1:0] sum;
          if (c == 0) begin
            sum = CX_W'(prod_1[f][k][0]) - CX_W'(prod_1[f][k][1]);
          end else begin
            sum = CX_W'(prod_1[f][k][2]) + CX_W'(prod_1[f][k][3]);
          end
          if (sum > ACC_MAX) begin
            tap[f][k][c] = ACC_W'((1 << (ACC_W - 1)) - 1);
          end else if (sum < ACC_MIN) begin
            tap[f][k][c] = ACC_W'(-(1 << (ACC_W - 1)));
          end else begin
            tap[f][k][c] = ACC_W'(sum >>> DROP);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    seed <= tap;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_1     <= 1'b0;
      reseed_1    <= 1'b0;
      done        <= 1'b0;
      done_reseed <= 1'b0;
    end else begin
      valid_1     <= start;
      reseed_1    <= start & start_reseed;
      done        <= valid_1;
      done_reseed <= reseed_1;
    end
  end

endmodule
