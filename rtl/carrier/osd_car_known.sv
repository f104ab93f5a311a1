// =============================================================================
// osd_car_known.sv : known preamble symbols aligned to a window position
// =============================================================================

module osd_car_known
  import osd_pkg::*;
  import osd_car_pkg::*;
#(
    parameter int          P       = 64,
    parameter logic [14:0] SEED    = 15'h7B3D,
    parameter int          EXTRA   = 0,
    parameter int          OFF_MAX = P + 35
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    start,
    input  logic [  CYC_W-1:0]      cycle,
    input  logic [  OFF_W-1:0]      offset,
    output logic [P+EXTRA-1:0][1:0] sym,
    output logic [P+EXTRA-1:0]      valid
);

  // start comes two cycles ahead of window cycle 0 at the tap, so the newest
  // history entry always runs one cycle ahead of the tap
  localparam int HIST = 2 + (OFF_MAX + EXTRA - OFF_BIAS + P - 1) / P;
  localparam int NOUT = P + EXTRA;
  localparam int BASE = (HIST - 2) * P + OFF_BIAS - EXTRA;
  localparam int IDX_W = CYC_W + $clog2(P) + 2;
  localparam int PRE_N = PRE_CYCLES * P;

  // ---------------------------------------------------------------------------
  // Sequence generator, 2P bits a cycle
  // ---------------------------------------------------------------------------
  function automatic logic [2*P-1:0] lfsr_bits(logic [14:0] seed);
    logic [14:0] s;
    logic [2*P-1:0] bits;
    s = seed;
    for (int i = 0; i < 2 * P; i++) begin
      s       = {s[13:0], s[14] ^ s[13]};
      bits[i] = s[0];
    end
    return bits;
  endfunction

  function automatic logic [14:0] lfsr_jump(logic [14:0] seed);
    logic [14:0] s;
    s = seed;
    for (int i = 0; i < 2 * P; i++) begin
      s = {s[13:0], s[14] ^ s[13]};
    end
    return s;
  endfunction

  logic [      14:0]          state;
  logic [      14:0]          from;
  logic [  HIST-1:0][2*P-1:0] hist;
  logic [HIST*P-1:0][    1:0] flat;

  assign from = start ? SEED : state;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= SEED;
    end else begin
      state <= lfsr_jump(from);
    end
  end

  always_ff @(posedge clk) begin
    hist <= {hist[HIST-2:0], lfsr_bits(from)};
  end

  // oldest entry first
  for (genvar d = 0; d < HIST; d++) begin : g_flat
    assign flat[(HIST-1-d)*P+:P] = hist[d];
  end

  // ---------------------------------------------------------------------------
  // Alignment and preamble range
  // ---------------------------------------------------------------------------
  logic signed [IDX_W-1:0] first_index;

  assign first_index = IDX_W'(cycle) * IDX_W'(P) - IDX_W'(EXTRA) - IDX_W'(offset)
      + IDX_W'(OFF_BIAS);

  always_comb begin
    for (int v = 0; v < NOUT; v++) begin
      logic signed [IDX_W-1:0] index;
      index    = first_index + IDX_W'(v);
      sym[v]   = flat[IDX_W'(v+BASE)-IDX_W'(offset)];
      valid[v] = (index >= 0) && (index < IDX_W'(PRE_N));
    end
  end

endmodule
