// =============================================================================
// osd_timing_pmd_tb.sv : PMD estimate of the timing unit on model bursts
// =============================================================================

module osd_timing_pmd_tb #(
    parameter int P = 64
);

  import osd_pkg::*;

  `include "osd_model_dpi.svh"

  localparam int NS = 2 * P;
  localparam int LANEW = $clog2(NS);
  localparam int NBURST = 15;
  localparam int SPACING = 150;
  localparam int LENGTH = 48;
  localparam int FIRST = 100;
  localparam int WINDOW_FIRST = 2;
  localparam int WINDOW_LAST = 30;
  localparam logic [15:0] LINE_MIN = 16'h0400;
  localparam logic [15:0] LINE_MIN_ALL = 16'hFFFF;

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
  osd_samp_if #(
      .P(P),
      .W(FE_W)
  ) dly ();
  osd_samp_if #(
      .P(P),
      .W(SMP_W)
  ) out ();
  osd_acq_if #(.P(P)) acq ();
  osd_handover_if hov ();
  osd_trial_if trial ();

  osd_timing #(
      .P(P)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg.unit),
      .live (live.snk),
      .acq  (acq.timing),
      .dly  (dly.snk),
      .hov  (hov.snk),
      .trial(trial.timing),
      .out  (out.src)
  );

  // ---------------------------------------------------------------------------
  // Burst plan: Es/N0, DGD, slow principal state, PDL, dispersion, mode
  // ---------------------------------------------------------------------------
  // frac moves the first symbol centre by a fraction of a sample, so the
  // clock phase falls in either half. Mode 2 confines the preamble to a
  // point in Stokes space. The last burst runs with every line weak.
  typedef struct {
    string label;
    real   esn0;
    real   dgd;
    real   s1;
    real   s2;
    real   s3;
    real   pdl;
    real   cd;
    real   frac;
    int    mode;
  } burst_t;

  burst_t plan[NBURST] = '{
      '{"dgd0", 20.0, 0.0, 0.0, 1.0, 0.0, 0.0, 0.0, 0.3, 0},
      '{"quarter_plus_s1", 20.0, 0.25, 1.0, 0.0, 0.0, 0.0, 0.0, 0.3, 0},
      '{"quarter_minus_s1", 20.0, 0.25, -1.0, 0.0, 0.0, 0.0, 0.0, 0.8, 0},
      '{"half_plus_s2", 20.0, 0.5, 0.0, 1.0, 0.0, 0.0, 0.0, 0.3, 0},
      '{"half_minus_s2", 20.0, 0.5, 0.0, -1.0, 0.0, 0.0, 0.0, 0.8, 0},
      '{"half_plus_s3", 20.0, 0.5, 0.0, 0.0, 1.0, 0.0, 0.0, 0.8, 0},
      '{"half_minus_s3", 20.0, 0.5, 0.0, 0.0, -1.0, 0.0, 0.0, 0.3, 0},
      '{"eighth_minus_s3", 20.0, 0.125, 0.0, 0.0, -1.0, 0.0, 0.0, 0.5, 0},
      '{"oblique_cd", 20.0, 0.4, 0.6, 0.0, 0.8, 0.0, 340.0, 0.3, 0},
      '{"half_cd", 20.0, 0.5, 0.0, 0.6, -0.8, 0.0, 340.0, 0.8, 0},
      '{"half_pdl", 20.0, 0.5, 0.0, 1.0, 0.0, 3.0, 0.0, 0.3, 0},
      '{"half_7db", 7.0, 0.5, 0.0, 1.0, 0.0, 0.0, 340.0, 0.3, 0},
      '{"point", 20.0, 0.5, 0.0, 1.0, 0.0, 0.0, 0.0, 0.3, 2},
      '{"after_point", 20.0, 0.3, 0.0, -1.0, 0.0, 0.0, 0.0, 0.8, 0},
      '{"all_weak", 20.0, 0.5, 0.0, 1.0, 0.0, 0.0, 0.0, 0.3, 0}
  };

  int handle[NBURST];
  int log_file;
  int cycle = 0;

  function automatic int burst_start(int b);
    return FIRST + b * SPACING;
  endfunction

  function automatic logic [15:0] line_min(int b);
    return (b == NBURST - 1) ? LINE_MIN_ALL : LINE_MIN;
  endfunction

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst) begin
      if (acq.clk_valid)
        $fwrite(
            log_file,
            "clk %0d %0d %0d %0d\n",
            cycle,
            int'(acq.clk_ctx),
            int'(acq.clk_phase),
            int'(acq.clk_weak)
        );
      if (acq.pmd_valid)
        $fwrite(
            log_file,
            "pmd %0d %0d %0d %0d %0d %0d %0d\n",
            cycle,
            int'(acq.pmd_ctx),
            int'(acq.pmd_tau),
            int'(acq.pmd_p1),
            int'(acq.pmd_p2),
            int'(acq.pmd_p3),
            int'(acq.pmd_weak)
        );
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    string          log_path;
    int             seed;
    int             last_cycle;
    int             active_burst;
    bit    [1023:0] lane         [4];

    if (!$value$plusargs("log=%s", log_path)) log_path = "timing_pmd.log";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    log_file = $fopen(log_path, "w");

    osd_model_init(P, seed);
    osd_model_set_floor(1.0);
    foreach (plan[b]) begin
      handle[b] = osd_model_add_burst(
          longint'(burst_start(
              b
          )) * NS + longint'(b * 7 % NS),
          plan[b].frac,
          LENGTH,
          0,
          plan[b].esn0,
          0.0,
          0.5e9 * real'(P) / 64.0,
          0.0,
          plan[b].dgd,
          plan[b].pdl,
          plan[b].cd,
          200 + b
      );
      osd_model_set_psp(handle[b], plan[b].s1, plan[b].s2, plan[b].s3);
      if (plan[b].mode != 0) osd_model_set_mode(handle[b], plan[b].mode);
    end
    foreach (plan[b]) begin
      $fwrite(log_file, "burst %0d %s %0d %0d %0.4f %0.4f %0.4f %0.4f %0.4f %0.1f %0d %0d %0d\n",
              b, plan[b].label, burst_start(b), b * 7 % NS, osd_model_true(handle[b], 7),
              osd_model_true(handle[b], 9), osd_model_true(handle[b], 10), osd_model_true(
              handle[b], 11), osd_model_true(handle[b], 2), plan[b].esn0, plan[b].mode,
              int'(osd_model_estimate(handle[b], 7)), int'(line_min(b)));
    end
    last_cycle = burst_start(NBURST - 1) + 2 * SPACING;

    cfg.cfg = '0;
    cfg.cfg.clk_line_min = LINE_MIN;
    cfg.cfg.clk_track_shift = 4'd8;
    acq.start = 1'b0;
    acq.ctx = 1'b0;
    acq.lane = '0;
    acq.live_active = 1'b0;
    acq.live_cycle = '0;
    acq.live_length = '0;
    acq.live_epoch = '0;
    live.valid = 1'b0;
    live.sb = '0;
    dly.valid = 1'b0;
    dly.sb = '0;
    hov.valid = 1'b0;
    hov.sb = '0;
    hov.acq = '0;
    trial.seed_valid = 1'b0;
    trial.gain = '0;
    trial.clk_phase = '0;
    active_burst = -1;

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
      foreach (plan[b]) begin
        if (cycle == burst_start(b)) begin
          active_burst = b;
          cfg.cfg.clk_line_min = line_min(b);
        end
        if (cycle == burst_start(b) + T_JOB_START) begin
          acq.start = 1'b1;
          acq.ctx   = 1'(b);
          acq.lane  = LANEW'(b * 7 % NS);
          $fwrite(log_file, "start %0d %0d\n", cycle, b % 2);
        end
      end
      if (active_burst >= 0 && cycle >= burst_start(active_burst) + LENGTH) active_burst = -1;
      acq.live_active = active_burst >= 0;
      acq.live_cycle  = active_burst >= 0 ? CYC_W'(cycle - burst_start(active_burst)) : '0;
      acq.live_length = active_burst >= 0 ? LEN_W'(LENGTH) : '0;
      live.sb.active  = acq.live_active;

      // samples of the clock window for the reference estimate
      if (active_burst >= 0 && int'(acq.live_cycle) >= WINDOW_FIRST &&
          int'(acq.live_cycle) <= WINDOW_LAST) begin
        $fwrite(log_file, "live %0d %0d %0d", cycle, active_burst, int'(acq.live_cycle));
        for (int k = 0; k < NS; k++) $fwrite(log_file, " %0d", int'($signed(live.x_re[k])));
        for (int k = 0; k < NS; k++) $fwrite(log_file, " %0d", int'($signed(live.x_im[k])));
        for (int k = 0; k < NS; k++) $fwrite(log_file, " %0d", int'($signed(live.y_re[k])));
        for (int k = 0; k < NS; k++) $fwrite(log_file, " %0d", int'($signed(live.y_im[k])));
        $fwrite(log_file, "\n");
      end
    end
    $fwrite(log_file, "end %0d\n", cycle);
    $fclose(log_file);
    $finish;
  end

endmodule
