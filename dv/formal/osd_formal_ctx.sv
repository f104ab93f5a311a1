// =============================================================================
// osd_formal_ctx.sv : proof wrapper, acquisition contexts at legal spacing
// =============================================================================

module osd_formal_ctx
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter int P          = 8,
    parameter bit INDUCTION  = 1'b1,
    parameter int GAP_ONE    = 76,
    parameter int STK_LAST   = osd_pkg::T_STK_DONE,
    parameter int TAKE_FIRST = osd_pkg::DELAY_CYCLES - 8,
    parameter int TAKE_LAST  = osd_pkg::DELAY_CYCLES + 8
) (
    input logic           clk,
    input logic           rst,
    input logic           start_req,
    input logic     [1:0] start_age,
    input logic           alloc_pick,
    input logic           stk_valid,
    input logic           stk_ctx,
    input logic           take_now,
    input logic           clk_valid,
    input logic           clk_ctx,
    input logic           clk_weak,
    input logic           fwd_valid,
    input logic           fwd_onu_bit,
    input osd_ctx_t       fwd_entry,
    input logic           alloc_onu_bit,
    input osd_ctx_t       alloc_entry
);

  // GAP_ONE is the closest spacing of two starts at the legal guard: a
  // 48-cycle burst, a 32-cycle guard and the placement error at both limits.
  // Every second start is two gaps apart. The timing parameters are lowered
  // only for the check that the environment can reach both contexts busy.
  localparam int GAP_TWO = 2 * GAP_ONE;
  localparam int CNT_W = 8;
  localparam int RING = 4;

  typedef logic [CNT_W-1:0] count_t;

  logic          [ NCTX-1:0]      busy;
  logic          [ NCTX-1:0][7:0] age;
  logic                           alloc_valid;
  logic                           alloc_ctx;
  logic          [SEQ_W-1:0]      alloc_seq;
  logic                           take_valid;
  logic          [SEQ_W-1:0]      take_seq;
  logic                           take_ctx;
  osd_bs_event_t                  alloc_event;
  logic          [ONU_W-1:0]      alloc_onu;
  logic          [ONU_W-1:0]      fwd_onu;
  osd_acq_t                       take_acq;

  assign alloc_onu = ONU_W'(alloc_onu_bit);
  assign fwd_onu = ONU_W'(fwd_onu_bit);

  assign alloc_valid = start_req && !(&busy);
  assign alloc_ctx = (&(~busy)) ? alloc_pick : busy[0];

  always_comb begin
    alloc_event     = '0;
    alloc_event.seq = alloc_seq;
    alloc_event.ctx = alloc_ctx;
  end

  osd_burst_seq_ctx #(
      .P(P)
  ) u_ctx (
      .clk              (clk),
      .rst              (rst),
      .freq_prior_enable(1'b1),
      .trial_enable     (1'b0),
      .alloc_valid      (alloc_valid),
      .alloc_ctx        (alloc_ctx),
      .alloc_seq        (alloc_seq),
      .alloc_onu        (alloc_onu),
      .alloc_entry      (alloc_entry),
      .alloc_age        (start_age),
      .alloc_event      (alloc_event),
      .live_word        ('0),
      .upd_seq          ('0),
      .upd_trunc        (1'b0),
      .upd_trunc_early  (1'b0),
      .agc_done         (1'b0),
      .agc_gain         ('0),
      .clk_valid        (clk_valid),
      .clk_ctx          (clk_ctx),
      .clk_phase        ('0),
      .clk_weak         (clk_weak),
      .pmd_valid        (1'b0),
      .pmd_ctx          (1'b0),
      .pmd_tau          ('0),
      .pmd_p1           ('0),
      .pmd_p2           ('0),
      .pmd_p3           ('0),
      .pmd_weak         (1'b0),
      .stk_valid        (stk_valid),
      .stk_ctx          (stk_ctx),
      .stk_a_re         ('0),
      .stk_a_im         ('0),
      .stk_b_re         ('0),
      .stk_b_im         ('0),
      .stk_confident    (1'b0),
      .stk_conf_ratio   ('0),
      .stk_pdl          ('0),
      .fwd_valid        (fwd_valid),
      .fwd_onu          (fwd_onu),
      .fwd_entry        (fwd_entry),
      .take_valid       (take_valid),
      .take_seq         (take_seq),
      .take_ctx         (take_ctx),
      .take_trunc_early (1'b0),
      .take_collision   (1'b0),
      .take_t_detect    ('0),
      .take_acq         (take_acq),
      .snap_valid       (),
      .snap_index       (),
      .snap_word        (),
      .trial_gain       (),
      .trial_clk_phase  (),
      .trial_start      (),
      .trial_pmd_tau    (),
      .trial_pmd_p1     (),
      .trial_pmd_p2     (),
      .trial_pmd_p3     (),
      .trial_pmd_weak   (),
      .seed_valid       (),
      .seed_a_re        (),
      .seed_a_im        (),
      .seed_b_re        (),
      .seed_b_im        (),
      .seed_confident   (),
      .busy             (busy),
      .age              (age)
  );

  // ---------------------------------------------------------------------------
  // Bursts in flight, in start order
  // ---------------------------------------------------------------------------
  // Each entry holds a burst from its match to window cycle 0, with its age
  // in cycles since t0. A start is matched in cycle t0 (age 1) or t0 + 1
  // (age 2). Ages keep counting after the entry is taken, so the last two
  // entries always give the spacing of the next start.
  typedef logic [1:0] slot_t;

  logic                         init;
  logic                         seen_one;
  logic                         seen_two;
  logic   [RING-1:0]            ring_valid;
  logic   [RING-1:0][SEQ_W-1:0] ring_seq;
  logic   [RING-1:0]            ring_ctx;
  count_t                       ring_age   [RING];
  slot_t                        head_ptr;
  slot_t                        tail_ptr;
  slot_t                        last_ptr;
  slot_t                        prev_ptr;
  slot_t                        count;
  logic                         head_due;
  logic                         head_late;
  count_t                       shift;

  function automatic count_t bump(count_t value);
    return (value == '1) ? value : value + count_t'(1);
  endfunction

  assign shift      = count_t'(start_age) - count_t'(1);
  assign last_ptr   = tail_ptr - slot_t'(1);
  assign prev_ptr   = tail_ptr - slot_t'(2);
  assign count      = tail_ptr - head_ptr;
  assign take_valid = take_now && ring_valid[head_ptr];
  assign take_seq   = ring_seq[head_ptr];
  assign take_ctx   = ring_ctx[head_ptr];
  assign head_due   = ring_valid[head_ptr] && ring_age[head_ptr] >= count_t'(TAKE_FIRST);
  assign head_late  = ring_valid[head_ptr] && ring_age[head_ptr] >= count_t'(TAKE_LAST);

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_one   <= 1'b0;
      seen_two   <= 1'b0;
      alloc_seq  <= '0;
      ring_valid <= '0;
      head_ptr   <= '0;
      tail_ptr   <= '0;
    end else begin
      if (alloc_valid) begin
        seen_one             <= 1'b1;
        seen_two             <= seen_one;
        alloc_seq            <= alloc_seq + SEQ_W'(1);
        ring_valid[tail_ptr] <= 1'b1;
        tail_ptr             <= tail_ptr + slot_t'(1);
      end
      if (take_valid) begin
        ring_valid[head_ptr] <= 1'b0;
        head_ptr             <= head_ptr + slot_t'(1);
      end
    end
    for (int i = 0; i < RING; i++) begin
      if (alloc_valid && tail_ptr == slot_t'(i)) begin
        ring_seq[i] <= alloc_seq;
        ring_ctx[i] <= alloc_ctx;
        ring_age[i] <= count_t'(start_age);
      end else begin
        ring_age[i] <= bump(ring_age[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context owners and Stokes results
  // ---------------------------------------------------------------------------
  slot_t [NCTX-1:0] owner;
  logic  [NCTX-1:0] delivered;

  for (genvar k = 0; k < NCTX; k++) begin : g_owner
    always_ff @(posedge clk) begin
      if (rst) begin
        delivered[k] <= 1'b0;
      end else if (alloc_valid && alloc_ctx == 1'(k)) begin
        delivered[k] <= 1'b0;
      end else if (stk_valid && stk_ctx == 1'(k)) begin
        delivered[k] <= 1'b1;
      end
      if (alloc_valid && alloc_ctx == 1'(k)) begin
        owner[k] <= tail_ptr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table entries as broadcast, two ONUs
  // ---------------------------------------------------------------------------
  // The entries start free. The armed head grant holds the broadcast entry
  // of its ONU, which the table proof shows, so the allocation takes it.
  osd_ctx_t stored[2];

  function automatic osd_ctx_t stored_now(logic onu_bit, osd_ctx_t entry_zero, osd_ctx_t entry_one,
                                          logic write, logic write_bit, osd_ctx_t written);
    if (write && write_bit == onu_bit) return written;
    return onu_bit ? entry_one : entry_zero;
  endfunction

  always_ff @(posedge clk) begin
    if (fwd_valid) begin
      stored[fwd_onu_bit] <= fwd_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  initial init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (rst);
    assume (start_age == 2'd1 || start_age == 2'd2);
    if (start_req && seen_one) assume (ring_age[last_ptr] >= count_t'(GAP_ONE) + shift);
    if (start_req && seen_two) assume (ring_age[prev_ptr] >= count_t'(GAP_TWO) + shift);
    if (stk_valid) assume (busy[stk_ctx] && !delivered[stk_ctx]);
    for (int k = 0; k < NCTX; k++) begin
      if (busy[k] && !delivered[k] && ring_age[owner[k]] >= count_t'(STK_LAST))
        assume (stk_valid && stk_ctx == 1'(k));
    end
    if (take_now) assume (head_due);
    if (head_late) assume (take_now);
    if (clk_valid) assume (busy[clk_ctx] && !u_ctx.ctx[clk_ctx].clk_done);
    assume (alloc_entry == stored[alloc_onu_bit]);
  end

  // ---------------------------------------------------------------------------
  // A start at legal spacing always finds a free context
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init && !rst) begin
      assert (!start_req || !(&busy));
    end
  end

  // ---------------------------------------------------------------------------
  // Every use takes the table as it stood before the field was consumed
  // ---------------------------------------------------------------------------
  // A busy context holds the entry of its ONU in every field not yet
  // consumed, the gain up to T_AGC_DONE and the clock phase up to
  // T_CLK_DONE or its clock result. The handover register holds the
  // frequency, and the handover takes the write of its own cycle.
  logic     take_bit;
  osd_ctx_t take_entry;

  assign take_bit = u_ctx.take_hold ? u_ctx.hold.onu[0] : u_ctx.ctx[take_ctx].onu[0];
  assign take_entry = stored_now(take_bit, stored[0], stored[1], fwd_valid, fwd_onu_bit, fwd_entry);

  always_comb begin
    if (!init && !rst) begin
      for (int k = 0; k < NCTX; k++) begin
        if (busy[k]) begin
          assert (u_ctx.ctx[k].onu[ONU_W-1:1] == '0);
          assert (u_ctx.ctx[k].freq == stored[u_ctx.ctx[k].onu[0]].freq);
          assert (u_ctx.ctx[k].freq_valid == stored[u_ctx.ctx[k].onu[0]].valid);
          if (age[k] <= 8'(T_AGC_DONE)) begin
            assert (u_ctx.ctx[k].gain_ctx == stored[u_ctx.ctx[k].onu[0]].gain);
          end
          if (!u_ctx.ctx[k].clk_done && age[k] <= 8'(T_CLK_DONE)) begin
            assert (u_ctx.ctx[k].clk_ctx == stored[u_ctx.ctx[k].onu[0]].clk_phase);
            assert (u_ctx.ctx[k].clk_ctx_valid == stored[u_ctx.ctx[k].onu[0]].valid);
          end
        end
      end
      if (u_ctx.hold_valid) begin
        assert (u_ctx.hold.onu[ONU_W-1:1] == '0);
        assert (u_ctx.hold.freq == stored[u_ctx.hold.onu[0]].freq);
        assert (u_ctx.hold.freq_valid == stored[u_ctx.hold.onu[0]].valid);
      end
      if (u_ctx.take_hold || u_ctx.take_live) begin
        assert (take_acq.freq_prior == take_entry.freq);
        assert (take_acq.freq_prior_valid == take_entry.valid);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  // Entries between head and tail are in flight, at most three, in start
  // order and spaced as the starts were. Every entry but the oldest owns
  // its busy context, and the oldest is in its context or in the handover
  // register. A busy context is at most one cycle past the Stokes limit.
  logic  seen_three;
  slot_t third_ptr;

  assign third_ptr = tail_ptr - slot_t'(3);

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_three <= 1'b0;
    end else if (alloc_valid) begin
      seen_three <= seen_two;
    end
  end

  function automatic logic spaced(count_t older_age, count_t newer_age, int gap);
    return older_age == '1 || (CNT_W + 1)'(older_age) >= (CNT_W + 1)'(newer_age) + (CNT_W + 1)'(gap);
  endfunction

  function automatic logic owns(logic [NCTX-1:0] busy_now, slot_t [NCTX-1:0] owners, logic ctx,
                                slot_t slot);
    return busy_now[ctx] && owners[ctx] == slot;
  endfunction

  if (INDUCTION) begin : g_invariants
    always_comb begin
      if (!init && !rst) begin
        assert (count != slot_t'(0) || !ring_valid[head_ptr]);
        assert (count == slot_t'(0) || seen_one);
        assert (count < slot_t'(2) || seen_two);
        assert (count < slot_t'(3) || seen_three);
        assert (!seen_two || seen_one);
        assert (!seen_three || seen_two);
        assert (!seen_one || ring_seq[last_ptr] + SEQ_W'(1) == alloc_seq);
        assert (!seen_two || ring_seq[prev_ptr] + SEQ_W'(1) == ring_seq[last_ptr]);
        assert (!seen_three || ring_seq[third_ptr] + SEQ_W'(1) == ring_seq[prev_ptr]);
        assert (!seen_two || spaced(ring_age[prev_ptr], ring_age[last_ptr], GAP_ONE));
        assert (!seen_three || spaced(ring_age[third_ptr], ring_age[prev_ptr], GAP_ONE));
        assert (!seen_three || spaced(ring_age[third_ptr], ring_age[last_ptr], GAP_TWO));
        assert (!seen_one || ring_age[last_ptr] != '0);

        for (int i = 0; i < RING; i++) begin
          assert (ring_valid[i] == (slot_t'(slot_t'(i) - head_ptr) < count));
          assert (!ring_valid[i] || ring_age[i] <= count_t'(TAKE_LAST));
          if (ring_valid[i] && slot_t'(i) != head_ptr) begin
            assert (owns(busy, owner, ring_ctx[i], slot_t'(i)));
          end
        end

        if (ring_valid[head_ptr]) begin
          assert (owns(busy, owner, ring_ctx[head_ptr], head_ptr) ||
                  (u_ctx.hold_valid && u_ctx.hold.seq == ring_seq[head_ptr]));
        end
        if (u_ctx.hold_valid) begin
          assert (ring_valid[head_ptr] && u_ctx.hold.seq == ring_seq[head_ptr]);
          assert (!owns(busy, owner, ring_ctx[head_ptr], head_ptr));
        end

        for (int k = 0; k < NCTX; k++) begin
          if (busy[k]) begin
            assert (ring_valid[owner[k]] && ring_ctx[owner[k]] == 1'(k));
            assert (u_ctx.ctx[k].seq == ring_seq[owner[k]]);
            assert (u_ctx.ctx[k].stk_done == delivered[k]);
            assert (ring_age[owner[k]] <= count_t'(STK_LAST) + count_t'(delivered[k]));
          end
        end
        if (&busy) begin
          assert (owner[0] != owner[1]);
          assert (u_ctx.older == (slot_t'(owner[0] - head_ptr) > slot_t'(owner[1] - head_ptr)));
        end
      end
    end
  end

endmodule
