// =============================================================================
// osd_monitor_dgd.sv : DGD from the equalizer taps
// =============================================================================

module osd_monitor_dgd
  import osd_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst,
    input  logic                                   start,
    input  logic [NFILT-1:0][NTAPS-1:0][TAP_W-1:0] taps_re,
    input  logic [NFILT-1:0][NTAPS-1:0][TAP_W-1:0] taps_im,
    output logic                                   busy,
    output logic [     15:0]                       dgd
);

  localparam int SUM_W = TAP_W + 4;
  localparam int RESP_W = SUM_W + 9;
  localparam int ENT_W = 14;  // normalized response entry, |v| <= 2^13
  localparam int ENT_LEAD = 12;
  localparam int PROD_W = 2 * ENT_W;
  localparam int ACC_W = 32;
  localparam int CW = 32;  // CORDIC x and y
  localparam int ZW = 19;  // CORDIC angle, a quarter turn is 2^16
  localparam int MAG_ITER = 8;
  localparam int ANGLE_ITER = 16;
  localparam int ITER_PAIRS = ANGLE_ITER / 2;
  localparam int ANGLE_SHIFT = 13;
  localparam int NPAIR = 8;
  localparam int NRUN = 3;
  localparam int NVAL = 4 * NFILT;
  localparam int DGD_ONE = 4096;

  typedef enum logic [4:0] {
    DGD_IDLE,
    DGD_SUM,
    DGD_MIX,
    DGD_LEAD,
    DGD_ENCODE,
    DGD_NORM,
    DGD_MUL,
    DGD_MAG_LOAD,
    DGD_MAG,
    DGD_ROOT,
    DGD_PROD,
    DGD_RNORM,
    DGD_SQUARE,
    DGD_ROOT2,
    DGD_ANGLE_LOAD,
    DGD_ANGLE,
    DGD_DONE
  } dgd_state_e;

  // atan(2^-i) with a quarter turn at 2^16
  localparam logic [ZW-1:0] ATAN[ANGLE_ITER] = '{
      19'd32768,
      19'd19344,
      19'd10221,
      19'd5188,
      19'd2604,
      19'd1303,
      19'd652,
      19'd326,
      19'd163,
      19'd81,
      19'd41,
      19'd20,
      19'd10,
      19'd5,
      19'd3,
      19'd1
  };

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  dgd_state_e       state;
  logic       [4:0] step;
  logic       [1:0] run;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= DGD_IDLE;
      step  <= '0;
      run   <= '0;
    end else begin
      step <= step + 1'b1;
      unique case (state)
        DGD_IDLE: begin
          step <= '0;
          if (start) begin
            state <= DGD_SUM;
          end
        end
        DGD_SUM: begin
          if (step == 5'(NTAPS - 1)) begin
            state <= DGD_MIX;
          end
        end
        DGD_MIX:    state <= DGD_LEAD;
        DGD_LEAD:   state <= DGD_ENCODE;
        DGD_ENCODE: state <= DGD_NORM;
        DGD_NORM: begin
          state <= DGD_MUL;
          step  <= '0;
        end
        DGD_MUL: begin
          if (step == 5'(NPAIR + 1)) begin
            state <= DGD_MAG_LOAD;
            run   <= '0;
          end
        end
        DGD_MAG_LOAD: begin
          state <= DGD_MAG;
          step  <= '0;
        end
        DGD_MAG: begin
          if (step == 5'(MAG_ITER / 2 - 1)) begin
            if (run == 2'(NRUN - 1)) begin
              state <= DGD_ROOT;
              step  <= '0;
            end else begin
              state <= DGD_MAG_LOAD;
              run   <= run + 1'b1;
            end
          end
        end
        DGD_ROOT: begin
          if (step == 5'd8) begin
            state <= DGD_PROD;
          end
        end
        DGD_PROD:  state <= DGD_RNORM;
        DGD_RNORM: state <= DGD_SQUARE;
        DGD_SQUARE: begin
          state <= DGD_ROOT2;
          step  <= '0;
        end
        DGD_ROOT2: begin
          if (step == 5'd8) begin
            state <= DGD_ANGLE_LOAD;
          end
        end
        DGD_ANGLE_LOAD: begin
          state <= DGD_ANGLE;
          step  <= '0;
        end
        DGD_ANGLE: begin
          if (step == 5'(ANGLE_ITER / 2 - 1)) begin
            state <= DGD_DONE;
          end
        end
        DGD_DONE:  state <= DGD_IDLE;
        default:   state <= DGD_IDLE;
      endcase
    end
  end

  assign busy = state != DGD_IDLE;

  // ---------------------------------------------------------------------------
  // Responses at -1/4 and +1/4 of the symbol rate
  // ---------------------------------------------------------------------------
  // The snapshot shifts one tap per cycle towards index 0. Tap k is turned by
  // exp(+/-j pi (k - 4) / 4). Even taps only swap and negate, and odd taps
  // are turned by +/-(1 +/- j), so their sums are scaled by 1/sqrt(2) once at
  // the end, as 181/256 against 256 for the even sums.
  localparam logic [2:0] W_P1 = 3'd0;  // 1
  localparam logic [2:0] W_M1 = 3'd1;  // -1
  localparam logic [2:0] W_PJ = 3'd2;  // j
  localparam logic [2:0] W_MJ = 3'd3;  // -j
  localparam logic [2:0] W_P1PJ = 3'd4;  // 1 + j
  localparam logic [2:0] W_P1MJ = 3'd5;  // 1 - j
  localparam logic [2:0] W_M1MJ = 3'd6;  // -1 - j
  localparam logic [2:0] W_M1PJ = 3'd7;  // -1 + j
  localparam logic [2:0] W_NEG[NTAPS] = '{
      W_M1,
      W_M1MJ,
      W_MJ,
      W_P1MJ,
      W_P1,
      W_P1PJ,
      W_PJ,
      W_M1PJ,
      W_M1
  };
  localparam logic [2:0] W_POS[NTAPS] = '{
      W_M1,
      W_M1PJ,
      W_PJ,
      W_P1PJ,
      W_P1,
      W_P1MJ,
      W_MJ,
      W_M1MJ,
      W_M1
  };

  function automatic logic [2*SUM_W-1:0] turn(
      input logic signed [SUM_W-1:0] re, input logic signed [SUM_W-1:0] im, input logic [2:0] code);
    logic signed [SUM_W-1:0] out_re;
    logic signed [SUM_W-1:0] out_im;
    unique case (code)
      W_P1: begin
        out_re = re;
        out_im = im;
      end
      W_M1: begin
        out_re = -re;
        out_im = -im;
      end
      W_PJ: begin
        out_re = -im;
        out_im = re;
      end
      W_MJ: begin
        out_re = im;
        out_im = -re;
      end
      W_P1PJ: begin
        out_re = re - im;
        out_im = re + im;
      end
      W_P1MJ: begin
        out_re = re + im;
        out_im = im - re;
      end
      W_M1MJ: begin
        out_re = im - re;
        out_im = -re - im;
      end
      default: begin
        out_re = -re - im;
        out_im = re - im;
      end
    endcase
    return {out_re, out_im};
  endfunction

  logic        [NFILT-1:0][ NTAPS-1:0][TAP_W-1:0] snap_re;
  logic        [NFILT-1:0][ NTAPS-1:0][TAP_W-1:0] snap_im;
  logic signed [ NVAL-1:0][ SUM_W-1:0]            even_sum;
  logic signed [ NVAL-1:0][ SUM_W-1:0]            odd_sum;
  logic signed [ NVAL-1:0][RESP_W-1:0]            mix_high;
  logic signed [ NVAL-1:0][RESP_W-1:0]            mix_low;
  logic signed [ NVAL-1:0][RESP_W-1:0]            resp;

  // Part index 4f + 0 and 1 is the -1/4 response of filter f (real,
  // imaginary), 4f + 2 and 3 the +1/4 response.
  always_ff @(posedge clk) begin
    if (state == DGD_IDLE && start) begin
      snap_re  <= taps_re;
      snap_im  <= taps_im;
      even_sum <= '0;
      odd_sum  <= '0;
    end else if (state == DGD_SUM) begin
      for (int f = 0; f < NFILT; f++) begin
        automatic logic signed [SUM_W-1:0] tap_re = SUM_W'($signed(snap_re[f][0]));
        automatic logic signed [SUM_W-1:0] tap_im = SUM_W'($signed(snap_im[f][0]));
        automatic logic [2*SUM_W-1:0] neg = turn(tap_re, tap_im, W_NEG[step[3:0]]);
        automatic logic [2*SUM_W-1:0] pos = turn(tap_re, tap_im, W_POS[step[3:0]]);
        for (int k = 0; k < NTAPS - 1; k++) begin
          snap_re[f][k] <= snap_re[f][k+1];
          snap_im[f][k] <= snap_im[f][k+1];
        end
        if (step[0]) begin
          odd_sum[4*f]   <= $signed(odd_sum[4*f]) + $signed(neg[2*SUM_W-1:SUM_W]);
          odd_sum[4*f+1] <= $signed(odd_sum[4*f+1]) + $signed(neg[SUM_W-1:0]);
          odd_sum[4*f+2] <= $signed(odd_sum[4*f+2]) + $signed(pos[2*SUM_W-1:SUM_W]);
          odd_sum[4*f+3] <= $signed(odd_sum[4*f+3]) + $signed(pos[SUM_W-1:0]);
        end else begin
          even_sum[4*f]   <= $signed(even_sum[4*f]) + $signed(neg[2*SUM_W-1:SUM_W]);
          even_sum[4*f+1] <= $signed(even_sum[4*f+1]) + $signed(neg[SUM_W-1:0]);
          even_sum[4*f+2] <= $signed(even_sum[4*f+2]) + $signed(pos[2*SUM_W-1:SUM_W]);
          even_sum[4*f+3] <= $signed(even_sum[4*f+3]) + $signed(pos[SUM_W-1:0]);
        end
      end
    end
  end

  // 256 even + 181 odd, in two stages of two adder levels
  always_ff @(posedge clk) begin
    for (int v = 0; v < NVAL; v++) begin
      automatic logic signed [RESP_W-1:0] odd = RESP_W'($signed(odd_sum[v]));
      automatic logic signed [RESP_W-1:0] even = RESP_W'($signed(even_sum[v]));
      if (state == DGD_MIX) begin
        mix_high[v] <= (odd <<< 7) + (odd <<< 5) + (odd <<< 4);
        mix_low[v]  <= (odd <<< 2) + odd + (even <<< 8);
      end
      if (state == DGD_LEAD) begin
        resp[v] <= $signed(mix_high[v]) + $signed(mix_low[v]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Common normalization
  // ---------------------------------------------------------------------------
  // All 16 parts share one shift, so the ratio below keeps its value.
  logic        [RESP_W-1:0]            resp_or;
  logic        [       4:0]            resp_lead;
  logic        [       4:0]            lead_q;
  logic signed [  NVAL-1:0][ENT_W-1:0] ent;

  always_comb begin
    resp_or = '0;
    for (int v = 0; v < NVAL; v++) begin
      resp_or = resp_or | (resp[v] ^ {RESP_W{resp[v][RESP_W-1]}});
    end
    resp_lead = '0;
    for (int b = 0; b < RESP_W; b++) begin
      if (resp_or[b]) begin
        resp_lead = 5'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == DGD_ENCODE) begin
      lead_q <= resp_lead;
    end
    if (state == DGD_NORM) begin
      for (int v = 0; v < NVAL; v++) begin
        ent[v] <= ENT_W'($signed({resp[v], ENT_LEAD'(0)}) >>> lead_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trace of adj(A) B, det(A) and det(B)
  // ---------------------------------------------------------------------------
  // Entry e of ent is (zero or half response) of filter f: zero at 4f, half
  // at 4f + 2. A = [a b; c d] from the zero response, B = [e f; g h] from the
  // half-rate response, and the pairs are a h, d e, b g, c f, a d, b c, e h,
  // f g.
  localparam int DEST_T = 0;
  localparam int DEST_DA = 1;
  localparam int DEST_DB = 2;

  logic signed [ENT_W-1:0] op_x_re;
  logic signed [ENT_W-1:0] op_x_im;
  logic signed [ENT_W-1:0] op_y_re;
  logic signed [ENT_W-1:0] op_y_im;
  logic [1:0] op_dest;
  logic op_neg;
  logic op_valid;

  function automatic logic [3:0] pair_index(input logic [2:0] pair, input logic second);
    logic [3:0] idx;
    unique case (pair)
      3'd0: idx = second ? 4'd14 : 4'd0;  // a h
      3'd1: idx = second ? 4'd2 : 4'd12;  // d e
      3'd2: idx = second ? 4'd10 : 4'd4;  // b g
      3'd3: idx = second ? 4'd6 : 4'd8;  // c f
      3'd4: idx = second ? 4'd12 : 4'd0;  // a d
      3'd5: idx = second ? 4'd8 : 4'd4;  // b c
      3'd6: idx = second ? 4'd14 : 4'd2;  // e h
      default: idx = second ? 4'd10 : 4'd6;  // f g
    endcase
    return idx;
  endfunction

  logic [3:0] idx_x;
  logic [3:0] idx_y;

  assign idx_x = pair_index(step[2:0], 1'b0);
  assign idx_y = pair_index(step[2:0], 1'b1);

  always_comb begin
    op_x_re  = ent[idx_x];
    op_x_im  = ent[idx_x+4'd1];
    op_y_re  = ent[idx_y];
    op_y_im  = ent[idx_y+4'd1];
    op_valid = state == DGD_MUL && step < 5'(NPAIR);
    op_neg   = step[2:0] == 3'd2 || step[2:0] == 3'd3 || step[2:0] == 3'd5 || step[2:0] == 3'd7;
    if (step[2:0] < 3'd4) begin
      op_dest = 2'(DEST_T);
    end else if (step[2:0] < 3'd6) begin
      op_dest = 2'(DEST_DA);
    end else begin
      op_dest = 2'(DEST_DB);
    end
  end

  typedef struct packed {
    logic [17:0] rem;
    logic [15:0] root;
  } osd_root_t;

  osd_root_t                sq_a;
  osd_root_t                sq_b;
  logic        [      31:0] rad_a;
  logic        [      31:0] rad_b;
  logic        [      15:0] root_a;
  logic        [      15:0] root_b;
  logic        [      31:0] twice_root;
  logic        [      31:0] trace_mag;
  logic        [      31:0] ratio_or;
  logic        [       4:0] ratio_lead;
  logic        [      14:0] norm_r;
  logic        [      14:0] norm_c;
  logic        [      14:0] norm_dif;
  logic        [      15:0] norm_sum;
  logic        [      31:0] sine_sq;
  logic        [      14:0] shifted_r;
  logic        [      14:0] shifted_c;

  // shared multipliers
  logic        [      15:0] mul_a      [4];
  logic        [      15:0] mul_b      [4];
  logic        [      31:0] mul_p      [4];
  logic                     mul_signed;
  logic signed [PROD_W-1:0] prod_rr;
  logic signed [PROD_W-1:0] prod_ii;
  logic signed [PROD_W-1:0] prod_ri;
  logic signed [PROD_W-1:0] prod_ir;
  logic        [       1:0] prod_dest;
  logic                     prod_neg;
  logic                     prod_valid;

  always_comb begin
    mul_signed = state == DGD_MUL;
    mul_a[0]   = 16'($signed(op_x_re));
    mul_b[0]   = 16'($signed(op_y_re));
    mul_a[1]   = 16'($signed(op_x_im));
    mul_b[1]   = 16'($signed(op_y_im));
    mul_a[2]   = 16'($signed(op_x_re));
    mul_b[2]   = 16'($signed(op_y_im));
    mul_a[3]   = 16'($signed(op_x_im));
    mul_b[3]   = 16'($signed(op_y_re));
    for (int m = 0; m < 4; m++) begin
      mul_p[m] = 32'($signed(mul_a[m]) * $signed(mul_b[m]));
    end
    if (!mul_signed) begin
      mul_a[0] = root_a;
      mul_b[0] = root_b;
      if (state == DGD_SQUARE) begin
        mul_a[0] = 16'(norm_dif);
        mul_b[0] = norm_sum;
      end
      mul_p[0] = mul_a[0] * mul_b[0];
    end
  end

  always_ff @(posedge clk) begin
    prod_rr   <= PROD_W'(mul_p[0]);
    prod_ii   <= PROD_W'(mul_p[1]);
    prod_ri   <= PROD_W'(mul_p[2]);
    prod_ir   <= PROD_W'(mul_p[3]);
    prod_dest <= op_dest;
    prod_neg  <= op_neg;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= op_valid;
    end
  end

  // accumulate
  logic signed [ACC_W-1:0] acc_re[3];
  logic signed [ACC_W-1:0] acc_im[3];

  always_ff @(posedge clk) begin
    if (state == DGD_NORM) begin
      for (int r = 0; r < 3; r++) begin
        acc_re[r] <= '0;
        acc_im[r] <= '0;
      end
    end else if (prod_valid) begin
      automatic logic signed [ACC_W-1:0] part_re;
      automatic logic signed [ACC_W-1:0] part_im;
      part_re = ACC_W'(prod_rr) - ACC_W'(prod_ii);
      part_im = ACC_W'(prod_ri) + ACC_W'(prod_ir);
      if (prod_neg) begin
        acc_re[prod_dest] <= acc_re[prod_dest] - part_re;
        acc_im[prod_dest] <= acc_im[prod_dest] - part_im;
      end else begin
        acc_re[prod_dest] <= acc_re[prod_dest] + part_re;
        acc_im[prod_dest] <= acc_im[prod_dest] + part_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shared vectoring CORDIC
  // ---------------------------------------------------------------------------
  // Runs 0 to 2 take the magnitudes of det(A), det(B) and the trace with
  // eight iterations each, so all three carry the same gain, which cancels in
  // the ratio. The last run takes the angle with sixteen iterations.
  logic signed [CW-1:0] cx;
  logic signed [CW-1:0] cy;
  logic signed [ZW-1:0] cz;
  logic signed [CW-1:0] mx_1;
  logic signed [CW-1:0] my_1;
  logic signed [ZW-1:0] mz_1;
  logic signed [CW-1:0] mx_2;
  logic signed [CW-1:0] my_2;
  logic signed [ZW-1:0] mz_2;
  logic signed [CW-1:0] mx_pos;
  logic signed [CW-1:0] my_pos;
  logic signed [ZW-1:0] mz_pos;
  logic signed [CW-1:0] mx_neg;
  logic signed [CW-1:0] my_neg;
  logic signed [ZW-1:0] mz_neg;
  logic        [   3:0] iter_1;
  logic        [   3:0] iter_2;
  logic        [CW-1:0] mag    [NRUN];

  // The shifts select on a one-hot copy of the iteration (iter_hot), which is
  // faster than a barrel shifter that decodes iter_1.
  function automatic logic [CW-1:0] shift_pick(input logic signed [CW-1:0] value,
                                               input logic [ITER_PAIRS-1:0] hot, input int odd);
    logic [CW-1:0] out;
    out = '0;
    for (int k = 0; k < ITER_PAIRS; k++) begin
      out = out | (CW'(value >>> (2 * k + odd)) & {CW{hot[k]}});
    end
    return out;
  endfunction

  logic        [ITER_PAIRS-1:0] iter_hot;
  logic signed [        CW-1:0] cx_shift;
  logic signed [        CW-1:0] cy_shift;
  logic signed [        CW-1:0] mx_shift;
  logic signed [        CW-1:0] my_shift;

  always_comb begin
    cx_shift = shift_pick(cx, iter_hot, 0);
    cy_shift = shift_pick(cy, iter_hot, 0);
    if (cy >= 0) begin
      mx_1 = cx + cy_shift;
      my_1 = cy - cx_shift;
      mz_1 = cz + ATAN[iter_1];
    end else begin
      mx_1 = cx - cy_shift;
      my_1 = cy + cx_shift;
      mz_1 = cz - ATAN[iter_1];
    end
    mx_shift = shift_pick(mx_1, iter_hot, 1);
    my_shift = shift_pick(my_1, iter_hot, 1);
    mx_pos   = mx_1 + my_shift;
    my_pos   = my_1 - mx_shift;
    mz_pos   = mz_1 + ATAN[iter_2];
    mx_neg   = mx_1 - my_shift;
    my_neg   = my_1 + mx_shift;
    mz_neg   = mz_1 - ATAN[iter_2];
  end

  // Both directions of the second iteration are formed alongside the first
  // add, and the sign of my_1, its last bit, only picks one. This keeps the
  // two 32-bit adds of a cycle from running in series. The pick is written as
  // AND-OR because Yosys folds a mux of the two sums back into one
  // add/subtract steered by the late sign.
  assign mx_2 = (mx_neg & {CW{my_1[CW-1]}}) | (mx_pos & {CW{~my_1[CW-1]}});
  assign my_2 = (my_neg & {CW{my_1[CW-1]}}) | (my_pos & {CW{~my_1[CW-1]}});
  assign mz_2 = (mz_neg & {ZW{my_1[CW-1]}}) | (mz_pos & {ZW{~my_1[CW-1]}});

  logic signed [ACC_W-1:0] run_re;
  logic signed [ACC_W-1:0] run_im;

  always_comb begin
    unique case (run)
      2'd0:    {run_re, run_im} = {acc_re[DEST_DA], acc_im[DEST_DA]};
      2'd1:    {run_re, run_im} = {acc_re[DEST_DB], acc_im[DEST_DB]};
      default: {run_re, run_im} = {acc_re[DEST_T], acc_im[DEST_T]};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Square roots, two bits per cycle
  // ---------------------------------------------------------------------------
  function automatic osd_root_t root_step(input osd_root_t cur, input logic [3:0] bits);
    osd_root_t nxt;
    logic [19:0] shifted;
    logic [19:0] trial;
    nxt = cur;
    for (int h = 0; h < 2; h++) begin
      shifted = {nxt.rem, (h == 0) ? bits[3:2] : bits[1:0]};
      trial   = {2'b00, nxt.root, 2'b01};
      if (shifted >= trial) begin
        nxt.rem  = 18'(shifted - trial);
        nxt.root = {nxt.root[14:0], 1'b1};
      end else begin
        nxt.rem  = 18'(shifted);
        nxt.root = {nxt.root[14:0], 1'b0};
      end
    end
    return nxt;
  endfunction


  assign root_a = sq_a.root;
  assign root_b = sq_b.root;

  // ---------------------------------------------------------------------------
  // Ratio of the trace to twice the root of the determinant
  // ---------------------------------------------------------------------------

  always_comb begin
    ratio_or   = twice_root | trace_mag;
    ratio_lead = '0;
    for (int b = 0; b < 32; b++) begin
      if (ratio_or[b]) begin
        ratio_lead = 5'(b);
      end
    end
  end

  assign shifted_r = 15'({twice_root, 14'd0} >> ratio_lead);
  assign shifted_c = 15'({trace_mag, 14'd0} >> ratio_lead);

  always_ff @(posedge clk) begin
    unique case (state)
      DGD_MAG_LOAD: begin
        cx       <= run_re[ACC_W-1] ? -run_re : run_re;
        cy       <= run_re[ACC_W-1] ? -run_im : run_im;
        cz       <= '0;
        iter_1   <= 4'd0;
        iter_2   <= 4'd1;
        iter_hot <= ITER_PAIRS'(1);
      end
      DGD_MAG, DGD_ANGLE: begin
        cx       <= mx_2;
        cy       <= my_2;
        cz       <= mz_2;
        iter_1   <= iter_1 + 4'd2;
        iter_2   <= iter_2 + 4'd2;
        iter_hot <= {iter_hot[ITER_PAIRS-2:0], iter_hot[ITER_PAIRS-1]};
        if (state == DGD_MAG && step == 5'(MAG_ITER / 2 - 1)) begin
          mag[run] <= mx_2;
        end
      end
      DGD_ROOT: begin
        if (step == 5'd0) begin
          rad_a <= mag[0];
          rad_b <= mag[1];
          sq_a  <= '0;
          sq_b  <= '0;
        end else begin
          rad_a <= rad_a << 4;
          rad_b <= rad_b << 4;
          sq_a  <= root_step(sq_a, rad_a[31:28]);
          sq_b  <= root_step(sq_b, rad_b[31:28]);
        end
      end
      DGD_PROD: begin
        twice_root <= {mul_p[0][30:0], 1'b0};
        trace_mag  <= mag[2];
      end
      DGD_RNORM: begin
        norm_r   <= shifted_r;
        norm_c   <= shifted_c;
        norm_dif <= shifted_r > shifted_c ? shifted_r - shifted_c : '0;
        norm_sum <= 16'(shifted_r) + 16'(shifted_c);
      end
      DGD_SQUARE: begin
        sine_sq <= mul_p[0];
      end
      DGD_ROOT2: begin
        if (step == 5'd0) begin
          rad_a <= sine_sq;
          sq_a  <= '0;
        end else begin
          rad_a <= rad_a << 4;
          sq_a  <= root_step(sq_a, rad_a[31:28]);
        end
      end
      DGD_ANGLE_LOAD: begin
        cx       <= CW'({norm_c, ANGLE_SHIFT'(0)});
        cy       <= CW'({root_a, ANGLE_SHIFT'(0)});
        cz       <= '0;
        iter_1   <= 4'd0;
        iter_2   <= 4'd1;
        iter_hot <= ITER_PAIRS'(1);
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Result, a quarter turn is one symbol
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      dgd <= '0;
    end else if (state == DGD_DONE) begin
      if (cz[ZW-1] || (norm_r == '0 && norm_c == '0)) begin
        dgd <= '0;
      end else if (cz >= ZW'(DGD_ONE * 16)) begin
        dgd <= 16'(DGD_ONE);
      end else begin
        dgd <= 16'((cz + ZW'(8)) >>> 4);
      end
    end
  end

  logic unused;
  assign unused = ^{sq_a.rem, sq_b.rem, prod_valid, mul_p[1][31:PROD_W],
                    mul_p[2][31:PROD_W], mul_p[3][31:PROD_W], mul_p[0][31]};

endmodule
