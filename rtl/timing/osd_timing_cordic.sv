// =============================================================================
// osd_timing_cordic.sv : CORDIC for vectoring and rotation, angle in turns
// =============================================================================

module osd_timing_cordic #(
    parameter int W      = 32,
    parameter int STAGES = 3
) (
    input  logic                            clk,
    input  logic                            rotate,
    input  logic signed [     W-1:0]        x_in,
    input  logic signed [     W-1:0]        y_in,
    input  logic        [      15:0]        z_in,
    output logic signed [STAGES-1:0][W-1:0] x_out,
    output logic signed [STAGES-1:0][W-1:0] y_out,
    output logic        [STAGES-1:0][ 15:0] angle
);

  // Two iterations per stage. A vectoring pass folds the left half plane by
  // half a turn with a one's complement, which is one LSB off and costs no
  // adder, and leaves in angle[s] the angle after 2 (s + 1) iterations, in
  // 1/65536 turn. A rotation pass turns (x_in, y_in) by z_in, which must lie
  // within +/-0.25 turn, and takes no fold.
  localparam int ITER = 2 * STAGES;

  localparam logic [7:0][15:0] ATAN = {
    16'd81, 16'd163, 16'd326, 16'd651, 16'd1297, 16'd2555, 16'd4836, 16'd8192
  };

  logic                fold;
  logic signed [W-1:0] x_fold;
  logic signed [W-1:0] y_fold;
  logic        [ 15:0] z_fold;

  assign fold   = !rotate && x_in[W-1];
  assign x_fold = fold ? ~x_in : x_in;
  assign y_fold = fold ? ~y_in : y_in;
  assign z_fold = rotate ? z_in : {fold, 15'd0};

  for (genvar i = 0; i < ITER; i++) begin : g_iter
    logic signed [W-1:0] x_src;
    logic signed [W-1:0] y_src;
    logic        [ 15:0] z_src;
    logic                rot_src;
    logic                turn_up;
    logic signed [W-1:0] x_next;
    logic signed [W-1:0] y_next;
    logic        [ 15:0] z_next;
    logic signed [W-1:0] x_node;
    logic signed [W-1:0] y_node;
    logic        [ 15:0] z_node;
    logic                rot_node;

    if (i == 0) begin : g_first
      assign x_src   = x_fold;
      assign y_src   = y_fold;
      assign z_src   = z_fold;
      assign rot_src = rotate;
    end else begin : g_chain
      assign x_src   = g_iter[i-1].x_node;
      assign y_src   = g_iter[i-1].y_node;
      assign z_src   = g_iter[i-1].z_node;
      assign rot_src = g_iter[i-1].rot_node;
    end

    // counter-clockwise toward y = 0 or toward z = 0
    assign turn_up = rot_src ? !z_src[15] : y_src[W-1];

    if (i % 2 == 1) begin : g_both
      // The direction of the second iteration of a stage is the sign of the
      // first one's sum, the last bit to settle. Both directions are added in
      // parallel and the sign only selects, so the two carry chains overlap.
      // The keep attribute stops synthesis from sharing one adder between
      // them, which would put the sign back ahead of the chain.
      (* keep *)logic signed [W-1:0] x_up;
      (* keep *)logic signed [W-1:0] x_down;
      (* keep *)logic signed [W-1:0] y_up;
      (* keep *)logic signed [W-1:0] y_down;

      assign x_up   = x_src + (y_src >>> i);
      assign x_down = x_src - (y_src >>> i);
      assign y_up   = y_src + (x_src >>> i);
      assign y_down = y_src - (x_src >>> i);
      assign x_next = turn_up ? x_down : x_up;
      assign y_next = turn_up ? y_up : y_down;
    end else begin : g_one
      assign x_next = turn_up ? x_src - (y_src >>> i) : x_src + (y_src >>> i);
      assign y_next = turn_up ? y_src + (x_src >>> i) : y_src - (x_src >>> i);
    end
    assign z_next = turn_up ? z_src - ATAN[i] : z_src + ATAN[i];

    if (i % 2 == 1) begin : g_reg
      always_ff @(posedge clk) begin
        x_node   <= x_next;
        y_node   <= y_next;
        z_node   <= z_next;
        rot_node <= rot_src;
      end
      assign x_out[i/2] = x_node;
      assign y_out[i/2] = y_node;
      assign angle[i/2] = z_node;
    end else begin : g_comb
      assign x_node   = x_next;
      assign y_node   = y_next;
      assign z_node   = z_next;
      assign rot_node = rot_src;
    end
  end

  logic unused_mode;

  assign unused_mode = g_iter[ITER-1].rot_node;

endmodule
