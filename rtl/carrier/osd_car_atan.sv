// =============================================================================
// osd_car_atan.sv : pipelined CORDIC arctangent, two iterations a stage
// =============================================================================

module osd_car_atan
  import osd_pkg::*;
  import osd_car_tables_pkg::*;
#(
    parameter int                 WIDTH  = 20,
    parameter logic [PHASE_W-1:0] OFFSET = '0
) (
    input  logic                      clk,
    input  logic signed [  WIDTH-1:0] x,
    input  logic signed [  WIDTH-1:0] y,
    output logic        [PHASE_W-1:0] angle
);

  localparam int INNER_W = WIDTH + 2;
  localparam int STAGES = 6;
  localparam int ITERS = 2 * STAGES - 1;

  typedef struct packed {
    logic signed [INNER_W-1:0] x;
    logic signed [INNER_W-1:0] y;
    logic [PHASE_W-1:0]        angle;
  } vec_t;

  function automatic vec_t iterate(vec_t v, int i);
    vec_t n;
    if (!v.y[INNER_W-1]) begin
      n.x     = v.x + (v.y >>> i);
      n.y     = v.y - (v.x >>> i);
      n.angle = v.angle + PHASE_W'(ATAN[i]);
    end else begin
      n.x     = v.x - (v.y >>> i);
      n.y     = v.y + (v.x >>> i);
      n.angle = v.angle - PHASE_W'(ATAN[i]);
    end
    return n;
  endfunction

  vec_t stage  [STAGES];
  vec_t folded;

  // fold the left half-plane onto the right one
  always_comb begin
    if (x < 0) begin
      folded.x     = -INNER_W'(x);
      folded.y     = -INNER_W'(y);
      folded.angle = OFFSET + PHASE_W'(2 ** (PHASE_W - 1));
    end else begin
      folded.x     = INNER_W'(x);
      folded.y     = INNER_W'(y);
      folded.angle = OFFSET;
    end
  end

  always_ff @(posedge clk) begin
    stage[0] <= iterate(folded, 0);
    for (int s = 1; s < STAGES; s++) begin
      stage[s] <= iterate(iterate(stage[s-1], 2 * s - 1), 2 * s);
    end
  end

  assign angle = stage[STAGES-1].angle;

  if (ITERS > 12) begin : g_check
    $error("osd_car_atan: arctangent table too short");
  end

endmodule
