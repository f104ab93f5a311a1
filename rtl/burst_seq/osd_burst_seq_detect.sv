// =============================================================================
// osd_burst_seq_detect.sv : burst detection, matching and loss
// =============================================================================

module osd_burst_seq_detect
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter  int P     = 64,
    localparam int NSB   = P / SUBBLOCK_SYMS,
    localparam int LANEW = $clog2(2 * P)
) (
    input logic              clk,
    input logic              rst,
    input logic [TIME_W-1:0] time_base,

    // configuration
    input logic             rx_enable,
    input logic [PWR_W-1:0] det_on,
    input logic [PWR_W-1:0] det_off,
    input logic [      3:0] det_count,
    input logic [      7:0] loss_count,
    input logic [      3:0] step_shift,

    // front end
    input logic                        pwr_valid,
    input logic [  NSB-1:0][PWR_W-1:0] sub_power,
    input logic                        agc_done,
    input logic [PWR_W-1:0]            agc_power,

    // head grant
    input  logic                      head_valid,
    input  osd_bs_grant_t             head,
    input  logic                      head_armed,
    input  osd_ctx_t                  head_entry,
    input  logic          [2*NSB-1:0] head_before,
    input  logic          [2*NSB-1:0] head_inside,
    output logic                      pop_match,
    output logic                      match_nocontext,
    output logic                      start_before,

    // context allocation and the event of the received burst
    input  logic          [ NCTX-1:0] ctx_free,
    input  logic                      event_full,
    output logic                      alloc_valid,
    output logic                      alloc_ctx,
    output logic          [SEQ_W-1:0] alloc_seq,
    output logic          [ONU_W-1:0] alloc_onu,
    output osd_ctx_t                  alloc_entry,
    output logic          [      1:0] alloc_age,
    output osd_bs_event_t             alloc_event,

    // acquisition jobs
    output logic               job_start,
    output logic               job_ctx,
    output logic [  LANEW-1:0] job_lane,
    output logic               live_active,
    output logic [  CYC_W-1:0] live_cycle,
    output logic [  LEN_W-1:0] live_length,
    output logic [EPOCH_W-1:0] live_epoch,

    // late updates of the current burst
    output logic [ SEQ_W-1:0] upd_seq,
    output logic              upd_trunc,
    output logic [TIME_W-1:0] upd_trunc_cycle,
    output logic              upd_trunc_early,
    output logic              upd_collision,

    output logic stat_detect,
    output logic stat_unmatched
);

  localparam int SUB_W = (NSB > 1) ? $clog2(NSB) : 1;
  localparam int POS_W = $clog2(2 * NSB);
  localparam int NS = 2 * P;
  localparam int NS_LG = $clog2(NS);
  localparam int SUB_SAMPS = 2 * SUBBLOCK_SYMS;
  localparam int LEAD = 2 * PLACE_TOL;  // samples before the start
  localparam int WIN_EXTRA = 1 + (2 * PLACE_TOL + 2 + P - 1) / P;  // 1 + ceil(34 / P)
  localparam int END_SUBS = 3;  // 24 symbols of end tolerance
  localparam int THR_W = PWR_W + 16;

  logic [EPOCH_W-1:0] epoch;

  typedef enum logic [1:0] {
    DET_ARMED,
    DET_HOLD,
    DET_TAIL
  } osd_det_state_e;

  osd_det_state_e           state;

  // ---------------------------------------------------------------------------
  // Sub-block flags and runs
  // ---------------------------------------------------------------------------
  logic           [NSB-1:0] above;
  logic           [NSB-1:0] below;
  logic           [    4:0] need_start;
  logic           [    7:0] need_loss;

  always_comb begin
    for (int i = 0; i < NSB; i++) begin
      above[i] = pwr_valid && rx_enable && state == DET_ARMED && sub_power[i] > det_on;
      below[i] = pwr_valid && state != DET_ARMED && sub_power[i] < det_off;
    end
  end

  // A run longer than NSB + 1 could not be confirmed by t0 + 1, so the job
  // start of t0 + 2 would be missed. Longer counts are clipped.
  always_comb begin
    if (det_count == '0) begin
      need_start = 5'd1;
    end else if (5'(det_count) > 5'(NSB + 1)) begin
      need_start = 5'(NSB + 1);
    end else begin
      need_start = 5'(det_count);
    end
    need_loss = (loss_count == '0) ? 8'd1 : loss_count;
  end

  logic              start_hit;
  logic              start_carry;
  logic [TIME_W-1:0] start_time;
  logic [ SUB_W-1:0] start_sub;
  logic              start_reached;
  logic              loss_hit;
  logic              loss_carry;
  logic [TIME_W-1:0] loss_time;
  logic [ SUB_W-1:0] loss_sub;
  logic              loss_reached;

  osd_burst_seq_run #(
      .NSB  (NSB),
      .CNT_W(5)
  ) u_start_run (
      .clk       (clk),
      .rst       (rst),
      .flags     (above),
      .need      (need_start),
      .cycle_time(time_base),
      .hit       (start_hit),
      .hit_carry (start_carry),
      .hit_time  (start_time),
      .hit_sub   (start_sub),
      .reached   (start_reached)
  );

  osd_burst_seq_run #(
      .NSB  (NSB),
      .CNT_W(8)
  ) u_loss_run (
      .clk       (clk),
      .rst       (rst),
      .flags     (below),
      .need      (need_loss),
      .cycle_time(time_base),
      .hit       (loss_hit),
      .hit_carry (loss_carry),
      .hit_time  (loss_time),
      .hit_sub   (loss_sub),
      .reached   (loss_reached)
  );

  // ---------------------------------------------------------------------------
  // Matching against the head grant
  // ---------------------------------------------------------------------------
  logic [POS_W-1:0] start_pos;
  logic             in_window;
  logic             early;
  logic             acquire;
  logic             take_ctx;
  logic             last_ctx;

  // positions 0 to NSB - 1 lie in the previous cycle
  assign start_pos       = start_carry ? POS_W'(start_sub) : POS_W'(NSB) + POS_W'(start_sub);
  assign in_window       = head_valid && head_inside[start_pos];
  assign early           = head_valid && head_before[start_pos];
  assign pop_match       = start_hit && in_window;
  assign acquire         = pop_match && |ctx_free && !event_full;
  assign match_nocontext = pop_match && !acquire;
  assign start_before    = start_hit && early;
  assign take_ctx        = &ctx_free ? !last_ctx : !ctx_free[0];

  // With both contexts free the one not taken last is chosen, so a burst never
  // reuses the snapshot buffer of the burst just before it.
  always_ff @(posedge clk) begin
    if (rst) begin
      last_ctx <= 1'b1;
    end else if (acquire) begin
      last_ctx <= take_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Window of the received burst
  // ---------------------------------------------------------------------------
  logic        [ SEQ_W-1:0] seq;
  logic        [TIME_W-1:0] t0;
  logic signed [      15:0] lead_sample;
  logic signed [      15:0] lead_cycles;

  assign t0          = start_time;
  assign lead_sample = 16'(start_sub) * 16'(SUB_SAMPS) - 16'(LEAD);
  assign lead_cycles = lead_sample >>> NS_LG;

  assign alloc_valid = acquire;
  assign alloc_ctx   = take_ctx;
  assign alloc_seq   = seq;
  assign alloc_onu   = head.onu;
  assign alloc_entry = head_armed ? head_entry : '0;
  assign alloc_age   = start_carry ? 2'd2 : 2'd1;

  always_comb begin
    alloc_event            = '0;
    alloc_event.seq        = seq;
    alloc_event.epoch      = epoch + EPOCH_W'(1);  // the live epoch once acquired
    alloc_event.ctx        = take_ctx;
    alloc_event.wc0        = t0 + TIME_W'(lead_cycles);
    alloc_event.t_detect   = t0 - TIME_W'(LAT_FE);
    alloc_event.onu        = head.onu;
    alloc_event.tag        = head.tag;
    alloc_event.length     = head.length;
    alloc_event.fmt        = head.fmt;
    alloc_event.slot       = head.slot;
    alloc_event.det_sample = DSAMP_W'(lead_sample & 16'(NS - 1)) + DSAMP_W'(LEAD);
  end

  // ---------------------------------------------------------------------------
  // Detector state
  // ---------------------------------------------------------------------------
  logic              cur_acq;  // owns the live window
  logic              cur_track;  // loss and power step belong to it
  logic [ LEN_W-1:0] cur_len;
  logic [TIME_W-1:0] cur_t0;
  logic [ SUB_W-1:0] cur_sub;
  logic [ SEQ_W-1:0] cur_seq;
  logic              cur_loss_seen;
  logic              cur_coll_seen;
  logic [ CYC_W-1:0] since;
  logic              agc_known;
  logic [ PWR_W-1:0] agc_level;

  always_ff @(posedge clk) begin
    if (rst) begin
      state     <= DET_ARMED;
      cur_acq   <= 1'b0;
      cur_track <= 1'b0;
      since     <= '0;
      seq       <= '0;
      epoch     <= '0;
    end else begin
      if (since != '1) begin
        since <= since + CYC_W'(1);
      end
      unique case (state)
        DET_ARMED: begin
          if (start_hit) begin
            state     <= pop_match ? DET_HOLD : DET_TAIL;
            cur_track <= acquire;
          end
          if (pop_match) begin
            cur_acq <= acquire;
            since   <= CYC_W'(alloc_age);
          end
        end
        DET_HOLD: begin
          if (CYC_W'(since) + CYC_W'(1) >= CYC_W'(cur_len)) begin
            state <= DET_TAIL;
          end
        end
        DET_TAIL: begin
          if (loss_hit || loss_reached) begin
            state <= DET_ARMED;
          end
        end
        default: state <= DET_ARMED;
      endcase
      if (acquire) begin
        seq   <= seq + SEQ_W'(1);
        epoch <= epoch + EPOCH_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_match) begin
      cur_len <= head.length;
      cur_t0  <= t0;
      cur_sub <= start_sub;
      cur_seq <= seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Job start pulse at t0 + 2
  // ---------------------------------------------------------------------------
  logic             start_pend;
  logic             pend_ctx;
  logic [LANEW-1:0] pend_lane;
  logic [LANEW-1:0] lane;

  assign lane = LANEW'(start_sub) * LANEW'(SUB_SAMPS);

  always_ff @(posedge clk) begin
    if (rst) begin
      start_pend <= 1'b0;
      job_start  <= 1'b0;
    end else begin
      start_pend <= acquire && !start_carry;
      job_start  <= (acquire && start_carry) || start_pend;
    end
  end

  always_ff @(posedge clk) begin
    pend_ctx  <= take_ctx;
    pend_lane <= lane;
    job_ctx   <= start_pend ? pend_ctx : take_ctx;
    job_lane  <= start_pend ? pend_lane : lane;
  end

  assign live_active = cur_acq && since >= CYC_W'(T_JOB_START)
                    && since < CYC_W'(cur_len) + CYC_W'(WIN_EXTRA);
  assign live_cycle = since;
  assign live_length = cur_len;
  assign live_epoch = epoch;

  // ---------------------------------------------------------------------------
  // Loss and truncation
  // ---------------------------------------------------------------------------
  logic                     loss_q;
  logic        [TIME_W-1:0] loss_time_q;
  logic        [ SUB_W-1:0] loss_sub_q;
  logic signed [TIME_W-1:0] loss_cycles;
  logic signed [TIME_W+7:0] loss_span;
  logic signed [TIME_W+7:0] trunc_limit;

  always_ff @(posedge clk) begin
    if (rst) begin
      loss_q        <= 1'b0;
      cur_loss_seen <= 1'b0;
    end else begin
      loss_q <= state != DET_ARMED && loss_hit && cur_track && !cur_loss_seen;
      if (state == DET_ARMED) begin
        cur_loss_seen <= 1'b0;
      end else if (loss_hit) begin
        cur_loss_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    loss_time_q <= loss_time;
    loss_sub_q  <= loss_sub;
  end

  // loss placed more than 24 symbols before the granted end, in sub-blocks
  assign loss_cycles = loss_time_q - cur_t0;
  assign loss_span   = (TIME_W+8)'(loss_cycles) * (TIME_W+8)'(NSB)
                     + (TIME_W+8)'(loss_sub_q) - (TIME_W+8)'(cur_sub);
  assign trunc_limit = (TIME_W + 8)'(cur_len) * (TIME_W + 8)'(NSB) - (TIME_W + 8)'(END_SUBS);

  always_ff @(posedge clk) begin
    if (rst) begin
      upd_trunc <= 1'b0;
    end else begin
      upd_trunc <= loss_q && loss_span < trunc_limit;
    end
  end

  always_ff @(posedge clk) begin
    upd_seq         <= cur_seq;
    upd_trunc_cycle <= loss_time_q;
    upd_trunc_early <= loss_cycles <= T_AGC_LAST;
  end

  // ---------------------------------------------------------------------------
  // Power step inside the burst
  // ---------------------------------------------------------------------------
  logic [THR_W-1:0] step_level;
  logic             step;

  assign step_level = THR_W'(agc_level) << step_shift;

  always_comb begin
    step = 1'b0;
    for (int i = 0; i < NSB; i++) begin
      step = step || (THR_W'(sub_power[i]) > step_level);
    end
    step = step && pwr_valid && agc_known && cur_track && state == DET_HOLD;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      agc_known     <= 1'b0;
      cur_coll_seen <= 1'b0;
      upd_collision <= 1'b0;
    end else begin
      upd_collision <= step && !cur_coll_seen;
      if (start_hit) begin
        agc_known     <= 1'b0;
        cur_coll_seen <= 1'b0;
      end else begin
        if (agc_done && cur_track) begin
          agc_known <= 1'b1;
        end
        if (step) begin
          cur_coll_seen <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (agc_done) begin
      agc_level <= agc_power;
    end
  end

  // ---------------------------------------------------------------------------
  // Status pulses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      stat_detect    <= 1'b0;
      stat_unmatched <= 1'b0;
    end else begin
      stat_detect    <= start_hit;
      stat_unmatched <= start_hit && !pop_match;
    end
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{head.win_start, head.win_end, start_reached, loss_carry};

endmodule
