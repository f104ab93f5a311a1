// =============================================================================
// osd_burst_seq_fill.sv : queue of reports without data
// =============================================================================

module osd_burst_seq_fill
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter int DEPTH = RPT_SLOTS
) (
    input  logic                          clk,
    input  logic                          rst,
    input  logic                          push_a,
    input  osd_bs_fill_t                  fill_a,
    input  logic                          push_b,
    input  osd_bs_fill_t                  fill_b,
    output logic                          seq_valid,
    input  logic                          seq_ready,
    output logic         [RPT_SLOT_W-1:0] seq_slot,
    output osd_report_t                   seq_report,
    output logic                          overflow
);

  // Every entry holds a reserved report slot, so the queue never holds more
  // than the slots.
  localparam int PTR_W = $clog2(DEPTH);

  osd_bs_fill_t             mem    [DEPTH];
  logic         [PTR_W-1:0] wr_ptr;
  logic         [PTR_W-1:0] rd_ptr;
  logic         [  PTR_W:0] count;
  logic                     pop;
  osd_bs_fill_t             head;

  assign pop      = seq_valid && seq_ready;
  assign overflow = count + (PTR_W + 1)'(push_a) + (PTR_W + 1)'(push_b) > (PTR_W + 1)'(DEPTH);

  // ---------------------------------------------------------------------------
  // Two writes per cycle, a before b
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (push_a) begin
      mem[wr_ptr] <= fill_a;
    end
    if (push_b) begin
      mem[wr_ptr+PTR_W'(push_a)] <= fill_b;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(push_a) + PTR_W'(push_b);
      rd_ptr <= rd_ptr + PTR_W'(pop);
      count  <= count + (PTR_W + 1)'(push_a) + (PTR_W + 1)'(push_b) - (PTR_W + 1)'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Report fields
  // ---------------------------------------------------------------------------
  assign head      = mem[rd_ptr];
  assign seq_valid = count != '0;
  assign seq_slot  = head.slot;

  always_comb begin
    seq_report                       = '0;
    seq_report.tag                   = head.tag;
    seq_report.onu                   = head.onu;
    seq_report.status                = head.status;
    seq_report.fmt                   = head.fmt;
    seq_report.invalid               = head.invalid;
    seq_report.flags[FLAG_COLLISION] = head.collision;
  end

endmodule
