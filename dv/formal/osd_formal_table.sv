// =============================================================================
// osd_formal_table.sv : proof wrapper, context table and arming read
// =============================================================================

module osd_formal_table
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter int P           = 8,
    parameter int QUEUE_DEPTH = 2,
    parameter int ENTRIES     = 2,
    parameter bit APB_MEET    = 1'b0
) (
    input logic                        clk,
    input logic                        rst,
    input logic       [    TIME_W-1:0] time_base,
    input logic                        grant_valid,
    input osd_grant_t                  grant_data,
    input logic                        rsv_ready,
    input logic       [RPT_SLOT_W-1:0] rsv_slot,
    input logic                        pop_match,
    input logic                        match_nocontext,
    input logic                        start_before,
    input logic                        wb_valid,
    input logic       [     ONU_W-1:0] wb_onu,
    input osd_ctx_t                    wb_entry,
    input logic                        reg_req,
    input logic                        reg_we,
    input logic       [     ONU_W-1:0] reg_index,
    input logic                        reg_word,
    input logic       [          31:0] reg_wdata,
    input logic       [           3:0] reg_strb
);

  localparam int NSB = P / SUBBLOCK_SYMS;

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
  logic                      arm_grant;
  logic                      arm_rsp_valid;
  osd_ctx_t                  arm_rsp;
  logic                      fwd_valid;
  logic          [ONU_W-1:0] fwd_onu;
  osd_ctx_t                  fwd_entry;
  logic                      fill_head_valid;
  osd_bs_fill_t              fill_head;
  logic                      fill_grant_valid;
  osd_bs_fill_t              fill_grant;
  logic          [      4:0] level;
  logic                      reg_ack;
  logic          [     31:0] reg_rdata;
  logic                      wb_overflow;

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

  osd_burst_seq_table #(
      .ENTRIES(ENTRIES)
  ) u_table (
      .clk          (clk),
      .rst          (rst),
      .wb_valid     (wb_valid),
      .wb_onu       (wb_onu),
      .wb_entry     (wb_entry),
      .arm_req      (arm_req),
      .arm_onu      (arm_onu),
      .arm_grant    (arm_grant),
      .arm_rsp_valid(arm_rsp_valid),
      .arm_rsp      (arm_rsp),
      .reg_req      (reg_req),
      .reg_we       (reg_we),
      .reg_index    (reg_index),
      .reg_word     (reg_word),
      .reg_wdata    (reg_wdata),
      .reg_strb     (reg_strb),
      .reg_ack      (reg_ack),
      .reg_rdata    (reg_rdata),
      .fwd_valid    (fwd_valid),
      .fwd_onu      (fwd_onu),
      .fwd_entry    (fwd_entry),
      .wb_overflow  (wb_overflow)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A register access holds its request until the acknowledge. Its write
  // half is the acknowledge cycle of a write. A write-back in that cycle
  // waits one cycle in the table. Without APB_MEET it is for another entry,
  // and with it for the entry being written.
  logic init;
  logic write_half;
  logic wb_waiting;
  logic last_req;
  logic last_ack;
  logic last_we;
  logic last_word;
  logic [ONU_W-1:0] last_index;
  logic [31:0] last_wdata;
  logic [3:0] last_strb;

  assign write_half = reg_ack && reg_we;

  initial init = 1'b1;

  always_ff @(posedge clk) begin
    init       <= 1'b0;
    wb_waiting <= wb_valid && (write_half || wb_waiting) && !rst;
    last_req   <= reg_req && !rst;
    last_ack   <= reg_ack;
    last_we    <= reg_we;
    last_word  <= reg_word;
    last_index <= reg_index;
    last_wdata <= reg_wdata;
    last_strb  <= reg_strb;
  end

  always_comb begin
    if (init) assume (rst);
    assume (grant_data.onu < ONU_W'(ENTRIES));
    assume (wb_onu < ONU_W'(ENTRIES));
    assume (reg_index < ONU_W'(ENTRIES));
    assume (!pop_match || head_valid);
    assume (!match_nocontext || pop_match);
    if (last_req && !last_ack) begin
      assume (reg_req && reg_we == last_we && reg_word == last_word);
      assume (reg_index == last_index && reg_wdata == last_wdata && reg_strb == last_strb);
    end
    if (APB_MEET) begin
      assume (!(wb_valid && write_half) || wb_onu == reg_index);
    end else begin
      assume (!(wb_valid && write_half) || wb_onu != reg_index);
    end
  end

  // ---------------------------------------------------------------------------
  // Table contents by the interface rules
  // ---------------------------------------------------------------------------
  // A write-back writes the whole entry with valid set, and an APB write
  // changes the strobed bytes of its own word last, after a write-back of
  // the same cycle.
  localparam int IDX_W = $clog2(ENTRIES);

  osd_ctx_t    shadow  [ENTRIES];
  osd_ctx_t    after_wb;
  logic [31:0] word_now;
  logic [31:0] mask;

  function automatic logic [31:0] word_of(osd_ctx_t entry, logic word);
    return word ? {entry.valid, 11'd0, entry.freq} : {entry.clk_phase, entry.gain};
  endfunction

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{reg_strb[b]}};
    end
    after_wb = shadow[reg_index[IDX_W-1:0]];
    if (wb_valid && wb_onu == reg_index) begin
      after_wb       = wb_entry;
      after_wb.valid = 1'b1;
    end
    word_now = (word_of(after_wb, reg_word) & ~mask) | (reg_wdata & mask);
    if (reg_word) begin
      after_wb.freq  = word_now[FREQ_W-1:0];
      after_wb.valid = word_now[31];
    end else begin
      after_wb.gain      = word_now[GAIN_W-1:0];
      after_wb.clk_phase = word_now[31:16];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < ENTRIES; n++) begin
      if (rst) begin
        shadow[n] <= '0;
      end else if (write_half && reg_index == ONU_W'(n)) begin
        shadow[n] <= after_wb;
      end else if (wb_valid && wb_onu == ONU_W'(n)) begin
        shadow[n]       <= wb_entry;
        shadow[n].valid <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries as broadcast
  // ---------------------------------------------------------------------------
  // The broadcast is what the acquisition contexts take. Reset clears it,
  // because an entry not written since reset reads as zero.
  osd_ctx_t stored[ENTRIES];

  always_ff @(posedge clk) begin
    for (int n = 0; n < ENTRIES; n++) begin
      if (rst) begin
        stored[n] <= '0;
      end else if (fwd_valid && fwd_onu == ONU_W'(n)) begin
        stored[n] <= fwd_entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Armed head grant holds the entry as it stands
  // ---------------------------------------------------------------------------
  // A write-back that meets an APB write half, or a waiting write-back, is
  // broadcast one cycle late, so the broadcast entries lag the interface
  // rules in that cycle only. The head grant follows the broadcast exactly,
  // the response cycle of its arming read included.
  always_comb begin
    if (!init && !rst) begin
      assert (!head_armed || head_entry == stored[head.onu[IDX_W-1:0]]);
      for (int n = 0; n < ENTRIES; n++) begin
        assert (wb_waiting || stored[n] == shadow[n]);
      end
      assert (!fwd_valid || fwd_onu < ONU_W'(ENTRIES));
      assert (!(reg_ack && !reg_we) || reg_rdata == word_of(
          shadow[reg_index[IDX_W-1:0]], reg_word
      ));
      assert (!wb_overflow);
    end
  end

endmodule
