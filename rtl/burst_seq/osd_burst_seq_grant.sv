// =============================================================================
// osd_burst_seq_grant.sv : grant intake, validity, queue and head window
// =============================================================================

module osd_burst_seq_grant
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter  int P           = 64,
    parameter  int QUEUE_DEPTH = GRANT_DEPTH,
    localparam int NSB         = P / SUBBLOCK_SYMS
) (
    input logic              clk,
    input logic              rst,
    input logic [TIME_W-1:0] time_base,

    // grant stream and slot reservation
    input  logic                        grant_valid,
    input  osd_grant_t                  grant_data,
    output logic                        grant_ready,
    input  logic                        rsv_ready,
    input  logic       [RPT_SLOT_W-1:0] rsv_slot,
    output logic                        rsv_valid,

    // matching
    input  logic                      pop_match,
    input  logic                      match_nocontext,
    input  logic                      start_before,
    output logic                      head_valid,
    output osd_bs_grant_t             head,
    output logic                      head_armed,
    output osd_ctx_t                  head_entry,
    output logic          [2*NSB-1:0] head_before,
    output logic          [2*NSB-1:0] head_inside,

    // arming read of the context table
    output logic                 arm_req,
    output logic     [ONU_W-1:0] arm_onu,
    input  logic                 arm_grant,
    input  logic                 arm_rsp_valid,
    input  osd_ctx_t             arm_rsp,
    input  logic                 fwd_valid,
    input  logic     [ONU_W-1:0] fwd_onu,
    input  osd_ctx_t             fwd_entry,

    // reports without data
    output logic         fill_head_valid,
    output osd_bs_fill_t fill_head,
    output logic         fill_grant_valid,
    output osd_bs_fill_t fill_grant,

    output logic [4:0] level
);

  // ---------------------------------------------------------------------------
  // Window edges in sub-blocks
  // ---------------------------------------------------------------------------
  localparam int NF = 2 * NSB;
  localparam int TOL_SUB = PLACE_TOL / SUBBLOCK_SYMS;
  localparam int OVL_CYC = (2 * PLACE_TOL + P - 1) / P;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  function automatic int ceil_div(int num, int den);
    return (num >= 0) ? (num + den - 1) / den : -((-num) / den);
  endfunction

  localparam int CLOSE_AT = ceil_div(TOL_SUB, NSB);

  // ---------------------------------------------------------------------------
  // Validity checks
  // ---------------------------------------------------------------------------
  logic                      accept;
  logic                      prev_valid;
  logic         [TIME_W-1:0] prev_end;
  logic signed  [TIME_W-1:0] lead;
  logic signed  [TIME_W-1:0] gap;
  osd_invalid_e              code;
  logic         [TIME_W-1:0] win_end_in;

  assign accept     = grant_valid && grant_ready;
  assign rsv_valid  = accept;
  assign lead       = grant_data.win_start - time_base;
  assign gap        = grant_data.win_start - prev_end;
  assign win_end_in = grant_data.win_start + TIME_W'(grant_data.win_width);

  always_comb begin
    if (grant_data.length < LEN_W'(LEN_MIN)) begin
      code = INV_LENGTH;
    end else if (grant_data.win_width == '0) begin
      code = INV_WINDOW;
    end else if (lead < GRANT_LEAD) begin
      code = INV_LATE;
    end else if (prev_valid && gap < OVL_CYC) begin
      code = INV_OVERLAP;
    end else begin
      code = INV_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      prev_valid <= 1'b0;
    end else if (accept && code == INV_NONE) begin
      prev_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && code == INV_NONE) begin
      prev_end <= win_end_in + TIME_W'(grant_data.length);
    end
  end

  // ---------------------------------------------------------------------------
  // Grant queue
  // ---------------------------------------------------------------------------
  osd_bs_grant_t             mem        [QUEUE_DEPTH];
  logic          [PTR_W-1:0] wr_ptr;
  logic          [PTR_W-1:0] rd_ptr;
  logic          [      4:0] count;
  logic                      push;
  logic                      pop;
  logic                      close;
  osd_bs_grant_t             push_entry;

  assign push                 = accept && code == INV_NONE;
  assign push_entry.onu       = grant_data.onu;
  assign push_entry.tag       = grant_data.tag;
  assign push_entry.win_start = grant_data.win_start;
  assign push_entry.win_end   = win_end_in;
  assign push_entry.length    = grant_data.length;
  assign push_entry.fmt       = grant_data.fmt;
  assign push_entry.slot      = rsv_slot;

  assign grant_ready          = !rst && count != 5'(QUEUE_DEPTH) && rsv_ready;
  assign level                = count;

  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= push_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(push);
      rd_ptr <= rd_ptr + PTR_W'(pop);
      count  <= count + 5'(push) - 5'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Head grant and its window position
  // ---------------------------------------------------------------------------
  // The head grant is the queue entry at rd_ptr. rel is the arrival cycle of
  // the live bus minus the window start, rel_end the same against the window
  // end, both for the current cycle. Both are computed every cycle for the
  // entry at rd_ptr and for the one behind it, and the registered pop picks
  // one. The detector decision arrives late in the cycle, so it only steps
  // the pointers and never reaches the subtractors or the head fields.
  logic signed [TIME_W-1:0] rel;
  logic signed [TIME_W-1:0] rel_end;
  logic signed [TIME_W-1:0] rel_stay;
  logic signed [TIME_W-1:0] rel_end_stay;
  logic signed [TIME_W-1:0] rel_step;
  logic signed [TIME_W-1:0] rel_end_step;
  logic                     popped;
  logic                     early_seen;
  logic                     load;
  logic        [TIME_W-1:0] behind_start;
  logic        [TIME_W-1:0] behind_end;
  logic        [TIME_W-1:0] next_arrival;

  assign close        = head_valid && !pop_match && rel_end >= CLOSE_AT;
  assign pop          = head_valid && (pop_match || close);
  assign load         = pop ? (count >= 5'd2) : (!head_valid && count != '0);
  assign head         = mem[rd_ptr];
  assign behind_start = mem[rd_ptr+PTR_W'(1)].win_start;
  assign behind_end   = mem[rd_ptr+PTR_W'(1)].win_end;
  assign next_arrival = time_base + TIME_W'(1) - TIME_W'(LAT_FE);

  always_ff @(posedge clk) begin
    if (rst) begin
      head_valid <= 1'b0;
      early_seen <= 1'b0;
      popped     <= 1'b0;
    end else begin
      popped <= pop;
      if (load) begin
        head_valid <= 1'b1;
        early_seen <= 1'b0;
      end else begin
        head_valid <= head_valid && !pop;
        early_seen <= early_seen || start_before;
      end
    end
  end

  // An entry that becomes the head was written at least one cycle before,
  // so both candidates read settled queue words.
  always_ff @(posedge clk) begin
    rel_stay     <= next_arrival - head.win_start;
    rel_end_stay <= next_arrival - head.win_end;
    rel_step     <= next_arrival - behind_start;
    rel_end_step <= next_arrival - behind_end;
  end

  assign rel     = popped ? rel_step : rel_stay;
  assign rel_end = popped ? rel_end_step : rel_end_stay;

  for (genvar p = 0; p < NF; p++) begin : g_pos
    localparam int OFF = p - NSB;
    localparam int FIRST = ceil_div(-TOL_SUB - OFF, NSB);
    localparam int AFTER = ceil_div(TOL_SUB - OFF, NSB);

    assign head_before[p] = rel < FIRST;
    assign head_inside[p] = rel >= FIRST && rel_end < AFTER;
  end

  // ---------------------------------------------------------------------------
  // Arming read, with forwarding of later table writes
  // ---------------------------------------------------------------------------
  logic arm_pend;
  logic arm_busy;
  logic arm_stale;
  logic arm_busy_next;
  logic fwd_hit;

  assign arm_req       = head_valid && arm_pend && !arm_busy;
  assign arm_onu       = head.onu;
  assign arm_busy_next = (arm_busy && !arm_rsp_valid) || arm_grant;
  assign fwd_hit       = fwd_valid && fwd_onu == head.onu;

  always_ff @(posedge clk) begin
    if (rst) begin
      arm_pend   <= 1'b0;
      arm_busy   <= 1'b0;
      arm_stale  <= 1'b0;
      head_armed <= 1'b0;
    end else begin
      arm_busy <= arm_busy_next;
      if (arm_grant) begin
        arm_pend <= 1'b0;
      end
      if (arm_rsp_valid) begin
        arm_stale <= 1'b0;
        if (!arm_stale) begin
          head_armed <= 1'b1;
        end
      end
      if (load || pop) begin
        arm_pend   <= load;
        arm_stale  <= arm_busy_next;
        head_armed <= 1'b0;
      end
    end
  end

  // The response of a read issued last cycle and a write in this cycle meet
  // here, and the write is newer, so it wins.
  always_ff @(posedge clk) begin
    if (fwd_hit && (head_armed || (arm_rsp_valid && !arm_stale))) begin
      head_entry <= fwd_entry;
    end else if (arm_rsp_valid && !arm_stale) begin
      head_entry <= arm_rsp;
    end
  end

  // ---------------------------------------------------------------------------
  // Reports without data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      fill_head_valid  <= 1'b0;
      fill_grant_valid <= 1'b0;
    end else begin
      fill_head_valid  <= pop && (close || match_nocontext);
      fill_grant_valid <= accept && code != INV_NONE;
    end
  end

  always_ff @(posedge clk) begin
    fill_head.slot      <= head.slot;
    fill_head.tag       <= head.tag;
    fill_head.onu       <= head.onu;
    fill_head.fmt       <= head.fmt;
    fill_head.invalid   <= INV_NONE;
    fill_head.collision <= !close;
    if (!close) begin
      fill_head.status <= ST_COLLISION;
    end else if (early_seen || start_before) begin
      fill_head.status <= ST_EARLY;
    end else begin
      fill_head.status <= ST_MISSED;
    end

    fill_grant.slot      <= rsv_slot;
    fill_grant.tag       <= grant_data.tag;
    fill_grant.onu       <= grant_data.onu;
    fill_grant.fmt       <= grant_data.fmt;
    fill_grant.status    <= ST_INVALID;
    fill_grant.invalid   <= code;
    fill_grant.collision <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^grant_data.reserved;

endmodule
