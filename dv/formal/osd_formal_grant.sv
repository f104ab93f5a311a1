// =============================================================================
// osd_formal_grant.sv : proof wrapper, grant queue and head window
// =============================================================================

module osd_formal_grant
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter  int P           = 8,
    parameter  int QUEUE_DEPTH = 2,
    parameter  bit PROGRESS    = 1'b0,
    localparam int NSB         = P / SUBBLOCK_SYMS
) (
    input logic                        clk,
    input logic                        rst,
    input logic           [TIME_W-1:0] time_base,
    input logic                        grant_valid,
    input osd_grant_t                  grant_data,
    input logic                        rsv_ready,
    input logic           [RPT_SLOT_W-1:0] rsv_slot,
    input logic                        pop_match,
    input logic                        match_nocontext,
    input logic                        start_before,
    input logic                        arm_grant,
    input logic                        arm_rsp_valid,
    input osd_ctx_t                    arm_rsp,
    input logic                        fwd_valid,
    input logic           [ ONU_W-1:0] fwd_onu,
    input osd_ctx_t                    fwd_entry
);

  localparam int TOL_SUB = PLACE_TOL / SUBBLOCK_SYMS;
  localparam int CLOSE_AT = (TOL_SUB + NSB - 1) / NSB;

  logic                      grant_ready;
  logic                      rsv_valid;
  logic                      head_valid;
  osd_bs_grant_t             head;
  logic                      head_armed;
  osd_ctx_t                  head_entry;
  logic          [2*NSB-1:0] head_before;
  logic          [2*NSB-1:0] head_inside;
  logic                      arm_req;
  logic          [ONU_W-1:0] arm_onu;
  logic                      fill_head_valid;
  osd_bs_fill_t              fill_head;
  logic                      fill_grant_valid;
  osd_bs_fill_t              fill_grant;
  logic          [      4:0] level;

  osd_burst_seq_grant #(
      .P          (P),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_grant (
      .clk             (clk),
      .rst             (rst),
      .time_base       (time_base),
      .grant_valid     (grant_valid),
      .grant_data      (grant_data),
      .grant_ready     (grant_ready),
      .rsv_ready       (rsv_ready),
      .rsv_slot        (rsv_slot),
      .rsv_valid       (rsv_valid),
      .pop_match       (pop_match),
      .match_nocontext (match_nocontext),
      .start_before    (start_before),
      .head_valid      (head_valid),
      .head            (head),
      .head_armed      (head_armed),
      .head_entry      (head_entry),
      .head_before     (head_before),
      .head_inside     (head_inside),
      .arm_req         (arm_req),
      .arm_onu         (arm_onu),
      .arm_grant       (arm_grant),
      .arm_rsp_valid   (arm_rsp_valid),
      .arm_rsp         (arm_rsp),
      .fwd_valid       (fwd_valid),
      .fwd_onu         (fwd_onu),
      .fwd_entry       (fwd_entry),
      .fill_head_valid (fill_head_valid),
      .fill_head       (fill_head),
      .fill_grant_valid(fill_grant_valid),
      .fill_grant      (fill_grant),
      .level           (level)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Each accepted grant reserves the slot numbered by its acceptance count.
  // The time base and the detector decisions are free, so the proof holds
  // for any sequence of them.
  logic [RPT_SLOT_W-1:0] accepted;
  logic                  accept;
  logic                  init;

  assign accept = grant_valid && grant_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      accepted <= '0;
    end else begin
      accepted <= accepted + RPT_SLOT_W'(accept);
    end
  end

  initial init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (rst);
    assume (rsv_slot == accepted);
    assume (!pop_match || head_valid);
    assume (!match_nocontext || pop_match);
  end

  // ---------------------------------------------------------------------------
  // Scoreboard of queued grants
  // ---------------------------------------------------------------------------
  // A valid grant is known one cycle after acceptance, when no invalid fill
  // follows it. A queued grant leaves as a fill one cycle after its pop, or
  // as a matched burst in the cycle of its pop, and the fill is the older
  // of two in one cycle.
  localparam int SB_DEPTH = QUEUE_DEPTH + 2;
  localparam int SB_W = $clog2(SB_DEPTH + 1);

  logic                             last_accept;
  logic [RPT_SLOT_W-1:0]            last_slot;
  logic                             queued;
  logic                             matched;
  logic [        SB_W-1:0]          sb_count;
  logic [RPT_SLOT_W-1:0]            sb_slot  [SB_DEPTH];
  logic [        SB_W-1:0]          sb_out;

  assign queued  = last_accept && !fill_grant_valid;
  assign matched = pop_match && !match_nocontext;
  assign sb_out  = SB_W'(fill_head_valid) + SB_W'(matched);

  always_ff @(posedge clk) begin
    if (rst) begin
      last_accept <= 1'b0;
      sb_count    <= '0;
    end else begin
      last_accept <= accept;
      sb_count    <= sb_count + SB_W'(queued) - sb_out;
    end
    last_slot <= rsv_slot;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      if (SB_W'(i) + sb_out < SB_W'(SB_DEPTH)) begin
        sb_slot[i] <= sb_slot[i+int'(sb_out)];
      end
      if (queued && SB_W'(i) == sb_count - sb_out) begin
        sb_slot[i] <= last_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One report per accepted grant, in acceptance order
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init && !rst) begin
      assert (!fill_grant_valid || (last_accept && fill_grant.slot == last_slot));
      assert (sb_count + SB_W'(queued) <= SB_W'(SB_DEPTH));
      assert (!fill_head_valid || (sb_count != '0 && fill_head.slot == sb_slot[0]));
      assert (!matched || (sb_count > SB_W'(fill_head_valid)
                           && head.slot == sb_slot[fill_head_valid]));
      assert (!head_valid || (sb_count > SB_W'(fill_head_valid)
                              && head.slot == sb_slot[fill_head_valid]));
      assert (5'(sb_count) + 5'(queued) == level + 5'(fill_head_valid));
    end
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // The head window is closed once the arrival cycle lies CLOSE_AT cycles
  // past its end, and the head then leaves in that cycle. A waiting entry
  // becomes the head in the next cycle, and with free slots the port only
  // refuses a grant while the queue is full.
  if (PROGRESS) begin : g_progress
    logic        [TIME_W-1:0] past_time;
    logic signed [TIME_W-1:0] past_end;
    logic                     overdue;
    logic                     was_waiting;

    always_ff @(posedge clk) begin
      past_time   <= time_base;
      was_waiting <= !rst && !head_valid && level != '0;
    end

    assign past_end = past_time + TIME_W'(1) - TIME_W'(LAT_FE) - head.win_end;
    assign overdue  = head_valid && past_end >= CLOSE_AT;

    logic last_overdue;
    logic last_matched;

    always_ff @(posedge clk) begin
      last_overdue <= !rst && overdue;
      last_matched <= matched;
    end

    always_comb begin
      if (!init && !rst) begin
        assert (!last_overdue || last_matched || fill_head_valid);
        assert (!was_waiting || head_valid);
        assert (!rsv_ready || level == 5'(QUEUE_DEPTH) || grant_ready);
        assert (level <= 5'(QUEUE_DEPTH));
      end
    end
  end

endmodule
