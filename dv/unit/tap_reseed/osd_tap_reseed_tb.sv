// =============================================================================
// osd_tap_reseed_tb.sv : centred re-seed paths against the seed offsets
// =============================================================================

module osd_tap_reseed_tb #(
    parameter int P = 64
);

  import osd_pkg::*;

  localparam int NCASE = 4;
  localparam int SETTLE = 80;  // seed load to the next fault, past the hold-off
  localparam int LOAD_WAIT = 120;
  localparam int ESTIMATE_AFTER = 10;
  localparam int HEALTHY_FROM = 22;  // fault to the healthy verdicts, cycles
  localparam int HEALTHY_CYCLES = 7;
  localparam int RESEEDS = 3;
  localparam int JONES_ONE = 16384;
  localparam int JONES_HALF = 11585;  // 16384 / sqrt(2)

  // No gradient input is driven, so the taps hold between loads and the
  // verdicts are steered by the thresholds alone. A response near unit gain
  // is neither singular nor healthy at 0x8000.
  localparam logic [15:0] SINGULAR_NEITHER = 16'h8000;
  localparam logic [15:0] SINGULAR_HEALTHY = 16'h0000;
  localparam logic [15:0] DIVERGE_NEVER = 16'hC000;
  localparam logic [15:0] DIVERGE_ALWAYS = 16'h0001;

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

  assign trial.gain      = '0;
  assign trial.clk_phase = '0;

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // Each burst is seeded from seed and re-seeded from source, both as
  // [[a, b], [-conj(b), conj(a)]]. The main pre-compensation tap sits at
  // main_tap with a smaller one on the centre side, so every path that
  // carries energy has the same off-centre energy offset.
  typedef enum int {
    IDENTITY,
    SWAP,
    MIX
  } matrix_e;

  typedef struct {
    string   label;
    matrix_e seed;
    matrix_e source;
    int      main_tap;
  } case_t;

  case_t cases[NCASE] = '{
      '{"learned_plus", IDENTITY, SWAP, 5},
      '{"kept_plus", MIX, SWAP, 5},
      '{"learned_minus", SWAP, IDENTITY, 3},
      '{"kept_minus", MIX, IDENTITY, 3}
  };

  int log_file;
  int seed_value = 1;
  int cycle;

  task automatic matrix_pair(input matrix_e kind, output int a_re, output int a_im, output int b_re,
                             output int b_im);
    a_im = 0;
    b_im = 0;
    case (kind)
      IDENTITY: begin
        a_re = JONES_ONE;
        b_re = 0;
      end
      SWAP: begin
        a_re = 0;
        b_re = JONES_ONE;
      end
      default: begin
        a_re = JONES_HALF;
        b_re = JONES_HALF;
      end
    endcase
  endtask

  task automatic program_precomp(input int main_tap);
    for (int k = 0; k < NTAPS; k++) begin
      cfg.cfg.precomp[k][0] = '0;
      cfg.cfg.precomp[k][1] = '0;
    end
    cfg.cfg.precomp[main_tap][0] = 16'sd7000;
    cfg.cfg.precomp[main_tap][1] = 16'sd500;
    cfg.cfg.precomp[4][0]        = 16'sd2500;
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= rst ? 0 : cycle + 1;
    if (!rst && taps.load) begin
      $fwrite(log_file, "LOAD %0d epoch %0d reseed %0d taps", cycle, int'(taps.epoch),
              int'(evt.tap_reseed));
      for (int f = 0; f < NFILT; f++)
      for (int k = 0; k < NTAPS; k++)
      $fwrite(log_file, " %0d %0d", int'($signed(taps.re[f][k])), int'($signed(taps.im[f][k])));
      $fwrite(log_file, "\n");
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic wait_load(input string what);
    int waited = 0;
    while (!taps.load && waited < LOAD_WAIT) begin
      @(negedge clk);
      waited++;
    end
    if (!taps.load) $fwrite(log_file, "TIMEOUT %0d %s\n", cycle, what);
  endtask

  // The healthy verdicts fall after the match has ended and before the turn
  // is written, so they store a response while no candidate can be kept.
  task automatic fault(input int healthy);
    repeat (SETTLE) @(negedge clk);
    $fwrite(log_file, "FAULT %0d\n", cycle);
    cfg.cfg.diverge_max = DIVERGE_ALWAYS;
    @(negedge clk);
    cfg.cfg.diverge_max = DIVERGE_NEVER;
    if (healthy) begin
      repeat (HEALTHY_FROM - 1) @(negedge clk);
      $fwrite(log_file, "HEALTHY %0d %0d\n", cycle, HEALTHY_CYCLES);
      cfg.cfg.singular_min = SINGULAR_HEALTHY;
      repeat (HEALTHY_CYCLES) @(negedge clk);
      cfg.cfg.singular_min = SINGULAR_NEITHER;
    end
    wait_load("reseed");
  endtask

  initial begin
    string path = "tap_reseed.log";
    int    epoch_live = 2;
    void'($value$plusargs("log=%s", path));
    void'($value$plusargs("seed=%d", seed_value));
    void'($urandom(seed_value));
    log_file = $fopen(path, "w");

    cfg.cfg = '0;
    cfg.cfg.cma_shift = 4'd8;
    cfg.cfg.dd_shift = 4'd9;
    cfg.cfg.singular_min = SINGULAR_NEITHER;
    cfg.cfg.diverge_max = DIVERGE_NEVER;
    cfg.cfg.reseed_enable = 1'b1;
    cfg.cfg.rde_shift = 4'd9;
    cfg.cfg.dd16_shift = 4'd9;
    cfg.cfg.rde_cycles = 8'd8;
    program_precomp(4);
    hov.valid = 1'b0;
    hov.sb = '0;
    hov.acq = '0;
    in_smp.valid = 1'b0;
    in_smp.sb = '0;
    eq.valid = 1'b0;
    eq.sb = '0;
    err.valid = 1'b0;
    reseed.valid = 1'b0;
    reseed.epoch = '0;
    reseed.cycle = '0;
    reseed.confident = 1'b0;
    reseed.a_re = '0;
    reseed.a_im = '0;
    reseed.b_re = '0;
    reseed.b_im = '0;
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
      int seed_a_re, seed_a_im, seed_b_re, seed_b_im;
      int src_a_re, src_a_im, src_b_re, src_b_im;
      matrix_pair(cases[i].seed, seed_a_re, seed_a_im, seed_b_re, seed_b_im);
      matrix_pair(cases[i].source, src_a_re, src_a_im, src_b_re, src_b_im);
      program_precomp(cases[i].main_tap);
      epoch_live = (epoch_live + 3) % 16;
      repeat (SETTLE) @(negedge clk);

      $fwrite(log_file, "CASE %s start %0d seed %0d %0d %0d %0d source %0d %0d %0d %0d precomp",
              cases[i].label, cycle, seed_a_re, seed_a_im, seed_b_re, seed_b_im, src_a_re,
              src_a_im, src_b_re, src_b_im);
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

      // handover of a burst without a trial
      hov.valid = 1'b1;
      hov.sb = '0;
      hov.sb.active = 1'b1;
      hov.sb.first = 1'b1;
      hov.sb.length = LEN_W'(1000);
      hov.sb.epoch = EPOCH_W'(epoch_live);
      hov.acq = '0;
      hov.acq.confident = 1'b1;
      hov.acq.a_re = JONES_W'(seed_a_re);
      hov.acq.a_im = JONES_W'(seed_a_im);
      hov.acq.b_re = JONES_W'(seed_b_re);
      hov.acq.b_im = JONES_W'(seed_b_im);
      @(negedge clk);
      hov.valid = 1'b0;
      wait_load("handover");
      @(negedge clk);

      // payload estimate of the burst
      repeat (ESTIMATE_AFTER) @(negedge clk);
      reseed.valid = 1'b1;
      reseed.epoch = EPOCH_W'(epoch_live);
      reseed.confident = 1'b1;
      reseed.a_re = JONES_W'(src_a_re);
      reseed.a_im = JONES_W'(src_a_im);
      reseed.b_re = JONES_W'(src_b_re);
      reseed.b_im = JONES_W'(src_b_im);
      @(negedge clk);
      reseed.valid = 1'b0;

      // The first re-seed finds no stored response, the second stores the
      // first one's taps while it is held, and the third is centred with
      // the paths moved.
      for (int r = 0; r < RESEEDS; r++) begin
        fault(r == 1);
        @(negedge clk);
      end
    end
    repeat (SETTLE) @(negedge clk);
    $fwrite(log_file, "END\n");
    $fclose(log_file);
    $finish;
  end

endmodule
