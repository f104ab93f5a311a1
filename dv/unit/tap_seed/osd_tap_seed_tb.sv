// =============================================================================
// osd_tap_seed_tb.sv : seed engine buffers with offsets and saturation
// =============================================================================

module osd_tap_seed_tb;

  import osd_pkg::*;

  localparam int ACC_W = 24;
  localparam int NCASE = 12;
  localparam int JOB_WAIT = 40;  // start to ready, with margin
  localparam int HOLD_CYCLES = 12;  // ready to the second read

  // ---------------------------------------------------------------------------
  // Clock, reset and the engine
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  logic                                                             start;
  logic signed [    NFILT-1:0][        2:0]                         offset;
  logic signed [          1:0][        1:0][      1:0][JONES_W-1:0] jones;
  logic signed [          2:0][JONES_W-1:0]                         state;
  logic        [PMD_TAU_W-1:0]                                      tau;
  logic                                                             filter_on;
  logic signed [    NTAPS-1:0][        1:0][TAP_W-1:0]              precomp;
  logic                                                             busy;
  logic                                                             ready;
  logic signed [    NFILT-1:0][  NTAPS-1:0][      1:0][  ACC_W-1:0] plus;
  logic signed [    NFILT-1:0][  NTAPS-1:0][      1:0][  ACC_W-1:0] minus;

  osd_tap_seed #(
      .ACC_W(ACC_W)
  ) u_seed (
      .clk      (clk),
      .rst      (rst),
      .start    (start),
      .offset   (offset),
      .jones    (jones),
      .state    (state),
      .tau      (tau),
      .filter_on(filter_on),
      .precomp  (precomp),
      .prepare  (1'b0),
      .rot_freq ('0),
      .rot_valid(1'b0),
      .rot_tau  ('0),
      .rot_weak (1'b0),
      .rot_keep (1'b0),
      .rot_kept (1'b0),
      .busy     (busy),
      .ready    (ready),
      .plus     (plus),
      .minus    (minus)
  );

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // precomp: 1 dispersion-like random taps, 2 random signs at full scale,
  // 3 full scale with the sign pattern + + - - along the taps
  typedef struct {
    string label;
    int    tau;
    int    filter;
    int    p1;
    int    p2;
    int    p3;
    int    off[NFILT];
    int    precomp;
  } case_t;

  case_t cases[NCASE] = '{
      '{"centred_half", 128, 1, 0, 16384, 0, '{0, 0, 0, 0}, 1},
      '{"early_paths", 128, 1, 0, 16384, 0, '{-2, -1, -2, -1}, 1},
      '{"late_paths", 128, 1, 16384, 0, 0, '{2, 1, 2, 1}, 1},
      '{"mixed_paths", 64, 1, 9459, -9459, 9459, '{-2, 2, -1, 1}, 1},
      '{"early_quarter", 64, 1, 0, 0, 16384, '{-1, -2, -1, -2}, 1},
      '{"filter_off", 128, 0, 0, 16384, 0, '{-2, -1, 1, 2}, 1},
      '{"full_scale_a", 128, 1, 0, 16384, 0, '{0, 0, 0, 0}, 2},
      '{"full_scale_b", 96, 1, 0, -16384, 0, '{-2, -2, -1, -1}, 2},
      '{"full_scale_c", 128, 1, 16384, 0, 0, '{0, -1, 0, 1}, 2},
      '{"ramp_half", 128, 1, 0, 16384, 0, '{0, 0, 0, 0}, 3},
      '{"ramp_early", 128, 1, 0, 0, -16384, '{-2, -2, -2, -2}, 3},
      '{"ramp_quarter", 64, 1, 0, 16384, 0, '{-1, 0, 1, 2}, 3}
  };

  int log_file;
  int seed_value = 1;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int full_scale(bit positive);
    return positive ? 32767 : -32768;
  endfunction

  task automatic program_precomp(int kind);
    for (int k = 0; k < NTAPS; k++) begin
      int re;
      int im;
      case (kind)
        1: begin
          re = (k == 4) ? rand_range(6000, 8000) : rand_range(-1500, 1500);
          im = rand_range(-1500, 1500);
        end
        2: begin
          re = full_scale(rand_range(0, 1) == 1);
          im = full_scale(rand_range(0, 1) == 1);
        end
        default: begin
          re = full_scale((k % 4) < 2);
          im = full_scale(((k + 1) % 4) < 2);
        end
      endcase
      precomp[k][0] = TAP_W'(re);
      precomp[k][1] = TAP_W'(im);
    end
  endtask

  // unitary seed matrix [[a, b], [-conj(b), conj(a)]] from random angles
  task automatic random_matrix();
    real theta = real'($urandom % 10000) / 10000.0 * 1.5707963;
    real phi_a = real'($urandom % 10000) / 10000.0 * 6.2831853;
    real phi_b = real'($urandom % 10000) / 10000.0 * 6.2831853;
    int  a_re = int'($floor(16383.0 * $cos(theta) * $cos(phi_a) + 0.5));
    int  a_im = int'($floor(16383.0 * $cos(theta) * $sin(phi_a) + 0.5));
    int  b_re = int'($floor(16383.0 * $sin(theta) * $cos(phi_b) + 0.5));
    int  b_im = int'($floor(16383.0 * $sin(theta) * $sin(phi_b) + 0.5));
    jones[0][0][0] = JONES_W'(a_re);
    jones[0][0][1] = JONES_W'(a_im);
    jones[0][1][0] = JONES_W'(b_re);
    jones[0][1][1] = JONES_W'(b_im);
    jones[1][0][0] = JONES_W'(-b_re);
    jones[1][0][1] = JONES_W'(b_im);
    jones[1][1][0] = JONES_W'(a_re);
    jones[1][1][1] = JONES_W'(-a_im);
  endtask

  // ---------------------------------------------------------------------------
  // Buffer dump
  // ---------------------------------------------------------------------------
  task automatic dump(string label, string when);
    $fwrite(log_file, "BUF %s %s", label, when);
    for (int f = 0; f < NFILT; f++)
      for (int k = 0; k < NTAPS; k++)
        $fwrite(log_file, " %0d %0d", int'($signed(plus[f][k][0])), int'($signed(plus[f][k][1])));
    for (int f = 0; f < NFILT; f++)
      for (int k = 0; k < NTAPS; k++)
        $fwrite(log_file, " %0d %0d", int'($signed(minus[f][k][0])), int'($signed(minus[f][k][1])));
    $fwrite(log_file, "\n");
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    string path = "tap_seed.log";
    void'($value$plusargs("log=%s", path));
    void'($value$plusargs("seed=%d", seed_value));
    void'($urandom(seed_value));
    log_file  = $fopen(path, "w");

    start     = 1'b0;
    offset    = '0;
    jones     = '0;
    state     = '0;
    tau       = '0;
    filter_on = 1'b0;
    precomp   = '0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (4) @(negedge clk);

    foreach (cases[i]) begin
      int waited;
      program_precomp(cases[i].precomp);
      random_matrix();
      for (int f = 0; f < NFILT; f++) offset[f] = 3'(cases[i].off[f]);
      state[0]  = JONES_W'(cases[i].p1);
      state[1]  = JONES_W'(cases[i].p2);
      state[2]  = JONES_W'(cases[i].p3);
      tau       = PMD_TAU_W'(cases[i].tau);
      filter_on = cases[i].filter[0];

      $fwrite(log_file, "CASE %s tau %0d filter %0d p %0d %0d %0d offset", cases[i].label,
              cases[i].tau, cases[i].filter, cases[i].p1, cases[i].p2, cases[i].p3);
      for (int f = 0; f < NFILT; f++) $fwrite(log_file, " %0d", cases[i].off[f]);
      $fwrite(log_file, " m");
      for (int r = 0; r < 2; r++)
      for (int c = 0; c < 2; c++)
      $fwrite(log_file, " %0d %0d", int'($signed(jones[r][c][0])), int'($signed(jones[r][c][1])));
      $fwrite(log_file, " precomp");
      for (int k = 0; k < NTAPS; k++)
      $fwrite(log_file, " %0d %0d", int'($signed(precomp[k][0])), int'($signed(precomp[k][1])));
      $fwrite(log_file, "\n");

      // one job, then the buffers at ready and once more before the next job
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      for (waited = 1; waited < JOB_WAIT && !ready; waited++) @(negedge clk);
      $fwrite(log_file, "READY %s %0d\n", cases[i].label, waited);
      dump(cases[i].label, "ready");
      repeat (HOLD_CYCLES) @(negedge clk);
      dump(cases[i].label, "held");

      // the job's inputs change while the buffers are held
      offset = '0;
      jones  = '0;
      state  = '0;
    end
    $fwrite(log_file, "END\n");
    $fclose(log_file);
    $finish;
  end

endmodule
