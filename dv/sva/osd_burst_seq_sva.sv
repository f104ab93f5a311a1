// =============================================================================
// osd_burst_seq_sva.sv : burst sequencer assertions
// =============================================================================

module osd_burst_seq_sva
  import osd_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
    input logic                  rsv_valid,
    input logic [RPT_SLOT_W-1:0] rsv_slot,
    input logic                  seq_valid,
    input logic                  seq_ready,
    input logic [RPT_SLOT_W-1:0] seq_slot,
    input logic                  mon_valid,
    input logic                  mon_ready,
    input logic [RPT_SLOT_W-1:0] mon_slot,
    input logic                  acq_start,
    input logic                  acq_ctx,
    input logic                  stk_valid,
    input logic                  stk_ctx,
    input logic                  match_nocontext,
    input logic                  hov_valid,
    input logic                  dly_active,
    input logic                  dly_first,
    input logic                  dly_last,
    input logic [     CYC_W-1:0] dly_cycle,
    input logic                  dly_trial,
    input logic                  trial_start,
    input logic                  seed_valid,
    input logic                  trial_enable,
    input logic                  ram_read,
    input logic                  ram_write,
    input logic                  ram_read_written,
    input logic                  fill_overflow,
    input logic                  wb_overflow,
    input logic                  ctx_req,
    input logic                  ctx_ack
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

  logic snap_first;

  assign snap_first = dly_trial && dly_cycle == '0;

  // Snapshot cycles sit at t0 + 137 and t0 + 138, with no window cycle on the
  // bus from t0 + 136 to t0 + 139
  a_snap_cycle :
  assert property (@(posedge clk) disable iff (rst) snap_first |-> $past(acq_start, JOB_TO_SNAP));
  a_snap_not_active :
  assert property (@(posedge clk) disable iff (rst) dly_trial |-> !dly_active);
  a_snap_off_window :
  assert property (@(posedge clk) disable iff (rst) snap_first |-> !$past(
      dly_active
  ) ##1 dly_trial && dly_cycle == CYC_W'(1) ##1 !dly_active);

  // Trial start exactly at t0 + T_TRIAL_START, with the snapshot after it
  a_start_cycle :
  assert property (@(posedge clk) disable iff (rst) trial_start |-> $past(acq_start, JOB_TO_START));
  a_start_enabled :
  assert property (@(posedge clk) disable iff (rst) trial_start |-> trial_enable);
  a_start_snap :
  assert property (@(posedge clk) disable iff (rst)
    trial_start |-> ##(T_SNAP_INTERP - T_TRIAL_START) snap_first);

  // Full seed request exactly at t0 + T_TRIAL_SEED
  a_seed_cycle :
  assert property (@(posedge clk) disable iff (rst) seed_valid |-> $past(acq_start, JOB_TO_SEED));

  // The decision can reach the equalizer by window cycle 0
  a_seed_in_time :
  assert property (@(posedge clk) disable iff (rst) seed_valid |=> !hov_valid [* SEED_TO_HOV - 1]);
  a_seed_window_follows :
  assert property (@(posedge clk) disable iff (rst)
    seed_valid |-> ##[SEED_TO_HOV:SEED_TO_HOV_MAX] hov_valid);

  // ---------------------------------------------------------------------------
  // Context table
  // ---------------------------------------------------------------------------
  a_wb_not_lost :
  assert property (@(posedge clk) disable iff (rst) !wb_overflow);
  a_ack_with_req :
  assert property (@(posedge clk) disable iff (rst) ctx_ack |-> ctx_req);

endmodule
