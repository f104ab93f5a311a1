// =============================================================================
// osd_stokes_solver.sv : shared eigen-solver from Stokes moments to seed
// =============================================================================

module osd_stokes_solver
  import osd_pkg::*;
#(
    parameter int JOB_TAG_W = 17
) (
    input logic clk,
    input logic rst,

    // moments in
    input  logic                       in_valid,
    input  logic                       in_ctx,
    input  logic                       in_kind,
    input  logic [JOB_TAG_W-1:0]       in_tag,
    input  logic [          3:0][15:0] in_mean,
    input  logic [          5:0][31:0] in_cov,
    input  logic [         15:0]       conf_min,
    input  logic [         15:0]       power_min,
    output logic                       idle,

    // seed out
    output logic                              out_valid,
    output logic                              out_ctx,
    output logic                              out_kind,
    output logic        [JOB_TAG_W-1:0]       out_tag,
    output logic signed [  JONES_W-1:0]       out_a_re,
    output logic signed [  JONES_W-1:0]       out_a_im,
    output logic signed [  JONES_W-1:0]       out_b_re,
    output logic signed [  JONES_W-1:0]       out_b_im,
    output logic                              out_confident,
    output logic        [         15:0]       out_conf_ratio,
    output logic signed [         15:0]       out_pdl,
    output logic        [          2:0][15:0] out_normal
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int W = 24;
  localparam int FRAC = 8;
  localparam int COV_W = 32;
  localparam int LEAD_TARGET = 12;
  localparam logic KIND_PRE = 1'b0;
  localparam logic KIND_PAY = 1'b1;
  localparam logic signed [COV_W-1:0] OFF_LIMIT = COV_W'(1 << (14 + FRAC));

  typedef struct packed {
    logic                 valid;
    logic                 ctx;
    logic                 kind;
    logic [JOB_TAG_W-1:0] tag;
    logic signed [5:0]    shift;
    logic [31:0]          mean0_sq;
    logic signed [15:0]   pdl;
  } job_t;

  // The seed stage reads shift and mean0_sq from job_b at its start, so job_c
  // carries them unused.
  job_t job_in, job_norm, job_a, job_b;
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_c;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Admission and preemption
  // ---------------------------------------------------------------------------
  // A payload job is taken only when the front and the first engine are free.
  // A preamble job is always taken and drops a payload job still in that part.
  logic accept;
  logic preempt;
  logic a_busy, a_done, b_done, c_done;
  // The second engine is always free when the first one finishes, because its
  // job is shorter. The bound checker watches b_busy.
  /* verilator lint_off UNUSEDSIGNAL */
  logic b_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pdl_done;
  logic signed [15:0] pdl_value;

  assign idle    = !job_in.valid && !job_norm.valid && !job_a.valid;
  assign accept  = in_valid && (in_kind == KIND_PRE || idle);
  assign preempt = in_valid && in_kind == KIND_PRE;

  // ---------------------------------------------------------------------------
  // Front: clamp and leading bit
  // ---------------------------------------------------------------------------
  logic signed [COV_W-1:0] cov_reg[6];
  logic [3:0][15:0] mean_reg;
  logic [COV_W-1:0] diag_or;
  logic [4:0] lead;
  logic signed [5:0] shift_reg;
  logic [31:0] mean0_sq;

  always_ff @(posedge clk) begin
    if (accept) begin
      for (int k = 0; k < 6; k++) begin
        cov_reg[k] <= (k < 3 && in_cov[k][COV_W-1]) ? '0 : $signed(in_cov[k]);
      end
      mean_reg <= in_mean;
    end
  end

  always_comb begin
    diag_or = cov_reg[0] | cov_reg[1] | cov_reg[2];
    lead = 5'd0;
    for (int b = 0; b < COV_W; b++) begin
      if (diag_or[b]) begin
        lead = 5'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_in.valid) begin
      shift_reg <= 6'(lead) - 6'(LEAD_TARGET);
      mean0_sq  <= mean_reg[0] * mean_reg[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Front: block-floating shift into the first engine
  // ---------------------------------------------------------------------------
  // The fraction bits are filled from the covariance, not with zeros. A thick
  // cloud has a small gap between its two smallest eigenvalues, and 13
  // significant bits tilted its normal by up to 4 degrees.
  logic [5:0][W-1:0] mat_start;
  logic [8:0][W-1:0] vec_start;
  logic signed [COV_W-1:0] scaled[6];
  logic signed [5:0] frac_shift;

  assign frac_shift = shift_reg - 6'(FRAC);

  always_comb begin
    for (int k = 0; k < 6; k++) begin
      if (frac_shift[5]) begin
        scaled[k] = cov_reg[k] <<< (-frac_shift);
      end else begin
        scaled[k] = cov_reg[k] >>> frac_shift;
      end
      if (k >= 3 && scaled[k] > OFF_LIMIT) begin
        scaled[k] = OFF_LIMIT;
      end else if (k >= 3 && scaled[k] < -OFF_LIMIT) begin
        scaled[k] = -OFF_LIMIT;
      end
      mat_start[k] = W'(scaled[k]);
    end
    for (int k = 0; k < 9; k++) begin
      vec_start[k] = (k % 4 == 0) ? W'(1 << (14 + FRAC)) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Job records
  // ---------------------------------------------------------------------------
  logic kill_in, kill_norm, drop_payload, a_start;

  assign kill_in      = preempt && job_in.valid && job_in.kind == KIND_PAY;
  assign kill_norm    = preempt && job_norm.valid && job_norm.kind == KIND_PAY;
  assign drop_payload = preempt && job_a.valid && job_a.kind == KIND_PAY;
  assign a_start      = job_norm.valid && !a_busy && !kill_norm;

  always_ff @(posedge clk) begin
    if (rst) begin
      job_in   <= '0;
      job_norm <= '0;
      job_a    <= '0;
      job_b    <= '0;
      job_c    <= '0;
    end else begin
      job_in.valid <= accept;
      if (accept) begin
        job_in.ctx  <= in_ctx;
        job_in.kind <= in_kind;
        job_in.tag  <= in_tag;
      end

      job_norm <= job_in;
      if (kill_in) begin
        job_norm.valid <= 1'b0;
      end

      if (a_start) begin
        job_a          <= job_norm;
        job_a.shift    <= shift_reg;
        job_a.mean0_sq <= mean0_sq;
      end else if (drop_payload || a_done) begin
        job_a.valid <= 1'b0;
      end
      if (pdl_done) begin
        job_a.pdl <= pdl_value;
      end

      if (a_done) begin
        job_b <= job_a;
      end else if (b_done) begin
        job_b.valid <= 1'b0;
      end

      if (b_done) begin
        job_c <= job_b;
      end else if (c_done) begin
        job_c.valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PDL
  // ---------------------------------------------------------------------------
  osd_stokes_pdl u_pdl (
      .clk  (clk),
      .rst  (rst),
      .start(job_in.valid),
      .abort(kill_in || kill_norm || drop_payload),
      .mean (mean_reg),
      .done (pdl_done),
      .pdl  (pdl_value)
  );

  // ---------------------------------------------------------------------------
  // Sweeps 1 and 2 with short CORDICs, sweep 3 with long ones
  // ---------------------------------------------------------------------------
  logic [5:0][W-1:0] mat_a, mat_b;
  logic [8:0][W-1:0] vec_a, vec_b;

  osd_stokes_jacobi #(
      .ITER  (6),
      .SWEEPS(2),
      .W     (W)
  ) u_sweep_12 (
      .clk    (clk),
      .rst    (rst),
      .start  (a_start),
      .abort  (drop_payload),
      .mat_in (mat_start),
      .vec_in (vec_start),
      .busy   (a_busy),
      .done   (a_done),
      .mat_out(mat_a),
      .vec_out(vec_a)
  );

  osd_stokes_jacobi #(
      .ITER    (12),
      .SWEEPS  (1),
      .MIN_LAST(1'b1),
      .W       (W)
  ) u_sweep_3 (
      .clk    (clk),
      .rst    (rst),
      .start  (a_done && job_a.valid),
      .abort  (1'b0),
      .mat_in (mat_a),
      .vec_in (vec_a),
      .busy   (b_busy),
      .done   (b_done),
      .mat_out(mat_b),
      .vec_out(vec_b)
  );

  // ---------------------------------------------------------------------------
  // Normal, seed and confidence
  // ---------------------------------------------------------------------------
  osd_stokes_seed #(
      .W   (W),
      .FRAC(FRAC)
  ) u_seed (
      .clk       (clk),
      .rst       (rst),
      .start     (b_done && job_b.valid),
      .mat       (mat_b),
      .vec       (vec_b),
      .shift     (job_b.shift),
      .mean0_sq  (job_b.mean0_sq),
      .conf_min  (conf_min),
      .power_min (power_min),
      .done      (c_done),
      .a_re      (out_a_re),
      .a_im      (out_a_im),
      .b_re      (out_b_re),
      .b_im      (out_b_im),
      .confident (out_confident),
      .conf_ratio(out_conf_ratio),
      .normal    (out_normal)
  );

  assign out_valid = c_done && job_c.valid;
  assign out_ctx   = job_c.ctx;
  assign out_kind  = job_c.kind;
  assign out_tag   = job_c.tag;
  assign out_pdl   = job_c.pdl;

endmodule
