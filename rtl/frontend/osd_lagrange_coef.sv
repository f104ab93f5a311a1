// =============================================================================
// osd_lagrange_coef.sv : cubic Lagrange weights from a fraction
// =============================================================================

module osd_lagrange_coef #(
    parameter int MU_W   = 16,
    parameter int TAG_W  = 1,
    parameter int COPIES = 1
) (
    input  logic                                      clk,
    input  logic        [  MU_W-1:0]                  mu,
    input  logic        [ TAG_W-1:0]                  tag_in,
    output logic signed [COPIES-1:0][      3:0][15:0] coef,
    output logic        [COPIES-1:0][TAG_W-1:0]       tag_out
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // Node values are Q2.13 in 16 bits. The weights are Q1.14 for the samples at
  // offsets -1, 0, 1 and 2 around the base sample, so that
  // coef[0] = -mu (mu - 1) (mu - 2) / 6, coef[1] = (mu + 1) (mu - 1) (mu - 2) / 2,
  // coef[2] = -(mu + 1) mu (mu - 2) / 2 and coef[3] = (mu + 1) mu (mu - 1) / 6.
  localparam int NODE_FRAC = 13;
  localparam int SIXTH = 10923;  // 2^16 / 6
  localparam int SIXTH_FRAC = 16;
  localparam int COEF_FRAC = 14;

  typedef logic signed [15:0] node_t;

  function automatic node_t node_mul(input node_t a, input node_t b);
    logic signed [31:0] p;
    p = a * b;
    return node_t'(p >>> NODE_FRAC);
  endfunction

  function automatic node_t sixth(input node_t a, input logic negate);
    logic signed [33:0] p;
    p = a * (negate ? -34'(SIXTH) : 34'(SIXTH));
    return node_t'(p >>> (SIXTH_FRAC + NODE_FRAC - COEF_FRAC));
  endfunction

  // ---------------------------------------------------------------------------
  // Node values, built by concatenation because mu is a pure fraction
  // ---------------------------------------------------------------------------
  logic  [NODE_FRAC-1:0] frac;
  node_t                 mu_p1;
  node_t                 mu_0;
  node_t                 mu_m1;
  node_t                 mu_m2;

  assign frac = mu[MU_W-1-:NODE_FRAC];

  if (MU_W > NODE_FRAC) begin : g_unused_lsb
    logic unused_lsb;
    assign unused_lsb = ^mu[MU_W-NODE_FRAC-1:0];
  end
  assign mu_p1 = {3'b001, frac};
  assign mu_0  = {3'b000, frac};
  assign mu_m1 = {3'b111, frac};
  assign mu_m2 = {3'b110, frac};

  // ---------------------------------------------------------------------------
  // Stage 1: pair products
  // ---------------------------------------------------------------------------
  node_t             s1_bc;
  node_t             s1_ae;
  node_t             s1_a;
  node_t             s1_b;
  node_t             s1_c;
  node_t             s1_e;
  logic  [TAG_W-1:0] s1_tag;

  always_ff @(posedge clk) begin
    s1_bc  <= node_mul(mu_0, mu_m1);
    s1_ae  <= node_mul(mu_p1, mu_m2);
    s1_a   <= mu_p1;
    s1_b   <= mu_0;
    s1_c   <= mu_m1;
    s1_e   <= mu_m2;
    s1_tag <= tag_in;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: triple products
  // ---------------------------------------------------------------------------
  node_t             s2_t0;
  node_t             s2_t1;
  node_t             s2_t2;
  node_t             s2_t3;
  logic  [TAG_W-1:0] s2_tag;

  always_ff @(posedge clk) begin
    s2_t0  <= node_mul(s1_bc, s1_e);
    s2_t1  <= node_mul(s1_ae, s1_c);
    s2_t2  <= node_mul(s1_ae, s1_b);
    s2_t3  <= node_mul(s1_bc, s1_a);
    s2_tag <= s1_tag;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: scaling to weights
  // ---------------------------------------------------------------------------
  // Halving a Q2.13 node gives the same code in Q1.14. The weights and tag
  // are registered COPIES times, one copy per group of lanes, so that no
  // register drives every lane of the product build. The keep attribute stops
  // synthesis from merging the equal copies back into one.
  node_t coef_next[4];

  assign coef_next[0] = sixth(s2_t0, 1'b1);
  assign coef_next[1] = s2_t1;
  assign coef_next[2] = -s2_t2;
  assign coef_next[3] = sixth(s2_t3, 1'b0);

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      for (int j = 0; j < 4; j++) begin
        coef[c][j] <= coef_next[j];
      end
      tag_out[c] <= s2_tag;
    end
  end

endmodule
