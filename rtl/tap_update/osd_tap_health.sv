// =============================================================================
// osd_tap_health.sv : singularity and divergence checks on the taps
// =============================================================================

module osd_tap_health (
    input logic clk,
    input logic rst,
    input logic tap_valid,
    input logic [osd_pkg::EPOCH_W-1:0] tap_epoch,
    input logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][osd_pkg::TAP_W-1:0] taps,
    input logic [15:0] singular_min,
    input logic [15:0] diverge_max,
    output logic chk_valid,
    output logic [osd_pkg::EPOCH_W-1:0] chk_epoch,
    output logic chk_singular,
    output logic chk_diverge,
    output logic chk_healthy,
    output logic signed [osd_pkg::NFILT-1:0][1:0][15:0] chk_dc
);

  import osd_pkg::*;
  import osd_tap_arith_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int NSTG = 9;
  localparam int DCP_W = TAP_W + 2;  // three taps, 1.0 = 2**13
  localparam int DC_W = TAP_W + 4;  // nine taps
  localparam int EQ_W = 24;  // squared tap, 1.0 = 2**18
  localparam int E2_W = EQ_W + 2;
  localparam int E3_W = EQ_W + 4;
  localparam int E4_W = EQ_W + 6;
  localparam int E5_W = EQ_W + 7;
  localparam int NE2 = 2 * NFILT * NTAPS / 4;
  localparam int NE3 = (NE2 + 3) / 4;
  localparam int DET_W = 34;  // determinant, 1.0 = 2**22
  localparam int FS_W = 34;
  localparam int F_W = 35;

  typedef logic signed [15:0] s16_t;
  typedef logic signed [11:0] s12_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [DCP_W-1:0] dcp_t;
  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [31:0] s32_t;
  typedef logic signed [DET_W-1:0] det_t;

  tap_t [NFILT-1:0][NTAPS-1:0][1:0] tap;

  assign tap = taps;

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  logic [NSTG:1]              valid_q;
  logic [NSTG:1][EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NSTG-1:1], tap_valid};
    end
  end

  always_ff @(posedge clk) begin
    epoch_q <= {epoch_q[NSTG-1:1], tap_epoch};
  end

  // ---------------------------------------------------------------------------
  // DC response per filter and squared taps
  // ---------------------------------------------------------------------------
  dcp_t [        NFILT-1:0][      1:0][2:0]           dcp_1;
  logic [        NFILT-1:0][NTAPS-1:0][1:0][EQ_W-1:0] sq_1;
  dc_t  [        NFILT-1:0][      1:0]                dc_2;
  logic [          NE2-1:0][ E2_W-1:0]                en_2;
  logic [          NE2-1:0][ E2_W-1:0]                en_sum2;
  logic [NFILT*NTAPS*2-1:0][ EQ_W-1:0]                sq_flat;

  assign sq_flat = sq_1;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < 3; i++) begin
          dcp_1[f][c][i] <= DCP_W'(tap[f][3*i][c]) + DCP_W'(tap[f][3*i+1][c])
                            + DCP_W'(tap[f][3*i+2][c]);
        end
        dc_2[f][c] <= DC_W'(dcp_1[f][c][0]) + DC_W'(dcp_1[f][c][1]) + DC_W'(dcp_1[f][c][2]);
      end
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          sq_1[f][k][c] <= EQ_W'(s12_t'(tap[f][k][c] >>> 4) * s12_t'(tap[f][k][c] >>> 4));
        end
      end
    end
    en_2 <= en_sum2;
  end

  always_comb begin
    for (int i = 0; i < NE2; i++) begin
      en_sum2[i] = (E2_W'(sq_flat[4*i]) + E2_W'(sq_flat[4*i+1]))
                   + (E2_W'(sq_flat[4*i+2]) + E2_W'(sq_flat[4*i+3]));
    end
  end

  // ---------------------------------------------------------------------------
  // DC response to 16 bits, 1.0 = 2**11
  // ---------------------------------------------------------------------------
  s16_t [NFILT-1:0][1:0]    d16;
  s16_t [NFILT-1:0][1:0]    d16_3;
  logic [NE3-1:0][E3_W-1:0] en_sum3;
  logic [NE3-1:0][E3_W-1:0] en_3;

  always_comb begin
    for (int f = 0; f < NFILT; f++) begin
      for (int c = 0; c < 2; c++) begin
        if (dc_2[f][c] > DC_W'(32767 <<< 2)) begin
          d16[f][c] = 16'sh7FFF;
        end else if (dc_2[f][c] < -DC_W'(32768 <<< 2)) begin
          d16[f][c] = -16'sh8000;
        end else begin
          d16[f][c] = s16_t'(dc_2[f][c] >>> 2);
        end
      end
    end
    for (int i = 0; i < NE3; i++) begin
      logic [3:0][E3_W-1:0] term;
      for (int h = 0; h < 4; h++) begin
        term[h] = (4 * i + h < NE2) ? E3_W'(en_2[4*i+h]) : '0;
      end
      en_sum3[i] = (term[0] + term[1]) + (term[2] + term[3]);
    end
  end

  always_ff @(posedge clk) begin
    d16_3 <= d16;
    en_3  <= en_sum3;
  end

  // ---------------------------------------------------------------------------
  // Determinant products and Frobenius terms
  // ---------------------------------------------------------------------------
  s32_t [      7:0]                 dp_4;
  logic [NFILT-1:0][     1:0][31:0] fq_4;
  logic [      1:0][E4_W-1:0]       en_4;
  s16_t [NFILT-1:0][     1:0]       d16_4;

  always_ff @(posedge clk) begin
    dp_4[0] <= mul16(d16_3[0][0], d16_3[3][0]);
    dp_4[1] <= mul16(d16_3[0][1], d16_3[3][1]);
    dp_4[2] <= mul16(d16_3[0][0], d16_3[3][1]);
    dp_4[3] <= mul16(d16_3[0][1], d16_3[3][0]);
    dp_4[4] <= mul16(d16_3[1][0], d16_3[2][0]);
    dp_4[5] <= mul16(d16_3[1][1], d16_3[2][1]);
    dp_4[6] <= mul16(d16_3[1][0], d16_3[2][1]);
    dp_4[7] <= mul16(d16_3[1][1], d16_3[2][0]);
    for (int f = 0; f < NFILT; f++) begin
      for (int c = 0; c < 2; c++) begin
        fq_4[f][c] <= mul16(d16_3[f][c], d16_3[f][c]);
      end
    end
    en_4[0] <= E4_W'(en_3[0]) + E4_W'(en_3[1]) + E4_W'(en_3[2]);
    en_4[1] <= E4_W'(en_3[3]) + E4_W'(en_3[NE3-1]);
    d16_4   <= d16_3;
  end

  // ---------------------------------------------------------------------------
  // Determinant, energy and Frobenius sums
  // ---------------------------------------------------------------------------
  det_t [      1:0]           det_5;
  logic [      1:0][FS_W-1:0] fs_5;
  logic [ E5_W-1:0]           en_5;
  s16_t [NFILT-1:0][     1:0] d16_5;

  always_ff @(posedge clk) begin
    det_5[0] <= (DET_W'(dp_4[0]) - DET_W'(dp_4[1])) - (DET_W'(dp_4[4]) - DET_W'(dp_4[5]));
    det_5[1] <= (DET_W'(dp_4[2]) + DET_W'(dp_4[3])) - (DET_W'(dp_4[6]) + DET_W'(dp_4[7]));
    fs_5[0]  <= (FS_W'(fq_4[0][0]) + FS_W'(fq_4[0][1])) + (FS_W'(fq_4[1][0]) + FS_W'(fq_4[1][1]));
    fs_5[1]  <= (FS_W'(fq_4[2][0]) + FS_W'(fq_4[2][1])) + (FS_W'(fq_4[3][0]) + FS_W'(fq_4[3][1]));
    en_5     <= E5_W'(en_4[0]) + E5_W'(en_4[1]);
    d16_5    <= d16_4;
  end

  // ---------------------------------------------------------------------------
  // Narrowing to 16 bits, 1.0 = 2**12, and the energy limit (U4.12)
  // ---------------------------------------------------------------------------
  s16_t [      1:0]      det16;
  logic [  F_W-1:0]      frob;
  logic [     15:0]      frob16;
  s16_t [      1:0]      det_6;
  logic [     15:0]      frob_6;
  logic                  diverge_6;
  s16_t [NFILT-1:0][1:0] d16_6;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (det_5[c] > DET_W'(32767 <<< 10)) begin
        det16[c] = 16'sh7FFF;
      end else if (det_5[c] < -DET_W'(32768 <<< 10)) begin
        det16[c] = -16'sh8000;
      end else begin
        det16[c] = s16_t'(det_5[c] >>> 10);
      end
    end
    frob = F_W'(fs_5[0]) + F_W'(fs_5[1]);
    if (frob > F_W'(65535 << 10)) begin
      frob16 = 16'hFFFF;
    end else begin
      frob16 = 16'(frob >> 10);
    end
  end

  always_ff @(posedge clk) begin
    det_6     <= det16;
    frob_6    <= frob16;
    diverge_6 <= en_5 > E5_W'({diverge_max, 6'b0});
    d16_6     <= d16_5;
  end

  // ---------------------------------------------------------------------------
  // 4 |det|^2 against singular_min * F^2 / 2**16
  // ---------------------------------------------------------------------------
  logic [      1:0][31:0] dsq_7;
  /* verilator lint_off UNUSEDSIGNAL */
  // the low half falls away in the 2**-16 scaling
  logic [     31:0]       fm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     15:0]       fm_7;
  logic [     15:0]       frob_7;
  logic                   diverge_7;
  s16_t [NFILT-1:0][ 1:0] d16_7;
  logic [     32:0]       dsq_8;
  logic [     31:0]       fq_8;
  logic                   diverge_8;
  s16_t [NFILT-1:0][ 1:0] d16_8;

  assign fm = frob_6 * singular_min;

  always_ff @(posedge clk) begin
    dsq_7[0]  <= mul16(det_6[0], det_6[0]);
    dsq_7[1]  <= mul16(det_6[1], det_6[1]);
    fm_7      <= fm[31:16];
    frob_7    <= frob_6;
    diverge_7 <= diverge_6;
    d16_7     <= d16_6;
    dsq_8     <= 33'(dsq_7[0]) + 33'(dsq_7[1]);
    fq_8      <= frob_7 * fm_7;
    diverge_8 <= diverge_7;
    d16_8     <= d16_7;
  end

  always_ff @(posedge clk) begin
    chk_singular <= {dsq_8, 2'b00} < 35'(fq_8);
    chk_healthy  <= (35'(dsq_8) >= 35'(fq_8)) && !diverge_8;
    chk_diverge  <= diverge_8;
    chk_dc       <= d16_8;
  end

  assign chk_valid = valid_q[NSTG];
  assign chk_epoch = epoch_q[NSTG];

endmodule
