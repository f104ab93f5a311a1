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

  // ---------------------------------------------------------------------------
  // Two iterations per stage
  // ---------------------------------------------------------------------------
  // The first iteration a = 2 s turns by d1, known from the stage input, and
  // gives x1 = x0 + v + d1 and y1 = y0 + u + !d1, with v and u the shifted
  // partners, inverted where they are subtracted. The second iteration turns
  // by d2, the sign of y1 or z1, the last bits to settle. Its shifted partners
  // are taken apart exactly as y1 >>> b = (y0 >>> b) + (u >>> b) + cy, cy
  // being the carry out of the low b bits, so each result of the stage is one
  // four-operand sum for each d2. Both are reduced by carry-save rows into one
  // carry-propagate adder, and d2 only selects. This holds while y1 does not
  // wrap, which the ranges of both callers guarantee.
  function automatic logic [1:0][W-1:0] carry_save(input logic [W-1:0] a, input logic [W-1:0] b,
                                                   input logic [W-1:0] c);
    carry_save[0] = a ^ b ^ c;
    carry_save[1] = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  function automatic logic signed [W-1:0] sum_four(input logic [W-1:0] a, input logic [W-1:0] b,
                                                   input logic [W-1:0] c, input logic [W-1:0] d,
                                                   input logic [1:0] extra);
    logic [1:0][W-1:0] row1;
    logic [1:0][W-1:0] row2;
    logic [1:0][W-1:0] row3;
    row1 = carry_save(a, b, c);
    row2 = carry_save(row1[0], row1[1], d);
    row3 = carry_save(row2[0], row2[1], W'(extra));
    return row3[0] + row3[1];
  endfunction

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int A = 2 * s;
    localparam int B = A + 1;

    logic signed [W-1:0] x_src;
    logic signed [W-1:0] y_src;
    logic        [ 15:0] z_src;
    logic                rot_src;

    if (s == 0) begin : g_first
      assign x_src   = x_fold;
      assign y_src   = y_fold;
      assign z_src   = z_fold;
      assign rot_src = rotate;
    end else begin : g_chain
      assign x_src   = g_stage[s-1].x_node;
      assign y_src   = g_stage[s-1].y_node;
      assign z_src   = g_stage[s-1].z_node;
      assign rot_src = g_stage[s-1].rot_node;
    end

    // first iteration, counter-clockwise (up) toward y = 0 or toward z = 0
    logic                up_first;
    logic signed [W-1:0] v_first;
    logic signed [W-1:0] u_first;
    logic signed [W-1:0] y_first;
    logic        [ 15:0] z_first;
    logic        [B-1:0] low_x;
    logic        [B-1:0] low_y;
    logic                carry_x;
    logic                carry_y;

    assign up_first = rot_src ? !z_src[15] : y_src[W-1];
    assign v_first = up_first ? ~(y_src >>> A) : (y_src >>> A);
    assign u_first = up_first ? (x_src >>> A) : ~(x_src >>> A);
    assign y_first = y_src + u_first + W'(!up_first);
    assign z_first = up_first ? z_src - ATAN[A] : z_src + ATAN[A];

    assign {carry_x, low_x} = (B + 1)'(x_src[B-1:0]) + (B + 1)'(v_first[B-1:0])
                            + (B + 1)'(up_first);
    assign {carry_y, low_y} = (B + 1)'(y_src[B-1:0]) + (B + 1)'(u_first[B-1:0])
                            + (B + 1)'(!up_first);

    // second iteration, both directions
    logic                up_second;
    logic signed [W-1:0] x_up;
    logic signed [W-1:0] x_down;
    logic signed [W-1:0] y_up;
    logic signed [W-1:0] y_down;

    assign up_second = rot_src ? !z_first[15] : y_first[W-1];

    assign x_up = sum_four(
        x_src, v_first, ~(y_src >>> B), ~(u_first >>> B), 2'(up_first) + 2'(!carry_y) + 2'd1
    );
    assign x_down = sum_four(
        x_src, v_first, y_src >>> B, u_first >>> B, 2'(up_first) + 2'(carry_y)
    );
    assign y_up = sum_four(y_src, u_first, x_src >>> B, v_first >>> B, 2'(!up_first) + 2'(carry_x));
    assign y_down = sum_four(
        y_src, u_first, ~(x_src >>> B), ~(v_first >>> B), 2'(!up_first) + 2'(!carry_x) + 2'd1
    );

    logic signed [W-1:0] x_node;
    logic signed [W-1:0] y_node;
    logic        [ 15:0] z_node;
    logic                rot_node;

    always_ff @(posedge clk) begin
      x_node   <= up_second ? x_up : x_down;
      y_node   <= up_second ? y_up : y_down;
      z_node   <= up_second ? z_first - ATAN[B] : z_first + ATAN[B];
      rot_node <= rot_src;
    end

    assign x_out[s] = x_node;
    assign y_out[s] = y_node;
    assign angle[s] = z_node;

    logic unused_low;

    assign unused_low = ^{low_x, low_y};
  end

  logic unused_mode;

  assign unused_mode = g_stage[STAGES-1].rot_node;

endmodule
