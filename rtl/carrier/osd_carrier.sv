// =============================================================================
// osd_carrier.sv : carrier recovery, frame sync and ambiguity correction
// =============================================================================

module osd_carrier
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int P = 64
) (
    input logic           clk,
    input logic           rst,
          osd_cfg_if.unit cfg,
          osd_sym_if.snk  in,
          osd_rot_if.snk  rot,
          osd_dem_if.src  out,
          osd_err_if.src  err,
          osd_ffb_if.src  ffb,
          osd_evt_if.car  evt
);

  localparam int NB = P / SUB_SYMS;
  localparam int NG = (P < 16) ? P : 16;
  localparam int LOG_P = $clog2(P);
  localparam int POS_W = CYC_W + LOG_P + 2;
  localparam int SYMS_W = 4 * P * SYM_W;
  localparam int KNOWN_W = 4 * P;
  localparam int FB_SHIFT = 6 - LOG_P;

  typedef logic [P-1:0][SYM_W-1:0] lanes_t;

  typedef struct packed {
    lanes_t x_re;
    lanes_t x_im;
    lanes_t y_re;
    lanes_t y_im;
  } syms_t;

  // ===========================================================================
  // Burst control
  // ===========================================================================
  // The control runs on past the window end until the latest possible payload
  // end, (c + 17) / P cycles after L, because the payload of a burst placed
  // late can reach beyond the window.
  osd_car_ctl_t               ctl_now;
  osd_car_ctl_t               ctl_prev;
  osd_car_ctl_t               ctl_d      [1:S_LAST];
  osd_sb_t                    sb_d       [ 1:S_OUT];
  logic                       valid_d    [ 1:S_OUT];
  logic         [  CYC_W-1:0] last_cycle;
  logic         [DSAMP_W-1:0] late_end;

  assign late_end   = DSAMP_W'(ctl_prev.det_sample[DSAMP_W-1:1]) + DSAMP_W'(17);
  assign last_cycle = CYC_W'(ctl_prev.length) + CYC_W'(late_end >> LOG_P);

  always_comb begin
    if (in.valid && in.sb.active && in.sb.first) begin
      ctl_now.live       = 1'b1;
      ctl_now.first      = 1'b1;
      ctl_now.trunc      = in.sb.trunc;
      ctl_now.fmt        = in.sb.fmt;
      ctl_now.cycle      = '0;
      ctl_now.length     = in.sb.length;
      ctl_now.det_sample = in.sb.det_sample;
    end else begin
      ctl_now       = ctl_prev;
      ctl_now.first = 1'b0;
      ctl_now.cycle = ctl_prev.cycle + 1'b1;
      ctl_now.live  = ctl_prev.live && (ctl_prev.cycle < last_cycle);
      ctl_now.trunc = ctl_prev.trunc || (in.valid && in.sb.active && in.sb.trunc);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ctl_prev <= '0;
      for (int s = 1; s <= S_LAST; s++) begin
        ctl_d[s] <= '0;
      end
      for (int s = 1; s <= S_OUT; s++) begin
        valid_d[s] <= 1'b0;
      end
    end else begin
      ctl_prev   <= ctl_now;
      ctl_d[1]   <= ctl_now;
      valid_d[1] <= in.valid;
      for (int s = 2; s <= S_LAST; s++) begin
        ctl_d[s] <= ctl_d[s-1];
      end
      for (int s = 2; s <= S_OUT; s++) begin
        valid_d[s] <= valid_d[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    sb_d[1] <= in.sb;
    for (int s = 2; s <= S_OUT; s++) begin
      sb_d[s] <= sb_d[s-1];
    end
  end

  // first position after the burst, q0 + L P
  function automatic logic signed [POS_W-1:0] burst_end(logic [OFF_W-1:0] offset,
                                                        logic [LEN_W-1:0] length);
    return POS_W'(offset) - POS_W'(OFF_BIAS) + POS_W'(length) * POS_W'(P);
  endfunction

  function automatic logic in_estimate(logic live, logic [CYC_W-1:0] cycle);
    return live && (cycle >= CYC_W'(EST_FIRST)) && (cycle <= CYC_W'(EST_LAST));
  endfunction

  // ===========================================================================
  // Symbol delay line
  // ===========================================================================
  syms_t sym_in;
  syms_t sym_noise;
  syms_t sym_raw;
  syms_t sym_quad;
  syms_t sym_derot;

  assign sym_in.x_re = in.x_re;
  assign sym_in.x_im = in.x_im;
  assign sym_in.y_re = in.y_re;
  assign sym_in.y_im = in.y_im;

  osd_car_delay #(
      .WIDTH(SYMS_W),
      .DEPTH(S_NOISE)
  ) u_delay_noise (
      .clk (clk),
      .din (sym_in),
      .dout(sym_noise)
  );

  osd_car_delay #(
      .WIDTH(SYMS_W),
      .DEPTH(S_RAW - S_NOISE)
  ) u_delay_raw (
      .clk (clk),
      .din (sym_noise),
      .dout(sym_raw)
  );

  osd_car_delay #(
      .WIDTH(SYMS_W),
      .DEPTH(S_QUAD - S_RAW)
  ) u_delay_quad (
      .clk (clk),
      .din (sym_raw),
      .dout(sym_quad)
  );

  osd_car_delay #(
      .WIDTH(SYMS_W),
      .DEPTH(S_DEROT - S_QUAD)
  ) u_delay_derot (
      .clk (clk),
      .din (sym_quad),
      .dout(sym_derot)
  );

  // ===========================================================================
  // Frame sync
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic             sync_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             sync_ok;
  logic             sync_swap;
  logic [      1:0] sync_skew;
  logic [OFF_W-1:0] sync_offset;
  logic [OFF_W-1:0] own_offset   [2];
  logic [OFF_W-1:0] early_offset;

  // the delayed output is placed one symbol ahead of the framing position
  assign own_offset[0] = sync_offset - OFF_W'(sync_skew[0]);
  assign own_offset[1] = sync_offset - OFF_W'(sync_skew[1]);
  assign early_offset  = sync_offset - OFF_W'(|sync_skew);

  osd_car_sync #(
      .P(P)
  ) u_sync (
      .clk     (clk),
      .rst     (rst),
      .x_re    (in.x_re),
      .x_im    (in.x_im),
      .y_re    (in.y_re),
      .y_im    (in.y_im),
      .ctl     (ctl_now),
      .sync_min(cfg.cfg.sync_min),
      .done    (sync_done),
      .ok      (sync_ok),
      .swap    (sync_swap),
      .skew    (sync_skew),
      .offset  (sync_offset)
  );

  // ===========================================================================
  // Known preamble at the estimation taps
  // ===========================================================================
  logic [P-1:0][1:0] known_sym    [2];
  logic [P-1:0]      known_valid  [2];
  logic [P-1:0][1:0] stream_known [2];
  logic [P-1:0]      stream_valid;
  logic [P-1:0][1:0] quad_known   [2];

  osd_car_known #(
      .P   (P),
      .SEED(15'h7B3D)
  ) u_known_x (
      .clk   (clk),
      .rst   (rst),
      .start (ctl_d[S_NOISE-2].first),
      .cycle (ctl_d[S_NOISE].cycle),
      .offset(sync_swap ? own_offset[1] : own_offset[0]),
      .sym   (known_sym[0]),
      .valid (known_valid[0])
  );

  osd_car_known #(
      .P   (P),
      .SEED(15'h1C6A)
  ) u_known_y (
      .clk   (clk),
      .rst   (rst),
      .start (ctl_d[S_NOISE-2].first),
      .cycle (ctl_d[S_NOISE].cycle),
      .offset(sync_swap ? own_offset[0] : own_offset[1]),
      .sym   (known_sym[1]),
      .valid (known_valid[1])
  );

  // a swapped equalizer carries the Y preamble on its X output
  assign stream_known[0] = sync_swap ? known_sym[1] : known_sym[0];
  assign stream_known[1] = sync_swap ? known_sym[0] : known_sym[1];
  assign stream_valid    = known_valid[0] & known_valid[1];

  osd_car_delay #(
      .WIDTH(KNOWN_W),
      .DEPTH(S_QUAD - S_NOISE)
  ) u_delay_known (
      .clk (clk),
      .din ({stream_known[1], stream_known[0]}),
      .dout({quad_known[1], quad_known[0]})
  );

  // ===========================================================================
  // Noise power and LLR scale
  // ===========================================================================
  logic [15:0] noise;
  logic [15:0] scale;

  osd_car_noise #(
      .P(P)
  ) u_noise (
      .clk        (clk),
      .rst        (rst),
      .x_re       (sym_noise.x_re),
      .x_im       (sym_noise.x_im),
      .y_re       (sym_noise.y_re),
      .y_im       (sym_noise.y_im),
      .known_x    (stream_known[0]),
      .known_y    (stream_known[1]),
      .known_valid(stream_valid),
      .window     (in_estimate(ctl_d[S_NOISE].live, ctl_d[S_NOISE].cycle)),
      .clear      (ctl_d[S_NOISE].cycle == CYC_W'(EST_FIRST)),
      .finish     (ctl_d[S_NOISE].live && (ctl_d[S_NOISE].cycle == CYC_W'(EST_LAST))),
      .noise      (noise),
      .scale      (scale)
  );

  // ===========================================================================
  // Viterbi-Viterbi phase per equalizer output
  // ===========================================================================
  logic [     NB-1:0]              vv_gate        [2];
  logic                            vv_start;
  logic                            vv_search;
  logic [      P-1:0]              vv_dense       [2];
  logic [     NB-1:0][PHASE_W-1:0] vv_phase_x;
  logic [     NB-1:0][PHASE_W-1:0] vv_phase_y;
  logic [     NB-1:0][THETA_W-1:0] vv_raw_x;
  logic [     NB-1:0][THETA_W-1:0] vv_raw_y;
  logic [PHASE_W-1:0]              vv_advance_x;
  logic [PHASE_W-1:0]              vv_advance_y;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic                            vv_phase_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sub-blocks past the burst end carry no signal and are left out. The end
  // comes from frame sync, which has decided long before a burst ends.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < NB; b++) begin
        vv_gate[p][b] = ctl_now.live && !ctl_now.trunc && (ctl_now.cycle >= CYC_W'(T_NCO_VALID))
            && (POS_W'(ctl_now.cycle) * POS_W'(P) + POS_W'(b * SUB_SYMS + SUB_SYMS - 1)
                < burst_end(own_offset[p], ctl_now.length));
      end
    end
  end
  assign vv_start  = ctl_now.live && (ctl_now.cycle == CYC_W'(T_NCO_VALID));

  // The search takes over the 16QAM payload, and its symbol classes need the
  // frame-sync placement, which is final before window cycle T_PAYLOAD - 1
  // reaches S_CLASS.
  assign vv_search = ctl_now.live && ctl_now.fmt && (ctl_now.cycle >= CYC_W'(T_PAYLOAD));

  for (genvar p = 0; p < 2; p++) begin : g_class
    osd_car_class #(
        .P     (P),
        .LANES (P),
        .STRIDE(1)
    ) u_class (
        .live  (ctl_d[S_CLASS].live),
        .fmt   (ctl_d[S_CLASS].fmt),
        .cycle (ctl_d[S_CLASS].cycle),
        .length(ctl_d[S_CLASS].length),
        .offset(own_offset[p]),
        .dense (vv_dense[p])
    );
  end

  assign vv_phase_valid = ctl_d[S_PHASE].live && (ctl_d[S_PHASE].cycle >= CYC_W'(T_NCO_VALID));

  osd_car_vv #(
      .P(P)
  ) u_vv_x (
      .clk        (clk),
      .rst        (rst),
      .z_re       (in.x_re),
      .z_im       (in.x_im),
      .gate       (vv_gate[0]),
      .start      (vv_start),
      .search     (vv_search),
      .dense      (vv_dense[0]),
      .half       (cfg.cfg.vv_half),
      .search_half(cfg.cfg.bps_half),
      .raw        (vv_raw_x),
      .phase      (vv_phase_x),
      .advance    (vv_advance_x)
  );

  osd_car_vv #(
      .P(P)
  ) u_vv_y (
      .clk        (clk),
      .rst        (rst),
      .z_re       (in.y_re),
      .z_im       (in.y_im),
      .gate       (vv_gate[1]),
      .start      (vv_start),
      .search     (vv_search),
      .dense      (vv_dense[1]),
      .half       (cfg.cfg.vv_half),
      .search_half(cfg.cfg.bps_half),
      .raw        (vv_raw_y),
      .phase      (vv_phase_y),
      .advance    (vv_advance_y)
  );

  // ===========================================================================
  // Derotation
  // ===========================================================================
  logic   [NB-1:0][COS_W-1:0] cos_x;
  logic   [NB-1:0][COS_W-1:0] sin_x;
  logic   [NB-1:0][COS_W-1:0] cos_y;
  logic   [NB-1:0][COS_W-1:0] sin_y;
  lanes_t                     u_re_d[2];
  lanes_t                     u_im_d[2];

  osd_car_derot #(
      .P(P)
  ) u_derot (
      .clk    (clk),
      .phase_x(vv_phase_x),
      .phase_y(vv_phase_y),
      .z_x_re (sym_derot.x_re),
      .z_x_im (sym_derot.x_im),
      .z_y_re (sym_derot.y_re),
      .z_y_im (sym_derot.y_im),
      .cos_x  (cos_x),
      .sin_x  (sin_x),
      .cos_y  (cos_y),
      .sin_y  (sin_y),
      .u_x_re (u_re_d[0]),
      .u_x_im (u_im_d[0]),
      .u_y_re (u_re_d[1]),
      .u_y_im (u_im_d[1])
  );

  // ===========================================================================
  // Quadrant
  // ===========================================================================
  logic       quad_done;
  logic [1:0] quad_x;
  logic [1:0] quad_y;

  osd_car_quad #(
      .P(P)
  ) u_quad (
      .clk       (clk),
      .rst       (rst),
      .x_re      (sym_quad.x_re),
      .x_im      (sym_quad.x_im),
      .y_re      (sym_quad.y_re),
      .y_im      (sym_quad.y_im),
      .known_x   (quad_known[0]),
      .known_y   (quad_known[1]),
      .window    (in_estimate(ctl_d[S_QUAD].live, ctl_d[S_QUAD].cycle)),
      .clear     (ctl_d[S_QUAD].cycle == CYC_W'(EST_FIRST)),
      .finish    (ctl_d[S_QUAD].live && (ctl_d[S_QUAD].cycle == CYC_W'(EST_LAST))),
      .cos_x     (cos_x),
      .sin_x     (sin_x),
      .cos_y     (cos_y),
      .sin_y     (sin_y),
      .done      (quad_done),
      .quadrant_x(quad_x),
      .quadrant_y(quad_y)
  );

  // ===========================================================================
  // Payload framing
  // ===========================================================================
  logic [    P-1:0] pay_valid;
  logic [    P-1:0] pay_pilot;
  logic             pay_first;
  logic             pay_last;
  logic             pilot_here;
  logic [LOG_P-1:0] pilot_lane;

  osd_car_frame #(
      .P(P)
  ) u_frame (
      .ctl        (ctl_d[S_OUT-1]),
      .sync_offset(sync_offset),
      .pay_valid  (pay_valid),
      .pay_pilot  (pay_pilot),
      .pay_first  (pay_first),
      .pay_last   (pay_last),
      .pilot_here (pilot_here),
      .pilot_lane (pilot_lane)
  );

  // ===========================================================================
  // Output, skew, polarization order and quadrant applied
  // ===========================================================================
  // The earlier output is delayed by one symbol after its derotation, so its
  // carrier phase and decision-directed errors stay on the equalizer lanes.
  logic   [1:0]            out_skew;
  lanes_t                  late_re      [2];
  lanes_t                  late_im      [2];
  logic   [1:0][SYM_W-1:0] tail_re;
  logic   [1:0][SYM_W-1:0] tail_im;
  logic   [1:0][      1:0] quadrant;
  logic   [1:0][      1:0] quadrant_now;
  logic   [1:0][      1:0] quad_init;
  logic   [1:0][SYM_W-1:0] pilot_re;
  logic   [1:0][SYM_W-1:0] pilot_im;
  logic                    pilot_out;
  logic                    pilot_swap;
  logic                    order_swap;
  logic                    flip;
  logic                    zero_now;
  lanes_t                  sel_re       [2];
  lanes_t                  sel_im       [2];

  function automatic logic [2*SYM_W-1:0] turn(logic [SYM_W-1:0] re, logic [SYM_W-1:0] im,
                                              logic [1:0] quarter);
    case (quarter)
      2'd0:    return {re, im};
      2'd1:    return {im, -re};
      2'd2:    return {-re, -im};
      default: return {-im, re};
    endcase
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      tail_re[p] <= u_re_d[p][P-1];
      tail_im[p] <= u_im_d[p][P-1];
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      late_re[p] = out_skew[p] ? {u_re_d[p][P-2:0], tail_re[p]} : u_re_d[p];
      late_im[p] = out_skew[p] ? {u_im_d[p][P-2:0], tail_im[p]} : u_im_d[p];
    end
  end

  assign sel_re[0] = order_swap ? late_re[1] : late_re[0];
  assign sel_im[0] = order_swap ? late_im[1] : late_im[0];
  assign sel_re[1] = order_swap ? late_re[0] : late_re[1];
  assign sel_im[1] = order_swap ? late_im[0] : late_im[1];

  // the decision is used in its own cycle, one ahead of the pilot register
  assign quadrant_now = quad_done ? quad_init : quadrant;

  assign zero_now = ctl_d[S_OUT-1].trunc
      || (ctl_d[S_OUT-1].live && !sync_ok && (ctl_d[S_OUT-1].cycle >= CYC_W'(T_NCO_VALID)));

  always_ff @(posedge clk) begin
    for (int k = 0; k < P; k++) begin
      {out.x_re[k], out.x_im[k]} <= turn(sel_re[0][k], sel_im[0][k], quadrant_now[0]);
      {out.y_re[k], out.y_im[k]} <= turn(sel_re[1][k], sel_im[1][k], quadrant_now[1]);
    end
    for (int p = 0; p < 2; p++) begin
      pilot_re[p] <= sel_re[p][pilot_lane];
      pilot_im[p] <= sel_im[p][pilot_lane];
    end
    out.sb        <= sb_d[S_OUT-1];
    out.llr_scale <= (cfg.cfg.llr_scale_man != 0) ? cfg.cfg.llr_scale_man : scale;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out.valid      <= 1'b0;
      out.sym_valid  <= '0;
      out.pilot      <= '0;
      out.beat_first <= 1'b0;
      out.beat_last  <= 1'b0;
      out.zero       <= 1'b0;
      pilot_out      <= 1'b0;
      pilot_swap     <= 1'b0;
    end else begin
      out.valid      <= valid_d[S_OUT-1];
      out.sym_valid  <= pay_valid;
      out.pilot      <= pay_pilot;
      out.beat_first <= pay_first;
      out.beat_last  <= pay_last;
      out.zero       <= zero_now;
      pilot_out      <= pilot_here;
      pilot_swap     <= order_swap;
    end
  end

  // ===========================================================================
  // Pilots, slips and lock
  // ===========================================================================
  logic quad_ready;
  logic lock_allowed;
  logic slip;
  logic locked;

  assign quad_init    = sync_swap ? {quad_x, quad_y} : {quad_y, quad_x};
  assign lock_allowed = sync_ok && (noise <= 16'(LOCK_NOISE));

  always_ff @(posedge clk) begin
    if (rst) begin
      quad_ready <= 1'b0;
    end else if (ctl_d[S_OUT].first) begin
      quad_ready <= 1'b0;
    end else if (quad_done) begin
      quad_ready <= 1'b1;
    end
  end

  osd_car_pilot u_pilot (
      .clk         (clk),
      .rst         (rst),
      .first       (ctl_d[S_OUT].first),
      .pilot       (pilot_out),
      .pilot_re    (pilot_re),
      .pilot_im    (pilot_im),
      .pilot_stale (pilot_swap != order_swap),
      .enable      (quad_ready && sync_ok && !ctl_d[S_OUT].trunc),
      .quad_done   (quad_done),
      .quad_init   (quad_init),
      .lock_allowed(lock_allowed),
      .slip_pilots (cfg.cfg.slip_pilots),
      .quadrant    (quadrant),
      .slip        (slip),
      .flip        (flip),
      .locked      (locked)
  );

  // the order starts from frame sync and follows the pilots
  always_ff @(posedge clk) begin
    if (rst) begin
      order_swap <= 1'b0;
      out_skew   <= '0;
    end else if (ctl_d[S_OUT-1].live && (ctl_d[S_OUT-1].cycle == CYC_W'(T_NCO_VALID))) begin
      order_swap <= sync_swap;
      out_skew   <= sync_skew;
    end else if (flip) begin
      order_swap <= !order_swap;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================
  logic evt_ok;
  logic evt_noise_valid;
  logic [15:0] evt_noise;
  logic evt_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      evt_done        <= 1'b0;
      evt_ok          <= 1'b0;
      evt_noise_valid <= 1'b0;
      evt_noise       <= '0;
    end else begin
      evt_done        <= ctl_d[S_OUT-1].live && (ctl_d[S_OUT-1].cycle == CYC_W'(T_NCO_VALID));
      evt_noise_valid <= ctl_d[S_OUT-1].live && (ctl_d[S_OUT-1].cycle == CYC_W'(PRE_CYCLES - 1));
      if (ctl_d[S_OUT-1].live && (ctl_d[S_OUT-1].cycle == CYC_W'(T_NCO_VALID))) begin
        evt_ok <= sync_ok;
      end
      if (ctl_d[S_OUT-1].live && (ctl_d[S_OUT-1].cycle == CYC_W'(PRE_CYCLES - 1))) begin
        evt_noise <= noise;
      end
    end
  end

  assign evt.car_sync_done   = evt_done;
  assign evt.car_sync_ok     = evt_ok;
  assign evt.car_swap        = order_swap;
  assign evt.car_slip        = slip;
  assign evt.car_noise_valid = evt_noise_valid;
  assign evt.car_noise       = evt_noise;
  assign evt.car_locked      = locked;
  assign evt.car_skew[0]     = order_swap ? out_skew[1] : out_skew[0];
  assign evt.car_skew[1]     = order_swap ? out_skew[0] : out_skew[1];

  // ===========================================================================
  // Residual frequency feedback
  // ===========================================================================
  logic signed [ PHASE_W:0] advance_sum;
  logic signed [FREQ_W+8:0] advance_freq;

  assign advance_sum = (PHASE_W + 1)'($signed(
      vv_advance_x
  )) + (PHASE_W + 1)'($signed(
      vv_advance_y
  ));
  assign advance_freq = ((FREQ_W + 9)'(advance_sum) <<< FB_SHIFT) >>> (cfg.cfg.freq_fb_shift + 4'd1);

  always_ff @(posedge clk) begin
    if (rst) begin
      ffb.valid <= 1'b0;
    end else begin
      ffb.valid <= ctl_d[S_PHASE].live && !ctl_d[S_PHASE].trunc && sync_ok
          && (ctl_d[S_PHASE].cycle > CYC_W'(T_NCO_VALID))
          && (POS_W'(ctl_d[S_PHASE].cycle + 1'b1) * POS_W'(P)
              <= burst_end(early_offset, ctl_d[S_PHASE].length));
    end
    ffb.epoch <= sb_d[S_PHASE].epoch;
    if (advance_freq > (FREQ_W + 9)'(2 ** (FREQ_W - 1) - 1)) begin
      ffb.delta <= FREQ_W'(2 ** (FREQ_W - 1) - 1);
    end else if (advance_freq < -(FREQ_W + 9)'(2 ** (FREQ_W - 1) - 1)) begin
      ffb.delta <= FREQ_W'(-(2 ** (FREQ_W - 1) - 1));
    end else begin
      ffb.delta <= FREQ_W'(advance_freq);
    end
  end

  // ===========================================================================
  // Decision-directed errors
  // ===========================================================================
  // The errors are taken at the raw phase, ahead of the unwrapping, the
  // quadrant, the skew delay and the order, on the equalizer lanes that
  // produced the symbols.
  osd_car_err #(
      .P (P),
      .NG(NG)
  ) u_err (
      .clk         (clk),
      .rst         (rst),
      .theta_x     (vv_raw_x),
      .theta_y     (vv_raw_y),
      .rot_phase   (rot.phase),
      .rot_freq    (rot.freq),
      .z_x_re      (sym_raw.x_re),
      .z_x_im      (sym_raw.x_im),
      .z_y_re      (sym_raw.y_re),
      .z_y_im      (sym_raw.y_im),
      .ctl_class   (ctl_d[S_RAW+1]),
      .ctl_err     (ctl_d[S_ERR-1]),
      .offset_x    (own_offset[0]),
      .offset_y    (own_offset[1]),
      .early_offset(early_offset),
      .sync_ok     (sync_ok),
      .epoch       (sb_d[S_ERR-1].epoch),
      .err         (err)
  );

  if (P < 8 || P > 64 || (P & (P - 1)) != 0) begin : g_check
    $error("osd_carrier: P must be a power of two from 8 to 64");
  end

  if (SYNC_LAST + SYNC_LAT > T_PAYLOAD - 1 + S_CLASS) begin : g_check_class
    $error("osd_carrier: frame sync decides after the search needs its symbol classes");
  end

  if (S_NOISE >= S_RAW) begin : g_check_raw
    $error("osd_carrier: the noise tap must lie ahead of the raw phase");
  end

  if (EST_LAST < EST_FIRST || SYNC_LAST + SYNC_LAT > EST_FIRST + S_NOISE) begin : g_check_window
    $error("osd_carrier: quadrant and noise window do not fit ahead of the payload");
  end

endmodule
