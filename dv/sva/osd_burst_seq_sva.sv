// =============================================================================
// osd_burst_seq_sva.sv : burst sequencer assertions
// =============================================================================

module osd_burst_seq_sva
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      rsv_valid,
    input logic     [RPT_SLOT_W-1:0] rsv_slot,
    input logic                      seq_valid,
    input logic                      seq_ready,
    input logic     [RPT_SLOT_W-1:0] seq_slot,
    input logic                      mon_valid,
    input logic                      mon_ready,
    input logic     [RPT_SLOT_W-1:0] mon_slot,
    input logic                      acq_start,
    input logic                      acq_ctx,
    input logic                      stk_valid,
    input logic                      stk_ctx,
    input logic                      match_nocontext,
    input logic     [      NCTX-1:0] ctx_busy,
    input logic     [           1:0] alloc_age,
    input logic                      hov_valid,
    input logic                      dly_active,
    input logic                      dly_first,
    input logic                      dly_last,
    input logic     [     CYC_W-1:0] dly_cycle,
    input logic                      dly_trial,
    input logic                      trial_prepare,
    input logic                      trial_start,
    input logic                      seed_valid,
    input logic                      trial_enable,
    input logic                      ram_read,
    input logic                      ram_write,
    input logic                      ram_read_written,
    input logic                      fill_overflow,
    input logic                      wb_overflow,
    input logic                      ctx_req,
    input logic                      ctx_ack,
    input logic                      ctx_we,
    input logic     [     ONU_W-1:0] ctx_index,
    input logic                      ctx_word,
    input logic     [          31:0] ctx_wdata,
    input logic                      wb_valid,
    input logic     [     ONU_W-1:0] wb_onu,
    input osd_ctx_t                  wb_entry,
    input logic     [    TIME_W-1:0] time_base,
    input logic                      rsv_ready,
    input logic                      grant_ready,
    input logic                      head_valid,
    input logic     [RPT_SLOT_W-1:0] head_slot,
    input logic     [     ONU_W-1:0] head_onu,
    input logic     [    TIME_W-1:0] head_win_end,
    input logic                      head_armed,
    input osd_ctx_t                  head_entry,
    input logic     [           4:0] grant_level,
    input logic                      pop_match,
    input logic                      fill_head_valid,
    input logic     [RPT_SLOT_W-1:0] fill_head_slot,
    input logic                      fill_grant_valid,
    input logic     [RPT_SLOT_W-1:0] fill_grant_slot,
    input logic                      fill_push_a,
    input logic     [RPT_SLOT_W-1:0] fill_slot_a,
    input logic                      fill_push_b,
    input logic     [RPT_SLOT_W-1:0] fill_slot_b,

    // table broadcast and the records that take it
    input logic     [       3:0]              ctx_strb,
    input logic     [      31:0]              ctx_rdata,
    input logic                               fwd_valid,
    input logic     [ ONU_W-1:0]              fwd_onu,
    input osd_ctx_t                           fwd_entry,
    input logic                               alloc_valid,
    input logic                               alloc_ctx,
    input logic     [  NCTX-1:0][        7:0] ctx_age,
    input logic     [  NCTX-1:0][  ONU_W-1:0] ctx_onu,
    input logic     [  NCTX-1:0][ GAIN_W-1:0] ctx_gain,
    input logic     [  NCTX-1:0][PHASE_W-1:0] ctx_clk,
    input logic     [  NCTX-1:0]              ctx_clk_valid,
    input logic     [  NCTX-1:0]              ctx_clk_done,
    input logic                               clk_valid,
    input logic                               clk_ctx,
    input logic                               move,
    input logic                               move_ctx,
    input logic                               take_now,
    input logic                               take_from_hold,
    input logic                               take_ctx,
    input logic     [ ONU_W-1:0]              take_onu,
    input logic     [FREQ_W-1:0]              take_freq,
    input logic                               take_freq_valid,
    input logic                               freq_prior_enable
);

  // closest starts at legal spacing: 48-cycle burst, 32-cycle guard, and
  // the placement error at both limits
  localparam int LEGAL_GAP = 76;
  localparam int STK_LIMIT = T_STK_DONE - T_JOB_START;

  // ---------------------------------------------------------------------------
  // One report fill per accepted grant
  // ---------------------------------------------------------------------------
  logic [RPT_SLOTS-1:0] open_slots;
  logic                 seq_fill;
  logic                 mon_fill;

  assign seq_fill = seq_valid && seq_ready;
  assign mon_fill = mon_valid && mon_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_slots <= '0;
    end else begin
      for (int s = 0; s < RPT_SLOTS; s++) begin
        if ((seq_fill && seq_slot == RPT_SLOT_W'(s)) || (mon_fill && mon_slot == RPT_SLOT_W'(s))) begin
          open_slots[s] <= 1'b0;
        end
        if (rsv_valid && rsv_slot == RPT_SLOT_W'(s)) begin
          open_slots[s] <= 1'b1;
        end
      end
    end
  end

  a_reserve_free_slot :
  assert property (@(posedge clk) disable iff (rst) rsv_valid |-> !open_slots[rsv_slot]);
  a_seq_fill_open :
  assert property (@(posedge clk) disable iff (rst) seq_fill |-> open_slots[seq_slot]);
  a_mon_fill_open :
  assert property (@(posedge clk) disable iff (rst) mon_fill |-> open_slots[mon_slot]);
  a_single_fill :
  assert property (@(posedge clk) disable iff (rst) seq_fill && mon_fill |-> seq_slot != mon_slot);
  a_fill_queue_room :
  assert property (@(posedge clk) disable iff (rst) !fill_overflow);
  a_seq_fill_held :
  assert property (@(posedge clk) disable iff (rst)
    seq_valid && !seq_ready |=> seq_valid && $stable(
      seq_slot
  ));

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  logic [TIME_W-1:0] cycle;
  logic [TIME_W-1:0] start_prev;
  logic [TIME_W-1:0] start_last;
  logic [       1:0] starts_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle       <= '0;
      starts_seen <= '0;
    end else begin
      cycle <= cycle + TIME_W'(1);
      if (acq_start) begin
        start_prev  <= start_last;
        start_last  <= cycle;
        starts_seen <= (starts_seen == 2'd2) ? 2'd2 : starts_seen + 2'd1;
      end
    end
  end

  // With both contexts busy, the two bursts in flight started less than two
  // legal gaps before this one.
  a_context_free_at_legal_spacing :
  assert property (@(posedge clk) disable iff (rst)
    match_nocontext && starts_seen == 2'd2 |-> cycle - start_prev < TIME_W'(2 * LEGAL_GAP));

  // Spacing of matched starts by their t0, which lies alloc_age - 1 cycles
  // before the match. A start at least LEGAL_GAP after the last one and two
  // gaps after the one before finds a context free. The context proof
  // states the same property.
  logic [TIME_W-1:0] t0_now;
  logic [TIME_W-1:0] t0_last;
  logic [TIME_W-1:0] t0_prev;
  logic [       1:0] acquired;
  logic              spaced;

  assign t0_now = cycle - TIME_W'(alloc_age) + TIME_W'(1);
  assign spaced = (acquired == 2'd0 || t0_now - t0_last >= TIME_W'(LEGAL_GAP))
               && (acquired != 2'd2 || t0_now - t0_prev >= TIME_W'(2 * LEGAL_GAP));

  always_ff @(posedge clk) begin
    if (rst) begin
      acquired <= '0;
    end else if (pop_match && !match_nocontext) begin
      t0_prev  <= t0_last;
      t0_last  <= t0_now;
      acquired <= (acquired == 2'd2) ? 2'd2 : acquired + 2'd1;
    end
  end

  a_context_free_spaced :
  assert property (@(posedge clk) disable iff (rst) pop_match && spaced |-> !(&ctx_busy));

  for (genvar k = 0; k < NCTX; k++) begin : g_ctx
    logic       waiting;
    logic [7:0] wait_cycles;

    always_ff @(posedge clk) begin
      if (rst) begin
        waiting     <= 1'b0;
        wait_cycles <= '0;
      end else if (acq_start && acq_ctx == 1'(k)) begin
        waiting     <= 1'b1;
        wait_cycles <= '0;
      end else if (stk_valid && stk_ctx == 1'(k)) begin
        waiting <= 1'b0;
      end else if (waiting && wait_cycles != '1) begin
        wait_cycles <= wait_cycles + 8'd1;
      end
    end

    a_stokes_in_time :
    assert property (@(posedge clk) disable iff (rst) waiting |-> wait_cycles < 8'(STK_LIMIT));
    a_stokes_for_job :
    assert property (@(posedge clk) disable iff (rst) stk_valid && stk_ctx == 1'(k) |-> waiting);
  end

  // ---------------------------------------------------------------------------
  // Handover and delay line
  // ---------------------------------------------------------------------------
  a_handover_with_cycle0 :
  assert property (@(posedge clk) disable iff (rst)
    hov_valid |-> dly_active && dly_first && dly_cycle == '0);
  a_cycle0_has_handover :
  assert property (@(posedge clk) disable iff (rst) dly_active && dly_first |-> hov_valid);
  a_window_order :
  assert property (@(posedge clk) disable iff (rst)
    dly_active && !dly_last |=> dly_active && !dly_first
                                      && dly_cycle == $past(
      dly_cycle
  ) + CYC_W'(1));
  a_ram_one_access :
  assert property (@(posedge clk) disable iff (rst) !(ram_read && ram_write));
  a_ram_read_written :
  assert property (@(posedge clk) disable iff (rst) ram_read |-> ram_read_written);

  // ---------------------------------------------------------------------------
  // Half-symbol trial
  // ---------------------------------------------------------------------------
  // The handover chooses its seed HOV_SEED_LAT - 1 cycles after hov.valid,
  // which must come after the decision at T_TRIAL_DECIDE, so the handover
  // follows the seed by at least SEED_TO_HOV. It comes at most DELAY_CYCLES -
  // T_TRIAL_SEED cycles after the seed, because window cycle 0 never lies
  // after t0.
  localparam int SEED_TO_HOV = T_TRIAL_DECIDE - T_TRIAL_SEED - (HOV_SEED_LAT - 1) + 1;
  localparam int SEED_TO_HOV_MAX = DELAY_CYCLES - T_TRIAL_SEED;
  localparam int JOB_TO_SNAP = T_SNAP_INTERP - T_JOB_START;
  localparam int JOB_TO_SEED = T_TRIAL_SEED - T_JOB_START;
  localparam int JOB_TO_START = T_TRIAL_START - T_JOB_START;
  localparam int RESET_AGE_W = 8;

  logic                   snap_first;
  logic [RESET_AGE_W-1:0] reset_age;

  // Every step below is timed from its own start, which must come after the
  // last reset.
  osd_reset_age #(
      .AGE_W(RESET_AGE_W)
  ) u_reset_age (
      .clk(clk),
      .rst(rst),
      .age(reset_age)
  );

  assign snap_first = dly_trial && dly_cycle == '0;

  // Snapshot cycles sit at t0 + 137 and t0 + 138, with no window cycle on the
  // bus from t0 + 136 to t0 + 139
  a_snap_cycle :
  assert property (@(posedge clk) disable iff (rst)
    snap_first |-> reset_age >= RESET_AGE_W'(JOB_TO_SNAP) && $past(
      acq_start, JOB_TO_SNAP
  ));
  a_snap_not_active :
  assert property (@(posedge clk) disable iff (rst) dly_trial |-> !dly_active);
  a_snap_off_window :
  assert property (@(posedge clk) disable iff (rst) snap_first && reset_age != '0 |-> !$past(
      dly_active
  ) ##1 dly_trial && dly_cycle == CYC_W'(1) ##1 !dly_active);

  // Trial start exactly at t0 + T_TRIAL_START, with the snapshot after it
  a_start_cycle :
  assert property (@(posedge clk) disable iff (rst)
    trial_start |-> reset_age >= RESET_AGE_W'(JOB_TO_START) && $past(
      acq_start, JOB_TO_START
  ));
  a_start_enabled :
  assert property (@(posedge clk) disable iff (rst) trial_start |-> trial_enable);
  a_start_snap :
  assert property (@(posedge clk) disable iff (rst)
    trial_start |-> ##(T_SNAP_INTERP - T_TRIAL_START) snap_first);

  // The rotation pair of the burst is requested ahead of its trial
  a_prepare_before_start :
  assert property (@(posedge clk) disable iff (rst)
    trial_start |-> reset_age >= RESET_AGE_W'(T_TRIAL_START - T_TRIAL_PREPARE) && $past(
      trial_prepare, T_TRIAL_START - T_TRIAL_PREPARE
  ));

  // Full seed request exactly at t0 + T_TRIAL_SEED
  a_seed_cycle :
  assert property (@(posedge clk) disable iff (rst)
    seed_valid |-> reset_age >= RESET_AGE_W'(JOB_TO_SEED) && $past(
      acq_start, JOB_TO_SEED
  ));

  // The decision can reach the equalizer by window cycle 0
  a_seed_in_time :
  assert property (@(posedge clk) disable iff (rst) seed_valid |=> !hov_valid [* SEED_TO_HOV - 1]);
  a_seed_window_follows :
  assert property (@(posedge clk) disable iff (rst)
    seed_valid |-> ##[SEED_TO_HOV:SEED_TO_HOV_MAX] hov_valid);

  // ---------------------------------------------------------------------------
  // Grant order through the queue
  // ---------------------------------------------------------------------------
  // Every slot keeps the acceptance number of its grant. Queued grants leave
  // as a fill one cycle after their pop or as a matched burst in it, in
  // acceptance order, and a fill and a match in one cycle leave fill first.
  logic [          31:0] accepted;
  logic [          31:0] slot_order  [RPT_SLOTS];
  logic [          31:0] last_left;
  logic                  left_any;
  logic                  matched;
  logic                  last_accept;
  logic [RPT_SLOT_W-1:0] last_slot;

  assign matched = pop_match && !match_nocontext;

  always_ff @(posedge clk) begin
    if (rst) begin
      accepted    <= '0;
      left_any    <= 1'b0;
      last_accept <= 1'b0;
    end else begin
      accepted    <= accepted + 32'(rsv_valid);
      last_accept <= rsv_valid;
      if (matched) begin
        last_left <= slot_order[head_slot];
        left_any  <= 1'b1;
      end else if (fill_head_valid) begin
        last_left <= slot_order[fill_head_slot];
        left_any  <= 1'b1;
      end
    end
    last_slot <= rsv_slot;
    if (rsv_valid) begin
      slot_order[rsv_slot] <= accepted;
    end
  end

  a_invalid_fill_at_once :
  assert property (@(posedge clk) disable iff (rst)
    fill_grant_valid |-> last_accept && fill_grant_slot == last_slot);
  a_head_fill_in_order :
  assert property (@(posedge clk) disable iff (rst)
    fill_head_valid && left_any |-> slot_order[fill_head_slot] > last_left);
  a_match_in_order :
  assert property (@(posedge clk) disable iff (rst)
    matched && (left_any || fill_head_valid) |->
      slot_order[head_slot] > (fill_head_valid ? slot_order[fill_head_slot] : last_left));

  // ---------------------------------------------------------------------------
  // Fill queue order
  // ---------------------------------------------------------------------------
  logic [31:0] fills_in;
  logic [31:0] fills_out;
  logic [31:0] fill_number[RPT_SLOTS];

  always_ff @(posedge clk) begin
    if (rst) begin
      fills_in  <= '0;
      fills_out <= '0;
    end else begin
      fills_in  <= fills_in + 32'(fill_push_a) + 32'(fill_push_b);
      fills_out <= fills_out + 32'(seq_fill);
    end
    if (fill_push_a) begin
      fill_number[fill_slot_a] <= fills_in;
    end
    if (fill_push_b) begin
      fill_number[fill_slot_b] <= fills_in + 32'(fill_push_a);
    end
  end

  // Each ready cycle takes one fill, so a fill waits fewer ready cycles than
  // there are slots.
  logic [7:0] fill_wait[RPT_SLOTS];

  always_ff @(posedge clk) begin
    for (int n = 0; n < RPT_SLOTS; n++) begin
      if ((fill_push_a && fill_slot_a == RPT_SLOT_W'(n))
          || (fill_push_b && fill_slot_b == RPT_SLOT_W'(n))) begin
        fill_wait[n] <= '0;
      end else if (seq_ready && fill_wait[n] != '1) begin
        fill_wait[n] <= fill_wait[n] + 8'd1;
      end
    end
  end

  a_fill_offered_in_time :
  assert property (@(posedge clk) disable iff (rst) seq_fill |-> fill_wait[seq_slot] < 8'(RPT_SLOTS));

  a_fill_queue_order :
  assert property (@(posedge clk) disable iff (rst) seq_valid |-> fill_number[seq_slot] == fills_out);
  a_fill_queue_count :
  assert property (@(posedge clk) disable iff (rst) seq_valid == (fills_in != fills_out));

  // ---------------------------------------------------------------------------
  // Grant queue progress
  // ---------------------------------------------------------------------------
  // The head leaves in the cycle its arrival offset against the window end
  // reaches CLOSE_AT, unless it is matched there.
  localparam int NSB = P / SUBBLOCK_SYMS;
  localparam int CLOSE_AT = (PLACE_TOL / SUBBLOCK_SYMS + NSB - 1) / NSB;

  logic signed [TIME_W-1:0] past_end;

  assign past_end = time_base - TIME_W'(LAT_FE) - head_win_end;

  a_head_closes :
  assert property (@(posedge clk) disable iff (rst)
    head_valid && past_end >= CLOSE_AT && !matched |=> fill_head_valid);
  a_head_loads :
  assert property (@(posedge clk) disable iff (rst)
    !head_valid && grant_level != '0 |=> head_valid);
  a_grant_port_free :
  assert property (@(posedge clk) disable iff (rst)
    rsv_ready && grant_level < 5'(GRANT_DEPTH) |-> grant_ready);

  // ---------------------------------------------------------------------------
  // Context table contents
  // ---------------------------------------------------------------------------
  // Table entries by the interface rules, a write-back first and an APB word
  // written last in one cycle. The armed head grant holds its entry as it
  // stands, except in the cycle after a write-back, which may wait one cycle
  // in the table.
  osd_ctx_t        table_entry[NONU];
  osd_ctx_t        apb_entry;
  osd_ctx_t        apb_sent;
  osd_ctx_t        wb_first;
  logic            write_half;

  function automatic logic [31:0] word_of(osd_ctx_t entry, logic word);
    return word ? {entry.valid, 11'd0, entry.freq} : {entry.clk_phase, entry.gain};
  endfunction

  // strobed bytes of the APB word over one word of an entry
  function automatic osd_ctx_t merge_apb(osd_ctx_t entry);
    logic [31:0] mask;
    logic [31:0] word;
    osd_ctx_t    merged;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{ctx_strb[b]}};
    end
    word   = (word_of(entry, ctx_word) & ~mask) | (ctx_wdata & mask);
    merged = entry;
    if (ctx_word) begin
      merged.freq  = word[FREQ_W-1:0];
      merged.valid = word[31];
    end else begin
      merged.gain      = word[GAIN_W-1:0];
      merged.clk_phase = word[31:16];
    end
    return merged;
  endfunction

  assign write_half = ctx_ack && ctx_we;

  always_comb begin
    wb_first = table_entry[ctx_index];
    if (wb_valid && wb_onu == ctx_index) begin
      wb_first       = wb_entry;
      wb_first.valid = 1'b1;
    end
    apb_entry = merge_apb(wb_first);
    apb_sent  = merge_apb(table_entry[ctx_index]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int n = 0; n < NONU; n++) begin
        table_entry[n] <= '0;
      end
    end else begin
      if (wb_valid) begin
        table_entry[wb_onu]       <= wb_entry;
        table_entry[wb_onu].valid <= 1'b1;
      end
      if (write_half) begin
        table_entry[ctx_index] <= apb_entry;
      end
    end
  end

  a_armed_entry_current :
  assert property (@(posedge clk) disable iff (rst) head_armed && reset_age != '0 && !$past(
      wb_valid
  ) |-> head_entry == table_entry[head_onu]);

  // ---------------------------------------------------------------------------
  // Context table
  // ---------------------------------------------------------------------------
  a_wb_not_lost :
  assert property (@(posedge clk) disable iff (rst) !wb_overflow);
  a_ack_with_req :
  assert property (@(posedge clk) disable iff (rst) ctx_ack |-> ctx_req);

  // ---------------------------------------------------------------------------
  // Table reads and the write broadcast
  // ---------------------------------------------------------------------------
  // The broadcast follows the interface rules, except that a write-back
  // meeting an APB write half, or a write-back already waiting, is
  // broadcast one cycle late.
  osd_ctx_t             sent_entry  [NONU];
  osd_ctx_t             wb_full;
  logic                 wb_waiting;
  logic     [ONU_W-1:0] waiting_onu;

  always_comb begin
    wb_full       = wb_entry;
    wb_full.valid = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wb_waiting <= 1'b0;
      for (int n = 0; n < NONU; n++) begin
        sent_entry[n] <= '0;
      end
    end else begin
      wb_waiting <= wb_valid && (write_half || wb_waiting);
      if (fwd_valid) begin
        sent_entry[fwd_onu] <= fwd_entry;
      end
    end
    waiting_onu <= wb_onu;
  end

  a_ctx_read_current :
  assert property (@(posedge clk) disable iff (rst)
    ctx_ack && !ctx_we |-> ctx_rdata == word_of(table_entry[ctx_index], ctx_word));
  // An APB write half is broadcast over the entry as read. A write-back of
  // the same cycle waits and is broadcast in the next cycle with the APB
  // bytes on top (a_wb_sent_late).
  a_ctx_write_sent :
  assert property (@(posedge clk) disable iff (rst)
    write_half && ctx_strb != '0 |-> fwd_valid && fwd_onu == ctx_index && fwd_entry == apb_sent);
  a_ctx_write_no_strobe :
  assert property (@(posedge clk) disable iff (rst) write_half && ctx_strb == '0 |-> !fwd_valid);
  a_wb_sent :
  assert property (@(posedge clk) disable iff (rst)
    wb_valid && !write_half && !wb_waiting |-> fwd_valid && fwd_onu == wb_onu && fwd_entry == wb_full);
  a_wb_sent_late :
  assert property (@(posedge clk) disable iff (rst)
    wb_waiting |-> fwd_valid && fwd_onu == waiting_onu && fwd_entry == table_entry[waiting_onu]);

  // ---------------------------------------------------------------------------
  // Consumed fields against the last broadcast before consumption
  // ---------------------------------------------------------------------------
  // A context allocated from an armed head grant holds the table entry of
  // its ONU in every field not yet consumed: the gain up to T_AGC_DONE, the
  // clock phase up to its clock result and the frequency up to the
  // handover, which takes the broadcast of its own cycle.
  logic     [NCTX-1:0] armed;
  logic                hold_armed;
  osd_ctx_t            take_entry;

  always_ff @(posedge clk) begin
    if (rst) begin
      armed      <= '0;
      hold_armed <= 1'b0;
    end else begin
      if (alloc_valid) begin
        armed[alloc_ctx] <= head_armed;
      end
      if (move) begin
        hold_armed <= armed[move_ctx];
      end
    end
  end

  assign take_entry = (fwd_valid && fwd_onu == take_onu) ? fwd_entry : sent_entry[take_onu];

  for (genvar k = 0; k < NCTX; k++) begin : g_consume
    a_gain_at_consumption :
    assert property (@(posedge clk) disable iff (rst)
      ctx_busy[k] && armed[k] && ctx_age[k] == 8'(T_AGC_DONE)
        |-> ctx_gain[k] == sent_entry[ctx_onu[k]].gain);
    a_clock_at_consumption :
    assert property (@(posedge clk) disable iff (rst)
      clk_valid && clk_ctx == 1'(k) && ctx_busy[k] && armed[k] && !ctx_clk_done[k]
        && ctx_age[k] <= 8'(T_CLK_DONE)
        |-> ctx_clk[k] == sent_entry[ctx_onu[k]].clk_phase
            && ctx_clk_valid[k] == sent_entry[ctx_onu[k]].valid);
  end

  a_freq_at_handover :
  assert property (@(posedge clk) disable iff (rst)
    take_now && (take_from_hold ? hold_armed : armed[take_ctx])
      |-> take_freq == take_entry.freq
          && take_freq_valid == (freq_prior_enable && take_entry.valid));

endmodule
