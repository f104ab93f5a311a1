// =============================================================================
// osd_timing.sv : clock estimate, burst gain and Farrow interpolator
// =============================================================================

module osd_timing #(
    parameter int P = 64
) (
    input logic               clk,
    input logic               rst,
          osd_cfg_if.unit     cfg,
          osd_samp_if.snk     live,
          osd_acq_if.timing   acq,
          osd_samp_if.snk     dly,
          osd_handover_if.snk hov,
          osd_trial_if.timing trial,
          osd_samp_if.src     out
);
  import osd_pkg::*;

  localparam int NS = 2 * P;
  localparam int INTERP_LAT = 5;

  // ---------------------------------------------------------------------------
  // Live clock estimate
  // ---------------------------------------------------------------------------
  osd_timing_clock #(
      .P(P)
  ) u_clock (
      .clk      (clk),
      .rst      (rst),
      .x_re     (live.x_re),
      .x_im     (live.x_im),
      .y_re     (live.y_re),
      .y_im     (live.y_im),
      .start    (acq.start),
      .start_ctx(acq.ctx),
      .line_min (cfg.cfg.clk_line_min),
      .done     (acq.clk_valid),
      .done_ctx (acq.clk_ctx),
      .phase    (acq.clk_phase),
      .line_weak(acq.clk_weak)
  );

  // ---------------------------------------------------------------------------
  // Burst tag and sideband delay
  // ---------------------------------------------------------------------------
  // The tag toggles at every handover and marks the cycles of each burst for
  // the tracking loop.
  logic burst_tag;
  logic entry_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_tag <= 1'b0;
    end else if (hov.valid) begin
      burst_tag <= !burst_tag;
    end
  end

  assign entry_tag = hov.valid ? !burst_tag : burst_tag;

  osd_sb_t sb_pipe[LAT_TIMING];
  logic    valid_pipe[LAT_TIMING];
  logic    tag_pipe[INTERP_LAT];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < LAT_TIMING; i++) begin
        valid_pipe[i] <= 1'b0;
        sb_pipe[i]    <= '0;
      end
      for (int i = 0; i < INTERP_LAT; i++) begin
        tag_pipe[i] <= 1'b0;
      end
    end else begin
      valid_pipe[0] <= dly.valid;
      sb_pipe[0]    <= dly.sb;
      tag_pipe[0]   <= entry_tag;
      for (int i = 1; i < LAT_TIMING; i++) begin
        valid_pipe[i] <= valid_pipe[i-1];
        sb_pipe[i]    <= sb_pipe[i-1];
      end
      for (int i = 1; i < INTERP_LAT; i++) begin
        tag_pipe[i] <= tag_pipe[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain and interpolation
  // ---------------------------------------------------------------------------
  logic signed [18:0]                    offset;
  logic signed [18:0]                    centre;
  logic        [ 3:0][NS-1:0][SMP_W-1:0] interp;

  osd_timing_farrow #(
      .P(P)
  ) u_farrow (
      .clk      (clk),
      .rst      (rst),
      .in_lanes ({dly.y_im, dly.y_re, dly.x_im, dly.x_re}),
      .hov_valid(hov.valid),
      .hov_gain (hov.acq.gain),
      .offset   (offset),
      .out_lanes(interp)
  );

  osd_timing_track #(
      .P(P)
  ) u_track (
      .clk          (clk),
      .rst          (rst),
      .enable       (cfg.cfg.clk_track_enable),
      .shift        (cfg.cfg.clk_track_shift),
      .hov_valid    (hov.valid),
      .hov_phase    (hov.acq.clk_phase),
      .burst_tag    (burst_tag),
      .interp       (interp),
      .interp_active(sb_pipe[INTERP_LAT-1].active),
      .interp_tag   (tag_pipe[INTERP_LAT-1]),
      .offset       (offset),
      .centre       (centre)
  );

  // ---------------------------------------------------------------------------
  // Output delay to the fixed latency
  // ---------------------------------------------------------------------------
  logic [3:0][NS-1:0][SMP_W-1:0] data_pipe[LAT_TIMING-INTERP_LAT];

  always_ff @(posedge clk) begin
    data_pipe[0] <= interp;
    for (int i = 1; i < LAT_TIMING - INTERP_LAT; i++) begin
      data_pipe[i] <= data_pipe[i-1];
    end
  end

  assign out.valid = valid_pipe[LAT_TIMING-1];
  assign out.sb    = sb_pipe[LAT_TIMING-1];
  assign out.x_re  = data_pipe[LAT_TIMING-INTERP_LAT-1][0];
  assign out.x_im  = data_pipe[LAT_TIMING-INTERP_LAT-1][1];
  assign out.y_re  = data_pipe[LAT_TIMING-INTERP_LAT-1][2];
  assign out.y_im  = data_pipe[LAT_TIMING-INTERP_LAT-1][3];

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;
  logic unused_centre;

  assign unused_inputs = ^{cfg.cfg, live.valid, live.sb, acq.lane, acq.live_active,
                           acq.live_cycle, hov.sb, hov.acq,
                           trial.gain, trial.clk_phase, trial.seed_valid};

  // The tracking centre is read only by the bound checker
  assign unused_centre = ^centre;

endmodule
