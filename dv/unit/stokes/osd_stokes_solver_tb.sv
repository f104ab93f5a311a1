// =============================================================================
// osd_stokes_solver_tb.sv : Stokes solver driven alone from a job list
// =============================================================================

module osd_stokes_solver_tb;

  import osd_pkg::*;

  localparam int TAG_W = 17;

  // ---------------------------------------------------------------------------
  // Clock, reset and solver ports
  // ---------------------------------------------------------------------------
  logic                            clk = 1'b0;
  logic                            rst = 1'b1;
  logic                            in_valid = 1'b0;
  logic                            in_ctx = 1'b0;
  logic                            in_kind = 1'b0;
  logic        [  TAG_W-1:0]       in_tag = '0;
  logic        [        3:0][15:0] in_mean = '0;
  logic        [        5:0][31:0] in_cov = '0;
  logic        [       15:0]       conf_min = 16'hC800;
  logic        [       15:0]       power_min = 16'h6000;
  logic                            idle;
  logic                            out_valid;
  logic                            out_ctx;
  logic                            out_kind;
  logic        [  TAG_W-1:0]       out_tag;
  logic signed [JONES_W-1:0]       out_a_re;
  logic signed [JONES_W-1:0]       out_a_im;
  logic signed [JONES_W-1:0]       out_b_re;
  logic signed [JONES_W-1:0]       out_b_im;
  logic                            out_confident;
  logic        [       15:0]       out_conf_ratio;
  logic signed [       15:0]       out_pdl;
  logic        [        2:0][15:0] out_normal;

  always #1 clk = ~clk;

  osd_stokes_solver #(
      .JOB_TAG_W(TAG_W)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .in_valid      (in_valid),
      .in_ctx        (in_ctx),
      .in_kind       (in_kind),
      .in_tag        (in_tag),
      .in_mean       (in_mean),
      .in_cov        (in_cov),
      .conf_min      (conf_min),
      .power_min     (power_min),
      .idle          (idle),
      .out_valid     (out_valid),
      .out_ctx       (out_ctx),
      .out_kind      (out_kind),
      .out_tag       (out_tag),
      .out_a_re      (out_a_re),
      .out_a_im      (out_a_im),
      .out_b_re      (out_b_re),
      .out_b_im      (out_b_im),
      .out_confident (out_confident),
      .out_conf_ratio(out_conf_ratio),
      .out_pdl       (out_pdl),
      .out_normal    (out_normal)
  );

  // ---------------------------------------------------------------------------
  // Cycle count and result log
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int log_file;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (in_valid && !rst) begin
      $fdisplay(log_file, "in %0d %0d %0d", cycle, in_tag, idle);
    end
    if (out_valid && !rst) begin
      $fwrite(log_file, "out %0d %0d %0d %0d", cycle, int'(out_tag), int'(out_ctx), int'(out_kind));
      $fwrite(log_file, " %0d %0d", int'(out_a_re), int'(out_a_im));
      $fwrite(log_file, " %0d %0d", int'(out_b_re), int'(out_b_im));
      $fwrite(log_file, " %0d %0d", int'(out_confident), int'(out_conf_ratio));
      $fwrite(log_file, " %0d", int'(out_pdl));
      for (int k = 0; k < 3; k++) begin
        $fwrite(log_file, " %0d", int'($signed(out_normal[k])));
      end
      $fwrite(log_file, "\n");
    end
    if (rst) begin
      $fdisplay(log_file, "rst %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Job list
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  initial begin
    string jobs_path;
    string log_path;
    string word;
    string group;
    int    jobs_file;
    int    delay;
    int    count;
    int    kind;
    int    ctx;
    int    threshold;
    int    power_threshold;
    int    reset_cycles;
    int    job_index;
    int    mean[4];
    int    cov[6];

    if (!$value$plusargs("jobs=%s", jobs_path)) jobs_path = "stokes_solver_jobs.txt";
    if (!$value$plusargs("log=%s", log_path)) log_path = "solver.log";
    jobs_file = $fopen(jobs_path, "r");
    log_file  = $fopen(log_path, "w");
    if (jobs_file == 0 || log_file == 0) begin
      $display("TEST solver FAIL cannot open %s or %s", jobs_path, log_path);
      $finish;
    end

    wait_cycles(4);
    rst = 1'b0;
    wait_cycles(2);

    job_index = 0;
    while ($fscanf(
        jobs_file, "%s", word
    ) == 1) begin
      if (word == "job") begin
        count = $fscanf(jobs_file, "%s %d %d %d %d %d", group, delay, kind, ctx, threshold,
                        power_threshold);
        count = $fscanf(jobs_file, "%d %d %d %d", mean[0], mean[1], mean[2], mean[3]);
        count =
            $fscanf(jobs_file, "%d %d %d %d %d %d", cov[0], cov[1], cov[2], cov[3], cov[4], cov[5]);
        wait_cycles(delay - 1);
        in_valid = 1'b1;
        in_kind = kind[0];
        in_ctx = ctx[0];
        in_tag = TAG_W'(job_index);
        conf_min = threshold[15:0];
        power_min = power_threshold[15:0];
        for (int k = 0; k < 4; k++) in_mean[k] = mean[k][15:0];
        for (int k = 0; k < 6; k++) in_cov[k] = cov[k];
        @(negedge clk);
        in_valid = 1'b0;
        in_mean  = 'x;
        in_cov   = 'x;
        job_index++;
      end else if (word == "reset") begin
        count = $fscanf(jobs_file, "%d %d", delay, reset_cycles);
        wait_cycles(delay - 1);
        rst = 1'b1;
        wait_cycles(reset_cycles);
        rst = 1'b0;
      end else if (word == "gap") begin
        count = $fscanf(jobs_file, "%d", delay);
        wait_cycles(delay);
      end
    end

    wait_cycles(300);
    $fdisplay(log_file, "end %0d", cycle);
    $fclose(log_file);
    $finish;
  end

endmodule
