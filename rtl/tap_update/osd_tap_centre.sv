// =============================================================================
// osd_tap_centre.sv : energy centre of each butterfly path
// =============================================================================

module osd_tap_centre (
    input  logic                                                                          clk,
    input  logic signed [osd_pkg::NFILT-1:0][osd_pkg::NTAPS-1:0][1:0][osd_pkg::TAP_W-1:0] taps,
    output logic signed [osd_pkg::NFILT-1:0][               2:0]                          offset
);

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // The offset leaves after NSTG cycles, in step with the health checks.
  localparam int NSTG = 9;
  localparam int SQ_W = 22;  // squared part of a tap cut to 12 bits
  localparam int E_W = SQ_W + 1;  // tap energy
  localparam int DF_W = E_W + 1;  // energy difference across the centre
  localparam int MP_W = DF_W + 3;  // partial first moment
  localparam int M_W = MP_W + 1;  // first moment about tap 4
  localparam int EP_W = E_W + 2;  // partial energy
  localparam int ES_W = E_W + 4;  // path energy
  localparam int CMP_W = M_W + 2;
  localparam int CENTRE = (NTAPS - 1) / 2;

  // the moment weights below are written out for nine taps
  if (NTAPS != 9) begin : g_taps_check
    $error("osd_tap_centre: written for nine taps");
  end

  typedef logic signed [11:0] s12_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic [SQ_W-1:0] sq_t;
  typedef logic [E_W-1:0] e_t;
  typedef logic signed [DF_W-1:0] df_t;
  typedef logic signed [MP_W-1:0] mp_t;
  typedef logic signed [M_W-1:0] m_t;
  typedef logic [EP_W-1:0] ep_t;
  typedef logic [ES_W-1:0] es_t;
  typedef logic signed [CMP_W-1:0] cmp_t;
  typedef logic signed [2:0] off_t;

  tap_t [NFILT-1:0][NTAPS-1:0][1:0] tap;

  assign tap = taps;

  // ---------------------------------------------------------------------------
  // Squared taps, then tap energies and differences about the centre
  // ---------------------------------------------------------------------------
  sq_t [NFILT-1:0][NTAPS-1:0][1:0] sq_1;
  e_t  [NFILT-1:0][NTAPS-1:0]      e_2;
  df_t [NFILT-1:0][ CENTRE:1]      df_2;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          sq_1[f][k][c] <= SQ_W'(s12_t'(tap[f][k][c] >>> 4) * s12_t'(tap[f][k][c] >>> 4));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      e_t [NTAPS-1:0] energy;
      for (int k = 0; k < NTAPS; k++) begin
        energy[k] = E_W'(sq_1[f][k][0]) + E_W'(sq_1[f][k][1]);
      end
      e_2[f] <= energy;
      for (int j = 1; j <= CENTRE; j++) begin
        df_2[f][j] <= DF_W'(energy[CENTRE+j]) - DF_W'(energy[CENTRE-j]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partial sums of energy and first moment
  // ---------------------------------------------------------------------------
  mp_t [NFILT-1:0][1:0] mp_3;
  ep_t [NFILT-1:0][2:0] ep_3;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      mp_3[f][0] <= MP_W'(df_2[f][1]) + (MP_W'(df_2[f][2]) <<< 1);
      mp_3[f][1] <= (MP_W'(df_2[f][3]) + (MP_W'(df_2[f][3]) <<< 1)) + (MP_W'(df_2[f][4]) <<< 2);
      ep_3[f][0] <= (EP_W'(e_2[f][0]) + EP_W'(e_2[f][1])) + (EP_W'(e_2[f][2]) + EP_W'(e_2[f][3]));
      ep_3[f][1] <= (EP_W'(e_2[f][4]) + EP_W'(e_2[f][5])) + (EP_W'(e_2[f][6]) + EP_W'(e_2[f][7]));
      ep_3[f][2] <= EP_W'(e_2[f][8]);
    end
  end

  m_t  [NFILT-1:0] m_4;
  es_t [NFILT-1:0] es_4;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      m_4[f]  <= M_W'(mp_3[f][0]) + M_W'(mp_3[f][1]);
      es_4[f] <= (ES_W'(ep_3[f][0]) + ES_W'(ep_3[f][1])) + ES_W'(ep_3[f][2]);
    end
  end

  // ---------------------------------------------------------------------------
  // Offset, the moment over the energy rounded to -2 .. +2 taps
  // ---------------------------------------------------------------------------
  off_t [NFILT-1:0] off_5;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NFILT; f++) begin
      cmp_t twice;
      cmp_t one;
      cmp_t three;
      twice = CMP_W'(m_4[f]) <<< 1;
      one   = CMP_W'(es_4[f]);
      three = CMP_W'(es_4[f]) + (CMP_W'(es_4[f]) <<< 1);
      // an empty path has no centre and is not moved
      if (es_4[f] == '0) begin
        off_5[f] <= 3'sd0;
      end else if (twice >= three) begin
        off_5[f] <= 3'sd2;
      end else if (twice >= one) begin
        off_5[f] <= 3'sd1;
      end else if (twice <= -three) begin
        off_5[f] <= -3'sd2;
      end else if (twice <= -one) begin
        off_5[f] <= -3'sd1;
      end else begin
        off_5[f] <= 3'sd0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Padding to the check latency
  // ---------------------------------------------------------------------------
  off_t [NSTG:6][NFILT-1:0] off_pad;

  always_ff @(posedge clk) begin
    off_pad[6] <= off_5;
    for (int s = 7; s <= NSTG; s++) begin
      off_pad[s] <= off_pad[s-1];
    end
  end

  assign offset = off_pad[NSTG];

endmodule
