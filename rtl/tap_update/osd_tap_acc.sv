// =============================================================================
// osd_tap_acc.sv : tap accumulators, seed load or gradient step
// =============================================================================

module osd_tap_acc #(
    parameter int ACC_W   = 24,
    parameter int DELTA_W = 25
) (
    input  logic                                                                   clk,
    input  logic                                                                   turn_load,
    input  logic                                                                   seed_load,
    input  logic                                                                   load_minus,
    input  logic                                                                   grad_write,
    input  logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][  ACC_W-1:0] buf_turn,
    input  logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][  ACC_W-1:0] buf_plus,
    input  logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][  ACC_W-1:0] buf_minus,
    input  logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][DELTA_W-1:0] delta,
    input  logic        [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0]              delta_over,
    input  logic        [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0]              delta_under,
    output logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][  ACC_W-1:0] acc
);

  import osd_pkg::*;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  // ---------------------------------------------------------------------------
  // Tap accumulators, seed load or gradient step
  // ---------------------------------------------------------------------------
  localparam logic signed [ACC_W+1:0] ACC_MAX = (ACC_W + 2)'((1 << (ACC_W - 1)) - 1);
  localparam logic signed [ACC_W+1:0] ACC_MIN = -(ACC_W + 2)'(1 << (ACC_W - 1));

  acc_t   [NFILT-1:0][NTAPS-1:0][1:0] acc_q;
  acc_t   [NFILT-1:0][NTAPS-1:0][1:0] acc_step;
  delta_t [NFILT-1:0][NTAPS-1:0][1:0] delta_s;

  assign delta_s = delta;
  assign acc     = acc_q;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          logic signed [ACC_W+1:0] sum;
          sum = (ACC_W + 2)'(acc_q[f][k][c]) + (ACC_W + 2)'(delta_s[f][k][c]);
          if (delta_over[f][k][c]) begin
            acc_step[f][k][c] = ACC_MAX[ACC_W-1:0];
          end else if (delta_under[f][k][c]) begin
            acc_step[f][k][c] = ACC_MIN[ACC_W-1:0];
          end else if (sum > ACC_MAX) begin
            acc_step[f][k][c] = ACC_MAX[ACC_W-1:0];
          end else if (sum < ACC_MIN) begin
            acc_step[f][k][c] = ACC_MIN[ACC_W-1:0];
          end else begin
            acc_step[f][k][c] = sum[ACC_W-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (turn_load) begin
      acc_q <= buf_turn;
    end else if (seed_load) begin
      acc_q <= load_minus ? buf_minus : buf_plus;
    end else if (grad_write) begin
      acc_q <= acc_step;
    end
  end

endmodule
