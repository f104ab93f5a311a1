// =============================================================================
// osd_monitor.sv : per-burst quality, report fill and context write-back
// =============================================================================

module osd_monitor
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input logic               clk,
    input logic               rst,
          osd_cfg_if.unit     cfg,
          osd_handover_if.snk hov,
          osd_dem_if.snk      dem,
          osd_evt_if.mon      evt,
          osd_tap_if.snk      taps,
          osd_trial_if.mon    trial,
          osd_rpt_if.mon      rpt,
          osd_wb_if.src       wb,
          osd_monitor_if.mon  mreg
);

  localparam int NE = (P < 8) ? P : 8;  // EVM lanes per polarization
  localparam int NSYM = 2 * NE;
  localparam int STRIDE = P / NE;
  localparam int ERR_W = SYM_W + 1;
  localparam int SQ_W = 2 * ERR_W;
  localparam int SUM_W = 48;
  localparam int CNT_W = 24;
  localparam int TREE_LAT = 5;
  localparam int Q_W = 32;
  localparam int QPSK_A = 362;  // 1/sqrt(2) in SYM format
  localparam int QAM_INNER = 162;  // 1/sqrt(10)
  localparam int QAM_OUTER = 486;  // 3/sqrt(10)
  localparam int QAM_EDGE = 324;  // 2/sqrt(10)
  localparam int SNR_MAX = 32'h7FFF;
  localparam int DB_PER_LOG2 = 771;  // 10 log10(2) in Q8.8, times 256
  localparam int WIN_EXTRA = 1 + (2 * PLACE_TOL + 2 + P - 1) / P;
  localparam int NCO_LEAD = LAT_NCO + LAT_CARRIER;
  localparam int TAP_LEAD = LAT_MIMO + NCO_LEAD + 2;
  localparam int FREQ_ACQ_SHIFT = 8;

  typedef enum logic [2:0] {
    FIN_IDLE,
    FIN_DIVIDE,
    FIN_SQRT,
    FIN_FILL,
    FIN_WRITE_BACK
  } fin_state_e;

  // ---------------------------------------------------------------------------
  // Handover records
  // ---------------------------------------------------------------------------
  // A burst's handover comes about 47 cycles before its window ends on the
  // demapper bus, and the next burst's handover may come before that end, so
  // two records are kept.
  osd_acq_t       rec_acq   [2];
  logic     [1:0] rec_valid;
  logic           rec_wr;
  logic           rec_rd;
  logic           win_end;
  osd_acq_t       end_acq;

  assign win_end = dem.valid && dem.sb.active && dem.sb.last;

  always_ff @(posedge clk) begin
    if (rst) begin
      rec_valid <= '0;
      rec_wr    <= 1'b0;
      rec_rd    <= 1'b0;
    end else begin
      if (hov.valid) begin
        rec_valid[rec_wr] <= 1'b1;
        rec_wr            <= !rec_wr;
      end
      if (win_end) begin
        rec_valid[rec_rd] <= 1'b0;
        rec_rd            <= !rec_rd;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hov.valid) begin
      rec_acq[rec_wr] <= hov.acq;
    end
  end

  assign end_acq = rec_acq[rec_rd];

  // ---------------------------------------------------------------------------
  // Error power of a lane subset
  // ---------------------------------------------------------------------------
  logic signed [NSYM-1:0][ERR_W-1:0] err_re;
  logic signed [NSYM-1:0][ERR_W-1:0] err_im;
  logic        [NSYM-1:0]            err_valid;
  logic                              meas;

  assign meas = dem.valid && dem.sb.active && !dem.zero;

  logic signed [NSYM-1:0][SYM_W-1:0] pick_re;
  logic signed [NSYM-1:0][SYM_W-1:0] pick_im;
  logic        [NSYM-1:0]            pick_qam;

  always_comb begin
    for (int g = 0; g < NE; g++) begin
      pick_re[g]     = dem.x_re[g*STRIDE];
      pick_im[g]     = dem.x_im[g*STRIDE];
      pick_re[NE+g]  = dem.y_re[g*STRIDE];
      pick_im[NE+g]  = dem.y_im[g*STRIDE];
      pick_qam[g]    = dem.sb.fmt == FMT_16QAM && !dem.pilot[g*STRIDE];
      pick_qam[NE+g] = pick_qam[g];
    end
  end

  // decision error per dimension
  function automatic logic signed [ERR_W-1:0] decision_error(input logic signed [SYM_W-1:0] y,
                                                             input logic qam);
    logic signed [ERR_W-1:0] wide;
    logic signed [ERR_W-1:0] level;
    wide = ERR_W'(y);
    if (!qam) begin
      level = ERR_W'(QPSK_A);
    end else if (wide >= ERR_W'(QAM_EDGE) || wide <= -ERR_W'(QAM_EDGE)) begin
      level = ERR_W'(QAM_OUTER);
    end else begin
      level = ERR_W'(QAM_INNER);
    end
    return wide < 0 ? wide + level : wide - level;
  endfunction

  // Elements of a packed array are unsigned, so every arithmetic use below
  // goes through $signed.
  always_ff @(posedge clk) begin
    for (int s = 0; s < NSYM; s++) begin
      err_re[s] <= decision_error($signed(pick_re[s]), pick_qam[s]);
      err_im[s] <= decision_error($signed(pick_im[s]), pick_qam[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      err_valid <= '0;
    end else begin
      for (int g = 0; g < NE; g++) begin
        err_valid[g]    <= meas && dem.sym_valid[g*STRIDE];
        err_valid[NE+g] <= meas && dem.sym_valid[g*STRIDE];
      end
    end
  end

  // squares
  logic [NSYM-1:0][SQ_W-1:0] sq_re;
  logic [NSYM-1:0][SQ_W-1:0] sq_im;
  logic [NSYM-1:0]           sq_valid;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NSYM; s++) begin
      sq_re[s] <= SQ_W'($signed(err_re[s]) * $signed(err_re[s]));
      sq_im[s] <= SQ_W'($signed(err_im[s]) * $signed(err_im[s]));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sq_valid <= '0;
    end else begin
      sq_valid <= err_valid;
    end
  end

  // magnitudes and first tree level
  logic [NSYM/2-1:0][SQ_W+1:0] pair_sum;
  logic [       4:0]           cnt_stage;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NSYM / 2; s++) begin
      pair_sum[s] <= (sq_valid[2*s] ? (SQ_W + 2)'(sq_re[2*s]) + (SQ_W + 2)'(sq_im[2*s]) : '0)
                   + (sq_valid[2*s+1] ? (SQ_W + 2)'(sq_re[2*s+1]) + (SQ_W + 2)'(sq_im[2*s+1]) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cnt_stage <= '0;
    end else begin
      cnt_stage <= 5'($countones(sq_valid));
    end
  end

  // two more levels
  localparam int QUAD_W = SQ_W + 4;
  localparam int NQUAD = (NSYM / 2 + 3) / 4;

  logic [NQUAD-1:0][QUAD_W-1:0] quad_sum;
  logic [      4:0]             quad_cnt;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQUAD; q++) begin
      automatic logic [QUAD_W-1:0] acc = '0;
      for (int s = 4 * q; s < 4 * q + 4 && s < NSYM / 2; s++) begin
        acc = acc + QUAD_W'(pair_sum[s]);
      end
      quad_sum[q] <= acc;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      quad_cnt <= '0;
    end else begin
      quad_cnt <= cnt_stage;
    end
  end

  // last level
  logic [SUM_W-1:0] cycle_sum;
  logic [      4:0] cycle_cnt;

  always_ff @(posedge clk) begin
    automatic logic [SUM_W-1:0] acc = '0;
    for (int q = 0; q < NQUAD; q++) begin
      acc = acc + SUM_W'(quad_sum[q]);
    end
    cycle_sum <= acc;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle_cnt <= '0;
    end else begin
      cycle_cnt <= quad_cnt;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst accumulation
  // ---------------------------------------------------------------------------
  logic [TREE_LAT-1:0] end_pipe;
  logic [TREE_LAT-1:0] first_pipe;
  logic [   SUM_W-1:0] sum_e2;
  logic [   CNT_W-1:0] sum_cnt;
  logic [        15:0] beats;
  logic                trunc_seen;
  logic [        15:0] slips;
  logic [         7:0] reseeds;
  logic                sync_ok;
  logic                sync_seen;
  logic                swap;
  logic [         1:0] skew;
  logic                tree_end;
  logic                tree_first;

  assign tree_end   = end_pipe[TREE_LAT-1];
  assign tree_first = first_pipe[TREE_LAT-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      end_pipe   <= '0;
      first_pipe <= '0;
    end else begin
      end_pipe   <= {end_pipe[TREE_LAT-2:0], win_end};
      first_pipe <= {first_pipe[TREE_LAT-2:0], dem.valid && dem.sb.active && dem.sb.first};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sum_e2  <= '0;
      sum_cnt <= '0;
    end else if (tree_first) begin
      sum_e2  <= cycle_sum;
      sum_cnt <= CNT_W'(cycle_cnt);
    end else begin
      sum_e2  <= sum_e2 + cycle_sum;
      sum_cnt <= sum_cnt + CNT_W'(cycle_cnt);
    end
  end

  // Events are counted from the end of the previous window, because the
  // carrier and tap update act on a burst before its first cycle reaches
  // this bus and never after its last.
  always_ff @(posedge clk) begin
    if (rst || win_end) begin
      slips     <= '0;
      reseeds   <= '0;
      sync_ok   <= 1'b0;
      sync_seen <= 1'b0;
      swap      <= 1'b0;
      skew      <= '0;
    end else begin
      if (evt.car_slip && slips != '1) begin
        slips <= slips + 1'b1;
      end
      if (evt.tap_reseed && reseeds != '1) begin
        reseeds <= reseeds + 1'b1;
      end
      if (evt.car_sync_done) begin
        sync_seen <= 1'b1;
        sync_ok   <= evt.car_sync_ok;
        swap      <= evt.car_swap;
        skew      <= evt.car_skew;
      end
    end
  end

  // The equalizer's half-symbol shift moves the symbol centre by half a
  // symbol in either direction, which is the same phase modulo one symbol.
  logic shift_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      beats      <= '0;
      trunc_seen <= 1'b0;
      shift_seen <= 1'b0;
    end else if (dem.valid && dem.sb.active) begin
      if (dem.sb.first) begin
        beats      <= 16'(|dem.sym_valid);
        trunc_seen <= dem.sb.trunc;
        shift_seen <= dem.sb.shift != '0;
      end else begin
        beats      <= beats + 16'(|dem.sym_valid);
        trunc_seen <= trunc_seen || dem.sb.trunc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency near the window end
  // ---------------------------------------------------------------------------
  // The NCO runs NCO_LEAD cycles ahead of this bus, and the next window can
  // reach it before this window ends here, so its frequency is taken while it
  // still works on the last cycles of this window.
  logic signed [FREQ_W-1:0] freq_pick;
  logic        [ CYC_W-1:0] pick_cycle;

  assign pick_cycle = CYC_W'(dem.sb.length) + CYC_W'(WIN_EXTRA - 2 - NCO_LEAD);

  always_ff @(posedge clk) begin
    if (dem.valid && dem.sb.active && dem.sb.cycle == pick_cycle) begin
      freq_pick <= evt.frq_value;
    end
  end

  // The estimate of a window is applied near its cycle 0 on this bus and the
  // next window's estimate only after this window's end, so the last pulse
  // before the end belongs to the window. The value is taken one cycle after
  // the pulse, because frq_value follows the NCO register one cycle late.
  logic signed [FREQ_W-1:0] acq_freq;
  logic                     acq_seen;
  logic                     acq_take;

  always_ff @(posedge clk) begin
    if (rst) begin
      acq_take <= 1'b0;
      acq_seen <= 1'b0;
    end else begin
      acq_take <= evt.frq_valid;
      if (acq_take) begin
        acq_seen <= 1'b1;
      end else if (win_end) begin
        acq_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acq_take) begin
      acq_freq <= evt.frq_value;
    end
  end

  // ---------------------------------------------------------------------------
  // DGD from the taps
  // ---------------------------------------------------------------------------
  // The taps are taken while window cycle W - 2 is at the equalizer input,
  // which this bus sees TAP_LEAD - 2 cycles later, before the next burst's
  // trial seed can overwrite them.
  logic             dgd_start;
  logic             dgd_busy;
  logic [     15:0] dgd_value;
  logic [CYC_W-1:0] snap_cycle;

  assign snap_cycle = CYC_W'(dem.sb.length) + CYC_W'(WIN_EXTRA) - CYC_W'(TAP_LEAD);
  assign dgd_start  = dem.valid && dem.sb.active && dem.sb.cycle == snap_cycle;

  // A burst's result is marked fresh when its run ends, because at the
  // shortest spacing the next burst's run starts before the fill and would
  // otherwise hold the fill back until that window has ended too.
  logic dgd_busy_q;
  logic dgd_fresh;
  logic dgd_wait;
  logic fill_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      dgd_busy_q <= 1'b0;
      dgd_fresh  <= 1'b0;
    end else begin
      dgd_busy_q <= dgd_busy;
      if (dgd_busy_q && !dgd_busy) begin
        dgd_fresh <= 1'b1;
      end else if (fill_done) begin
        dgd_fresh <= 1'b0;
      end
    end
  end

  assign dgd_wait = dgd_busy && !dgd_fresh;

  osd_monitor_dgd u_dgd (
      .clk    (clk),
      .rst    (rst),
      .start  (dgd_start),
      .taps_re(taps.re),
      .taps_im(taps.im),
      .busy   (dgd_busy),
      .dgd    (dgd_value)
  );

  // ---------------------------------------------------------------------------
  // Window end capture
  // ---------------------------------------------------------------------------
  osd_report_t                  report;
  osd_acq_t                     fin_acq;
  logic signed [    FREQ_W-1:0] fin_freq;
  logic signed [    FREQ_W-1:0] fin_freq_acq;
  logic                         fin_locked;
  logic        [     ONU_W-1:0] fin_onu;
  logic        [RPT_SLOT_W-1:0] fin_slot;
  logic                         fin_sync_fail;
  logic                         fin_trunc;
  logic                         fin_collision;
  logic                         fin_swap;
  logic        [           1:0] fin_skew;
  logic        [   PHASE_W-1:0] fin_phase;
  logic        [          15:0] fin_slips;
  logic        [           7:0] fin_reseeds;
  logic        [          15:0] fin_beats;
  logic        [     TAG_W-1:0] fin_tag;
  logic                         fin_fmt;
  logic        [     SUM_W-1:0] fin_sum;
  logic        [     CNT_W-1:0] fin_cnt;

  always_ff @(posedge clk) begin
    if (win_end) begin
      fin_acq       <= end_acq;
      fin_freq      <= freq_pick;
      fin_freq_acq  <= acq_seen ? acq_freq : '0;
      fin_locked    <= evt.car_locked;
      fin_onu       <= dem.sb.onu;
      fin_tag       <= dem.sb.tag;
      fin_fmt       <= dem.sb.fmt;
      fin_slot      <= dem.sb.slot;
      fin_sync_fail <= !(sync_seen && sync_ok) && !(evt.car_sync_done && evt.car_sync_ok);
      fin_trunc     <= trunc_seen || dem.sb.trunc;
      fin_collision <= dem.sb.collision;
      fin_swap      <= sync_seen ? swap : evt.car_swap;
      fin_skew      <= sync_seen ? skew : evt.car_skew;
      fin_phase     <= end_acq.clk_phase ^ {shift_seen, {(PHASE_W - 1) {1'b0}}};
      fin_slips     <= slips;
      fin_reseeds   <= reseeds;
      fin_beats     <= beats + 16'(|dem.sym_valid);
    end
    if (tree_end) begin
      fin_sum <= sum_e2 + cycle_sum;
      fin_cnt <= sum_cnt + CNT_W'(cycle_cnt);
    end
  end

  // ---------------------------------------------------------------------------
  // EVM, SNR and report
  // ---------------------------------------------------------------------------
  // EVM^2 in U0.32 is sum * 2^14 / count, because the symbol format has
  // 1.0 = 2^9. A restoring divider gives two quotient bits per cycle, then a
  // shift-subtract square root (two bits per cycle) and log2 by repeated
  // squaring (one bit per cycle) run side by side. The whole sequence must
  // end within the shortest window, about 48 cycles, because windows that
  // close closer than that would otherwise queue.
  fin_state_e              fin_state;
  logic        [      4:0] step;
  logic        [     63:0] dividend;
  logic        [CNT_W-1:0] remainder;
  logic        [  Q_W-1:0] quotient;
  logic                    saturate;
  logic        [  Q_W-1:0] radicand;
  logic        [     17:0] root_rem;
  logic        [     15:0] root;
  logic        [     15:0] mant;
  logic        [      4:0] exponent;
  logic        [      7:0] log_frac;
  logic        [     15:0] evm;
  logic signed [     15:0] snr;
  logic        [  CNT_W:0] div_shift_1;
  logic        [CNT_W-1:0] div_rem_1;
  logic                    div_bit_1;
  logic        [  CNT_W:0] div_shift_2;
  logic        [CNT_W-1:0] div_rem_2;
  logic                    div_bit_2;
  logic        [     19:0] sqrt_shift_1;
  logic        [     19:0] sqrt_trial_1;
  logic        [     17:0] sqrt_rem_1;
  logic        [     15:0] sqrt_root_1;
  logic        [     19:0] sqrt_shift_2;
  logic        [     19:0] sqrt_trial_2;
  logic        [     17:0] sqrt_rem_2;
  logic        [     15:0] sqrt_root_2;
  logic        [     31:0] mant_sq;
  logic        [     15:0] log2_q88;
  logic        [     31:0] snr_wide;
  logic        [      4:0] lead;

  // divider, two bits
  assign div_shift_1 = {remainder, dividend[31]};
  assign div_bit_1 = div_shift_1 >= (CNT_W + 1)'(fin_cnt);
  assign div_rem_1 = CNT_W'(div_bit_1 ? div_shift_1 - (CNT_W + 1)'(fin_cnt) : div_shift_1);
  assign div_shift_2 = {div_rem_1, dividend[30]};
  assign div_bit_2 = div_shift_2 >= (CNT_W + 1)'(fin_cnt);
  assign div_rem_2 = CNT_W'(div_bit_2 ? div_shift_2 - (CNT_W + 1)'(fin_cnt) : div_shift_2);

  // square root, two bits
  assign sqrt_shift_1 = {root_rem, radicand[31:30]};
  assign sqrt_trial_1 = {2'b00, root, 2'b01};
  assign sqrt_rem_1   = 18'(sqrt_shift_1 >= sqrt_trial_1 ? sqrt_shift_1 - sqrt_trial_1 : sqrt_shift_1);
  assign sqrt_root_1 = {root[14:0], sqrt_shift_1 >= sqrt_trial_1};
  assign sqrt_shift_2 = {sqrt_rem_1, radicand[29:28]};
  assign sqrt_trial_2 = {2'b00, sqrt_root_1, 2'b01};
  assign sqrt_rem_2   = 18'(sqrt_shift_2 >= sqrt_trial_2 ? sqrt_shift_2 - sqrt_trial_2 : sqrt_shift_2);
  assign sqrt_root_2 = {sqrt_root_1[14:0], sqrt_shift_2 >= sqrt_trial_2};

  assign mant_sq = mant * mant;
  assign log2_q88 = {3'd0, exponent, log_frac};
  assign snr_wide = (32'd8192 - 32'(log2_q88)) * DB_PER_LOG2;

  always_comb begin
    lead = '0;
    for (int b = 0; b < Q_W; b++) begin
      if (quotient[b]) begin
        lead = 5'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fin_state <= FIN_IDLE;
      step      <= '0;
    end else begin
      unique case (fin_state)
        FIN_IDLE: begin
          if (tree_end) begin
            fin_state <= FIN_DIVIDE;
            step      <= '0;
          end
        end
        FIN_DIVIDE: begin
          step <= step + 1'b1;
          if (step == 5'(Q_W / 2 + 1)) begin
            fin_state <= FIN_SQRT;
            step      <= '0;
          end
        end
        FIN_SQRT: begin
          step <= step + 1'b1;
          if (step == 5'd8) begin
            fin_state <= FIN_FILL;
          end
        end
        FIN_FILL: begin
          if (rpt.mon_ready && !dgd_wait) begin
            fin_state <= fin_locked ? FIN_WRITE_BACK : FIN_IDLE;
          end
        end
        FIN_WRITE_BACK: begin
          fin_state <= FIN_IDLE;
        end
        default: fin_state <= FIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (fin_state)
      FIN_DIVIDE: begin
        if (step == 5'd0) begin
          dividend  <= 64'({fin_sum, 14'd0});
          remainder <= '0;
          quotient  <= '0;
          saturate  <= 1'b0;
        end else if (step == 5'd1) begin
          if (dividend[63:32] >= 32'(fin_cnt)) begin
            saturate <= 1'b1;
            quotient <= '1;
          end else begin
            remainder <= CNT_W'(dividend[63:32]);
          end
        end else if (!saturate) begin
          dividend  <= dividend << 2;
          remainder <= div_rem_2;
          quotient  <= {quotient[Q_W-3:0], div_bit_1, div_bit_2};
        end
        root     <= '0;
        root_rem <= '0;
      end
      FIN_SQRT: begin
        if (step == 5'd0) begin
          radicand <= quotient;
          exponent <= lead;
          mant     <= 16'((quotient << (5'd31 - lead)) >> 16);
          log_frac <= '0;
        end else begin
          radicand <= radicand << 4;
          root_rem <= sqrt_rem_2;
          root     <= sqrt_root_2;
          if (mant_sq[31]) begin
            mant     <= mant_sq[31:16];
            log_frac <= {log_frac[6:0], 1'b1};
          end else begin
            mant     <= mant_sq[30:15];
            log_frac <= {log_frac[6:0], 1'b0};
          end
        end
      end
      default: begin
      end
    endcase
  end

  assign evm = root;

  always_comb begin
    if (quotient == '0) begin
      snr = 16'(SNR_MAX);
    end else if (snr_wide[31] || snr_wide[31:8] > 24'(SNR_MAX)) begin
      snr = snr_wide[31] ? 16'sh8000 : 16'(SNR_MAX);
    end else begin
      snr = 16'(snr_wide[23:8]);
    end
  end

  // report fields
  always_comb begin
    report                       = '0;
    report.tag                   = fin_tag;
    report.onu                   = fin_onu;
    report.fmt                   = fin_fmt;
    report.reseeds               = fin_reseeds;
    report.slips                 = fin_slips;
    report.t_detect              = fin_acq.t_detect;
    report.llr_beats             = fin_beats;
    report.conf_ratio            = fin_acq.conf_ratio;
    report.freq                  = fin_freq;
    report.freq_acq              = 12'(fin_freq_acq >>> FREQ_ACQ_SHIFT);
    report.gain                  = fin_acq.gain;
    report.clk_phase             = fin_phase;
    report.pol_skew              = fin_skew;
    report.evm                   = fin_cnt == '0 ? 16'hFFFF : evm;
    report.snr                   = fin_cnt == '0 ? 16'sd0 : snr;
    report.pdl                   = fin_acq.pdl;
    report.dgd                   = dgd_value;
    report.flags[FLAG_LOCKED]    = fin_locked;
    report.flags[FLAG_LOW_CONF]  = !fin_acq.confident;
    report.flags[FLAG_CLK_FBK]   = fin_acq.clk_fallback;
    report.flags[FLAG_TRUNC]     = fin_trunc;
    report.flags[FLAG_COLLISION] = fin_acq.collision || fin_collision;
    report.flags[FLAG_SYNC_FAIL] = fin_sync_fail;
    report.flags[FLAG_SWAP]      = fin_swap;
    report.flags[FLAG_FREQ_PRI]  = fin_acq.freq_prior_valid;
    if (fin_sync_fail) begin
      report.status = ST_SYNC_FAIL;
    end else if (fin_trunc) begin
      report.status = ST_TRUNCATED;
    end else if (fin_acq.collision || fin_collision) begin
      report.status = ST_COLLISION;
    end else if (!fin_acq.confident) begin
      report.status = ST_LOW_CONF;
    end else begin
      report.status = ST_OK;
    end
  end

  assign rpt.mon_valid  = fin_state == FIN_FILL && !dgd_wait;
  assign fill_done      = rpt.mon_valid && rpt.mon_ready;
  assign rpt.mon_slot   = fin_slot;
  assign rpt.mon_report = report;

  assign mreg.freq_acq  = fin_freq_acq;

  // ---------------------------------------------------------------------------
  // Capture buffer
  // ---------------------------------------------------------------------------
  osd_monitor_capture #(
      .P(P)
  ) u_capture (
      .clk        (clk),
      .rst        (rst),
      .beat_valid (dem.valid),
      .beat_first (dem.beat_first),
      .beat_end   (dem.beat_last || (dem.sb.active && dem.sb.last)),
      .beat_onu   (dem.sb.onu),
      .beat_tag   (dem.sb.tag),
      .beat_slot  (dem.sb.slot),
      .x_re       (dem.x_re),
      .x_im       (dem.x_im),
      .y_re       (dem.y_re),
      .y_im       (dem.y_im),
      .fill       (rpt.mon_valid && rpt.mon_ready),
      .fill_slot  (fin_slot),
      .fill_status(report.status),
      .mreg       (mreg)
  );

  // ---------------------------------------------------------------------------
  // Context write-back, only after a locked burst
  // ---------------------------------------------------------------------------
  assign wb.valid         = fin_state == FIN_WRITE_BACK;
  assign wb.onu           = fin_onu;
  assign wb.mask          = 3'b111;
  assign wb.ctx.valid     = 1'b1;
  assign wb.ctx.freq      = fin_freq;
  assign wb.ctx.clk_phase = fin_phase;
  assign wb.ctx.gain      = fin_acq.gain;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{taps.load, taps.epoch, evt.car_noise_valid,
                    evt.car_noise, evt.tap_dd, evt.frq_valid, cfg.cfg, hov.sb,
                    rec_valid, dem.llr_scale, dem.beat_first, dem.beat_last,
                    dem.sb.det_sample, dem.sb.epoch,
                    fin_acq.a_re, fin_acq.a_im, fin_acq.b_re, fin_acq.b_im,
                    fin_acq.freq_prior, fin_acq.clk_phase, fin_acq.pmd_tau, fin_acq.pmd_p1,
                    fin_acq.pmd_p2, fin_acq.pmd_p3, fin_acq.pmd_weak, mant_sq[14:0], snr_wide[7:0],
                    saturate};

  // The applied shift reaches this unit in the main-path sideband.
  logic unused_trial;
  assign unused_trial = ^{trial.decided, trial.shift};

endmodule
