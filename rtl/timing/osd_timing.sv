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
  localparam int CORDIC_W = 30;

  // ---------------------------------------------------------------------------
  // Live clock estimate
  // ---------------------------------------------------------------------------
  logic signed [         3:0][1:0][16:0] line_stokes;
  logic                                  pass_valid;
  logic                                  pass_rotate;
  logic signed [CORDIC_W-1:0]            pass_x;
  logic signed [CORDIC_W-1:0]            pass_y;
  logic        [        15:0]            pass_z;
  logic signed [CORDIC_W-1:0]            pass_x_out;
  logic signed [CORDIC_W-1:0]            pass_y_out;
  logic        [        15:0]            pass_angle;

  osd_timing_clock #(
      .P       (P),
      .CORDIC_W(CORDIC_W)
  ) u_clock (
      .clk        (clk),
      .rst        (rst),
      .x_re       (live.x_re),
      .x_im       (live.x_im),
      .y_re       (live.y_re),
      .y_im       (live.y_im),
      .start      (acq.start),
      .start_ctx  (acq.ctx),
      .line_min   (cfg.cfg.clk_line_min),
      .done       (acq.clk_valid),
      .done_ctx   (acq.clk_ctx),
      .phase      (acq.clk_phase),
      .line_weak  (acq.clk_weak),
      .line_stokes(line_stokes),
      .pass_valid (pass_valid),
      .pass_rotate(pass_rotate),
      .pass_x     (pass_x),
      .pass_y     (pass_y),
      .pass_z     (pass_z),
      .pass_x_out (pass_x_out),
      .pass_y_out (pass_y_out),
      .pass_angle (pass_angle)
  );

  // ---------------------------------------------------------------------------
  // First-order PMD from the same line
  // ---------------------------------------------------------------------------
  osd_timing_pmd #(
      .CORDIC_W(CORDIC_W)
  ) u_pmd (
      .clk(clk),
      .rst(rst),
      .start(acq.start),
      .clk_done(acq.clk_valid),
      .clk_ctx(acq.clk_ctx),
      .clk_phase(acq.clk_phase),
      .clk_weak(acq.clk_weak),
      .line_stokes(line_stokes),
      .pass_valid(pass_valid),
      .pass_rotate(pass_rotate),
      .pass_x(pass_x),
      .pass_y(pass_y),
      .pass_z(pass_z),
      .pass_x_out(pass_x_out),
      .pass_y_out(pass_y_out),
      .pass_angle(pass_angle),
      .done(acq.pmd_valid),
      .done_ctx(acq.pmd_ctx),
      .tau(acq.pmd_tau),
      .p1(acq.pmd_p1),
      .p2(acq.pmd_p2),
      .p3(acq.pmd_p3),
      .line_weak(acq.pmd_weak)
  );

  // ---------------------------------------------------------------------------
  // Burst tag and sideband delay
  // ---------------------------------------------------------------------------
  // The tag toggles at every handover and marks the cycles of each burst for
  // the tracking loop. A snapshot cycle travels with a clear sideband, and
  // its trial mark and index travel apart to the output register.
  logic burst_tag;
  logic entry_tag;
  logic entry_snap;

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_tag <= 1'b0;
    end else if (hov.valid) begin
      burst_tag <= !burst_tag;
    end
  end

  assign entry_tag  = hov.valid ? !burst_tag : burst_tag;
  assign entry_snap = dly.valid && dly.sb.trial;

  osd_sb_t sb_pipe   [LAT_TIMING-1];
  logic    valid_pipe[LAT_TIMING-1];
  logic    snap_pipe [LAT_TIMING-1];
  logic    index_pipe[LAT_TIMING-1];
  logic    tag_pipe  [INTERP_LAT];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < LAT_TIMING - 1; i++) begin
        valid_pipe[i] <= 1'b0;
        sb_pipe[i]    <= '0;
        snap_pipe[i]  <= 1'b0;
      end
      for (int i = 0; i < INTERP_LAT; i++) begin
        tag_pipe[i] <= 1'b0;
      end
    end else begin
      valid_pipe[0] <= dly.valid;
      sb_pipe[0]    <= dly.sb.trial ? '0 : dly.sb;
      snap_pipe[0]  <= entry_snap;
      tag_pipe[0]   <= entry_tag;
      for (int i = 1; i < LAT_TIMING - 1; i++) begin
        valid_pipe[i] <= valid_pipe[i-1];
        sb_pipe[i]    <= sb_pipe[i-1];
        snap_pipe[i]  <= snap_pipe[i-1];
      end
      for (int i = 1; i < INTERP_LAT; i++) begin
        tag_pipe[i] <= tag_pipe[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    index_pipe[0] <= dly.sb.cycle[0];
    for (int i = 1; i < LAT_TIMING - 1; i++) begin
      index_pipe[i] <= index_pipe[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Gain and interpolation
  // ---------------------------------------------------------------------------
  // A snapshot cycle is interpolated at o = 2 tau of its own clock phase. The
  // tracking offset is left as it is, and the cycle never counts in the loop
  // because it is not active.
  logic signed [18:0]                    offset;
  logic signed [18:0]                    centre;
  logic signed [18:0]                    interp_offset;
  logic        [ 3:0][NS-1:0][SMP_W-1:0] interp;

  assign interp_offset = entry_snap ? 19'({trial.clk_phase, 1'b0}) : offset;

  osd_timing_farrow #(
      .P(P)
  ) u_farrow (
      .clk        (clk),
      .rst        (rst),
      .in_lanes   ({dly.y_im, dly.y_re, dly.x_im, dly.x_re}),
      .hov_valid  (hov.valid),
      .hov_gain   (hov.acq.gain),
      .trial_valid(entry_snap),
      .trial_gain (trial.gain),
      .offset     (interp_offset),
      .out_lanes  (interp)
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
  localparam int DATA_REGS = LAT_TIMING - INTERP_LAT - 1;

  // Packed, so that synthesis keeps the delay as registers rather than a
  // memory, which the layout flow refuses past 4,096 bits.
  logic [DATA_REGS-1:0][   3:0][   NS-1:0][SMP_W-1:0] data_pipe;
  logic [          3:0][NS-1:0][SMP_W-1:0]            out_data;

  always_ff @(posedge clk) begin
    data_pipe[0] <= interp;
    for (int i = 1; i < DATA_REGS; i++) begin
      data_pipe[i] <= data_pipe[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Trial hold register
  // ---------------------------------------------------------------------------
  // The interpolated snapshot is kept as it leaves, together with the sign of
  // the second trial shift, +1 when o < 1 sample and -1 otherwise.
  logic [1:0][3:0][NS-1:0][SMP_W-1:0] trial_hold;
  logic                               hold_low;
  logic                               hold_half;
  logic                               out_snap;
  logic                               out_index;
  logic                               snap_half;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_snap  <= 1'b0;
      out_index <= 1'b0;
      snap_half <= 1'b0;
    end else begin
      out_snap  <= snap_pipe[LAT_TIMING-2];
      out_index <= index_pipe[LAT_TIMING-2];
      if (entry_snap) begin
        snap_half <= trial.clk_phase[PHASE_W-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_snap) begin
      trial_hold[out_index] <= out_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Trial replay
  // ---------------------------------------------------------------------------
  // The snapshot leaves at shift 0, and right after snapshot 1 the held
  // cycles leave again at shift h.
  logic    replay_first;
  logic    replay_second_q;
  logic    replay;
  logic    item;
  osd_sb_t replay_sb;
  osd_sb_t snap_sb;

  assign replay_first = out_snap && out_index && hold_half;
  assign replay       = replay_first || replay_second_q;
  assign item         = replay_second_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      replay_second_q <= 1'b0;
      hold_half       <= 1'b0;
      hold_low        <= 1'b0;
    end else begin
      replay_second_q <= replay_first;
      hold_half       <= out_snap && !out_index;
      if (out_snap && !out_index) begin
        hold_low <= !snap_half;
      end
    end
  end

  always_comb begin
    replay_sb       = '0;
    replay_sb.trial = 1'b1;
    replay_sb.cycle = CYC_W'(item);
    replay_sb.shift = hold_low ? 2'sd1 : -2'sd1;
    snap_sb         = '0;
    snap_sb.trial   = 1'b1;
    snap_sb.cycle   = CYC_W'(index_pipe[LAT_TIMING-2]);
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      out.valid <= 1'b0;
      out.sb    <= '0;
    end else if (replay) begin
      out.valid <= 1'b1;
      out.sb    <= replay_sb;
    end else if (snap_pipe[LAT_TIMING-2]) begin
      out.valid <= valid_pipe[LAT_TIMING-2];
      out.sb    <= snap_sb;
    end else begin
      out.valid <= valid_pipe[LAT_TIMING-2];
      out.sb    <= sb_pipe[LAT_TIMING-2];
    end
  end

  always_ff @(posedge clk) begin
    out_data <= replay ? trial_hold[item] : data_pipe[DATA_REGS-1];
  end

  assign out.x_re = out_data[0];
  assign out.x_im = out_data[1];
  assign out.y_re = out_data[2];
  assign out.y_im = out_data[3];

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;
  logic unused_centre;

  assign unused_inputs = ^{cfg.cfg, live.valid, live.sb, acq.lane, acq.live_active,
                           acq.live_cycle, hov.sb, hov.acq};

  // The tracking centre is read only by the bound checker
  assign unused_centre = ^centre;

endmodule
