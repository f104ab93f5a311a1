// =============================================================================
// osd_burst_seq_delay.sv : delay line, window sideband and handover
// =============================================================================

module osd_burst_seq_delay
  import osd_pkg::*;
  import osd_burst_seq_pkg::*;
#(
    parameter  int P  = 64,
    localparam int NS = 2 * P
) (
    input logic              clk,
    input logic              rst,
    input logic [TIME_W-1:0] time_base,

    // live bus
    input logic                    live_valid,
    input logic [NS-1:0][FE_W-1:0] live_x_re,
    input logic [NS-1:0][FE_W-1:0] live_x_im,
    input logic [NS-1:0][FE_W-1:0] live_y_re,
    input logic [NS-1:0][FE_W-1:0] live_y_im,

    // trial snapshot in place of a guard cycle
    input logic                    snap_valid,
    input logic                    snap_index,
    input logic [3:0][NS*FE_W-1:0] snap_word,

    // delayed bus
    output logic                       dly_valid,
    output logic    [NS-1:0][FE_W-1:0] dly_x_re,
    output logic    [NS-1:0][FE_W-1:0] dly_x_im,
    output logic    [NS-1:0][FE_W-1:0] dly_y_re,
    output logic    [NS-1:0][FE_W-1:0] dly_y_im,
    output osd_sb_t                    dly_sb,

    // received bursts
    input  logic                       event_push,
    input  osd_bs_event_t              event_data,
    output logic                       event_full,
    input  logic          [ SEQ_W-1:0] upd_seq,
    input  logic                       upd_trunc,
    input  logic          [TIME_W-1:0] upd_trunc_cycle,
    input  logic                       upd_trunc_early,
    input  logic                       upd_collision,

    // handover
    output logic                  take_valid,
    output logic     [ SEQ_W-1:0] take_seq,
    output logic                  take_ctx,
    output logic                  take_trunc_early,
    output logic                  take_collision,
    output logic     [TIME_W-1:0] take_t_detect,
    input  osd_acq_t              take_acq,
    output logic                  hov_valid,
    output osd_sb_t               hov_sb,
    output osd_acq_t              hov_acq,

    // RAM port use, for the checkers
    output logic ram_read,
    output logic ram_write,
    output logic ram_read_written
);

  localparam int HALF_W = NS * FE_W;
  localparam int DEPTH = DELAY_CYCLES / 2;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int NFIELD = 4;
  localparam int EVQ = 4;
  localparam int EVQ_W = $clog2(EVQ);
  localparam int WIN_EXTRA = 1 + (2 * PLACE_TOL + 2 + P - 1) / P;

  // Each field is split into groups of ten 64-bit macro columns, and each
  // group has its own registered port controls. The group width is a
  // multiple of the macro width, so the tiling keeps its macro count. The
  // control registers are marked keep because synthesis would otherwise
  // merge the copies back into one register driving every macro.
  localparam int WORD_W = 2 * HALF_W;
  localparam int GROUP_W = 640;
  localparam int NGROUP = (WORD_W + GROUP_W - 1) / GROUP_W;
  localparam int VALID_ROWS = 8;
  localparam int VALID_ROW_W = $clog2(VALID_ROWS);
  localparam int NVALID = (DEPTH + VALID_ROWS - 1) / VALID_ROWS;
  localparam int VALID_SEL_W = $clog2(NVALID);

  // ---------------------------------------------------------------------------
  // Cycle pairs
  // ---------------------------------------------------------------------------
  // Even cycles are held one cycle and written with the odd cycle after them
  // as one double word. Reads use the even cycles, so a macro never sees a
  // read and a write in one cycle.
  //
  // Read data is valid only in the cycle after its read, because a macro
  // may change it on the write that follows. The odd half of the word read
  // is therefore taken into the register that held the even cycle for that
  // write, and leaves from there in the next even cycle.
  logic                          odd;
  logic [ADDR_W-1:0]             wr_addr;
  logic [ADDR_W-1:0]             rd_addr;
  logic [ADDR_W-1:0]             filled;
  logic                          primed;
  logic [NFIELD-1:0][HALF_W-1:0] live_word;
  logic [NFIELD-1:0][HALF_W-1:0] held_word;
  logic                          held_valid;
  logic [NFIELD-1:0][HALF_W-1:0] out_word;
  logic [       1:0]             rd_valid_pair;
  logic                          rdata_ok;

  assign odd              = time_base[0];
  assign primed           = filled == ADDR_W'(DEPTH - 1);
  assign ram_write        = odd && !rst;
  assign ram_read         = !odd && primed && !rst;
  assign rd_addr          = (wr_addr == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr + ADDR_W'(1);
  assign live_word        = {live_y_im, live_y_re, live_x_im, live_x_re};

  // the word read is the oldest pair, written DEPTH - 1 pairs ago
  assign ram_read_written = primed;

  // ---------------------------------------------------------------------------
  // Port controls of the next cycle
  // ---------------------------------------------------------------------------
  // The time base clears on reset and counts every cycle, so the next cycle
  // parity is known here. Reset of the next cycle is not, and the registered
  // chip enables are gated with rst where they are used.
  logic              odd_next;
  logic [ADDR_W-1:0] wr_addr_next;
  logic [ADDR_W-1:0] rd_addr_next;
  logic [ADDR_W-1:0] filled_next;
  logic              en_next;
  logic [ADDR_W-1:0] addr_next;

  assign odd_next     = !rst && !odd;
  assign rd_addr_next = (wr_addr_next == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr_next + ADDR_W'(1);
  assign en_next      = odd_next || filled_next == ADDR_W'(DEPTH - 1);
  assign addr_next    = odd_next ? wr_addr_next : rd_addr_next;

  always_comb begin
    wr_addr_next = wr_addr;
    filled_next  = filled;
    if (rst) begin
      wr_addr_next = '0;
      filled_next  = '0;
    end else if (ram_write) begin
      wr_addr_next = rd_addr;
      if (!primed) begin
        filled_next = filled + ADDR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    wr_addr <= wr_addr_next;
    filled  <= filled_next;
  end

  // ---------------------------------------------------------------------------
  // Data macros
  // ---------------------------------------------------------------------------
  logic [NFIELD-1:0][NGROUP-1:0]             port_en;
  logic [NFIELD-1:0][NGROUP-1:0]             port_we;
  logic [NFIELD-1:0][NGROUP-1:0][ADDR_W-1:0] port_addr;

  for (genvar f = 0; f < NFIELD; f++) begin : g_bank
    logic [WORD_W-1:0] wdata;
    logic [WORD_W-1:0] rdata;

    assign wdata = {live_word[f], held_word[f]};

    for (genvar g = 0; g < NGROUP; g++) begin : g_group
      localparam int LSB = g * GROUP_W;
      localparam int WIDTH = (g == NGROUP - 1) ? WORD_W - LSB : GROUP_W;

      (* keep *)
      always_ff @(posedge clk) begin
        port_en[f][g]   <= en_next;
        port_we[f][g]   <= odd_next;
        port_addr[f][g] <= addr_next;
      end

      osd_ram_1p #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (port_en[f][g] && !rst),
          .we   (port_we[f][g]),
          .addr (port_addr[f][g]),
          .wdata(wdata[LSB+:WIDTH]),
          .rdata(rdata[LSB+:WIDTH])
      );
    end

    always_ff @(posedge clk) begin
      held_word[f] <= odd ? rdata[2*HALF_W-1:HALF_W] : live_word[f];
    end

    always_ff @(posedge clk) begin
      if (snap_valid) begin
        out_word[f] <= snap_word[f];
      end else begin
        out_word[f] <= odd ? rdata[HALF_W-1:0] : held_word[f];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid store
  // ---------------------------------------------------------------------------
  // Split by address into blocks of VALID_ROWS, each with its own registered
  // controls, to keep the write select fanout small.
  logic [     NVALID-1:0]                  valid_en;
  logic [     NVALID-1:0]                  valid_we;
  logic [     NVALID-1:0][VALID_ROW_W-1:0] valid_addr;
  logic [     NVALID-1:0][            1:0] valid_rdata;
  logic [VALID_SEL_W-1:0]                  valid_read_sel;

  for (genvar v = 0; v < NVALID; v++) begin : g_valid
    (* keep *)
    always_ff @(posedge clk) begin
      valid_en[v]   <= en_next && addr_next[ADDR_W-1:VALID_ROW_W] == (ADDR_W - VALID_ROW_W)'(v);
      valid_we[v]   <= odd_next;
      valid_addr[v] <= addr_next[VALID_ROW_W-1:0];
    end

    osd_ram_1p #(
        .WIDTH(2),
        .DEPTH(VALID_ROWS)
    ) u_valid_ram (
        .clk  (clk),
        .en   (valid_en[v] && !rst),
        .we   (valid_we[v]),
        .addr (valid_addr[v]),
        .wdata({live_valid, held_valid}),
        .rdata(valid_rdata[v])
    );
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      valid_read_sel <= VALID_SEL_W'(rd_addr >> VALID_ROW_W);
    end
  end

  assign rd_valid_pair = valid_rdata[valid_read_sel];

  always_ff @(posedge clk) begin
    held_valid <= odd ? rd_valid_pair[1] : live_valid;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rdata_ok  <= 1'b0;
      dly_valid <= 1'b0;
    end else begin
      if (!odd) begin
        rdata_ok <= ram_read;
      end
      dly_valid <= snap_valid || (rdata_ok && (odd ? rd_valid_pair[0] : held_valid));
    end
  end

  assign dly_x_re = out_word[0];
  assign dly_x_im = out_word[1];
  assign dly_y_re = out_word[2];
  assign dly_y_im = out_word[3];

  // ---------------------------------------------------------------------------
  // Event queue of received bursts
  // ---------------------------------------------------------------------------
  osd_bs_event_t             events   [EVQ];
  logic          [EVQ_W-1:0] ev_wr;
  logic          [EVQ_W-1:0] ev_rd;
  logic          [  EVQ_W:0] ev_count;
  logic                      ev_pop;
  osd_bs_event_t             ev_head;
  osd_bs_event_t             ev_next;

  assign event_full = ev_count == (EVQ_W + 1)'(EVQ);
  assign ev_head    = events[ev_rd];
  assign ev_next    = events[ev_rd+EVQ_W'(1)];

  always_ff @(posedge clk) begin
    if (rst) begin
      ev_wr    <= '0;
      ev_rd    <= '0;
      ev_count <= '0;
    end else begin
      ev_wr    <= ev_wr + EVQ_W'(event_push);
      ev_rd    <= ev_rd + EVQ_W'(ev_pop);
      ev_count <= ev_count + (EVQ_W + 1)'(event_push) - (EVQ_W + 1)'(ev_pop);
    end
  end

  for (genvar e = 0; e < EVQ; e++) begin : g_event
    logic held;
    logic hit;

    assign held = EVQ_W'(e - int'(ev_rd)) < ev_count[EVQ_W-1:0] || ev_count[EVQ_W];
    assign hit  = held && events[e].seq == upd_seq;

    always_ff @(posedge clk) begin
      if (event_push && ev_wr == EVQ_W'(e)) begin
        events[e] <= event_data;
      end else if (hit) begin
        if (upd_trunc && !events[e].trunc) begin
          events[e].trunc       <= 1'b1;
          events[e].trunc_cycle <= upd_trunc_cycle;
          events[e].trunc_early <= upd_trunc_early;
        end
        if (upd_collision) begin
          events[e].collision <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sideband, prepared one cycle ahead of the delayed bus
  // ---------------------------------------------------------------------------
  logic    [TIME_W-1:0] out_cycle;
  logic                 win_open;
  logic    [ CYC_W-1:0] win_index;
  logic                 starting;
  logic                 emitting;
  logic    [ CYC_W-1:0] index;
  logic                 cut;
  logic                 last;
  osd_sb_t              sb;

  assign out_cycle = time_base + TIME_W'(1) - TIME_W'(DELAY_CYCLES);
  assign starting = !win_open && ev_count != '0 && $signed(out_cycle - ev_head.wc0) >= 0;
  assign emitting = win_open || starting;
  assign index = win_open ? win_index : '0;

  // a window that runs into the next one ends early, so every window has its
  // first and last cycle even at illegal spacing
  assign cut = ev_count >= (EVQ_W + 1)'(2) && $signed(out_cycle + TIME_W'(1) - ev_next.wc0) >= 0;
  assign last = emitting && (index == CYC_W'(ev_head.length) + CYC_W'(WIN_EXTRA - 1) || cut);
  assign ev_pop = last;

  always_ff @(posedge clk) begin
    if (rst) begin
      win_open  <= 1'b0;
      win_index <= '0;
    end else if (emitting) begin
      win_open  <= !last;
      win_index <= index + CYC_W'(1);
    end
  end

  always_comb begin
    sb = '0;
    if (emitting) begin
      sb.active     = 1'b1;
      sb.first      = starting;
      sb.last       = last;
      sb.trunc      = ev_head.trunc && $signed(out_cycle - ev_head.trunc_cycle) >= 0;
      sb.collision  = ev_head.collision;
      sb.cycle      = index;
      sb.onu        = ev_head.onu;
      sb.tag        = ev_head.tag;
      sb.length     = ev_head.length;
      sb.fmt        = ev_head.fmt;
      sb.slot       = ev_head.slot;
      sb.det_sample = ev_head.det_sample;
      sb.epoch      = ev_head.epoch;
    end
  end

  assign take_valid       = starting;
  assign take_seq         = ev_head.seq;
  assign take_ctx         = ev_head.ctx;
  assign take_trunc_early = ev_head.trunc && ev_head.trunc_early;
  assign take_collision   = ev_head.collision;
  assign take_t_detect    = ev_head.t_detect;

  // A snapshot cycle replaces a guard cycle, and the sequencer places it only
  // where no window cycle is on the bus.
  osd_sb_t snap_sb;

  always_comb begin
    snap_sb       = '0;
    snap_sb.trial = 1'b1;
    snap_sb.cycle = CYC_W'(snap_index);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      dly_sb    <= '0;
      hov_valid <= 1'b0;
    end else begin
      dly_sb    <= snap_valid ? snap_sb : sb;
      hov_valid <= starting;
    end
  end

  always_ff @(posedge clk) begin
    if (starting) begin
      hov_sb  <= sb;
      hov_acq <= take_acq;
    end
  end

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  // Only the window start of the next burst is needed here.
  logic unused;
  assign unused = ^{ev_next.seq, ev_next.epoch, ev_next.ctx, ev_next.t_detect, ev_next.onu, ev_next.tag,
                    ev_next.length, ev_next.fmt, ev_next.slot, ev_next.det_sample,
                    ev_next.trunc, ev_next.trunc_cycle, ev_next.trunc_early, ev_next.collision};

endmodule
