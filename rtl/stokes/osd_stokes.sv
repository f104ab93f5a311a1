// =============================================================================
// osd_stokes.sv : Stokes-space polarization estimator
// =============================================================================

module osd_stokes
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input logic             clk,
    input logic             rst,
          osd_cfg_if.unit   cfg,
          osd_samp_if.snk   live,
          osd_acq_if.stokes acq,
          osd_reseed_if.src reseed
);

  // ---------------------------------------------------------------------------
  // Window timing
  // ---------------------------------------------------------------------------
  localparam int WINDOW = T_STK_LAST - T_JOB_START + 1;
  localparam int COUNT_W = $clog2(WINDOW);
  localparam int META_W = 2 + EPOCH_W + CYC_W;
  localparam int TAG_BITS = EPOCH_W + CYC_W;
  localparam logic KIND_PRE = 1'b0;
  localparam logic KIND_PAY = 1'b1;

  typedef struct packed {
    logic               kind;
    logic               ctx;
    logic [EPOCH_W-1:0] epoch;
    logic [CYC_W-1:0]   cycle;
  } meta_t;

  // ---------------------------------------------------------------------------
  // Preamble and payload windows
  // ---------------------------------------------------------------------------
  // A preamble window opens with acq.start (cycle t0 + 2) and always runs its
  // 15 cycles. Payload windows of 15 cycles follow back to back from live
  // cycle 32 while the burst is live, and a preamble start or the end of the
  // burst abandons an open one.
  logic                win_active;
  logic                win_kind;
  logic                win_ctx;
  logic  [EPOCH_W-1:0] win_epoch;
  logic  [COUNT_W-1:0] win_count;
  logic  [  CYC_W-1:0] next_payload;
  logic                payload_slot;
  logic                payload_open;
  logic                payload_lost;
  logic                sample_en;
  logic                sample_first;
  logic                sample_last;
  meta_t               sample_meta;

  assign payload_slot = acq.live_active && (acq.live_cycle == next_payload);
  assign payload_open = payload_slot && cfg.cfg.payload_stokes_enable && !acq.start
                        && !(win_active && win_kind == KIND_PRE);
  assign payload_lost = win_active && win_kind == KIND_PAY && !acq.live_active;

  always_ff @(posedge clk) begin
    if (rst) begin
      win_active   <= 1'b0;
      win_kind     <= KIND_PRE;
      win_ctx      <= 1'b0;
      win_epoch    <= '0;
      win_count    <= '0;
      next_payload <= CYC_W'(PRE_CYCLES);
    end else begin
      if (acq.start) begin
        next_payload <= CYC_W'(PRE_CYCLES);
      end else if (payload_slot) begin
        next_payload <= next_payload + CYC_W'(WINDOW);
      end

      if (acq.start) begin
        win_active <= 1'b1;
        win_kind   <= KIND_PRE;
        win_ctx    <= acq.ctx;
        win_count  <= COUNT_W'(1);
      end else if (payload_open) begin
        win_active <= 1'b1;
        win_kind   <= KIND_PAY;
        win_epoch  <= acq.live_epoch;
        win_count  <= COUNT_W'(1);
      end else if (payload_lost || sample_last) begin
        win_active <= 1'b0;
      end else if (win_active) begin
        win_count <= win_count + COUNT_W'(1);
      end
    end
  end

  always_comb begin
    sample_first = acq.start || payload_open;
    sample_en = sample_first || (win_active && !payload_lost);
    sample_last = win_active && !payload_lost && !acq.start && (win_count == COUNT_W'(WINDOW - 1));
    sample_meta.kind = acq.start ? KIND_PRE : (payload_open ? KIND_PAY : win_kind);
    sample_meta.ctx = acq.start ? acq.ctx : win_ctx;
    sample_meta.epoch = payload_open ? acq.live_epoch : win_epoch;
    sample_meta.cycle = acq.live_cycle;
  end

  // ---------------------------------------------------------------------------
  // Moments
  // ---------------------------------------------------------------------------
  logic              mom_valid;
  meta_t             mom_meta;
  logic  [3:0][15:0] mom_mean;
  logic  [5:0][31:0] mom_cov;

  osd_stokes_accum #(
      .P     (P),
      .META_W(META_W)
  ) u_accum (
      .clk      (clk),
      .rst      (rst),
      .x_re     (live.x_re),
      .x_im     (live.x_im),
      .y_re     (live.y_re),
      .y_im     (live.y_im),
      .sample_en(sample_en && live.valid),
      .first    (sample_first),
      .last     (sample_last),
      .meta     (sample_meta),
      .mom_valid(mom_valid),
      .mom_meta (mom_meta),
      .mean     (mom_mean),
      .cov      (mom_cov)
  );

  // ---------------------------------------------------------------------------
  // Solver
  // ---------------------------------------------------------------------------
  logic                out_valid;
  logic                out_ctx;
  logic                out_kind;
  logic [TAG_BITS-1:0] out_tag;
  logic signed [JONES_W-1:0] out_a_re, out_a_im, out_b_re, out_b_im;
  logic                     out_confident;
  logic        [15:0]       out_conf_ratio;
  logic signed [15:0]       out_pdl;
  // The normal is a verification port of the solver, and the idle flag only
  // matters when the solver is driven alone.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ 2:0][15:0] out_normal;
  logic                     solver_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  osd_stokes_solver #(
      .JOB_TAG_W(TAG_BITS)
  ) u_solver (
      .clk           (clk),
      .rst           (rst),
      .in_valid      (mom_valid),
      .in_ctx        (mom_meta.ctx),
      .in_kind       (mom_meta.kind),
      .in_tag        ({mom_meta.epoch, mom_meta.cycle}),
      .in_mean       (mom_mean),
      .in_cov        (mom_cov),
      .conf_min      (cfg.cfg.conf_min),
      .power_min     (cfg.cfg.conf_power_min),
      .idle          (solver_idle),
      .out_valid     (out_valid),
      .out_ctx       (out_ctx),
      .out_kind      (out_kind),
      .out_tag       (out_tag),
      .out_a_re      (out_a_re),
      .out_a_im      (out_a_im),
      .out_b_re      (out_b_re),
      .out_b_im      (out_b_im),
      .out_confident (out_confident),
      .out_conf_ratio(out_conf_ratio),
      .out_pdl       (out_pdl),
      .out_normal    (out_normal)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  assign acq.stk_valid      = out_valid && out_kind == KIND_PRE;
  assign acq.stk_ctx        = out_ctx;
  assign acq.stk_a_re       = out_a_re;
  assign acq.stk_a_im       = out_a_im;
  assign acq.stk_b_re       = out_b_re;
  assign acq.stk_b_im       = out_b_im;
  assign acq.stk_confident  = out_confident;
  assign acq.stk_conf_ratio = out_conf_ratio;
  assign acq.stk_pdl        = out_pdl;

  assign reseed.valid       = out_valid && out_kind == KIND_PAY;
  assign reseed.epoch       = out_tag[TAG_BITS-1:CYC_W];
  assign reseed.cycle       = out_tag[CYC_W-1:0];
  assign reseed.a_re        = out_a_re;
  assign reseed.a_im        = out_a_im;
  assign reseed.b_re        = out_b_re;
  assign reseed.b_im        = out_b_im;
  assign reseed.confident   = out_confident;

  // ---------------------------------------------------------------------------
  // Inputs this unit does not use
  // ---------------------------------------------------------------------------
  // The window starts two cycles after t0, so the lane of the first sample,
  // the burst length and the sideband are not needed. Only two configuration
  // fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{cfg.cfg, live.sb, acq.lane, acq.live_length};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
