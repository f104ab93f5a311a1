// =============================================================================
// osd_freq.sv : fourth-power frequency search and NCO
// =============================================================================

module osd_freq #(
    parameter int P = 64
) (
    input logic clk,
    input logic rst,
    osd_cfg_if.unit cfg,
    osd_handover_if.snk hov,
    osd_sym_if.snk eq,
    osd_ffb_if.snk ffb,
    osd_sym_if.src out,
    osd_rot_if.src rot,
    osd_evt_if.frq evt
);
  import osd_pkg::*;
  import osd_freq_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int TRACK_FRAC = 16;  // bits below the FREQ LSB
  localparam int FACC_W = FREQ_W + TRACK_FRAC;
  localparam int NCO_FRAC = 24;
  localparam int NFREQ_W = FREQ_W + NCO_FRAC - FREQ_FRAC;
  localparam int LAG_STAGES = 10;  // window cycle on eq to closed lag sums
  localparam int EST_STAGES = LAG_STAGES + FRQ_COARSE_STAGES + FRQ_FINE_STAGES;
  localparam int EST_PAD = T_NCO_VALID - 1 - T_FRQ_LAST - EST_STAGES;
  localparam int EST_DELAY = EST_STAGES + EST_PAD;

  localparam logic signed [FACC_W-1:0] FACC_MAX = {1'b0, {(FACC_W - 1) {1'b1}}};
  localparam logic signed [FACC_W-1:0] FACC_MIN = {1'b1, {(FACC_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Window decode on the equalizer output
  // ---------------------------------------------------------------------------
  // Trial cycles are dropped here, so they reach neither the estimate nor the
  // NCO output.
  logic eq_valid;
  logic eq_live;
  logic eq_start;
  logic est_take;
  logic est_open;
  logic est_close;

  assign eq_valid = eq.valid && !eq.sb.trial;
  assign eq_live = eq_valid && eq.sb.active;
  assign eq_start = eq_live && eq.sb.first;
  assign est_take  = eq.sb.active && (eq.sb.cycle >= CYC_W'(T_FRQ_FIRST))
                     && (eq.sb.cycle <= CYC_W'(T_FRQ_LAST));
  assign est_open = eq.sb.cycle == CYC_W'(T_FRQ_FIRST);
  assign est_close = eq.sb.cycle == CYC_W'(T_FRQ_LAST);

  // ---------------------------------------------------------------------------
  // Estimator
  // ---------------------------------------------------------------------------
  logic                                       sums_done;
  logic signed [ FRQ_NLAG-1:0][FRQ_ACC_W-1:0] sums_re;
  logic signed [ FRQ_NLAG-1:0][FRQ_ACC_W-1:0] sums_im;
  logic                                       coarse_valid;
  logic        [FRQ_IDX_W-1:0]                coarse_index;
  logic signed [ FRQ_NLAG-1:0][  FRQ_R_W-1:0] derot_re;
  logic signed [ FRQ_NLAG-1:0][  FRQ_R_W-1:0] derot_im;
  logic                                       fine_valid;
  logic signed [   FREQ_W-1:0]                fine_freq;
  logic                                       est_valid;
  logic signed [   FREQ_W-1:0]                est_freq;

  osd_freq_lag #(
      .P(P)
  ) u_lag (
      .clk     (clk),
      .rst     (rst),
      .in_valid(eq_valid),
      .in_x_re (eq.x_re),
      .in_x_im (eq.x_im),
      .in_y_re (eq.y_re),
      .in_y_im (eq.y_im),
      .in_take (est_take),
      .in_open (est_open),
      .in_close(est_close),
      .out_done(sums_done),
      .out_re  (sums_re),
      .out_im  (sums_im)
  );

  osd_freq_coarse u_coarse (
      .clk      (clk),
      .rst      (rst),
      .in_valid (sums_done),
      .in_re    (sums_re),
      .in_im    (sums_im),
      .out_valid(coarse_valid),
      .out_index(coarse_index),
      .out_re   (derot_re),
      .out_im   (derot_im)
  );

  osd_freq_fine u_fine (
      .clk      (clk),
      .rst      (rst),
      .in_valid (coarse_valid),
      .in_re    (derot_re),
      .in_im    (derot_im),
      .in_index (coarse_index),
      .out_valid(fine_valid),
      .out_freq (fine_freq)
  );

  // The estimate is held back when the window closes earlier than the NCO
  // deadline needs, so that it is always applied at window cycle T_NCO_VALID.
  if (EST_PAD < 0) begin : g_late
    $error("osd_freq: the estimate misses window cycle T_NCO_VALID");
  end else if (EST_PAD == 0) begin : g_direct
    assign est_valid = fine_valid;
    assign est_freq  = fine_freq;
  end else begin : g_hold
    logic        [EST_PAD-1:0] hold_valid;
    logic signed [ FREQ_W-1:0] hold_freq  [EST_PAD];

    always_ff @(posedge clk) begin
      if (rst) begin
        hold_valid <= '0;
      end else begin
        hold_valid <= EST_PAD'({hold_valid, fine_valid});
      end
    end

    always_ff @(posedge clk) begin
      hold_freq[0] <= fine_freq;
      for (int s = 1; s < EST_PAD; s++) begin
        hold_freq[s] <= hold_freq[s-1];
      end
    end

    assign est_valid = hold_valid[EST_PAD-1];
    assign est_freq  = hold_freq[EST_PAD-1];
  end

  // ---------------------------------------------------------------------------
  // Burst epochs
  // ---------------------------------------------------------------------------
  // The burst epoch is the one stamped on window cycle 0. An estimate carries
  // the burst epoch of its window and is dropped if another burst has begun.
  // Residual feedback is compared with the epoch now on the equalizer output,
  // so updates from before a re-seed are dropped as well.
  logic [EPOCH_W-1:0] burst_epoch;
  logic [EPOCH_W-1:0] stream_epoch;
  logic [EPOCH_W-1:0] est_epoch_pipe[EST_DELAY];

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_epoch  <= '0;
      stream_epoch <= '0;
    end else begin
      if (eq_start) begin
        burst_epoch <= eq.sb.epoch;
      end
      if (eq_live) begin
        stream_epoch <= eq.sb.epoch;
      end
    end
  end

  always_ff @(posedge clk) begin
    est_epoch_pipe[0] <= eq_start ? eq.sb.epoch : burst_epoch;
    for (int s = 1; s < EST_DELAY; s++) begin
      est_epoch_pipe[s] <= est_epoch_pipe[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency prior, latched at handover for the next burst
  // ---------------------------------------------------------------------------
  logic signed [FREQ_W-1:0] prior;

  always_ff @(posedge clk) begin
    if (rst) begin
      prior <= '0;
    end else if (hov.valid) begin
      prior <= (cfg.cfg.freq_prior_enable && hov.acq.freq_prior_valid) ? hov.acq.freq_prior : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency register
  // ---------------------------------------------------------------------------
  // Priority: new burst, estimate, residual feedback.
  logic signed [FACC_W-1:0] freq_acc;
  logic                     step_applied;
  logic                     est_apply;
  logic                     track_apply;
  logic signed [  FACC_W:0] track_sum;
  logic signed [FACC_W-1:0] track_next;
  logic signed [FACC_W-1:0] freq_use;
  logic                     step_use;

  assign est_apply = est_valid && (est_epoch_pipe[EST_DELAY-1] == burst_epoch) && !eq_start;
  assign track_apply = ffb.valid && cfg.cfg.freq_track_enable && step_applied
                       && (ffb.epoch == stream_epoch) && !eq_start && !est_apply;

  assign track_sum   = (FACC_W + 1)'(freq_acc)
                       + (((FACC_W + 1)'(ffb.delta) <<< TRACK_FRAC) >>> cfg.cfg.freq_track_shift);
  assign track_next  = (track_sum > (FACC_W + 1)'(FACC_MAX)) ? FACC_MAX :
                       (track_sum < (FACC_W + 1)'(FACC_MIN)) ? FACC_MIN : track_sum[FACC_W-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      freq_acc     <= '0;
      step_applied <= 1'b0;
    end else if (eq_start) begin
      freq_acc     <= FACC_W'(prior) <<< TRACK_FRAC;
      step_applied <= 1'b0;
    end else if (est_apply) begin
      freq_acc     <= FACC_W'(est_freq) <<< TRACK_FRAC;
      step_applied <= 1'b1;
    end else if (track_apply) begin
      freq_acc <= track_next;
    end
  end

  // the cycle that opens a window already runs at the prior
  assign freq_use = eq_start ? (FACC_W'(prior) <<< TRACK_FRAC) : freq_acc;
  assign step_use = eq_start ? 1'b0 : step_applied;

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  logic signed [NFREQ_W-1:0] nco_freq;
  logic signed [ FREQ_W-1:0] report_freq;

  assign nco_freq    = NFREQ_W'(freq_use >>> (FACC_W - NFREQ_W));
  assign report_freq = FREQ_W'(freq_use >>> TRACK_FRAC);

  osd_freq_nco #(
      .P       (P),
      .NCO_FRAC(NCO_FRAC),
      .NFREQ_W (NFREQ_W)
  ) u_nco (
      .clk           (clk),
      .rst           (rst),
      .in_valid      (eq_valid),
      .in_x_re       (eq.x_re),
      .in_x_im       (eq.x_im),
      .in_y_re       (eq.y_re),
      .in_y_im       (eq.y_im),
      .in_sb         (eq.sb),
      .in_restart    (eq_start),
      .in_freq       (nco_freq),
      .in_freq_report(report_freq),
      .in_step_valid (step_use),
      .out_valid     (out.valid),
      .out_x_re      (out.x_re),
      .out_x_im      (out.x_im),
      .out_y_re      (out.y_re),
      .out_y_im      (out.y_im),
      .out_sb        (out.sb),
      .out_phase     (rot.phase),
      .out_freq      (rot.freq),
      .out_step_valid(rot.step_valid)
  );

  // ---------------------------------------------------------------------------
  // Monitor events
  // ---------------------------------------------------------------------------
  logic                     event_valid;
  logic signed [FREQ_W-1:0] event_value;

  always_ff @(posedge clk) begin
    if (rst) begin
      event_valid <= 1'b0;
      event_value <= '0;
    end else begin
      event_valid <= est_apply;
      event_value <= FREQ_W'(freq_acc >>> TRACK_FRAC);
    end
  end

  assign evt.frq_valid = event_valid;
  assign evt.frq_value = event_value;

  // ---------------------------------------------------------------------------
  // Inputs not used here
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{cfg.cfg, hov.sb, hov.acq};

endmodule
