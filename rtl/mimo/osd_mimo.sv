// =============================================================================
// osd_mimo.sv : 2x2 butterfly equalizer with nine half-symbol taps
// =============================================================================

module osd_mimo #(
    parameter int P = 64
) (
    input logic clk,
    input logic rst,
    osd_samp_if.snk in,
    osd_tap_if.snk taps,
    osd_trial_if.mimo trial,
    osd_sym_if.src out
);
  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NS = 2 * P;  // input samples per cycle
  localparam int CENTRE = (NTAPS - 1) / 2;
  localparam int HALO_PRE = CENTRE + 1;  // samples of the previous cycle
  localparam int HALO_POST = CENTRE;  // samples of the next cycle
  localparam int WIN = NS + HALO_PRE + HALO_POST;
  localparam int SPAN = WIN - 2;  // window at one shift
  localparam int NPOL = 2;
  localparam int TAP_SUM_W = TAP_W + 1;
  localparam int SMP_SUM_W = SMP_W + 1;

  // ---------------------------------------------------------------------------
  // Tap registers
  // ---------------------------------------------------------------------------
  // The use bank takes a new set straight from the tap bus, so a set loaded
  // in cycle t meets the products of cycle t + 1. Those belong to the input
  // cycle that was on the port in cycle t - 2.
  logic signed [    NFILT-1:0][NTAPS-1:0][TAP_W-1:0] tap_use_re;
  logic signed [TAP_SUM_W-1:0]                       tap_use_sum   [NFILT][NTAPS];
  logic signed [TAP_SUM_W-1:0]                       tap_use_diff  [NFILT][NTAPS];
  logic        [  EPOCH_W-1:0]                       tap_use_epoch;
  logic                                              tap_loaded;

  always_ff @(posedge clk) begin
    if (rst) begin
      tap_loaded    <= 1'b0;
      tap_use_epoch <= '0;
    end else if (taps.load) begin
      tap_loaded    <= 1'b1;
      tap_use_epoch <= taps.epoch;
    end
  end

  // The use bank holds c, c + d and d - c of every tap c + jd, the operands
  // of the three-multiplier product. Taps stay zero until the first load, so
  // nothing undefined reaches the output. A reset clears the bank and takes
  // no load, because the same edge clears the epoch of the set in use.
  function automatic logic signed [TAP_SUM_W-1:0] tap_sum(logic signed [TAP_W-1:0] re,
                                                          logic signed [TAP_W-1:0] im);
    return TAP_SUM_W'(re) + TAP_SUM_W'(im);
  endfunction

  function automatic logic signed [TAP_SUM_W-1:0] tap_diff(logic signed [TAP_W-1:0] re,
                                                           logic signed [TAP_W-1:0] im);
    return TAP_SUM_W'(im) - TAP_SUM_W'(re);
  endfunction

  always_ff @(posedge clk) begin
    if (taps.load && !rst) begin
      tap_use_re <= taps.re;
      for (int f = 0; f < NFILT; f++) begin
        for (int k = 0; k < NTAPS; k++) begin
          tap_use_sum[f][k]  <= tap_sum(taps.re[f][k], taps.im[f][k]);
          tap_use_diff[f][k] <= tap_diff(taps.re[f][k], taps.im[f][k]);
        end
      end
    end else if (!tap_loaded || rst) begin
      tap_use_re <= '0;
      for (int f = 0; f < NFILT; f++) begin
        for (int k = 0; k < NTAPS; k++) begin
          tap_use_sum[f][k]  <= '0;
          tap_use_diff[f][k] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid and sideband
  // ---------------------------------------------------------------------------
  // The shift is stamped in the window stage, where it is chosen, and the
  // epoch one stage later, beside the products that use the set.
  localparam int SHIFT_STAGE = 2;
  localparam int EPOCH_STAGE = 3;

  typedef logic signed [1:0] shift_t;

  shift_t                 shift_sel;

  logic    [LAT_MIMO-1:0] valid_pipe;
  osd_sb_t                sb_pipe    [LAT_MIMO];
  osd_sb_t                sb_shifted;
  osd_sb_t                sb_stamped;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LAT_MIMO-2:0], in.valid};
    end
  end

  always_comb begin
    sb_shifted       = sb_pipe[SHIFT_STAGE-1];
    sb_shifted.shift = shift_sel;
    sb_stamped       = sb_pipe[EPOCH_STAGE-1];
    sb_stamped.epoch = tap_use_epoch;
  end

  always_ff @(posedge clk) begin
    sb_pipe[0] <= in.sb;
    for (int s = 1; s < LAT_MIMO; s++) begin
      if (s == SHIFT_STAGE) begin
        sb_pipe[s] <= sb_shifted;
      end else if (s == EPOCH_STAGE) begin
        sb_pipe[s] <= sb_stamped;
      end else begin
        sb_pipe[s] <= sb_pipe[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input registers and sample window
  // ---------------------------------------------------------------------------
  // Invalid cycles enter as zeros, so the halo of the first and last cycle of
  // a stream is well defined.
  logic signed [NPOL-1:0][NS-1:0][SMP_W-1:0] in_re;
  logic signed [NPOL-1:0][NS-1:0][SMP_W-1:0] in_im;
  logic signed [NPOL-1:0][NS-1:0][SMP_W-1:0] cur_re;
  logic signed [NPOL-1:0][NS-1:0][SMP_W-1:0] cur_im;
  logic signed [NPOL-1:0][HALO_PRE-1:0][SMP_W-1:0] tail_re;
  logic signed [NPOL-1:0][HALO_PRE-1:0][SMP_W-1:0] tail_im;
  logic signed [NPOL-1:0][WIN-1:0][SMP_W-1:0] win_re;
  logic signed [NPOL-1:0][WIN-1:0][SMP_W-1:0] win_im;

  // re + im of every sample, the third multiplier operand
  logic signed [NPOL-1:0][NS-1:0][SMP_SUM_W-1:0] in_sum;
  logic signed [NPOL-1:0][NS-1:0][SMP_SUM_W-1:0] cur_sum;
  logic signed [NPOL-1:0][HALO_PRE-1:0][SMP_SUM_W-1:0] tail_sum;
  logic signed [NPOL-1:0][WIN-1:0][SMP_SUM_W-1:0] win_sum;

  function automatic logic signed [SMP_SUM_W-1:0] sample_sum(logic signed [SMP_W-1:0] re,
                                                             logic signed [SMP_W-1:0] im);
    return SMP_SUM_W'(re) + SMP_SUM_W'(im);
  endfunction

  always_ff @(posedge clk) begin
    in_re[0] <= in.valid ? in.x_re : '0;
    in_im[0] <= in.valid ? in.x_im : '0;
    in_re[1] <= in.valid ? in.y_re : '0;
    in_im[1] <= in.valid ? in.y_im : '0;
    for (int n = 0; n < NS; n++) begin
      in_sum[0][n] <= in.valid ? sample_sum(in.x_re[n], in.x_im[n]) : '0;
      in_sum[1][n] <= in.valid ? sample_sum(in.y_re[n], in.y_im[n]) : '0;
    end

    cur_re  <= in_re;
    cur_im  <= in_im;
    cur_sum <= in_sum;

    for (int pol = 0; pol < NPOL; pol++) begin
      tail_re[pol]  <= cur_re[pol][NS-1-:HALO_PRE];
      tail_im[pol]  <= cur_im[pol][NS-1-:HALO_PRE];
      tail_sum[pol] <= cur_sum[pol][NS-1-:HALO_PRE];
    end
  end

  // window index j holds sample j - HALO_PRE of the cycle in cur
  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      win_re[pol][HALO_PRE-1:0]            = tail_re[pol];
      win_im[pol][HALO_PRE-1:0]            = tail_im[pol];
      win_re[pol][HALO_PRE+:NS]            = cur_re[pol];
      win_im[pol][HALO_PRE+:NS]            = cur_im[pol];
      win_re[pol][HALO_PRE+NS+:HALO_POST]  = in_re[pol][HALO_POST-1:0];
      win_im[pol][HALO_PRE+NS+:HALO_POST]  = in_im[pol][HALO_POST-1:0];
      win_sum[pol][HALO_PRE-1:0]           = tail_sum[pol];
      win_sum[pol][HALO_PRE+:NS]           = cur_sum[pol];
      win_sum[pol][HALO_PRE+NS+:HALO_POST] = in_sum[pol][HALO_POST-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Half-symbol shift
  // ---------------------------------------------------------------------------
  // A decision waits up to TRIAL_HOLD cycles, counting its own, for window
  // cycle 0 to reach this stage. It is then held for the whole window.
  localparam int HOLD_W = $clog2(TRIAL_HOLD);

  logic                valid_win;
  logic                pend_q;
  logic   [HOLD_W-1:0] pend_left_q;
  shift_t              pend_shift_q;
  shift_t              burst_shift_q;
  logic                pend_now;
  shift_t              pend_shift;
  logic                window_first;

  assign valid_win    = valid_pipe[1];
  assign pend_now     = trial.decided || pend_q;
  assign pend_shift   = trial.decided ? trial.shift : pend_shift_q;
  assign window_first = valid_win && sb_pipe[1].active && sb_pipe[1].first && !sb_pipe[1].trial;

  always_comb begin
    if (!valid_win) begin
      shift_sel = '0;
    end else if (sb_pipe[1].trial) begin
      shift_sel = sb_pipe[1].shift;
    end else if (window_first) begin
      shift_sel = pend_now ? pend_shift : '0;
    end else if (sb_pipe[1].active) begin
      shift_sel = burst_shift_q;
    end else begin
      shift_sel = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_q        <= 1'b0;
      pend_left_q   <= '0;
      pend_shift_q  <= '0;
      burst_shift_q <= '0;
    end else begin
      if (window_first) begin
        burst_shift_q <= shift_sel;
      end

      if (window_first) begin
        pend_q <= 1'b0;
      end else if (trial.decided) begin
        pend_q       <= 1'b1;
        pend_left_q  <= HOLD_W'(TRIAL_HOLD - 2);
        pend_shift_q <= trial.shift;
      end else if (pend_q) begin
        pend_q      <= pend_left_q != '0;
        pend_left_q <= pend_left_q - HOLD_W'(1);
      end
    end
  end

  // Window index j of the selected span holds sample j - CENTRE + shift. The
  // span is registered ahead of the multipliers, because a decision arriving
  // on trial.decided selects it in the same cycle.
  logic signed [NPOL-1:0][SPAN-1:0][SMP_W-1:0] pick_re;
  logic signed [NPOL-1:0][SPAN-1:0][SMP_W-1:0] pick_im;
  logic signed [NPOL-1:0][SPAN-1:0][SMP_SUM_W-1:0] pick_sum;
  logic signed [NPOL-1:0][SPAN-1:0][SMP_W-1:0] span_re;
  logic signed [NPOL-1:0][SPAN-1:0][SMP_W-1:0] span_im;
  logic signed [NPOL-1:0][SPAN-1:0][SMP_SUM_W-1:0] span_sum;

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int j = 0; j < SPAN; j++) begin
        case (shift_sel)
          -2'sd1: begin
            pick_re[pol][j]  = win_re[pol][j];
            pick_im[pol][j]  = win_im[pol][j];
            pick_sum[pol][j] = win_sum[pol][j];
          end
          2'sd1: begin
            pick_re[pol][j]  = win_re[pol][j+2];
            pick_im[pol][j]  = win_im[pol][j+2];
            pick_sum[pol][j] = win_sum[pol][j+2];
          end
          default: begin
            pick_re[pol][j]  = win_re[pol][j+1];
            pick_im[pol][j]  = win_im[pol][j+1];
            pick_sum[pol][j] = win_sum[pol][j+1];
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    span_re  <= pick_re;
    span_im  <= pick_im;
    span_sum <= pick_sum;
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Output lane l of polarization o takes tap k of filter 2o + i on span
  // index 2l + 2 * CENTRE - k of input polarization i.
  logic signed [NPOL-1:0][P-1:0][SYM_W-1:0] sat_re;
  logic signed [NPOL-1:0][P-1:0][SYM_W-1:0] sat_im;

  for (genvar o = 0; o < NPOL; o++) begin : g_pol
    logic signed [    TAP_W-1:0] filt_re  [NPOL][NTAPS];
    logic signed [TAP_SUM_W-1:0] filt_sum [NPOL][NTAPS];
    logic signed [TAP_SUM_W-1:0] filt_diff[NPOL][NTAPS];

    always_comb begin
      for (int i = 0; i < NPOL; i++) begin
        for (int k = 0; k < NTAPS; k++) begin
          filt_re[i][k]   = tap_use_re[2*o+i][k];
          filt_sum[i][k]  = tap_use_sum[2*o+i][k];
          filt_diff[i][k] = tap_use_diff[2*o+i][k];
        end
      end
    end

    for (genvar l = 0; l < P; l++) begin : g_lane
      logic signed [    SMP_W-1:0] lane_re [NPOL][NTAPS];
      logic signed [    SMP_W-1:0] lane_im [NPOL][NTAPS];
      logic signed [SMP_SUM_W-1:0] lane_sum[NPOL][NTAPS];

      always_comb begin
        for (int i = 0; i < NPOL; i++) begin
          for (int k = 0; k < NTAPS; k++) begin
            lane_re[i][k]  = span_re[i][2*l+2*CENTRE-k];
            lane_im[i][k]  = span_im[i][2*l+2*CENTRE-k];
            lane_sum[i][k] = span_sum[i][2*l+2*CENTRE-k];
          end
        end
      end

      osd_mimo_lane u_lane (
          .clk       (clk),
          .tap_re    (filt_re),
          .tap_sum   (filt_sum),
          .tap_diff  (filt_diff),
          .sample_re (lane_re),
          .sample_im (lane_im),
          .sample_sum(lane_sum),
          .out_re    (sat_re[o][l]),
          .out_im    (sat_im[o][l])
      );
    end
  end

  assign out.x_re = sat_re[0];
  assign out.x_im = sat_im[0];
  assign out.y_re = sat_re[1];
  assign out.y_im = sat_im[1];

  assign out.valid = valid_pipe[LAT_MIMO-1];
  assign out.sb    = sb_pipe[LAT_MIMO-1];

endmodule
