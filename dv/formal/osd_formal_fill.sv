// =============================================================================
// osd_formal_fill.sv : proof wrapper, queue of reports without data
// =============================================================================

module osd_formal_fill
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic         clk,
    input logic         rst,
    input logic         push_a,
    input osd_bs_fill_t fill_a,
    input logic         push_b,
    input osd_bs_fill_t fill_b,
    input logic         seq_ready,
    input logic         pick
);

  logic                         seq_valid;
  logic        [RPT_SLOT_W-1:0] seq_slot;
  osd_report_t                  seq_report;
  logic                         overflow;

  osd_burst_seq_fill #(
      .DEPTH(DEPTH)
  ) u_fill (
      .clk       (clk),
      .rst       (rst),
      .push_a    (push_a),
      .fill_a    (fill_a),
      .push_b    (push_b),
      .fill_b    (fill_b),
      .seq_valid (seq_valid),
      .seq_ready (seq_ready),
      .seq_slot  (seq_slot),
      .seq_report(seq_report),
      .overflow  (overflow)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Every fill is stamped with its push number in the slot and tag fields, and
  // a report leaves with the stamp of the next pop. Fills never outnumber the
  // reserved slots, which are DEPTH here.
  // The counters are two bits wider than a slot number, so that DEPTH fills
  // held at the product size of RPT_SLOTS do not read as zero.
  localparam int CNT_W = RPT_SLOT_W + 2;

  logic [CNT_W-1:0] pushed;
  logic [CNT_W-1:0] popped;
  logic [CNT_W-1:0] held;
  logic [CNT_W-1:0] stamp_b;
  logic             pop;
  logic             init;

  assign pop     = seq_valid && seq_ready;
  assign held    = pushed - popped;
  assign stamp_b = pushed + CNT_W'(push_a);

  always_ff @(posedge clk) begin
    if (rst) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      pushed <= pushed + CNT_W'(push_a) + CNT_W'(push_b);
      popped <= popped + CNT_W'(pop);
    end
  end

  initial init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (rst);
    if (rst) assume (!push_a && !push_b);
    assume (!push_a || fill_a.slot == RPT_SLOT_W'(pushed));
    assume (!push_a || fill_a.tag == TAG_W'(pushed));
    assume (!push_b || fill_b.slot == RPT_SLOT_W'(stamp_b));
    assume (!push_b || fill_b.tag == TAG_W'(stamp_b));
    assume (held + CNT_W'(push_a) + CNT_W'(push_b) <= CNT_W'(DEPTH));
  end

  // ---------------------------------------------------------------------------
  // Order, nothing lost or duplicated
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init && !rst) begin
      assert (!overflow);
      assert (seq_valid == (held != '0));
      assert (!seq_valid || seq_slot == RPT_SLOT_W'(popped));
      assert (!seq_valid || seq_report.tag == TAG_W'(popped));
      assert (held <= CNT_W'(DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // One fill, picked freely, is watched from its push. While the sink is
  // ready it is offered within DEPTH cycles, because at most DEPTH - 1 fills
  // are ahead of it.
  logic                  watching;
  logic [RPT_SLOT_W-1:0] watch_stamp;
  logic [     CNT_W-1:0] watch_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      watching  <= 1'b0;
      watch_age <= '0;
    end else if (!watching && pick && push_a) begin
      watching    <= 1'b1;
      watch_stamp <= RPT_SLOT_W'(pushed);
      watch_age   <= '0;
    end else if (watching && pop && seq_slot == watch_stamp) begin
      watching <= 1'b0;
    end else if (watching && watch_age != '1) begin
      watch_age <= watch_age + CNT_W'(1);
    end
  end

  always_comb begin
    if (watching) assume (seq_ready);
    if (!init && !rst && watching) begin
      assert (watch_age < CNT_W'(DEPTH));
    end
  end

endmodule
