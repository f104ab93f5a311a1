// =============================================================================
// osd_burst_seq_ctx.sv : acquisition contexts and handover register
// =============================================================================

module osd_burst_seq_ctx
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic freq_prior_enable,

    // allocation at a match
    input logic                 alloc_valid,
    input logic                 alloc_ctx,
    input logic     [SEQ_W-1:0] alloc_seq,
    input logic     [ONU_W-1:0] alloc_onu,
    input osd_ctx_t             alloc_entry,
    input logic     [      1:0] alloc_age,

    // live results
    input logic                      agc_done,
    input logic        [ GAIN_W-1:0] agc_gain,
    input logic                      clk_valid,
    input logic                      clk_ctx,
    input logic        [PHASE_W-1:0] clk_phase,
    input logic                      clk_weak,
    input logic                      stk_valid,
    input logic                      stk_ctx,
    input logic signed [JONES_W-1:0] stk_a_re,
    input logic signed [JONES_W-1:0] stk_a_im,
    input logic signed [JONES_W-1:0] stk_b_re,
    input logic signed [JONES_W-1:0] stk_b_im,
    input logic                      stk_confident,
    input logic        [       15:0] stk_conf_ratio,
    input logic signed [       15:0] stk_pdl,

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
    logic fwd_hit;

    assign fwd_hit = fwd_valid && busy[k] && ctx[k].onu == fwd_onu;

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
        ctx[k].gain_ctx      <= alloc_entry.gain;
        ctx[k].clk_ctx       <= alloc_entry.clk_phase;
        ctx[k].clk_ctx_valid <= alloc_entry.valid;
        ctx[k].freq          <= alloc_entry.freq;
        ctx[k].freq_valid    <= alloc_entry.valid;
      end else if (busy[k]) begin
        // forwarding of fields not yet consumed
        if (fwd_hit) begin
          if (age[k] < 8'(T_AGC_DONE)) begin
            ctx[k].gain_ctx <= fwd_entry.gain;
          end
          if (!ctx[k].clk_done && age[k] < 8'(T_CLK_DONE)) begin
            ctx[k].clk_ctx       <= fwd_entry.clk_phase;
            ctx[k].clk_ctx_valid <= fwd_entry.valid;
          end
          ctx[k].freq       <= fwd_entry.freq;
          ctx[k].freq_valid <= fwd_entry.valid;
        end

        if (agc_done && agc_ctx == 1'(k) && !ctx[k].gain_meas_valid) begin
          ctx[k].gain_meas       <= agc_gain;
          ctx[k].gain_meas_valid <= 1'b1;
        end

        if (clk_valid && clk_ctx == 1'(k) && !ctx[k].clk_done) begin
          ctx[k].clk_done     <= 1'b1;
          ctx[k].clk_fallback <= clk_weak && ctx[k].clk_ctx_valid;
          ctx[k].clk_phase    <= (clk_weak && ctx[k].clk_ctx_valid) ? ctx[k].clk_ctx : clk_phase;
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
      hold <= settle(ctx[move_ctx]);
    end else if (hold_valid && fwd_valid && hold.onu == fwd_onu) begin
      hold.freq       <= fwd_entry.freq;
      hold.freq_valid <= fwd_entry.valid;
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
      src = hold;
    end else if (take_live) begin
      src = settle(ctx[take_ctx]);
    end else begin
      src = '0;
    end

    take_acq.gain = (take_trunc_early || !src.gain_meas_valid) ? src.gain_ctx : src.gain_meas;
    take_acq.clk_phase = src.clk_phase;
    take_acq.clk_fallback = src.clk_fallback;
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

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{src.seq, src.onu, src.clk_ctx, src.clk_ctx_valid, src.clk_done};

endmodule
