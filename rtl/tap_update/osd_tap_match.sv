// =============================================================================
// osd_tap_match.sv : re-seed row order and phase from DC response
// =============================================================================

module osd_tap_match (
    input logic clk,
    input logic rst,
    input logic start,
    input logic abort,
    input logic signed [1:0][1:0][1:0][osd_pkg::JONES_W-1:0] jones_in,
    input logic signed [osd_pkg::NFILT-1:0][1:0][15:0] dc_healthy,
    input logic dc_valid,
    input logic signed [osd_pkg::NTAPS-1:0][1:0][osd_pkg::TAP_W-1:0] precomp,
    output logic busy,
    output logic done,
    output logic signed [1:0][1:0][1:0][osd_pkg::JONES_W-1:0] jones_out,
    output logic signed [1:0][15:0] precomp_dc
);

  import osd_pkg::*;
  import osd_tap_arith_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats and steps
  // ---------------------------------------------------------------------------
  localparam int C_W = 34;  // correlation, 1.0 = 2**25
  localparam int CW = 27;  // CORDIC master, 1.0 = 2**16
  localparam int SW = 18;  // CORDIC slave, 1.0 = 2**16
  localparam int KINV = 39797;  // 2**16 / prod sqrt(1 + 2**-2i), 12 iterations

  typedef enum logic [4:0] {
    ST_PROD    = 5'd1,
    ST_CORR    = 5'd2,
    ST_NARROW  = 5'd3,
    ST_MAG     = 5'd4,
    ST_SUM     = 5'd5,
    ST_ORDER   = 5'd6,
    ST_PHPROD  = 5'd7,
    ST_PHSUM   = 5'd8,
    ST_QUAD    = 5'd9,
    ST_CORDIC  = 5'd10,
    ST_ROTPROD = 5'd16,
    ST_ROTSUM  = 5'd17
  } step_e;

  typedef logic signed [15:0] s16_t;
  typedef logic signed [31:0] s32_t;
  typedef logic signed [32:0] s33_t;
  typedef logic signed [C_W-1:0] corr_t;
  typedef logic signed [TAP_W+1:0] p0p_t;
  typedef logic signed [TAP_W+3:0] p0s_t;
  typedef logic signed [CW-1:0] cw_t;
  typedef logic signed [SW-1:0] sw_t;

  // ---------------------------------------------------------------------------
  // Step counter
  // ---------------------------------------------------------------------------
  logic [4:0] step;

  always_ff @(posedge clk) begin
    if (rst || abort) begin
      busy <= 1'b0;
      done <= 1'b0;
      step <= '0;
    end else begin
      done <= busy && step == ST_ROTSUM;
      if (start && !busy) begin
        busy <= 1'b1;
        step <= ST_PROD;
      end else if (busy) begin
        if (step == ST_ROTSUM) begin
          busy <= 1'b0;
          step <= '0;
        end else begin
          step <= step + 5'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum of the pre-compensation taps, 1.0 = 2**12
  // ---------------------------------------------------------------------------
  s16_t [NTAPS-1:0][1:0] pre;
  p0p_t [      1:0][2:0] p0_part;
  p0s_t [      1:0]      p0_sum;
  s16_t [      1:0]      p0;

  assign pre = precomp;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 3; i++) begin
        p0_part[c][i] <= (TAP_W + 2)'(pre[3*i][c]) + (TAP_W + 2)'(pre[3*i+1][c])
                         + (TAP_W + 2)'(pre[3*i+2][c]);
      end
      p0_sum[c] <= (TAP_W + 4)'(p0_part[c][0]) + (TAP_W + 4)'(p0_part[c][1])
                   + (TAP_W + 4)'(p0_part[c][2]);
      if (p0_sum[c] > (TAP_W + 4)'(32767 <<< 1)) begin
        p0[c] <= 16'sh7FFF;
      end else if (p0_sum[c] < -(TAP_W + 4)'(32768 <<< 1)) begin
        p0[c] <= -16'sh8000;
      end else begin
        p0[c] <= s16_t'(p0_sum[c] >>> 1);
      end
    end
  end

  assign precomp_dc = p0;

  // ---------------------------------------------------------------------------
  // Held operands
  // ---------------------------------------------------------------------------
  s16_t [      1:0][1:0][1:0] jones_q;
  s16_t [NFILT-1:0][1:0]      dc_q;
  logic                       dc_valid_q;

  always_ff @(posedge clk) begin
    if (start && !busy) begin
      jones_q    <= jones_in;
      dc_q       <= dc_healthy;
      dc_valid_q <= dc_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Correlation c_ij of healthy row i with candidate row j
  // ---------------------------------------------------------------------------
  s32_t  [    1:0][1:0][1:0][ 3:0] cp;
  corr_t [    1:0][1:0][1:0]       corr;
  s16_t  [    1:0][1:0][1:0]       c16;
  s16_t  [    1:0][1:0][1:0]       c16_n;
  logic  [    1:0][1:0][1:0][31:0] csq;
  logic  [C_W-1:0]                 keep;
  logic  [C_W-1:0]                 exchange;
  logic                            swap;
  s16_t  [    1:0][1:0]            w;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int c = 0; c < 2; c++) begin
          if (corr[i][j][c] > C_W'(32767 <<< 13)) begin
            c16_n[i][j][c] = 16'sh7FFF;
          end else if (corr[i][j][c] < -C_W'(32768 <<< 13)) begin
            c16_n[i][j][c] = -16'sh8000;
          end else begin
            c16_n[i][j][c] = s16_t'(corr[i][j][c] >>> 13);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    case (step)
      ST_PROD: begin
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < 2; j++) begin
            for (int b = 0; b < 2; b++) begin
              cp[i][j][b][0] <= mul16(dc_q[2*i+b][0], jones_q[j][b][0]);
              cp[i][j][b][1] <= mul16(dc_q[2*i+b][1], jones_q[j][b][1]);
              cp[i][j][b][2] <= mul16(dc_q[2*i+b][1], jones_q[j][b][0]);
              cp[i][j][b][3] <= mul16(dc_q[2*i+b][0], jones_q[j][b][1]);
            end
          end
        end
      end
      ST_CORR: begin
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < 2; j++) begin
            corr[i][j][0] <= (C_W'(cp[i][j][0][0]) + C_W'(cp[i][j][0][1]))
                             + (C_W'(cp[i][j][1][0]) + C_W'(cp[i][j][1][1]));
            corr[i][j][1] <= (C_W'(cp[i][j][0][2]) - C_W'(cp[i][j][0][3]))
                             + (C_W'(cp[i][j][1][2]) - C_W'(cp[i][j][1][3]));
          end
        end
      end
      ST_NARROW: begin
        c16 <= c16_n;
      end
      ST_MAG: begin
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < 2; j++) begin
            for (int c = 0; c < 2; c++) begin
              csq[i][j][c] <= mul16(c16[i][j][c], c16[i][j][c]);
            end
          end
        end
      end
      ST_SUM: begin
        keep  <= (C_W'(csq[0][0][0]) + C_W'(csq[0][0][1])) + (C_W'(csq[1][1][0]) + C_W'(csq[1][1][1]));
        exchange <= (C_W'(csq[0][1][0]) + C_W'(csq[0][1][1])) + (C_W'(csq[1][0][0]) + C_W'(csq[1][0][1]));
      end
      ST_ORDER: begin
        swap <= exchange > keep;
        for (int i = 0; i < 2; i++) begin
          w[i] <= (exchange > keep) ? c16[i][1-i] : c16[i][i];
        end
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Phase of each matched row against the precomp DC phase
  // ---------------------------------------------------------------------------
  s32_t [1:0][3:0] wp;
  s33_t [1:0][1:0] z;
  cw_t  [1:0]      cx;
  cw_t  [1:0]      cy;
  sw_t  [1:0]      su;
  sw_t  [1:0]      sv;
  cw_t  [1:0]      cx_n;
  cw_t  [1:0]      cy_n;
  sw_t  [1:0]      su_n;
  sw_t  [1:0]      sv_n;
  logic [5:0]      pair_q;

  // One-hot index of the iteration pair, registered so that no decode of the
  // step counter sits ahead of the shifters.
  always_ff @(posedge clk) begin
    if (rst || step == ST_QUAD) begin
      pair_q <= 6'b000001;
    end else begin
      pair_q <= {pair_q[4:0], 1'b0};
    end
  end

  // v >>> 2j, or v >>> (2j + 1) with odd set, for the one-hot pair j
  function automatic cw_t shift_pair(cw_t value, logic [5:0] pair, logic odd);
    cw_t result;
    result = '0;
    for (int j = 0; j < 6; j++) begin
      if (pair[j]) begin
        result = result | (value >>> (2 * j + int'(odd)));
      end
    end
    return result;
  endfunction

  // Quadrant fold, then two iterations per cycle. The slave vector repeats the
  // master's rotations, so it ends at exp(-j angle) without an angle table.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      cw_t x0;
      cw_t y0;
      cw_t x1;
      cw_t y1;
      sw_t u1;
      sw_t v1;
      x0 = cw_t'(z[i][0] >>> 8);
      y0 = cw_t'(z[i][1] >>> 8);
      x1 = cx[i];
      y1 = cy[i];
      u1 = su[i];
      v1 = sv[i];
      if (step == ST_QUAD) begin
        if (x0 >= 0) begin
          cx_n[i] = x0;
          cy_n[i] = y0;
          su_n[i] = sw_t'(KINV);
          sv_n[i] = '0;
        end else if (y0 >= 0) begin
          cx_n[i] = y0;
          cy_n[i] = -x0;
          su_n[i] = '0;
          sv_n[i] = -sw_t'(KINV);
        end else begin
          cx_n[i] = -y0;
          cy_n[i] = x0;
          su_n[i] = '0;
          sv_n[i] = sw_t'(KINV);
        end
      end else begin
        if (cy[i] >= 0) begin
          x1 = cx[i] + shift_pair(cy[i], pair_q, 1'b0);
          y1 = cy[i] - shift_pair(cx[i], pair_q, 1'b0);
          u1 = su[i] + sw_t'(shift_pair(cw_t'(sv[i]), pair_q, 1'b0));
          v1 = sv[i] - sw_t'(shift_pair(cw_t'(su[i]), pair_q, 1'b0));
        end else begin
          x1 = cx[i] - shift_pair(cy[i], pair_q, 1'b0);
          y1 = cy[i] + shift_pair(cx[i], pair_q, 1'b0);
          u1 = su[i] - sw_t'(shift_pair(cw_t'(sv[i]), pair_q, 1'b0));
          v1 = sv[i] + sw_t'(shift_pair(cw_t'(su[i]), pair_q, 1'b0));
        end
        if (y1 >= 0) begin
          cx_n[i] = x1 + shift_pair(y1, pair_q, 1'b1);
          cy_n[i] = y1 - shift_pair(x1, pair_q, 1'b1);
          su_n[i] = u1 + sw_t'(shift_pair(cw_t'(v1), pair_q, 1'b1));
          sv_n[i] = v1 - sw_t'(shift_pair(cw_t'(u1), pair_q, 1'b1));
        end else begin
          cx_n[i] = x1 - shift_pair(y1, pair_q, 1'b1);
          cy_n[i] = y1 + shift_pair(x1, pair_q, 1'b1);
          su_n[i] = u1 - sw_t'(shift_pair(cw_t'(v1), pair_q, 1'b1));
          sv_n[i] = v1 + sw_t'(shift_pair(cw_t'(u1), pair_q, 1'b1));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step == ST_PHPROD) begin
      for (int i = 0; i < 2; i++) begin
        wp[i][0] <= mul16(w[i][0], p0[0]);
        wp[i][1] <= mul16(w[i][1], p0[1]);
        wp[i][2] <= mul16(w[i][1], p0[0]);
        wp[i][3] <= mul16(w[i][0], p0[1]);
      end
    end
    if (step == ST_PHSUM) begin
      for (int i = 0; i < 2; i++) begin
        z[i][0] <= 33'(wp[i][0]) + 33'(wp[i][1]);
        z[i][1] <= 33'(wp[i][2]) - 33'(wp[i][3]);
      end
    end
    if (step >= ST_QUAD && step < ST_ROTPROD) begin
      cx <= cx_n;
      cy <= cy_n;
      su <= su_n;
      sv <= sv_n;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotate the selected rows by exp(j angle) = conj(slave)
  // ---------------------------------------------------------------------------
  s16_t [1:0][1:0]      unit;
  s32_t [1:0][1:0][3:0] rp;
  s16_t [1:0][1:0][1:0] rot;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      unit[i][0] = s16_t'(su[i] >>> 2);
      unit[i][1] = s16_t'(-(sv[i] >>> 2));
    end
    for (int i = 0; i < 2; i++) begin
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < 2; c++) begin
          logic signed [32:0] sum;
          if (c == 0) begin
            sum = 33'(rp[i][b][0]) - 33'(rp[i][b][1]);
          end else begin
            sum = 33'(rp[i][b][2]) + 33'(rp[i][b][3]);
          end
          if (sum > 33'(32767 <<< 14)) begin
            rot[i][b][c] = 16'sh7FFF;
          end else if (sum < -33'(32768 <<< 14)) begin
            rot[i][b][c] = -16'sh8000;
          end else begin
            rot[i][b][c] = s16_t'(sum >>> 14);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step == ST_ROTPROD) begin
      for (int i = 0; i < 2; i++) begin
        for (int b = 0; b < 2; b++) begin
          rp[i][b][0] <= mul16(unit[i][0], jones_q[i^int'(swap)][b][0]);
          rp[i][b][1] <= mul16(unit[i][1], jones_q[i^int'(swap)][b][1]);
          rp[i][b][2] <= mul16(unit[i][0], jones_q[i^int'(swap)][b][1]);
          rp[i][b][3] <= mul16(unit[i][1], jones_q[i^int'(swap)][b][0]);
        end
      end
    end
    if (step == ST_ROTSUM) begin
      jones_out <= dc_valid_q ? rot : jones_q;
    end
  end

endmodule
