// =============================================================================
// osd_carrier_tb.sv : carrier recovery driven from a symbol stream
// =============================================================================

module osd_carrier_tb #(
    parameter int P = 64
);

  import osd_pkg::*;

  localparam int NG = (P < 16) ? P : 16;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  osd_cfg_if cfg ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) in_sym ();
  osd_rot_if rot ();
  osd_dem_if #(.P(P)) out_dem ();
  osd_err_if #(.P(P)) err ();
  osd_ffb_if ffb ();
  osd_evt_if evt ();

  osd_carrier #(
      .P(P)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .cfg(cfg.unit),
      .in (in_sym.snk),
      .rot(rot.snk),
      .out(out_dem.src),
      .err(err.src),
      .ffb(ffb.src),
      .evt(evt.car)
  );

  // ---------------------------------------------------------------------------
  // Log, values visible in each cycle
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int log_file;

  always @(posedge clk) begin
    if (!rst) begin
      $fwrite(log_file, "in %0d %0d %0d\n", cycle, int'(in_sym.valid), longint'(in_sym.sb));

      $fwrite(log_file, "out %0d %0d %0d", cycle, int'(out_dem.valid), longint'(out_dem.sb));
      $fwrite(log_file, " %0d %0d %0d %0d", int'(out_dem.beat_first), int'(out_dem.beat_last),
              int'(out_dem.zero), int'(out_dem.llr_scale));
      for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'(out_dem.sym_valid[k]));
      for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'(out_dem.pilot[k]));
      for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'($signed(out_dem.x_re[k])));
      for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'($signed(out_dem.x_im[k])));
      for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'($signed(out_dem.y_re[k])));
      for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'($signed(out_dem.y_im[k])));
      $fwrite(log_file, "\n");

      $fwrite(log_file, "evt %0d %0d %0d %0d", cycle, int'(evt.car_sync_done),
              int'(evt.car_sync_ok), int'(evt.car_swap));
      $fwrite(log_file, " %0d %0d %0d %0d %0d\n", int'(evt.car_slip), int'(evt.car_noise_valid),
              int'(evt.car_noise), int'(evt.car_locked), int'(evt.car_skew));

      if (err.valid) begin
        $fwrite(log_file, "err %0d 1 %0d %0d", cycle, int'(err.epoch), int'(err.cycle));
        for (int k = 0; k < NG; k++) $fwrite(log_file, " %0d", int'($signed(err.x_re[k])));
        for (int k = 0; k < NG; k++) $fwrite(log_file, " %0d", int'($signed(err.x_im[k])));
        for (int k = 0; k < NG; k++) $fwrite(log_file, " %0d", int'($signed(err.y_re[k])));
        for (int k = 0; k < NG; k++) $fwrite(log_file, " %0d", int'($signed(err.y_im[k])));
        $fwrite(log_file, "\n");
      end
      if (ffb.valid) begin
        $fwrite(log_file, "ffb %0d 1 %0d %0d\n", cycle, int'(ffb.epoch), int'(ffb.delta));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus from the generated stream
  // ---------------------------------------------------------------------------
  initial begin
    string stim_path;
    string log_path;
    string word;
    int    stim_file;
    int    count;
    int    valid;
    int    phase;
    int    freq;
    int    field[12];
    int    value;
    int    setting[6];

    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("log=%s", log_path)) log_path = "carrier.log";
    stim_file = $fopen(stim_path, "r");
    log_file  = $fopen(log_path, "w");
    if (stim_file == 0 || log_file == 0) begin
      $display("cannot open %s or %s", stim_path, log_path);
      $finish;
    end
    $fwrite(log_file, "const T_NCO_VALID %0d\n", T_NCO_VALID);

    cfg.cfg               = '0;
    cfg.cfg.sync_min      = 16'h4000;
    cfg.cfg.vv_half       = 4'd4;
    cfg.cfg.freq_fb_shift = 4'd2;
    cfg.cfg.slip_pilots   = 3'd2;
    cfg.cfg.bps_half      = 4'd6;
    in_sym.valid          = 1'b0;
    in_sym.sb             = '0;
    in_sym.x_re           = '0;
    in_sym.x_im           = '0;
    in_sym.y_re           = '0;
    in_sym.y_im           = '0;
    rot.step_valid        = 1'b0;
    rot.phase             = '0;
    rot.freq              = '0;

    repeat (4) @(negedge clk);
    rst = 1'b0;

    while ($fscanf(
        stim_file, "%s", word
    ) == 1) begin
      if (word == "cfg") begin
        for (int k = 0; k < 6; k++) count = $fscanf(stim_file, "%d", setting[k]);
        cfg.cfg.sync_min      = setting[0][15:0];
        cfg.cfg.vv_half       = setting[1][3:0];
        cfg.cfg.freq_fb_shift = setting[2][3:0];
        cfg.cfg.slip_pilots   = setting[3][2:0];
        cfg.cfg.llr_scale_man = setting[4][15:0];
        cfg.cfg.bps_half      = setting[5][3:0];
      end else begin
        count = $fscanf(stim_file, "%d", valid);
        for (int k = 0; k < 12; k++) count = $fscanf(stim_file, "%d", field[k]);
        count = $fscanf(stim_file, "%d %d", phase, freq);
        @(negedge clk);
        cycle                = cycle + 1;
        in_sym.valid         = valid[0];
        in_sym.sb.active     = field[0][0];
        in_sym.sb.first      = field[1][0];
        in_sym.sb.last       = field[2][0];
        in_sym.sb.trunc      = field[3][0];
        in_sym.sb.cycle      = CYC_W'(field[4]);
        in_sym.sb.onu        = ONU_W'(field[5]);
        in_sym.sb.tag        = TAG_W'(field[6]);
        in_sym.sb.length     = LEN_W'(field[7]);
        in_sym.sb.fmt        = field[8][0];
        in_sym.sb.slot       = RPT_SLOT_W'(field[9]);
        in_sym.sb.det_sample = DSAMP_W'(field[10]);
        in_sym.sb.epoch      = EPOCH_W'(field[11]);
        rot.phase            = PHASE_W'(phase);
        rot.freq             = FREQ_W'(freq);
        rot.step_valid       = 1'b1;
        for (int k = 0; k < P; k++) begin
          count = $fscanf(stim_file, "%d", value);
          in_sym.x_re[k] = SYM_W'(value);
        end
        for (int k = 0; k < P; k++) begin
          count = $fscanf(stim_file, "%d", value);
          in_sym.x_im[k] = SYM_W'(value);
        end
        for (int k = 0; k < P; k++) begin
          count = $fscanf(stim_file, "%d", value);
          in_sym.y_re[k] = SYM_W'(value);
        end
        for (int k = 0; k < P; k++) begin
          count = $fscanf(stim_file, "%d", value);
          in_sym.y_im[k] = SYM_W'(value);
        end
      end
    end

    repeat (60) begin
      @(negedge clk);
      cycle = cycle + 1;
      in_sym.valid = 1'b0;
      in_sym.sb    = '0;
    end
    $fdisplay(log_file, "end %0d", cycle);
    $fclose(log_file);
    $finish;
  end

endmodule
