// =============================================================================
// osd_stokes_tb.sv : Stokes estimator on reference-model bursts
// =============================================================================

module osd_stokes_tb #(
    parameter int P = 64
);

  import osd_pkg::*;

  `include "osd_model_dpi.svh"

  localparam int NS = 2 * P;
  localparam int LANEW = $clog2(NS);
  localparam int NBURST = 16;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  osd_cfg_if cfg ();
  osd_samp_if #(
      .P(P),
      .W(FE_W)
  ) live ();
  osd_acq_if #(.P(P)) acq ();
  osd_reseed_if reseed ();

  osd_stokes #(
      .P(P)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.unit),
      .live  (live.snk),
      .acq   (acq.stokes),
      .reseed(reseed.src)
  );

  // ---------------------------------------------------------------------------
  // Burst plan: start cycle, length, mode, Es/N0, PDL, DGD, context
  // ---------------------------------------------------------------------------
  localparam logic [15:0] CONF_MIN_RESET = 16'hC800;
  localparam logic [15:0] POWER_MIN_RESET = 16'h6000;

  // Thresholds of a burst are written between the seed stages of its
  // neighbours, which start 116 (P = 8) or 118 (P = 64) cycles after their
  // own acq.start.
  localparam int CFG_SET = 77;
  localparam int CFG_RESTORE = 156;

  // a payload window that is solved, with the epoch moved inside it
  localparam int EPOCH_STEP = 190;

  typedef struct {
    int          start;
    int          length;
    int          mode;
    real         esn0;
    real         pdl;
    real         dgd;
    string       label;
    logic [15:0] conf_min;
    logic [15:0] power_min;
    logic        payload_enable;
  } burst_t;

  burst_t plan      [NBURST];
  int     handle    [NBURST];
  int     cycle = 0;
  int     log_file;

  function automatic burst_t make_burst(int start, int length, int mode, real esn0, real pdl,
                                        real dgd, string label);
    burst_t b;
    b.start          = start;
    b.length         = length;
    b.mode           = mode;
    b.esn0           = esn0;
    b.pdl            = pdl;
    b.dgd            = dgd;
    b.label          = label;
    b.conf_min       = CONF_MIN_RESET;
    b.power_min      = POWER_MIN_RESET;
    b.payload_enable = 1'b1;
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Result log
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst) begin
      if (acq.stk_valid) begin
        $fwrite(log_file, "stk %0d %0d", cycle, int'(acq.stk_ctx));
        $fwrite(log_file, " %0d %0d", int'(acq.stk_a_re), int'(acq.stk_a_im));
        $fwrite(log_file, " %0d %0d", int'(acq.stk_b_re), int'(acq.stk_b_im));
        $fwrite(log_file, " %0d %0d", int'(acq.stk_confident), int'(acq.stk_conf_ratio));
        $fwrite(log_file, " %0d\n", int'(acq.stk_pdl));
      end
      if (reseed.valid) begin
        $fwrite(log_file, "reseed %0d %0d %0d", cycle, int'(reseed.epoch), int'(reseed.cycle));
        $fwrite(log_file, " %0d %0d", int'(reseed.a_re), int'(reseed.a_im));
        $fwrite(log_file, " %0d %0d", int'(reseed.b_re), int'(reseed.b_im));
        $fwrite(log_file, " %0d\n", int'(reseed.confident));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    string          log_path;
    int             seed;
    int             last_cycle;
    int             epoch;
    int             active_burst;
    bit    [1023:0] lane         [4];

    if (!$value$plusargs("log=%s", log_path)) log_path = "unit.log";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    log_file = $fopen(log_path, "w");

    // Bursts at legal spacing (48 cycles and a 32-cycle guard), then a long
    // burst whose last solved payload window ends in its last cycle, so the
    // next preamble job follows that payload job by exactly the interval.
    plan[0] = make_burst(100, 48, 0, 20.0, 0.0, 0.0, "lens");
    plan[1] = make_burst(180, 48, 0, 20.0, 0.0, 0.3, "lens");
    plan[2] = make_burst(260, 48, 0, 20.0, 4.0, 0.0, "pdl");
    plan[3] = make_burst(340, 48, 1, 20.0, 0.0, 0.0, "line");
    plan[4] = make_burst(420, 48, 2, 20.0, 0.0, 0.0, "point");
    plan[5] = make_burst(500, 48, 0, 7.0, 0.0, 0.5, "low_snr");
    plan[6] = make_burst(580, 48, 0, 15.0, 2.0, 0.2, "spacing");
    plan[7] = make_burst(660, 48, 0, 15.0, 0.0, 0.0, "valid_gap");
    plan[8] = make_burst(740, 257, 0, 20.0, 0.0, 0.0, "payload");
    plan[9] = make_burst(1029, 48, 0, 20.0, 0.0, 0.0, "after_payload");
    plan[10] = make_burst(1109, 48, 1, 12.0, 0.0, 0.0, "line");
    plan[11] = make_burst(1189, 48, 2, 12.0, 0.0, 0.0, "point");
    plan[12] = make_burst(1269, 48, 0, 30.0, 0.0, 0.0, "gate_power");
    plan[13] = make_burst(1349, 48, 0, 30.0, 0.0, 0.0, "gate_line");
    plan[14] = make_burst(1429, 70, 0, 20.0, 0.0, 0.0, "cut_payload");
    plan[15] = make_burst(1531, 160, 0, 20.0, 0.0, 0.0, "payload_off");

    // lenses that only the register thresholds turn down
    plan[12].power_min = 16'hFFFF;
    plan[13].conf_min = 16'hFFFF;

    // The burst ends inside the first payload window that the solver would
    // take. The next one runs with payload windows off.
    plan[15].payload_enable = 1'b0;

    osd_model_init(P, seed);
    for (int b = 0; b < NBURST; b++) begin
      // start at a random sample of the first cycle, the model draws the rest
      handle[b] = osd_model_add_burst(
          longint'(plan[b].start) * NS + longint'(b * 7 % NS),
          0.25 * b,
          plan[b].length,
          0,
          plan[b].esn0,
          0.0,
          1.0e9,
          0.0,
          plan[b].dgd,
          plan[b].pdl,
          0.0,
          100 + b
      );
      if (plan[b].mode != 0) osd_model_set_mode(handle[b], plan[b].mode);
    end
    last_cycle                    = plan[NBURST-1].start + plan[NBURST-1].length + 200;

    cfg.cfg                       = '0;
    cfg.cfg.conf_min              = CONF_MIN_RESET;
    cfg.cfg.conf_power_min        = POWER_MIN_RESET;
    cfg.cfg.payload_stokes_enable = 1'b1;

    acq.start                     = 1'b0;
    acq.ctx                       = 1'b0;
    acq.lane                      = '0;
    acq.live_active               = 1'b0;
    acq.live_cycle                = '0;
    acq.live_length               = '0;
    acq.live_epoch                = '0;
    live.valid                    = 1'b0;
    live.sb                       = '0;
    epoch                         = 0;
    active_burst                  = -1;

    repeat (4) @(negedge clk);
    rst = 1'b0;

    while (cycle < last_cycle) begin
      @(negedge clk);
      cycle = cycle + 1;

      // live bus from the model, front-end LSB is a quarter ADC LSB
      osd_model_adc(longint'(cycle), lane[0], lane[1], lane[2], lane[3]);
      for (int k = 0; k < NS; k++) begin
        live.x_re[k] = FE_W'(4 * int'($signed(lane[0][8*k+:8])));
        live.x_im[k] = FE_W'(4 * int'($signed(lane[1][8*k+:8])));
        live.y_re[k] = FE_W'(4 * int'($signed(lane[2][8*k+:8])));
        live.y_im[k] = FE_W'(4 * int'($signed(lane[3][8*k+:8])));
      end
      live.valid = 1'b1;

      // job start at t0 + 2, live window from t0 for the burst length
      acq.start  = 1'b0;
      for (int b = 0; b < NBURST; b++) begin
        if (cycle == plan[b].start) begin
          active_burst = b;
          epoch        = (epoch + 1) % 16;
        end
        if (cycle == plan[b].start + T_JOB_START) begin
          acq.start = 1'b1;
          acq.ctx   = 1'(b);
          acq.lane  = LANEW'(b * 7 % NS);
          $fdisplay(log_file, "start %0d %0d %s", cycle, b % 2, plan[b].label);
        end
        if (plan[b].label == "valid_gap" && cycle == plan[b].start + 6) live.valid = 1'b0;
        if (plan[b].label == "payload" && cycle == plan[b].start + EPOCH_STEP) begin
          epoch = (epoch + 1) % 16;
        end

        // payload windows off around this burst
        if (!plan[b].payload_enable) begin
          if (cycle == plan[b].start - 10) begin
            cfg.cfg.payload_stokes_enable = 1'b0;
            $fdisplay(log_file, "enable %0d 0", cycle);
          end
          if (cycle == plan[b].start + plan[b].length + 10) begin
            cfg.cfg.payload_stokes_enable = 1'b1;
            $fdisplay(log_file, "enable %0d 1", cycle);
          end
        end

        // thresholds of this burst
        if (plan[b].conf_min != CONF_MIN_RESET || plan[b].power_min != POWER_MIN_RESET) begin
          if (cycle == plan[b].start + T_JOB_START + CFG_SET) begin
            cfg.cfg.conf_min       = plan[b].conf_min;
            cfg.cfg.conf_power_min = plan[b].power_min;
            $fdisplay(log_file, "cfg %0d %0d %0d", cycle, plan[b].conf_min, plan[b].power_min);
          end
          if (cycle == plan[b].start + T_JOB_START + CFG_RESTORE) begin
            cfg.cfg.conf_min       = CONF_MIN_RESET;
            cfg.cfg.conf_power_min = POWER_MIN_RESET;
            $fdisplay(log_file, "cfg %0d %0d %0d", cycle, CONF_MIN_RESET, POWER_MIN_RESET);
          end
        end
      end
      if (active_burst >= 0 && cycle >= plan[active_burst].start + plan[active_burst].length) begin
        active_burst = -1;
      end
      acq.live_active = active_burst >= 0;
      acq.live_cycle  = active_burst >= 0 ? CYC_W'(cycle - plan[active_burst].start) : '0;
      acq.live_length = active_burst >= 0 ? LEN_W'(plan[active_burst].length) : '0;
      acq.live_epoch  = EPOCH_W'(epoch);
      live.sb.active  = acq.live_active;

      // every cycle is logged for the checker's own moments
      $fwrite(log_file, "live %0d %0d %0d %0d %0d", cycle, int'(live.valid), int'(acq.live_active),
              int'(acq.live_cycle), epoch);
      for (int k = 0; k < NS; k++) $fwrite(log_file, " %0d", int'($signed(live.x_re[k])));
      for (int k = 0; k < NS; k++) $fwrite(log_file, " %0d", int'($signed(live.x_im[k])));
      for (int k = 0; k < NS; k++) $fwrite(log_file, " %0d", int'($signed(live.y_re[k])));
      for (int k = 0; k < NS; k++) $fwrite(log_file, " %0d", int'($signed(live.y_im[k])));
      $fwrite(log_file, "\n");
    end

    $fdisplay(log_file, "end %0d", cycle);
    $fclose(log_file);
    $finish;
  end

endmodule
