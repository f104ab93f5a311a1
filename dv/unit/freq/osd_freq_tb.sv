// =============================================================================
// osd_freq_tb.sv : frequency search and NCO from a symbol stream
// =============================================================================

module osd_freq_tb #(
    parameter int P = 64
);

  import osd_pkg::*;

  localparam int NHEAD = 20;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  osd_cfg_if cfg ();
  osd_handover_if hov ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) eq ();
  osd_ffb_if ffb ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) out ();
  osd_rot_if rot ();
  osd_evt_if evt ();

  osd_freq #(
      .P(P)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .cfg(cfg.unit),
      .hov(hov.snk),
      .eq (eq.snk),
      .ffb(ffb.snk),
      .out(out.src),
      .rot(rot.src),
      .evt(evt.frq)
  );

  // ---------------------------------------------------------------------------
  // Log, values visible in each cycle
  // ---------------------------------------------------------------------------
  int cycle = -1;
  int log_file;

  always @(posedge clk) begin
    if (!rst && cycle >= 0) begin
      $fwrite(log_file, "eq %0d %0d %h %0d %0d\n", cycle, int'(eq.valid), eq.sb, int'(eq.sb.trial),
              int'(eq.sb.active && eq.sb.first));

      $fwrite(log_file, "out %0d %0d %h %0d %0d %0d", cycle, int'(out.valid), out.sb,
              int'(rot.phase), int'(rot.freq), int'(rot.step_valid));
      if (out.valid) begin
        for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'($signed(out.x_re[k])));
        for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'($signed(out.x_im[k])));
        for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'($signed(out.y_re[k])));
        for (int k = 0; k < P; k++) $fwrite(log_file, " %0d", int'($signed(out.y_im[k])));
      end
      $fwrite(log_file, "\n");

      $fwrite(log_file, "evt %0d %0d %0d\n", cycle, int'(evt.frq_valid), int'(evt.frq_value));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus from the generated stream
  // ---------------------------------------------------------------------------
  initial begin
    string stim_path;
    string log_path;
    int    stim_file;
    int    count;
    int    head      [NHEAD];
    int    value;

    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("log=%s", log_path)) log_path = "freq.log";
    stim_file = $fopen(stim_path, "r");
    log_file  = $fopen(log_path, "w");
    if (stim_file == 0 || log_file == 0) begin
      $display("cannot open %s or %s", stim_path, log_path);
      $finish;
    end
    $fwrite(log_file, "const T_FRQ_FIRST %0d T_FRQ_LAST %0d T_NCO_VALID %0d LAT_NCO %0d\n",
            T_FRQ_FIRST, T_FRQ_LAST, T_NCO_VALID, LAT_NCO);

    cfg.cfg   = '0;
    hov.valid = 1'b0;
    hov.sb    = '0;
    hov.acq   = '0;
    eq.valid  = 1'b0;
    eq.sb     = '0;
    eq.x_re   = '0;
    eq.x_im   = '0;
    eq.y_re   = '0;
    eq.y_im   = '0;
    ffb.valid = 1'b0;
    ffb.epoch = '0;
    ffb.delta = '0;

    repeat (4) @(negedge clk);
    rst = 1'b0;

    while ($fscanf(
        stim_file, "%d", head[0]
    ) == 1) begin
      for (int k = 1; k < NHEAD; k++) count = $fscanf(stim_file, "%d", head[k]);
      @(negedge clk);
      cycle                     = cycle + 1;

      // reset and controls
      rst                       = head[0][0];
      cfg.cfg.freq_prior_enable = head[14][0];
      cfg.cfg.freq_track_enable = head[15][0];
      cfg.cfg.freq_track_shift  = head[16][3:0];

      // equalizer output
      eq.valid                  = head[1][0];
      eq.sb                     = '0;
      eq.sb.active              = head[2][0];
      eq.sb.first               = head[3][0];
      eq.sb.last                = head[4][0];
      eq.sb.trial               = head[5][0];
      eq.sb.cycle               = CYC_W'(head[6]);
      eq.sb.epoch               = EPOCH_W'(head[7]);
      eq.sb.length              = LEN_W'(head[8]);
      eq.sb.shift               = 2'(head[9]);
      eq.sb.onu                 = ONU_W'(cycle);
      eq.sb.tag                 = TAG_W'(cycle >> 8);

      // handover
      hov.valid                 = head[10][0];
      hov.sb                    = '0;
      hov.sb.active             = head[10][0];
      hov.sb.first              = head[10][0];
      hov.sb.epoch              = EPOCH_W'(head[11]);
      hov.acq                   = '0;
      hov.acq.freq_prior        = FREQ_W'(head[12]);
      hov.acq.freq_prior_valid  = head[13][0];

      // residual frequency
      ffb.valid                 = head[17][0];
      ffb.epoch                 = EPOCH_W'(head[18]);
      ffb.delta                 = FREQ_W'(head[19]);

      for (int k = 0; k < P; k++) begin
        count = $fscanf(stim_file, "%d", value);
        eq.x_re[k] = SYM_W'(value);
      end
      for (int k = 0; k < P; k++) begin
        count = $fscanf(stim_file, "%d", value);
        eq.x_im[k] = SYM_W'(value);
      end
      for (int k = 0; k < P; k++) begin
        count = $fscanf(stim_file, "%d", value);
        eq.y_re[k] = SYM_W'(value);
      end
      for (int k = 0; k < P; k++) begin
        count = $fscanf(stim_file, "%d", value);
        eq.y_im[k] = SYM_W'(value);
      end
    end

    repeat (20) begin
      @(negedge clk);
      cycle     = cycle + 1;
      eq.valid  = 1'b0;
      eq.sb     = '0;
      hov.valid = 1'b0;
      ffb.valid = 1'b0;
    end
    $fdisplay(log_file, "end %0d", cycle);
    $fclose(log_file);
    $finish;
  end

endmodule
