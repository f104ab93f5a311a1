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
  localparam int PROD_W = TAP_W + SMP_W;  // one real product
  localparam int PAIR_W = PROD_W + 1;  // re or im of one complex product
  localparam int SUM2_W = PROD_W + 2;  // both inputs of one tap
  localparam int SUM8_W = PROD_W + 4;  // up to four taps
  localparam int ACC_W = PROD_W + 5;  // all nine taps, both inputs
  localparam int NPART = 3;  // partial sums after four levels
  localparam int OUT_SHIFT = TAP_FRAC + SMP_FRAC - SYM_FRAC;
  localparam int OUT_PAD = 1;  // registers after saturation
  localparam int SCALED_W = ACC_W - OUT_SHIFT;

  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam logic signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Tap registers
  // ---------------------------------------------------------------------------
  // The load bank takes a new set in the cycle of taps.load, and the use bank
  // follows one cycle later. Taps presented with input cycle n therefore meet
  // cycle n exactly in the product stage, which sits two cycles behind the
  // input port.
  logic signed [  NFILT-1:0][NTAPS-1:0][TAP_W-1:0] tap_load_re;
  logic signed [  NFILT-1:0][NTAPS-1:0][TAP_W-1:0] tap_load_im;
  logic signed [  NFILT-1:0][NTAPS-1:0][TAP_W-1:0] tap_use_re;
  logic signed [  NFILT-1:0][NTAPS-1:0][TAP_W-1:0] tap_use_im;
  logic        [EPOCH_W-1:0]                       tap_load_epoch;
  logic        [EPOCH_W-1:0]                       tap_use_epoch;
  logic                                            tap_loaded;

  always_ff @(posedge clk) begin
    if (rst) begin
      tap_loaded     <= 1'b0;
      tap_load_epoch <= '0;
      tap_use_epoch  <= '0;
    end else begin
      if (taps.load) begin
        tap_loaded     <= 1'b1;
        tap_load_epoch <= taps.epoch;
      end
      tap_use_epoch <= tap_load_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (taps.load) begin
      tap_load_re <= taps.re;
      tap_load_im <= taps.im;
    end
  end

  // zero taps until the first load, so nothing undefined reaches the output
  always_ff @(posedge clk) begin
    tap_use_re <= tap_loaded ? tap_load_re : '0;
    tap_use_im <= tap_loaded ? tap_load_im : '0;
  end

  // ---------------------------------------------------------------------------
  // Valid and sideband
  // ---------------------------------------------------------------------------
  // Stage 2 is the product stage, where the epoch of the taps in use and the
  // shift of the window are stamped on the sideband.
  localparam int STAMP_STAGE = 2;

  typedef logic signed [1:0] shift_t;

  shift_t                 shift_sel;

  logic    [LAT_MIMO-1:0] valid_pipe;
  osd_sb_t                sb_pipe    [LAT_MIMO];
  osd_sb_t                sb_stamped;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LAT_MIMO-2:0], in.valid};
    end
  end

  always_comb begin
    sb_stamped       = sb_pipe[STAMP_STAGE-1];
    sb_stamped.epoch = tap_use_epoch;
    sb_stamped.shift = shift_sel;
  end

  always_ff @(posedge clk) begin
    sb_pipe[0] <= in.sb;
    for (int s = 1; s < LAT_MIMO; s++) begin
      sb_pipe[s] <= (s == STAMP_STAGE) ? sb_stamped : sb_pipe[s-1];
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

  always_ff @(posedge clk) begin
    in_re[0] <= in.valid ? in.x_re : '0;
    in_im[0] <= in.valid ? in.x_im : '0;
    in_re[1] <= in.valid ? in.y_re : '0;
    in_im[1] <= in.valid ? in.y_im : '0;

    cur_re   <= in_re;
    cur_im   <= in_im;

    for (int pol = 0; pol < NPOL; pol++) begin
      tail_re[pol] <= cur_re[pol][NS-1-:HALO_PRE];
      tail_im[pol] <= cur_im[pol][NS-1-:HALO_PRE];
    end
  end

  // window index j holds sample j - HALO_PRE of the cycle in cur
  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      win_re[pol][HALO_PRE-1:0]           = tail_re[pol];
      win_im[pol][HALO_PRE-1:0]           = tail_im[pol];
      win_re[pol][HALO_PRE+:NS]           = cur_re[pol];
      win_im[pol][HALO_PRE+:NS]           = cur_im[pol];
      win_re[pol][HALO_PRE+NS+:HALO_POST] = in_re[pol][HALO_POST-1:0];
      win_im[pol][HALO_PRE+NS+:HALO_POST] = in_im[pol][HALO_POST-1:0];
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

  // window index j of the selected span holds sample j - CENTRE + shift
  logic signed [NPOL-1:0][SPAN-1:0][SMP_W-1:0] span_re;
  logic signed [NPOL-1:0][SPAN-1:0][SMP_W-1:0] span_im;

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int j = 0; j < SPAN; j++) begin
        case (shift_sel)
          -2'sd1: begin
            span_re[pol][j] = win_re[pol][j];
            span_im[pol][j] = win_im[pol][j];
          end
          2'sd1: begin
            span_re[pol][j] = win_re[pol][j+2];
            span_im[pol][j] = win_im[pol][j+2];
          end
          default: begin
            span_re[pol][j] = win_re[pol][j+1];
            span_im[pol][j] = win_im[pol][j+1];
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // Output lane l of polarization o takes tap k of filter 2o + i on span
  // index 2l + 2 * CENTRE - k of input polarization i.
  logic signed [PROD_W-1:0] prod_rr[NPOL][P][NPOL][NTAPS];
  logic signed [PROD_W-1:0] prod_ii[NPOL][P][NPOL][NTAPS];
  logic signed [PROD_W-1:0] prod_ri[NPOL][P][NPOL][NTAPS];
  logic signed [PROD_W-1:0] prod_ir[NPOL][P][NPOL][NTAPS];

  // one 16 x 12 signed multiplier, the product taking the full PROD_W bits
  function automatic logic signed [PROD_W-1:0] multiply(logic signed [TAP_W-1:0] tap,
                                                        logic signed [SMP_W-1:0] sample);
    return tap * sample;
  endfunction

  always_ff @(posedge clk) begin
    for (int o = 0; o < NPOL; o++) begin
      for (int l = 0; l < P; l++) begin
        for (int i = 0; i < NPOL; i++) begin
          for (int k = 0; k < NTAPS; k++) begin
            prod_rr[o][l][i][k] <= multiply(tap_use_re[2*o+i][k], span_re[i][2*l+2*CENTRE-k]);
            prod_ii[o][l][i][k] <= multiply(tap_use_im[2*o+i][k], span_im[i][2*l+2*CENTRE-k]);
            prod_ri[o][l][i][k] <= multiply(tap_use_re[2*o+i][k], span_im[i][2*l+2*CENTRE-k]);
            prod_ir[o][l][i][k] <= multiply(tap_use_im[2*o+i][k], span_re[i][2*l+2*CENTRE-k]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  // Levels 1 and 2: complex product parts, then both inputs of each tap
  logic signed [SUM2_W-1:0] tap_re[NPOL][P][NTAPS];
  logic signed [SUM2_W-1:0] tap_im[NPOL][P][NTAPS];

  always_ff @(posedge clk) begin
    for (int o = 0; o < NPOL; o++) begin
      for (int l = 0; l < P; l++) begin
        for (int k = 0; k < NTAPS; k++) begin
          tap_re[o][l][k] <= SUM2_W'(PAIR_W'(prod_rr[o][l][0][k]) - PAIR_W'(prod_ii[o][l][0][k]))
              + SUM2_W'(PAIR_W'(prod_rr[o][l][1][k]) - PAIR_W'(prod_ii[o][l][1][k]));
          tap_im[o][l][k] <= SUM2_W'(PAIR_W'(prod_ri[o][l][0][k]) + PAIR_W'(prod_ir[o][l][0][k]))
              + SUM2_W'(PAIR_W'(prod_ri[o][l][1][k]) + PAIR_W'(prod_ir[o][l][1][k]));
        end
      end
    end
  end

  // Levels 3 and 4: taps 0-3, 4-7 and 8
  logic signed [SUM8_W-1:0] part_re[NPOL][P][NPART];
  logic signed [SUM8_W-1:0] part_im[NPOL][P][NPART];

  always_ff @(posedge clk) begin
    for (int o = 0; o < NPOL; o++) begin
      for (int l = 0; l < P; l++) begin
        part_re[o][l][0] <= SUM8_W'(tap_re[o][l][0]) + SUM8_W'(tap_re[o][l][1])
            + SUM8_W'(tap_re[o][l][2]) + SUM8_W'(tap_re[o][l][3]);
        part_re[o][l][1] <= SUM8_W'(tap_re[o][l][4]) + SUM8_W'(tap_re[o][l][5])
            + SUM8_W'(tap_re[o][l][6]) + SUM8_W'(tap_re[o][l][7]);
        part_re[o][l][2] <= SUM8_W'(tap_re[o][l][8]);
        part_im[o][l][0] <= SUM8_W'(tap_im[o][l][0]) + SUM8_W'(tap_im[o][l][1])
            + SUM8_W'(tap_im[o][l][2]) + SUM8_W'(tap_im[o][l][3]);
        part_im[o][l][1] <= SUM8_W'(tap_im[o][l][4]) + SUM8_W'(tap_im[o][l][5])
            + SUM8_W'(tap_im[o][l][6]) + SUM8_W'(tap_im[o][l][7]);
        part_im[o][l][2] <= SUM8_W'(tap_im[o][l][8]);
      end
    end
  end

  // Level 5 alone, because the sum passes 32 bits
  logic signed [ACC_W-1:0] half_re[NPOL][P];
  logic signed [ACC_W-1:0] half_im[NPOL][P];
  logic signed [ACC_W-1:0] rest_re[NPOL][P];
  logic signed [ACC_W-1:0] rest_im[NPOL][P];

  always_ff @(posedge clk) begin
    for (int o = 0; o < NPOL; o++) begin
      for (int l = 0; l < P; l++) begin
        half_re[o][l] <= ACC_W'(part_re[o][l][0]) + ACC_W'(part_re[o][l][1]);
        half_im[o][l] <= ACC_W'(part_im[o][l][0]) + ACC_W'(part_im[o][l][1]);
        rest_re[o][l] <= ACC_W'(part_re[o][l][2]) + ROUND_HALF;
        rest_im[o][l] <= ACC_W'(part_im[o][l][2]) + ROUND_HALF;
      end
    end
  end

  // Level 6 with the rounding constant already in rest
  logic signed [ACC_W-1:0] sum_re[NPOL][P];
  logic signed [ACC_W-1:0] sum_im[NPOL][P];

  always_ff @(posedge clk) begin
    for (int o = 0; o < NPOL; o++) begin
      for (int l = 0; l < P; l++) begin
        sum_re[o][l] <= half_re[o][l] + rest_re[o][l];
        sum_im[o][l] <= half_im[o][l] + rest_im[o][l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scaling and saturation
  // ---------------------------------------------------------------------------
  function automatic logic signed [SYM_W-1:0] saturate(input logic signed [ACC_W-1:0] value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(value >>> OUT_SHIFT);
    if (scaled > SCALED_W'(SYM_MAX)) begin
      return SYM_MAX;
    end else if (scaled < SCALED_W'(SYM_MIN)) begin
      return SYM_MIN;
    end
    return scaled[SYM_W-1:0];
  endfunction

  logic signed [NPOL-1:0][P-1:0][SYM_W-1:0] sat_re;
  logic signed [NPOL-1:0][P-1:0][SYM_W-1:0] sat_im;
  logic signed [NPOL-1:0][P-1:0][SYM_W-1:0] pad_re [OUT_PAD];
  logic signed [NPOL-1:0][P-1:0][SYM_W-1:0] pad_im [OUT_PAD];

  always_ff @(posedge clk) begin
    for (int o = 0; o < NPOL; o++) begin
      for (int l = 0; l < P; l++) begin
        sat_re[o][l] <= saturate(sum_re[o][l]);
        sat_im[o][l] <= saturate(sum_im[o][l]);
      end
    end

    pad_re[0] <= sat_re;
    pad_im[0] <= sat_im;
    for (int s = 1; s < OUT_PAD; s++) begin
      pad_re[s] <= pad_re[s-1];
      pad_im[s] <= pad_im[s-1];
    end
  end

  assign out.x_re = pad_re[OUT_PAD-1][0];
  assign out.x_im = pad_im[OUT_PAD-1][0];
  assign out.y_re = pad_re[OUT_PAD-1][1];
  assign out.y_im = pad_im[OUT_PAD-1][1];

  assign out.valid = valid_pipe[LAT_MIMO-1];
  assign out.sb    = sb_pipe[LAT_MIMO-1];

endmodule
