// =============================================================================
// osd_monitor_tb.sv : monitor EVM and SNR from a symbol stream
// =============================================================================

module osd_monitor_tb #(
    parameter int P = 64
);

  import osd_pkg::*;

  localparam int NHEAD = 23;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  osd_cfg_if cfg ();
  osd_handover_if hov ();
  osd_dem_if #(.P(P)) dem ();
  osd_evt_if evt ();
  osd_tap_if taps ();
  osd_trial_if trial ();
  osd_rpt_if rpt ();
  osd_wb_if wb ();
  osd_monitor_if mreg ();

  osd_monitor #(
      .P(P)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg.unit),
      .hov  (hov.snk),
      .dem  (dem.snk),
      .evt  (evt.mon),
      .taps (taps.snk),
      .trial(trial.mon),
      .rpt  (rpt.mon),
      .wb   (wb.src),
      .mreg (mreg.mon)
  );

  // ---------------------------------------------------------------------------
  // Report fills
  // ---------------------------------------------------------------------------
  int cycle = -1;
  int log_file;

  // The divider's q is read by name at the fill. The report carries only its
  // root and logarithm, and these agree for every q from 0xFFFF0000 up.
  always @(posedge clk) begin
    if (!rst && rpt.mon_valid && rpt.mon_ready) begin
      $fwrite(log_file, "rpt %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, int'(rpt.mon_slot),
              int'(rpt.mon_report.tag), int'(rpt.mon_report.onu), int'(rpt.mon_report.fmt),
              int'(rpt.mon_report.status), int'(rpt.mon_report.evm), int'(rpt.mon_report.snr),
              longint'(u_dut.quotient));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus from the generated stream
  // ---------------------------------------------------------------------------
  initial begin
    string         stim_path;
    string         log_path;
    int            stim_file;
    int            count;
    int            head      [NHEAD];
    logic  [P-1:0] sym_valid;
    logic  [P-1:0] pilot;
    int            lanes     [    4] [P];

    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("log=%s", log_path)) log_path = "monitor.log";
    stim_file = $fopen(stim_path, "r");
    log_file  = $fopen(log_path, "w");
    if (stim_file == 0 || log_file == 0) begin
      $display("cannot open %s or %s", stim_path, log_path);
      $finish;
    end

    // inputs outside the EVM path stay idle
    cfg.cfg             = '0;
    hov.valid           = 1'b0;
    hov.sb              = '0;
    hov.acq             = '0;
    hov.acq.confident   = 1'b1;
    dem.valid           = 1'b0;
    dem.sb              = '0;
    dem.x_re            = '0;
    dem.x_im            = '0;
    dem.y_re            = '0;
    dem.y_im            = '0;
    dem.sym_valid       = '0;
    dem.pilot           = '0;
    dem.beat_first      = 1'b0;
    dem.beat_last       = 1'b0;
    dem.zero            = 1'b0;
    dem.llr_scale       = 16'h0100;
    evt.car_sync_done   = 1'b0;
    evt.car_sync_ok     = 1'b0;
    evt.car_swap        = 1'b0;
    evt.car_slip        = 1'b0;
    evt.car_noise_valid = 1'b0;
    evt.car_noise       = '0;
    evt.car_locked      = 1'b0;
    evt.car_skew        = '0;
    evt.tap_reseed      = 1'b0;
    evt.tap_dd          = 1'b0;
    evt.frq_valid       = 1'b0;
    evt.frq_value       = '0;
    taps.load           = 1'b0;
    taps.re             = '0;
    taps.im             = '0;
    taps.epoch          = '0;
    trial.decided       = 1'b0;
    trial.shift         = '0;
    rpt.mon_ready       = 1'b1;
    mreg.cap_arm        = 1'b0;
    mreg.cap_cancel     = 1'b0;
    mreg.cap_mode       = '0;
    mreg.cap_match      = '0;
    mreg.cap_code       = '0;
    mreg.cap_read       = 1'b0;
    mreg.cap_index      = '0;

    repeat (4) @(negedge clk);
    rst = 1'b0;

    while ($fscanf(
        stim_file, "%d", head[0]
    ) == 1) begin
      for (int k = 1; k < NHEAD; k++) count = $fscanf(stim_file, "%d", head[k]);
      count = $fscanf(stim_file, "%h", sym_valid);
      count = $fscanf(stim_file, "%h", pilot);
      @(negedge clk);
      cycle          = cycle + 1;

      // demapper bus
      dem.valid      = head[0][0];
      dem.sb         = '0;
      dem.sb.active  = head[1][0];
      dem.sb.first   = head[2][0];
      dem.sb.last    = head[3][0];
      dem.sb.cycle   = CYC_W'(head[4]);
      dem.sb.length  = LEN_W'(head[5]);
      dem.sb.fmt     = head[6][0];
      dem.sb.slot    = RPT_SLOT_W'(head[7]);
      dem.sb.tag     = TAG_W'(head[8]);
      dem.sb.onu     = ONU_W'(head[9]);
      dem.zero       = head[10][0];
      dem.beat_first = head[11][0];
      dem.beat_last  = head[12][0];
      dem.sym_valid  = sym_valid;
      dem.pilot      = pilot;

      // handover
      hov.valid      = head[13][0];
      hov.sb         = '0;
      hov.sb.active  = head[13][0];
      hov.sb.first   = head[13][0];
      hov.sb.length  = LEN_W'(head[14]);
      hov.sb.fmt     = head[15][0];
      hov.sb.slot    = RPT_SLOT_W'(head[16]);
      hov.sb.tag     = TAG_W'(head[17]);
      hov.sb.onu     = ONU_W'(head[18]);

      rpt.mon_ready  = head[19][0];

      // frame sync and truncation
      if (head[20][0]) begin
        evt.car_sync_done = 1'b1;
        evt.car_sync_ok   = head[21][0];
      end else begin
        evt.car_sync_done = 1'b0;
      end
      dem.sb.trunc = head[22][0];

      for (int part = 0; part < 4; part++) begin
        for (int k = 0; k < P; k++) count = $fscanf(stim_file, "%d", lanes[part][k]);
      end
      for (int k = 0; k < P; k++) begin
        dem.x_re[k] = SYM_W'(lanes[0][k]);
        dem.x_im[k] = SYM_W'(lanes[1][k]);
        dem.y_re[k] = SYM_W'(lanes[2][k]);
        dem.y_im[k] = SYM_W'(lanes[3][k]);
      end
    end

    $fdisplay(log_file, "end %0d", cycle);
    $fclose(log_file);
    $finish;
  end

endmodule
