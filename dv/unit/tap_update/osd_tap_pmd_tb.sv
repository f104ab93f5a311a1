// =============================================================================
// osd_tap_pmd_tb.sv : seed engine taps with first-order PMD
// =============================================================================

module osd_tap_pmd_tb #(
    parameter int P = 64
);

  import osd_pkg::*;

  localparam int GAP = 120;  // cycles between handovers
  localparam int LOAD_WAIT = 40;
  localparam int NCASE = 40;
  localparam int TRIAL_TO_FULL = 15;
  localparam int FULL_LEAD = 8;
  localparam int PREPARE_LEAD = T_TRIAL_START - T_TRIAL_PREPARE;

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
  // precomp: 0 identity at tap 4, 1 dispersion-like random taps, 2 taps near
  // full scale so that A and D saturate. path: 0 handover with its own job,
  // 1 full seed 8 cycles ahead of the handover, 2 trial start (identity
  // matrix, plus and minus loads), 3 trial start, full seed 15 cycles later
  // and the handover 8 cycles after that, as the sequencer gives them. Every
  // request follows trial.prepare with the stored offset by PREPARE_LEAD
  // cycles, and an offset of 327680 is 2 GHz at P = 64.
  typedef struct {
    string label;
    int    confident;
    int    tau;
    int    line_weak;
    int    p1;
    int    p2;
    int    p3;
    int    precomp;
    int    path;
    int    offset;
    int    offset_valid;
  } case_t;

  case_t cases[NCASE] = '{
      '{"dgd0_identity", 1, 0, 0, 16384, 0, 0, 0, 0, 0, 0},
      '{"dgd0_precomp", 1, 0, 0, 0, 16384, 0, 1, 0, 0, 0},
      '{"half_plus_s2", 1, 128, 0, 0, 16384, 0, 1, 0, 0, 0},
      '{"half_minus_s2", 1, 128, 0, 0, -16384, 0, 1, 0, 0, 0},
      '{"half_plus_s3", 1, 128, 0, 0, 0, 16384, 1, 0, 0, 0},
      '{"half_minus_s3", 1, 128, 0, 0, 0, -16384, 1, 0, 0, 0},
      '{"half_plus_s1", 1, 128, 0, 16384, 0, 0, 1, 0, 0, 0},
      '{"half_minus_s1", 1, 128, 0, -16384, 0, 0, 1, 0, 0, 0},
      '{"quarter_oblique", 1, 64, 0, 9459, -9459, 9459, 1, 0, 0, 0},
      '{"entry1", 1, 1, 0, 0, 11585, 11585, 1, 0, 0, 0},
      '{"entry127", 1, 127, 0, 0, 11585, -11585, 1, 0, 0, 0},
      '{"tau_clamped", 1, 200, 0, 0, 16384, 0, 1, 0, 0, 0},
      '{"weak_half", 1, 128, 1, 0, 16384, 0, 1, 0, 0, 0},
      '{"low_conf_half", 0, 128, 0, 0, -16384, 0, 1, 0, 0, 0},
      '{"saturating", 1, 128, 0, 0, 16384, 0, 2, 0, 0, 0},
      '{"half_identity", 1, 128, 0, 0, 16384, 0, 0, 0, 0, 0},
      '{"full_half_plus_s2", 1, 128, 0, 0, 16384, 0, 1, 1, 0, 0},
      '{"full_half_minus_s3", 1, 128, 0, 0, 0, -16384, 1, 1, 0, 0},
      '{"trial_half_plus_s2", 1, 128, 0, 0, 16384, 0, 1, 2, 0, 0},
      '{"trial_half_minus_s1", 1, 128, 0, -16384, 0, 0, 1, 2, 0, 0},
      '{"trial_quarter_oblique", 1, 64, 0, 9459, 9459, -9459, 1, 2, 0, 0},
      '{"trial_weak", 1, 128, 1, 0, 16384, 0, 1, 2, 0, 0},
      '{"burst_half_plus_s2", 1, 128, 0, 0, 16384, 0, 1, 3, 0, 0},
      '{"burst_half_minus_s3", 1, 128, 0, 0, 0, -16384, 1, 3, 0, 0},
      '{"burst_entry64_low_conf", 0, 64, 0, 9459, -9459, 9459, 1, 3, 0, 0},
      '{"burst_saturating", 1, 128, 0, 0, -16384, 0, 2, 3, 0, 0},
      '{"rot_plus2_half_plus_s2", 1, 128, 0, 0, 16384, 0, 1, 3, 327680, 1},
      '{"rot_minus2_half_plus_s2", 1, 128, 0, 0, 16384, 0, 1, 3, -327680, 1},
      '{"rot_plus2_half_minus_s3", 1, 128, 0, 0, 0, -16384, 1, 3, 327680, 1},
      '{"rot_minus2_half_minus_s1", 1, 128, 0, -16384, 0, 0, 1, 3, -327680, 1},
      '{"rot_plus2_dgd0", 1, 0, 0, 0, 16384, 0, 1, 3, 327680, 1},
      '{"rot_minus2_dgd0", 1, 0, 0, 0, 0, 16384, 1, 3, -327680, 1},
      '{"rot_plus2_invalid", 1, 128, 0, 0, 16384, 0, 1, 3, 327680, 0},
      '{"rot_minus2_weak", 1, 128, 1, 0, 16384, 0, 1, 3, -327680, 1},
      '{"rot_trial_minus2_oblique", 1, 64, 0, 9459, 9459, -9459, 1, 2, -327680, 1},
      '{"rot_trial_plus2_s3", 1, 128, 0, 0, 0, 16384, 1, 2, 327680, 1},
      '{"rot_full_scale_saturating", 1, 128, 0, 0, 16384, 0, 2, 3, 524287, 1},
      '{"rot_lowest_offset", 0, 96, 0, 9459, -9459, 9459, 1, 3, -524288, 1},
      '{"rot_handover_only", 1, 128, 0, 0, 16384, 0, 1, 0, 327680, 1},
      '{"rot_full_only", 1, 128, 0, 0, 16384, 0, 1, 1, -327680, 1}
  };

  int log_file;
  int seed_value = 1;
  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic program_precomp(int kind);
    for (int k = 0; k < NTAPS; k++) begin
      int re = 0;
      int im = 0;
      case (kind)
        0: re = (k == 4) ? 8192 : 0;
        1: begin
          re = (k == 4) ? rand_range(6000, 8000) : rand_range(-1500, 1500);
          im = rand_range(-1500, 1500);
        end
        default: begin
          re = rand_range(0, 1) ? 32767 : -32768;
          im = rand_range(0, 1) ? 32767 : -32768;
        end
      endcase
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
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    string path = "tap_pmd.log";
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
    program_precomp(0);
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
    trial.gain = '0;
    trial.clk_phase = '0;
    repeat (8) @(negedge clk);
    rst = 1'b0;
    repeat (8) @(negedge clk);

    foreach (cases[i]) begin
      int a_re, a_im, b_re, b_im;
      int waited;
      program_precomp(cases[i].precomp);
      random_matrix(a_re, a_im, b_re, b_im);
      repeat (GAP) @(negedge clk);

      $fwrite(log_file, "CASE %s confident %0d a %0d %0d b %0d %0d tau %0d weak %0d p %0d %0d %0d",
              cases[i].label, cases[i].confident, a_re, a_im, b_re, b_im, cases[i].tau,
              cases[i].line_weak, cases[i].p1, cases[i].p2, cases[i].p3);
      $fwrite(log_file, " precomp");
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
      $fwrite(log_file, " path %0d offset %0d valid %0d\n", cases[i].path, cases[i].offset,
              cases[i].offset_valid);

      // PMD fields on both ports, as the sequencer gives them
      trial.pmd_tau = PMD_TAU_W'(cases[i].tau);
      trial.pmd_p1 = JONES_W'(cases[i].p1);
      trial.pmd_p2 = JONES_W'(cases[i].p2);
      trial.pmd_p3 = JONES_W'(cases[i].p3);
      trial.pmd_weak = cases[i].line_weak[0];
      trial.a_re = JONES_W'(a_re);
      trial.a_im = JONES_W'(a_im);
      trial.b_re = JONES_W'(b_re);
      trial.b_im = JONES_W'(b_im);
      trial.confident = cases[i].confident[0];
      hov.sb = '0;
      hov.sb.active = 1'b1;
      hov.sb.first = 1'b1;
      hov.sb.length = LEN_W'(128);
      hov.sb.epoch = EPOCH_W'(epoch_live);
      hov.acq = '0;
      hov.acq.confident = cases[i].confident[0];
      hov.acq.a_re = JONES_W'(a_re);
      hov.acq.a_im = JONES_W'(a_im);
      hov.acq.b_re = JONES_W'(b_re);
      hov.acq.b_im = JONES_W'(b_im);
      hov.acq.pmd_tau = PMD_TAU_W'(cases[i].tau);
      hov.acq.pmd_p1 = JONES_W'(cases[i].p1);
      hov.acq.pmd_p2 = JONES_W'(cases[i].p2);
      hov.acq.pmd_p3 = JONES_W'(cases[i].p3);
      hov.acq.pmd_weak = cases[i].line_weak[0];

      // rotation pair, then the request
      trial.offset = FREQ_W'(cases[i].offset);
      trial.offset_valid = cases[i].offset_valid[0];
      trial.prepare = 1'b1;
      @(negedge clk);
      trial.prepare = 1'b0;
      repeat (PREPARE_LEAD - 1) @(negedge clk);
      case (cases[i].path)
        0: hov.valid = 1'b1;
        1: trial.seed_valid = 1'b1;
        default: trial.start = 1'b1;
      endcase
      @(negedge clk);
      hov.valid = 1'b0;
      trial.seed_valid = 1'b0;
      trial.start = 1'b0;

      // later requests of the path and every load, counted in cycles after
      // the request, at the falling edge
      for (waited = 1; waited < LOAD_WAIT; waited++) begin
        trial.seed_valid = cases[i].path == 3 && waited == TRIAL_TO_FULL;
        hov.valid = (cases[i].path == 1 && waited == FULL_LEAD) ||
            (cases[i].path == 3 && waited == TRIAL_TO_FULL + FULL_LEAD);
        if (hov.valid) hov.sb.epoch = EPOCH_W'(epoch_live);
        if (taps.load) begin
          $fwrite(log_file, "LOAD %s after %0d epoch %0d taps", cases[i].label, waited,
                  int'(taps.epoch));
          for (int f = 0; f < NFILT; f++)
          for (int k = 0; k < NTAPS; k++)
          $fwrite(log_file, " %0d %0d", int'($signed(taps.re[f][k])), int'($signed(taps.im[f][k])));
          $fwrite(log_file, "\n");
          epoch_live = int'(taps.epoch);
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
