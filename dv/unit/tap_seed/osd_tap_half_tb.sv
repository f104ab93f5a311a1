// =============================================================================
// osd_tap_half_tb.sv : handover buffer against the age of the decision
// =============================================================================

module osd_tap_half_tb #(
    parameter int P = 64
);

  import osd_pkg::*;

  localparam int GAP = 120;  // cycles between trials
  localparam int LOAD_WAIT = 60;
  localparam int NCASE = 6;
  localparam int TRIAL_TO_FULL = 15;
  localparam int TAP_LEAD = 2;  // equalizer tap set ahead of its input cycle
  localparam int REPLAY_AT = TRIAL_LOAD_LAT - TAP_LEAD + LAT_MIMO;
  localparam int UNIT_POWER = 512;  // output power 2 * 512^2 = 2^19

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  osd_cfg_if cfg ();
  osd_handover_if hov ();
  osd_samp_if #(
      .P(P),
      .W(SMP_W)
  ) in_smp ();
  osd_sym_if #(
      .P(P),
      .W(SYM_W)
  ) eq ();
  osd_err_if #(.P(P)) err ();
  osd_reseed_if reseed ();
  osd_tap_if taps ();
  osd_evt_if evt ();
  osd_trial_if trial ();

  osd_tap_update #(
      .P(P)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.unit),
      .hov   (hov.snk),
      .in    (in_smp.snk),
      .eq    (eq.snk),
      .err   (err.snk),
      .reseed(reseed.snk),
      .trial (trial.tap),
      .taps  (taps.src),
      .evt   (evt.tap)
  );

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // lead: cycles from the full seed to the handover, 7 to 9 as the sequencer
  // gives them, and later ones that leave the decision older when the
  // buffer is chosen. shift: the half whose replay outputs have constant
  // power, 0 for a trial whose halves are equal.
  typedef struct {
    string label;
    int    lead;
    int    shift;
  } case_t;

  case_t cases[NCASE] = '{
      '{"lead8_plus_h", 8, 1},
      '{"lead10_minus_h", 10, -1},
      '{"lead11_plus_h", 11, 1},
      '{"lead14_minus_h", 14, -1},
      '{"lead9_tie", 9, 0},
      '{"lead20_plus_h", 20, 1}
  };

  int log_file;
  int seed_value = 1;
  int cycle;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic program_precomp();
    for (int k = 0; k < NTAPS; k++) begin
      int re = (k == 4) ? rand_range(6000, 8000) : rand_range(-1500, 1500);
      int im = rand_range(-1500, 1500);
      cfg.cfg.precomp[k][0] = TAP_W'(re);
      cfg.cfg.precomp[k][1] = TAP_W'(im);
    end
  endtask

  // unitary seed matrix [[a, b], [-conj(b), conj(a)]] from random angles
  task automatic random_matrix(output int a_re, output int a_im, output int b_re, output int b_im);
    real theta = real'($urandom % 10000) / 10000.0 * 1.5707963;
    real phi_a = real'($urandom % 10000) / 10000.0 * 6.2831853;
    real phi_b = real'($urandom % 10000) / 10000.0 * 6.2831853;
    a_re = int'($floor(16383.0 * $cos(theta) * $cos(phi_a) + 0.5));
    a_im = int'($floor(16383.0 * $cos(theta) * $sin(phi_a) + 0.5));
    b_re = int'($floor(16383.0 * $sin(theta) * $cos(phi_b) + 0.5));
    b_im = int'($floor(16383.0 * $sin(theta) * $sin(phi_b) + 0.5));
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= rst ? 0 : cycle + 1;
    if (!rst && taps.load) begin
      $fwrite(log_file, "LOAD %0d epoch %0d taps", cycle, int'(taps.epoch));
      for (int f = 0; f < NFILT; f++)
      for (int k = 0; k < NTAPS; k++)
      $fwrite(log_file, " %0d %0d", int'(taps.re[f][k]), int'(taps.im[f][k]));
      $fwrite(log_file, "\n");
    end
    if (!rst && trial.decided) begin
      $fwrite(log_file, "DECIDED %0d shift %0d\n", cycle, int'(trial.shift));
    end
    if (!rst && hov.valid) $fwrite(log_file, "HOV %0d\n", cycle);
  end

  // ---------------------------------------------------------------------------
  // Replay outputs of both halves
  // ---------------------------------------------------------------------------
  // The first two outputs run on the plus load and the last two on the
  // minus load, each with its epoch. The half named by the case gets
  // constant output power and the other half none.
  task automatic drive_replay(int k, int better, int plus_epoch, int minus_epoch);
    int half = (k < TRIAL_CYCLES / 2) ? 0 : 1;
    int level = (better == 0 || (half == 1) == (better != 0)) ? UNIT_POWER : 0;
    eq.valid    = 1'b1;
    eq.sb       = '0;
    eq.sb.trial = 1'b1;
    eq.sb.cycle = CYC_W'(k % 2);
    eq.sb.shift = 2'(half == 0 ? 0 : (better == 0 ? 1 : better));
    eq.sb.epoch = EPOCH_W'(half == 0 ? plus_epoch : minus_epoch);
    for (int l = 0; l < P; l++) begin
      eq.x_re[l] = SYM_W'(level);
      eq.x_im[l] = '0;
      eq.y_re[l] = SYM_W'(level);
      eq.y_im[l] = '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    string path = "tap_half.log";
    int    epoch_live = 0;
    void'($value$plusargs("log=%s", path));
    void'($value$plusargs("seed=%d", seed_value));
    void'($urandom(seed_value));
    log_file = $fopen(path, "w");

    cfg.cfg = '0;
    cfg.cfg.cma_shift = 4'd8;
    cfg.cfg.dd_shift = 4'd9;
    cfg.cfg.singular_min = 16'h1000;
    cfg.cfg.diverge_max = 16'hC000;
    cfg.cfg.trial_enable = 1'b1;
    cfg.cfg.rde_shift = 4'd9;
    cfg.cfg.dd16_shift = 4'd9;
    cfg.cfg.rde_cycles = 8'd8;
    program_precomp();
    hov.valid = 1'b0;
    hov.sb = '0;
    hov.acq = '0;
    in_smp.valid = 1'b0;
    in_smp.sb = '0;
    eq.valid = 1'b0;
    eq.sb = '0;
    err.valid = 1'b0;
    reseed.valid = 1'b0;
    trial.seed_valid = 1'b0;
    trial.prepare = 1'b0;
    trial.offset = '0;
    trial.offset_valid = 1'b0;
    trial.start = 1'b0;
    trial.pmd_tau = '0;
    trial.pmd_p1 = '0;
    trial.pmd_p2 = '0;
    trial.pmd_p3 = '0;
    trial.pmd_weak = 1'b0;
    trial.a_re = '0;
    trial.a_im = '0;
    trial.b_re = '0;
    trial.b_im = '0;
    trial.confident = 1'b0;
    repeat (8) @(negedge clk);
    rst = 1'b0;
    repeat (8) @(negedge clk);

    foreach (cases[i]) begin
      int a_re, a_im, b_re, b_im;
      int start_cycle;
      int plus_epoch;
      int minus_epoch;
      int loads;
      program_precomp();
      random_matrix(a_re, a_im, b_re, b_im);
      repeat (GAP) @(negedge clk);

      // trial and handover fields, as the sequencer gives them
      trial.pmd_tau = PMD_TAU_W'(128);
      trial.pmd_p1 = '0;
      trial.pmd_p2 = JONES_W'(16384);
      trial.pmd_p3 = '0;
      trial.pmd_weak = 1'b0;
      trial.a_re = JONES_W'(a_re);
      trial.a_im = JONES_W'(a_im);
      trial.b_re = JONES_W'(b_re);
      trial.b_im = JONES_W'(b_im);
      trial.confident = 1'b1;
      hov.sb = '0;
      hov.sb.active = 1'b1;
      hov.sb.first = 1'b1;
      hov.sb.length = LEN_W'(128);
      hov.acq = '0;
      hov.acq.confident = 1'b1;
      hov.acq.a_re = JONES_W'(a_re);
      hov.acq.a_im = JONES_W'(a_im);
      hov.acq.b_re = JONES_W'(b_re);
      hov.acq.b_im = JONES_W'(b_im);
      hov.acq.pmd_tau = PMD_TAU_W'(128);
      hov.acq.pmd_p2 = JONES_W'(16384);

      start_cycle = cycle;
      $fwrite(log_file, "CASE %s start %0d lead %0d shift %0d a %0d %0d b %0d %0d precomp",
              cases[i].label, start_cycle, cases[i].lead, cases[i].shift, a_re, a_im, b_re, b_im);
      for (int k = 0; k < NTAPS; k++)
      $fwrite(
          log_file,
          " %0d %0d",
          int'($signed(
              cfg.cfg.precomp[k][0]
          )),
          int'($signed(
              cfg.cfg.precomp[k][1]
          ))
      );
      $fwrite(log_file, "\n");

      // trial start, full seed and handover, counted from the start cycle
      trial.start = 1'b1;
      @(negedge clk);
      trial.start = 1'b0;
      plus_epoch  = -1;
      minus_epoch = -1;
      loads       = 0;
      for (int waited = 1; waited < LOAD_WAIT; waited++) begin
        trial.seed_valid = waited == TRIAL_TO_FULL;
        hov.valid = waited == TRIAL_TO_FULL + cases[i].lead;
        if (hov.valid) hov.sb.epoch = EPOCH_W'(epoch_live);
        if (taps.load) begin
          loads++;
          epoch_live = int'(taps.epoch);
          if (loads == 1) plus_epoch = epoch_live;
          if (loads == 2) minus_epoch = epoch_live;
        end
        if (waited >= REPLAY_AT && waited < REPLAY_AT + TRIAL_CYCLES) begin
          drive_replay(waited - REPLAY_AT, cases[i].shift, plus_epoch, minus_epoch);
        end else begin
          eq.valid = 1'b0;
          eq.sb    = '0;
        end
        @(negedge clk);
      end
      hov.valid = 1'b0;
      trial.seed_valid = 1'b0;
    end
    repeat (GAP) @(negedge clk);
    $fwrite(log_file, "END\n");
    $fclose(log_file);
    $finish;
  end

endmodule
