// =============================================================================
// osd_tap_seed.sv : seed taps from a Jones matrix and precomp
// =============================================================================

module osd_tap_seed #(
    parameter int ACC_W = 24
) (
    input logic clk,
    input logic rst,
    input logic start,
    input logic [1:0] start_kind,
    input logic su2,
    input logic signed [osd_pkg::NFILT-1:0][2:0] offset,
    input logic signed [1:0][1:0][1:0][osd_pkg::JONES_W-1:0] jones,
    input logic signed [osd_pkg::NTAPS-1:0][1:0][osd_pkg::TAP_W-1:0] precomp,
    output logic done,
    output logic [1:0] done_kind,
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
  localparam logic signed [TAP_W-1:0] TAP_MAX = TAP_W'((1 << (TAP_W - 1)) - 1);
  localparam logic signed [TAP_W-1:0] TAP_MIN = -TAP_W'(1 << (TAP_W - 1));

  typedef logic signed [JONES_W-1:0] jones_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [PR_W-1:0] pr_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef logic signed [2:0] off_t;

  jones_t [1:0][1:0][1:0] m;
  tap_t [NTAPS-1:0][1:0] pre;
  tap_t [NTAPS-1:0][1:0] pre_neg_q;
  off_t [NFILT-1:0] off;

  assign m   = jones;
  assign pre = precomp;
  assign off = offset;

  // precomp tap k - offset of filter f, zero outside the filter
  function automatic tap_t [1:0] pick(tap_t [NTAPS-1:0][1:0] taps, int k, off_t shift);
    int src;
    src = k - int'(shift);
    if (src < 0 || src >= NTAPS) begin
      return '0;
    end
    return taps[src];
  endfunction

  // ---------------------------------------------------------------------------
  // Negated precomp, registered ahead of use
  // ---------------------------------------------------------------------------
  // A matrix in the form [[a, b], [-conj(b), conj(a)]] arrives as
  // [[a, b], [b, a]] with su2 set, and its signs are taken on the precomp
  // side, so no negation sits in front of a multiplier.
  always_ff @(posedge clk) begin
    for (int k = 0; k < NTAPS; k++) begin
      for (int c = 0; c < 2; c++) begin
        pre_neg_q[k][c] <= (pre[k][c] == TAP_MIN) ? TAP_MAX : -pre[k][c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operands, row f / 2 and column f % 2 of the matrix
  // ---------------------------------------------------------------------------
  // Filter f takes the precomp moved by its offset in taps. The operands are
  // chosen and registered ahead of the products, so the source priority and
  // the trial port stay off the multiplier paths.
  logic                               valid_1;
  logic   [      1:0]                 kind_1;
  jones_t [      1:0][      1:0][1:0] m_1;
  tap_t   [NFILT-1:0][NTAPS-1:0][3:0] op;
  tap_t   [NFILT-1:0][NTAPS-1:0][3:0] op_1;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        tap_t [1:0] plain;
        tap_t [1:0] negated;
        plain       = pick(pre, k, off[f]);
        negated     = pick(pre_neg_q, k, off[f]);
        op[f][k][0] = (su2 && f == 2) ? negated[0] : plain[0];
        op[f][k][1] = (su2 && f == 3) ? negated[1] : plain[1];
        op[f][k][2] = (su2 && f == 2) ? negated[1] : plain[1];
        op[f][k][3] = (su2 && f == 3) ? negated[0] : plain[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    m_1  <= m;
    op_1 <= op;
  end

  // ---------------------------------------------------------------------------
  // Element products
  // ---------------------------------------------------------------------------
  logic                             valid_2;
  logic [      1:0]                 kind_2;
  pr_t  [NFILT-1:0][NTAPS-1:0][3:0] prod_2;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        prod_2[f][k][0] <= PR_W'(m_1[f/2][f%2][0] * op_1[f][k][0]);
        prod_2[f][k][1] <= PR_W'(m_1[f/2][f%2][1] * op_1[f][k][1]);
        prod_2[f][k][2] <= PR_W'(m_1[f/2][f%2][0] * op_1[f][k][2]);
        prod_2[f][k][3] <= PR_W'(m_1[f/2][f%2][1] * op_1[f][k][3]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Complex sums to the accumulator format, floor and saturation
  // ---------------------------------------------------------------------------
  // The sums leave unregistered and are loaded straight into the tap
  // accumulators, so the operand register costs no cycle of seed latency.
  acc_t [NFILT-1:0][NTAPS-1:0][1:0] tap;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          logic signed [CX_W-1:0] sum;
          if (c == 0) begin
            sum = CX_W'(prod_2[f][k][0]) - CX_W'(prod_2[f][k][1]);
          end else begin
            sum = CX_W'(prod_2[f][k][2]) + CX_W'(prod_2[f][k][3]);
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

  assign seed = tap;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_1 <= 1'b0;
      kind_1  <= '0;
      valid_2 <= 1'b0;
      kind_2  <= '0;
    end else begin
      valid_1 <= start;
      kind_1  <= start_kind;
      valid_2 <= valid_1;
      kind_2  <= kind_1;
    end
  end

  assign done      = valid_2;
  assign done_kind = kind_2;

endmodule
