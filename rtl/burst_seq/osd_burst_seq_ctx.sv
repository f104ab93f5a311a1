// =============================================================================
// osd_burst_seq_ctx.sv : acquisition contexts, snapshots and handover register
// =============================================================================

module osd_burst_seq_ctx
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter  int P      = 64,
    localparam int HALF_W = 2 * P * FE_W
) (
    input logic               clk,
    input logic               rst,
    input logic               freq_prior_enable,
    input logic               trial_enable,
    input logic               offset_enable,
    input logic signed [15:0] gd_coef,

    // allocation at a match
    input logic                      alloc_valid,
    input logic                      alloc_ctx,
    input logic          [SEQ_W-1:0] alloc_seq,
    input logic          [ONU_W-1:0] alloc_onu,
    input osd_ctx_t                  alloc_entry,
    input logic          [      1:0] alloc_age,
    input osd_bs_event_t             alloc_event,

    // live bus and truncation of the current burst
    input logic [      3:0][HALF_W-1:0] live_word,
    input logic [SEQ_W-1:0]             upd_seq,
    input logic                         upd_trunc,
    input logic                         upd_trunc_early,

    // live results
    input logic                        agc_done,
    input logic        [   GAIN_W-1:0] agc_gain,
    input logic                        clk_valid,
    input logic                        clk_ctx,
    input logic        [  PHASE_W-1:0] clk_phase,
    input logic                        clk_weak,
    input logic                        pmd_valid,
    input logic                        pmd_ctx,
    input logic        [PMD_TAU_W-1:0] pmd_tau,
    input logic signed [  JONES_W-1:0] pmd_p1,
    input logic signed [  JONES_W-1:0] pmd_p2,
    input logic signed [  JONES_W-1:0] pmd_p3,
    input logic                        pmd_weak,
    input logic                        stk_valid,
    input logic                        stk_ctx,
    input logic signed [  JONES_W-1:0] stk_a_re,
    input logic signed [  JONES_W-1:0] stk_a_im,
    input logic signed [  JONES_W-1:0] stk_b_re,
    input logic signed [  JONES_W-1:0] stk_b_im,
    input logic                        stk_confident,
    input logic        [         15:0] stk_conf_ratio,
    input logic signed [         15:0] stk_pdl,

    // table writes
    input logic                 fwd_valid,
    input logic     [ONU_W-1:0] fwd_onu,
    input osd_ctx_t             fwd_entry,

    // handover with window cycle 0
    input  logic                  take_valid,
    input  logic     [ SEQ_W-1:0] take_seq,
    input  logic                  take_ctx,
    input  logic                  take_trunc_early,
    input  logic                  take_collision,
    input  logic     [TIME_W-1:0] take_t_detect,
    output osd_acq_t              take_acq,

    // half-symbol trial
    output logic                                    snap_valid,
    output logic                                    snap_index,
    output logic        [          3:0][HALF_W-1:0] snap_word,
    output logic        [   GAIN_W-1:0]             trial_gain,
    output logic        [  PHASE_W-1:0]             trial_clk_phase,
    output logic                                    trial_prepare,
    output logic signed [   FREQ_W-1:0]             trial_offset,
    output logic                                    trial_use_offset,
    output logic                                    trial_start,
    output logic        [PMD_TAU_W-1:0]             trial_pmd_tau,
    output logic signed [  JONES_W-1:0]             trial_pmd_p1,
    output logic signed [  JONES_W-1:0]             trial_pmd_p2,
    output logic signed [  JONES_W-1:0]             trial_pmd_p3,
    output logic                                    trial_pmd_weak,
    output logic                                    seed_valid,
    output logic signed [  JONES_W-1:0]             seed_a_re,
    output logic signed [  JONES_W-1:0]             seed_a_im,
    output logic signed [  JONES_W-1:0]             seed_b_re,
    output logic signed [  JONES_W-1:0]             seed_b_im,
    output logic                                    seed_confident,

    output logic [NCTX-1:0]      busy,
    output logic [NCTX-1:0][7:0] age
);

  localparam logic signed [JONES_W-1:0] JONES_ONE = JONES_W'(1 << JONES_FRAC);

  osd_bs_acq_t ctx        [NCTX];
  osd_bs_acq_t hold;
  logic        hold_valid;
  logic        older;
  logic        agc_ctx;

  // clock phase of a context whose line was never judged
  function automatic osd_bs_acq_t settle(osd_bs_acq_t rec);
    osd_bs_acq_t out;
    out = rec;
    if (!rec.clk_done) begin
      out.clk_done     = 1'b1;
      out.clk_fallback = rec.clk_ctx_valid;
      out.clk_phase    = rec.clk_ctx_valid ? rec.clk_ctx : '0;
    end
    return out;
  endfunction

  // table write taken by fields not yet consumed
  function automatic osd_bs_acq_t forward(osd_bs_acq_t rec, logic [7:0] rec_age, osd_ctx_t entry);
    osd_bs_acq_t out;
    out = rec;
    if (rec_age < 8'(T_AGC_DONE)) begin
      out.gain_ctx = entry.gain;
    end
    if (!rec.clk_done && rec_age < 8'(T_CLK_DONE)) begin
      out.clk_ctx       = entry.clk_phase;
      out.clk_ctx_valid = entry.valid;
    end
    out.freq       = entry.freq;
    out.freq_valid = entry.valid;
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Table write of this cycle
  // ---------------------------------------------------------------------------
  // Every record that changes hands in this cycle is taken with the write
  // applied, because the holder it leaves drops the write with it.
  osd_ctx_t    alloc_load;
  osd_bs_acq_t cur        [NCTX];
  osd_bs_acq_t hold_cur;

  assign alloc_load = (fwd_valid && fwd_onu == alloc_onu) ? fwd_entry : alloc_entry;

  always_comb begin
    hold_cur = hold;
    if (hold_valid && fwd_valid && hold.onu == fwd_onu) begin
      hold_cur.freq       = fwd_entry.freq;
      hold_cur.freq_valid = fwd_entry.valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Move to the handover register, oldest first
  // ---------------------------------------------------------------------------
  logic take_hold;
  logic take_live;
  logic move;
  logic move_ctx;
  logic younger;

  assign younger   = !older;
  assign take_hold = take_valid && hold_valid && hold.seq == take_seq;
  assign take_live = take_valid && !take_hold && busy[take_ctx] && ctx[take_ctx].seq == take_seq;

  always_comb begin
    move     = 1'b0;
    move_ctx = older;
    if (busy[older] && ctx[older].stk_done) begin
      move = 1'b1;
    end else if (busy[younger] && ctx[younger].stk_done && !busy[older]) begin
      move     = 1'b1;
      move_ctx = younger;
    end
    if (hold_valid || (take_live && take_ctx == move_ctx)) begin
      move = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      busy    <= '0;
      older   <= 1'b0;
      agc_ctx <= 1'b0;
    end else begin
      if (alloc_valid) begin
        busy[alloc_ctx] <= 1'b1;
        agc_ctx         <= alloc_ctx;
        older           <= busy[!alloc_ctx] ? !alloc_ctx : alloc_ctx;
      end
      if (move) begin
        busy[move_ctx] <= 1'b0;
      end
      if (take_live) begin
        busy[take_ctx] <= 1'b0;
      end
    end
  end

  for (genvar k = 0; k < NCTX; k++) begin : g_ctx
    logic                      fwd_hit;
    osd_bs_acq_t               taken;
    logic signed [       31:0] step_product;
    logic        [PHASE_W-1:0] step;
    logic signed [ FREQ_W-1:0] step_freq;
    logic                      step_valid;

    assign fwd_hit = fwd_valid && busy[k] && ctx[k].onu == fwd_onu;
    assign taken = forward(ctx[k], age[k], fwd_entry);
    assign cur[k] = fwd_hit ? taken : ctx[k];

    // Group delay of the stored offset, formed every cycle. The offset taken
    // at the clock result is the one this step came from.
    assign step_product = {{16{ctx[k].freq[FREQ_W-1]}}, ctx[k].freq[FREQ_W-1:4]}
                        * {{16{gd_coef[15]}}, gd_coef};

    always_ff @(posedge clk) begin
      step       <= PHASE_W'(step_product >>> 14);
      step_freq  <= ctx[k].freq;
      step_valid <= ctx[k].freq_valid && offset_enable;
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        age[k] <= '0;
      end else if (alloc_valid && alloc_ctx == 1'(k)) begin
        age[k] <= 8'(alloc_age);
      end else if (busy[k] && age[k] != '1) begin
        age[k] <= age[k] + 8'd1;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_valid && alloc_ctx == 1'(k)) begin
        ctx[k]               <= '0;
        ctx[k].seq           <= alloc_seq;
        ctx[k].onu           <= alloc_onu;
        ctx[k].gain_ctx      <= alloc_load.gain;
        ctx[k].clk_ctx       <= alloc_load.clk_phase;
        ctx[k].clk_ctx_valid <= alloc_load.valid;
        ctx[k].freq          <= alloc_load.freq;
        ctx[k].freq_valid    <= alloc_load.valid;
        ctx[k].pmd_p1        <= JONES_ONE;
        ctx[k].pmd_weak      <= 1'b1;
      end else if (busy[k]) begin
        // forwarding of fields not yet consumed
        if (fwd_hit) begin
          ctx[k].gain_ctx      <= taken.gain_ctx;
          ctx[k].clk_ctx       <= taken.clk_ctx;
          ctx[k].clk_ctx_valid <= taken.clk_ctx_valid;
          ctx[k].freq          <= taken.freq;
          ctx[k].freq_valid    <= taken.freq_valid;
        end

        if (agc_done && agc_ctx == 1'(k) && !ctx[k].gain_meas_valid) begin
          ctx[k].gain_meas       <= agc_gain;
          ctx[k].gain_meas_valid <= 1'b1;
        end

        // a fallback phase already holds the group delay of its own burst
        if (clk_valid && clk_ctx == 1'(k) && !ctx[k].clk_done) begin
          ctx[k].clk_done     <= 1'b1;
          ctx[k].clk_fallback <= clk_weak && ctx[k].clk_ctx_valid;
          ctx[k].offset       <= step_freq;
          ctx[k].offset_valid <= step_valid;
          if (clk_weak && ctx[k].clk_ctx_valid) begin
            ctx[k].clk_phase <= ctx[k].clk_ctx;
          end else if (step_valid) begin
            ctx[k].clk_phase <= clk_phase + step;
          end else begin
            ctx[k].clk_phase <= clk_phase;
          end
        end

        // Omega = 0 stays unless the estimate used this burst's own phase
        if (pmd_valid && pmd_ctx == 1'(k) && !ctx[k].pmd_done) begin
          ctx[k].pmd_done <= 1'b1;
          if (ctx[k].clk_done && !ctx[k].clk_fallback && !pmd_weak) begin
            ctx[k].pmd_tau  <= pmd_tau;
            ctx[k].pmd_p1   <= pmd_p1;
            ctx[k].pmd_p2   <= pmd_p2;
            ctx[k].pmd_p3   <= pmd_p3;
            ctx[k].pmd_weak <= 1'b0;
          end
        end

        if (stk_valid && stk_ctx == 1'(k) && !ctx[k].stk_done) begin
          ctx[k].stk_done   <= 1'b1;
          ctx[k].a_re       <= stk_a_re;
          ctx[k].a_im       <= stk_a_im;
          ctx[k].b_re       <= stk_b_re;
          ctx[k].b_im       <= stk_b_im;
          ctx[k].confident  <= stk_confident;
          ctx[k].conf_ratio <= stk_conf_ratio;
          ctx[k].pdl        <= stk_pdl;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handover register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      hold_valid <= 1'b0;
    end else if (move) begin
      hold_valid <= 1'b1;
    end else if (take_hold) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      hold <= settle(cur[move_ctx]);
    end else begin
      hold.freq       <= hold_cur.freq;
      hold.freq_valid <= hold_cur.freq_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Results for the handover
  // ---------------------------------------------------------------------------
  // A burst whose Stokes result has not come by its handover leaves with the
  // identity seed and low confidence, so the main path never stalls.
  osd_bs_acq_t src;

  always_comb begin
    if (take_hold) begin
      src = hold_cur;
    end else if (take_live) begin
      src = settle(cur[take_ctx]);
    end else begin
      src = '0;
    end

    take_acq.gain = (take_trunc_early || !src.gain_meas_valid) ? src.gain_ctx : src.gain_meas;
    take_acq.clk_phase = src.clk_phase;
    take_acq.clk_fallback = src.clk_fallback;
    take_acq.pmd_tau = src.pmd_tau;
    take_acq.pmd_p1 = src.pmd_p1;
    take_acq.pmd_p2 = src.pmd_p2;
    take_acq.pmd_p3 = src.pmd_p3;
    take_acq.pmd_weak = src.pmd_weak;
    take_acq.a_re = src.stk_done ? src.a_re : JONES_ONE;
    take_acq.a_im = src.stk_done ? src.a_im : '0;
    take_acq.b_re = src.stk_done ? src.b_re : '0;
    take_acq.b_im = src.stk_done ? src.b_im : '0;
    take_acq.confident = src.stk_done && src.confident;
    take_acq.conf_ratio = src.conf_ratio;
    take_acq.pdl = src.pdl;
    take_acq.freq_prior = src.freq;
    take_acq.freq_prior_valid = freq_prior_enable && src.freq_valid;
    take_acq.collision = take_collision;
    take_acq.t_detect = take_t_detect;
  end

  // ===========================================================================
  // Half-symbol trial
  // ===========================================================================
  localparam int WIN_EXTRA = 1 + (2 * PLACE_TOL + 2 + P - 1) / P;
  localparam int AGE_PREPARE = T_TRIAL_PREPARE - 1;
  localparam int AGE_READ = T_SNAP_INTERP - 2;
  localparam int AGE_SEED = T_TRIAL_SEED - 1;

  // the start pulse is registered from the snapshot read step
  if (AGE_READ + 1 != T_TRIAL_START) begin : g_start_check
    $error("osd_burst_seq_ctx: trial start is not one cycle after the snapshot read");
  end

  // The previous window must leave the delay-line bus before t0 + 136, that
  // is, its last live cycle is at most t0 - 25. The limit is kept against
  // t_detect, which lies LAT_FE cycles before t0.
  localparam int CLEAR_SLACK = DELAY_CYCLES + 2 - T_SNAP_INTERP;
  localparam int LIMIT_ADD = WIN_EXTRA - 1 + CLEAR_SLACK - LAT_FE;

  // ---------------------------------------------------------------------------
  // Previous window against the new start
  // ---------------------------------------------------------------------------
  logic              new_valid;
  logic              new_ctx;
  logic [TIME_W-1:0] new_t_detect;
  logic [TIME_W-1:0] new_wc0;
  logic [ LEN_W-1:0] new_length;
  logic              prev_valid;
  logic [TIME_W-1:0] prev_limit;
  logic              new_clear;

  always_ff @(posedge clk) begin
    if (rst) begin
      new_valid  <= 1'b0;
      prev_valid <= 1'b0;
    end else begin
      new_valid <= alloc_valid;
      if (new_valid) begin
        prev_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      new_ctx      <= alloc_ctx;
      new_t_detect <= alloc_event.t_detect;
      new_wc0      <= alloc_event.wc0;
      new_length   <= alloc_event.length;
    end
    if (new_valid) begin
      prev_limit <= new_wc0 + TIME_W'(new_length) + TIME_W'(LIMIT_ADD);
    end
  end

  assign new_clear = !prev_valid || $signed(new_t_detect - prev_limit) >= 0;

  // ---------------------------------------------------------------------------
  // Trial records and snapshot buffers, one per context
  // ---------------------------------------------------------------------------
  logic         [  NCTX-1:0]                        rec_valid;
  logic         [  NCTX-1:0][SEQ_W-1:0]             rec_seq;
  logic         [  NCTX-1:0][      7:0]             rec_age;
  logic         [  NCTX-1:0]                        rec_clear;
  logic         [  NCTX-1:0]                        rec_trunc;
  logic         [  NCTX-1:0]                        rec_trunc_early;
  logic         [  NCTX-1:0]                        rec_go;
  logic         [  NCTX-1:0]                        at_prepare;
  logic         [  NCTX-1:0]                        at_read;
  logic         [  NCTX-1:0]                        at_seed;
  logic         [  NCTX-1:0]                        at_snap;
  logic         [  NCTX-1:0][      3:0][HALF_W-1:0] snap_rdata;
  logic                                             look_ctx;
  logic                                             look_found;
  logic                                             look_stk_done;
  osd_bs_acq_t                                      look;
  logic                                             look_trunc_early;
  logic         [GAIN_W-1:0]                        look_gain;
  osd_bs_snap_t [  NCTX-1:0]                        snap_next;

  // ---------------------------------------------------------------------------
  // Snapshot steps of a record
  // ---------------------------------------------------------------------------
  // An allocation must not land on a snapshot step, because the controls of
  // an allocated record are cleared without decoding its age.
  if (T_SNAP_FIRST < 4 || AGE_READ < 4) begin : g_alloc_check
    $error("osd_burst_seq_ctx: a snapshot step lies at an allocation age");
  end

  function automatic osd_bs_snap_t snap_step(input logic valid_in, input logic [7:0] age_in);
    osd_bs_snap_t step;
    logic         read;
    step.we   = valid_in && age_in >= 8'(T_SNAP_FIRST) && age_in < 8'(T_SNAP_FIRST + SNAP_CYCLES);
    read      = valid_in && (age_in == 8'(AGE_READ) || age_in == 8'(AGE_READ + 1));
    step.en   = step.we || read;
    step.addr = step.we ? 1'(age_in - 8'(T_SNAP_FIRST)) : !(valid_in && age_in == 8'(AGE_READ));
    return step;
  endfunction

  for (genvar k = 0; k < NCTX; k++) begin : g_trial
    logic       alloc_here;
    logic       valid_next;
    logic [7:0] age_next;

    assign at_prepare[k] = rec_valid[k] && rec_age[k] == 8'(AGE_PREPARE);
    assign at_read[k] = rec_valid[k] && rec_age[k] == 8'(AGE_READ);
    assign at_seed[k] = rec_valid[k] && rec_age[k] == 8'(AGE_SEED);
    assign at_snap[k]  = rec_go[k] && (rec_age[k] == 8'(AGE_READ + 1) || rec_age[k] == 8'(AGE_READ + 2));
    assign alloc_here = alloc_valid && alloc_ctx == 1'(k);
    assign valid_next = !rst && (alloc_here || (rec_valid[k] && rec_age[k] != 8'(T_TRIAL_SEED)));
    assign age_next = alloc_here ? 8'(alloc_age) : rec_age[k] + 8'(rec_age[k] != '1);

    assign snap_next[k] = alloc_here ? '0 : snap_step(valid_next, age_next);

    always_ff @(posedge clk) begin
      rec_valid[k] <= valid_next;
      rec_age[k]   <= age_next;
    end

    always_ff @(posedge clk) begin
      if (rst || alloc_here || rec_age[k] == 8'(T_TRIAL_SEED)) begin
        rec_go[k] <= 1'b0;
      end else if (at_read[k]) begin
        rec_go[k] <= trial_enable && rec_clear[k] && look_found;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        rec_seq[k]         <= alloc_seq;
        rec_clear[k]       <= 1'b0;
        rec_trunc[k]       <= 1'b0;
        rec_trunc_early[k] <= 1'b0;
      end else begin
        if (new_valid && new_ctx == 1'(k)) begin
          rec_clear[k] <= new_clear;
        end
        if (upd_trunc && upd_seq == rec_seq[k] && !rec_trunc[k]) begin
          rec_trunc[k]       <= 1'b1;
          rec_trunc_early[k] <= upd_trunc_early;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result lookup for the trial
  // ---------------------------------------------------------------------------
  // Starts are at least a burst length apart, so one record at most is at
  // its read or seed step in any cycle.
  logic look_hit_ctx;
  logic look_hit_hold;
  logic look_stk_now;

  assign look_ctx = at_prepare[1] || at_read[1] || at_seed[1];
  assign look_hit_ctx = busy[look_ctx] && ctx[look_ctx].seq == rec_seq[look_ctx];
  assign look_hit_hold = hold_valid && hold.seq == rec_seq[look_ctx];
  assign look_found = look_hit_ctx || look_hit_hold;
  assign look = look_hit_ctx ? settle(ctx[look_ctx]) : hold;
  assign look_stk_now = look_hit_ctx && stk_valid && stk_ctx == look_ctx;
  assign look_stk_done = look.stk_done || look_stk_now;

  assign look_trunc_early = rec_trunc[look_ctx] && rec_trunc_early[look_ctx];
  assign look_gain = (look_trunc_early || !look.gain_meas_valid) ? look.gain_ctx : look.gain_meas;

  // ---------------------------------------------------------------------------
  // Snapshot cycles, gain and clock phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (|at_read && trial_enable && rec_clear[look_ctx] && look_found) begin
      trial_gain      <= look_gain;
      trial_clk_phase <= look.clk_phase;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation pair request at t0 + T_TRIAL_PREPARE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      trial_prepare <= 1'b0;
    end else begin
      trial_prepare <= |at_prepare && look_found;
    end
  end

  always_ff @(posedge clk) begin
    if (|at_prepare) begin
      trial_offset     <= look.offset;
      trial_use_offset <= look.offset_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Trial start at t0 + T_TRIAL_START, PMD fields from the request to the seed
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      trial_start <= 1'b0;
    end else begin
      trial_start <= |at_read && trial_enable && rec_clear[look_ctx] && look_found;
    end
  end

  always_ff @(posedge clk) begin
    if (|at_prepare || |at_read || |at_seed) begin
      trial_pmd_tau  <= look.pmd_tau;
      trial_pmd_p1   <= look.pmd_p1;
      trial_pmd_p2   <= look.pmd_p2;
      trial_pmd_p3   <= look.pmd_p3;
      trial_pmd_weak <= look.pmd_weak;
    end
  end

  assign snap_valid = |at_snap;
  assign snap_index = at_snap[1] ? rec_age[1] == 8'(AGE_READ + 2) : rec_age[0] == 8'(AGE_READ + 2);
  assign snap_word  = at_snap[1] ? snap_rdata[1] : snap_rdata[0];

  // ---------------------------------------------------------------------------
  // Trial seed at t0 + T_TRIAL_SEED
  // ---------------------------------------------------------------------------
  // A result delivered in the cycle of the lookup is taken from the Stokes
  // port, because the context records it only one cycle later. The seed is
  // requested for every burst still found, whether its trial runs or not.
  always_ff @(posedge clk) begin
    if (rst) begin
      seed_valid <= 1'b0;
    end else begin
      seed_valid <= |at_seed && look_found && look_stk_done;
    end
  end

  always_ff @(posedge clk) begin
    if (|at_seed) begin
      seed_a_re      <= look_stk_now ? stk_a_re : look.a_re;
      seed_a_im      <= look_stk_now ? stk_a_im : look.a_im;
      seed_b_re      <= look_stk_now ? stk_b_re : look.b_re;
      seed_b_im      <= look_stk_now ? stk_b_im : look.b_im;
      seed_confident <= look_stk_now ? stk_confident : look.confident;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot stores
  // ---------------------------------------------------------------------------
  // Each store is split into groups of 40 macro columns, each with its own
  // control registers loaded one cycle ahead. A group stays above the flop
  // limit of the RAM wrapper (4,096 bits), so it remains on macros. The
  // registers are marked keep because synthesis would otherwise merge the
  // copies back into one register driving every macro.
  localparam int SNAP_W = 4 * HALF_W;
  localparam int SNAP_GROUP_W = 2560;
  localparam int SNAP_NGROUP = (SNAP_W + SNAP_GROUP_W - 1) / SNAP_GROUP_W;

  logic [  NCTX-1:0][SNAP_NGROUP-1:0] snap_en;
  logic [  NCTX-1:0][SNAP_NGROUP-1:0] snap_we;
  logic [  NCTX-1:0][SNAP_NGROUP-1:0] snap_addr;
  logic [SNAP_W-1:0]                  snap_wdata;

  assign snap_wdata = live_word;

  for (genvar k = 0; k < NCTX; k++) begin : g_snap
    logic [SNAP_W-1:0] rdata;

    for (genvar g = 0; g < SNAP_NGROUP; g++) begin : g_group
      localparam int LSB = g * SNAP_GROUP_W;
      localparam int WIDTH = (g == SNAP_NGROUP - 1) ? SNAP_W - LSB : SNAP_GROUP_W;

      (* keep *)
      always_ff @(posedge clk) begin
        snap_en[k][g]   <= snap_next[k].en;
        snap_we[k][g]   <= snap_next[k].we;
        snap_addr[k][g] <= snap_next[k].addr;
      end

      osd_ram_1p #(
          .WIDTH(WIDTH),
          .DEPTH(SNAP_CYCLES)
      ) u_snap (
          .clk  (clk),
          .en   (snap_en[k][g]),
          .we   (snap_we[k][g]),
          .addr (snap_addr[k][g]),
          .wdata(snap_wdata[LSB+:WIDTH]),
          .rdata(rdata[LSB+:WIDTH])
      );
    end

    assign snap_rdata[k] = rdata;
  end

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{src.seq, src.onu, src.clk_ctx, src.clk_ctx_valid, src.clk_done, src.pmd_done,
                    src.offset, src.offset_valid,
                    alloc_event, look.seq, look.onu, look.clk_ctx, look.clk_ctx_valid, look.clk_done,
                    look.clk_fallback, look.freq, look.freq_valid, look.conf_ratio, look.pdl,
                    look.pmd_done};

endmodule
