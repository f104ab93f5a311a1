// =============================================================================
// osd_tap_turn.sv : last healthy tap set, turned for a re-seed
// =============================================================================

module osd_tap_turn #(
    parameter int ACC_W = 24
) (
    input logic clk,
    input logic rst,
    input logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][osd_pkg::TAP_W-1:0] taps,
    input logic chk_keep,
    input logic signed [osd_pkg::NFILT-1:0][1:0][15:0] chk_dc,
    input logic hold,
    input logic clear,
    input logic start,
    input logic signed [1:0][1:0][1:0][osd_pkg::JONES_W-1:0] jones_new,
    input logic signed [1:0][15:0] precomp_dc,
    output logic kept,
    output logic busy,
    output logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][ACC_W-1:0] turned
);

  import osd_pkg::*;
  import osd_tap_arith_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats and steps
  // ---------------------------------------------------------------------------
  localparam int CHK_LAT = 9;  // health check latency
  localparam int AGE_W = $clog2(CHK_LAT + 1);
  localparam int TURN_FRAC = 12;  // B and G, 1.0 = 2**12
  localparam int PR_W = 32;
  localparam int SUM_W = PR_W + 2;
  localparam int DROP = TURN_FRAC + TAP_FRAC - (ACC_W - 3);
  localparam int DET_W = 34;  // determinant of the DC codes, 1.0 = 2**22
  localparam int LEAD_W = 6;
  localparam int WIDE_W = DET_W + 40;  // B' at any exponent of the cut values
  localparam int RECIP_BITS = 6;  // table index below the leading one
  localparam int STEP_W = 4;
  localparam int STEP_TAP = 4;  // step of the products of tap 0
  localparam int STEP_LAST = 15;

  typedef logic signed [JONES_W-1:0] jones_t;
  typedef logic signed [15:0] s16_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [PR_W-1:0] pr_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DET_W-1:0] det_t;
  typedef logic [3:0] tap_index_t;
  typedef s16_t [1:0][1:0][1:0] matrix_t;  // [row][column][re, im]
  typedef tap_t [NFILT-1:0][NTAPS-1:0][1:0] tap_set_t;

  function automatic s16_t neg_sat(s16_t value);
    return (value == -16'sh8000) ? 16'sh7FFF : -value;
  endfunction

  function automatic acc_t sat_acc(sum_t value);
    sum_t shifted;
    shifted = value >>> DROP;
    if (shifted > SUM_W'((1 << (ACC_W - 1)) - 1)) begin
      return acc_t'((1 << (ACC_W - 1)) - 1);
    end else if (shifted < -SUM_W'(1 << (ACC_W - 1))) begin
      return acc_t'(-(1 << (ACC_W - 1)));
    end
    return acc_t'(shifted);
  endfunction

  function automatic s16_t sat_gain(sum_t value);
    sum_t shifted;
    shifted = value >>> JONES_FRAC;
    if (shifted > SUM_W'(32767)) begin
      return 16'sh7FFF;
    end else if (shifted < -SUM_W'(32768)) begin
      return -16'sh8000;
    end
    return s16_t'(shifted);
  endfunction

  // position of the leading one, 0 for zero
  function automatic logic [LEAD_W-1:0] lead_one(logic [DET_W-1:0] value);
    logic [LEAD_W-1:0] index;
    index = '0;
    for (int i = 0; i < DET_W; i++) begin
      if (value[i]) begin
        index = LEAD_W'(i);
      end
    end
    return index;
  endfunction

  // leading bits of both parts, as the OR of their magnitudes
  function automatic logic [DET_W-1:0] magnitude(det_t [1:0] value);
    logic [DET_W-1:0] result;
    result = '0;
    for (int c = 0; c < 2; c++) begin
      result = result | (value[c] < 0 ? DET_W'(-value[c]) : DET_W'(value[c]));
    end
    return result;
  endfunction

  // right shift that leaves the leading one at bit 14
  function automatic logic [LEAD_W-1:0] cut_shift(logic [LEAD_W-1:0] lead);
    return (lead > LEAD_W'(14)) ? lead - LEAD_W'(14) : '0;
  endfunction

  // 2**30 / m at the centre of each interval of m in [2**15, 2**16)
  typedef logic [15:0] recip_t;
  typedef recip_t [2**RECIP_BITS-1:0] recip_table_t;

  function automatic recip_table_t recip_table();
    recip_table_t table_out;
    for (int i = 0; i < 2 ** RECIP_BITS; i++) begin
      longint centre;
      longint value;
      centre = ((longint'(2 ** RECIP_BITS) + longint'(i)) << (15 - RECIP_BITS)) + (longint'(1) << (14 - RECIP_BITS));
      value = ((longint'(1) << 31) / centre + 1) >> 1;
      table_out[i] = (value > 32767) ? 16'd32767 : recip_t'(value);
    end
    return table_out;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // ---------------------------------------------------------------------------
  // Candidate and kept tap sets
  // ---------------------------------------------------------------------------
  // One candidate is in the health pipeline at a time. Its verdict and DC
  // response come CHK_LAT cycles after the capture, and a healthy verdict
  // keeps both.
  logic     [AGE_W-1:0]      age_q;
  tap_set_t                  cand_q;
  tap_set_t                  kept_q;
  s16_t     [NFILT-1:0][1:0] dc_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      age_q <= '0;
    end else if (age_q == AGE_W'(CHK_LAT)) begin
      age_q <= '0;
    end else begin
      age_q <= age_q + AGE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (age_q == '0) begin
      cand_q <= taps;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      kept <= 1'b0;
    end else if (age_q == AGE_W'(CHK_LAT) && chk_keep && !hold) begin
      kept <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (age_q == AGE_W'(CHK_LAT) && chk_keep && !hold) begin
      kept_q <= cand_q;
      dc_q   <= chk_dc;
    end
  end

  // ---------------------------------------------------------------------------
  // B = P0 H^-1 from the kept DC response H
  // ---------------------------------------------------------------------------
  // The stages run freely on the kept response. It is frozen from the
  // re-seed's check result, at least 19 cycles before B is used, so every
  // stage holds values of the same H by then and no valid bits are needed.
  s16_t        [       3:0][1:0] h;  // xx, xy, yx, yy
  pr_t         [       7:0]      det_prod_q;
  det_t        [       1:0]      det_q;
  logic        [ DET_W-1:0]      det_mag_q;
  logic        [LEAD_W-1:0]      det_lead_q;
  logic        [LEAD_W-1:0]      det_shift;
  s16_t        [       1:0]      dn_q;
  pr_t         [       1:0]      sq_q;
  pr_t         [       3:0]      w_prod_q;
  logic        [      31:0]      x_q;
  det_t        [       1:0]      w_q;
  logic        [LEAD_W-1:0]      x_lead_q;
  logic        [      31:0]      x_hold_q;
  logic        [ DET_W-1:0]      w_mag_q;
  det_t        [       1:0]      w_hold_q;
  logic        [      15:0]      m_q;
  logic        [LEAD_W-1:0]      w_lead_q;
  det_t        [       1:0]      w_hold2_q;
  logic        [LEAD_W-1:0]      w_shift;
  s16_t        [       1:0]      wn_q;
  recip_t                        r0_q;
  logic        [      15:0]      m_hold_q;
  logic        [      31:0]      t_q;
  recip_t                        r0_hold_q;
  logic        [      15:0]      u_q;
  recip_t                        r0_hold2_q;
  recip_t                        r1_q;
  pr_t         [       1:0]      sp_q;
  s16_t        [       1:0]      s_q;
  s16_t        [       3:0][1:0] adj;
  pr_t         [       3:0][3:0] bp_q;
  det_t        [       3:0][1:0] bs_q;
  matrix_t                       b_q;
  logic signed [LEAD_W+1:0]      shift_diff_q;
  logic signed [LEAD_W+1:0]      x_scale_q;
  logic signed [LEAD_W+1:0]      exponent;

  assign h = dc_q;

  // determinant
  always_ff @(posedge clk) begin
    det_prod_q[0] <= mul16(h[0][0], h[3][0]);
    det_prod_q[1] <= mul16(h[0][1], h[3][1]);
    det_prod_q[2] <= mul16(h[0][0], h[3][1]);
    det_prod_q[3] <= mul16(h[0][1], h[3][0]);
    det_prod_q[4] <= mul16(h[1][0], h[2][0]);
    det_prod_q[5] <= mul16(h[1][1], h[2][1]);
    det_prod_q[6] <= mul16(h[1][0], h[2][1]);
    det_prod_q[7] <= mul16(h[1][1], h[2][0]);
    det_q[0] <= (DET_W'(det_prod_q[0]) - DET_W'(det_prod_q[1]))
              - (DET_W'(det_prod_q[4]) - DET_W'(det_prod_q[5]));
    det_q[1] <= (DET_W'(det_prod_q[2]) + DET_W'(det_prod_q[3]))
              - (DET_W'(det_prod_q[6]) + DET_W'(det_prod_q[7]));
  end

  // determinant cut to 16 bits at its own scale 2**sd
  always_ff @(posedge clk) begin
    det_mag_q  <= magnitude(det_q);
    det_lead_q <= lead_one(det_mag_q);
  end

  assign det_shift = cut_shift(det_lead_q);

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      dn_q[c] <= s16_t'(det_q[c] >>> det_shift);
    end
  end

  // |dn|^2 and w = P0 conj(dn)
  always_ff @(posedge clk) begin
    sq_q[0]     <= mul16(dn_q[0], dn_q[0]);
    sq_q[1]     <= mul16(dn_q[1], dn_q[1]);
    w_prod_q[0] <= mul16(precomp_dc[0], dn_q[0]);
    w_prod_q[1] <= mul16(precomp_dc[1], dn_q[1]);
    w_prod_q[2] <= mul16(precomp_dc[1], dn_q[0]);
    w_prod_q[3] <= mul16(precomp_dc[0], dn_q[1]);
    x_q         <= 32'(sq_q[0]) + 32'(sq_q[1]);
    w_q[0]      <= DET_W'(w_prod_q[0]) + DET_W'(w_prod_q[1]);
    w_q[1]      <= DET_W'(w_prod_q[2]) - DET_W'(w_prod_q[3]);
  end

  // x to m in [2**15, 2**16), w cut to 16 bits at its own scale 2**sw
  always_ff @(posedge clk) begin
    x_lead_q <= lead_one(DET_W'(x_q));
    x_hold_q <= x_q;
    w_mag_q <= magnitude(w_q);
    w_hold_q <= w_q;
    m_q       <= (x_lead_q >= LEAD_W'(15)) ? 16'(x_hold_q >> (x_lead_q - LEAD_W'(15)))
                                           : 16'(x_hold_q << (LEAD_W'(15) - x_lead_q));
    w_lead_q <= lead_one(w_mag_q);
    w_hold2_q <= w_hold_q;
  end

  assign w_shift = cut_shift(w_lead_q);

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      wn_q[c] <= s16_t'(w_hold2_q[c] >>> w_shift);
    end
  end

  // reciprocal of m, table and one Newton step, 2**30 / m
  always_ff @(posedge clk) begin
    r0_q       <= RECIP[m_q[14-:RECIP_BITS]];
    m_hold_q   <= m_q;
    t_q        <= 32'(m_hold_q) * 32'(r0_q);
    r0_hold_q  <= r0_q;
    u_q        <= 16'((33'(1) << 31) - 33'(t_q) >> 16);
    r0_hold2_q <= r0_hold_q;
    r1_q       <= recip_t'((32'(r0_hold2_q) * 32'(u_q)) >> 14);
  end

  // s = wn r1, then B' = s adj(H)
  always_comb begin
    adj[0] = h[3];
    adj[1][0] = neg_sat(h[1][0]);
    adj[1][1] = neg_sat(h[1][1]);
    adj[2][0] = neg_sat(h[2][0]);
    adj[2][1] = neg_sat(h[2][1]);
    adj[3] = h[0];
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      sp_q[c] <= mul16(wn_q[c], (r1_q > 16'd32767) ? 16'sh7FFF : s16_t'(r1_q));
      s_q[c]  <= s16_t'(sp_q[c] >>> 15);
    end
    for (int e = 0; e < 4; e++) begin
      bp_q[e][0] <= mul16(s_q[0], adj[e][0]);
      bp_q[e][1] <= mul16(s_q[1], adj[e][1]);
      bp_q[e][2] <= mul16(s_q[0], adj[e][1]);
      bp_q[e][3] <= mul16(s_q[1], adj[e][0]);
      bs_q[e][0] <= DET_W'(bp_q[e][0]) - DET_W'(bp_q[e][1]);
      bs_q[e][1] <= DET_W'(bp_q[e][2]) + DET_W'(bp_q[e][3]);
    end
  end

  // B in 1.0 = 2**12 is B' 2**(sw - sd - e - 4), where x = m 2**e
  always_ff @(posedge clk) begin
    shift_diff_q <= $signed({2'b00, w_shift}) - $signed({2'b00, det_shift});
    x_scale_q    <= $signed({2'b00, x_lead_q}) - (LEAD_W + 2)'(11);
    exponent     <= shift_diff_q - x_scale_q;
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [WIDE_W-1:0] wide;
        if (exponent >= 0) begin
          wide = WIDE_W'(bs_q[e][c]) <<< exponent;
        end else begin
          wide = WIDE_W'(bs_q[e][c]) >>> (-exponent);
        end
        if (wide > WIDE_W'(32767)) begin
          b_q[e/2][e%2][c] <= 16'sh7FFF;
        end else if (wide < -WIDE_W'(32768)) begin
          b_q[e/2][e%2][c] <= -16'sh8000;
        end else begin
          b_q[e/2][e%2][c] <= s16_t'(wide);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job step and inputs
  // ---------------------------------------------------------------------------
  logic    [STEP_W-1:0] step_q;
  matrix_t              new_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      step_q <= '0;
    end else if (start) begin
      step_q <= STEP_W'(1);
    end else if (step_q == STEP_W'(STEP_LAST)) begin
      step_q <= '0;
    end else if (step_q != '0) begin
      step_q <= step_q + STEP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      new_q <= jones_new;
    end
  end

  assign busy = step_q != '0;

  // ---------------------------------------------------------------------------
  // Element products, shared by G and the taps
  // ---------------------------------------------------------------------------
  // Element [r][c] forms x1 y1 + x2 y2. At step 1 that is
  // G[r][c] = M[r][0] B[0][c] + M[r][1] B[1][c], and for tap k it is
  // G[r][0] T[c][k] + G[r][1] T[2 + c][k].
  logic                       g_pass;
  logic                       tap_pass;
  tap_index_t                 tap_index;
  matrix_t                    g_q;
  matrix_t                    x1;
  matrix_t                    y1;
  matrix_t                    x2;
  matrix_t                    y2;
  sum_t       [1:0][1:0][1:0] sum;
  logic                       p_valid_q;
  logic                       p_g_q;
  tap_index_t                 p_tap_q;
  logic                       s_valid_q;
  logic                       s_g_q;
  tap_index_t                 s_tap_q;

  assign g_pass    = step_q == STEP_W'(1);
  assign tap_pass  = step_q >= STEP_W'(STEP_TAP) && step_q < STEP_W'(STEP_TAP + NTAPS);
  assign tap_index = tap_pass ? tap_index_t'(step_q - STEP_W'(STEP_TAP)) : '0;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 2; c++) begin
        if (g_pass) begin
          x1[r][c] = new_q[r][0];
          y1[r][c] = b_q[0][c];
          x2[r][c] = new_q[r][1];
          y2[r][c] = b_q[1][c];
        end else begin
          x1[r][c] = g_q[r][0];
          y1[r][c] = kept_q[c][tap_index];
          x2[r][c] = g_q[r][1];
          y2[r][c] = kept_q[2+c][tap_index];
        end
      end
    end
  end

  osd_tap_cmac u_cmac (
      .clk(clk),
      .x1 (x1),
      .y1 (y1),
      .x2 (x2),
      .y2 (y2),
      .sum(sum)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      p_valid_q <= 1'b0;
      p_g_q     <= 1'b0;
      s_valid_q <= 1'b0;
      s_g_q     <= 1'b0;
    end else begin
      p_valid_q <= !start && tap_pass;
      p_g_q     <= !start && g_pass;
      s_valid_q <= !start && p_valid_q;
      s_g_q     <= !start && p_g_q;
    end
  end

  always_ff @(posedge clk) begin
    p_tap_q <= tap_index;
    s_tap_q <= p_tap_q;
  end

  always_ff @(posedge clk) begin
    if (s_g_q) begin
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < 2; c++) begin
          for (int part = 0; part < 2; part++) begin
            g_q[r][c][part] <= sat_gain(sum[r][c][part]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Turned tap set
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        if (s_valid_q && int'(s_tap_q) == k) begin
          for (int part = 0; part < 2; part++) begin
            turned[f][k][part] <= sat_acc(sum[f/2][f%2][part]);
          end
        end
      end
    end
  end

endmodule
