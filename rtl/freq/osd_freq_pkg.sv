// =============================================================================
// osd_freq_pkg.sv : frequency search parameters and twiddle tables
// =============================================================================

package osd_freq_pkg;

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Search parameters
  // ---------------------------------------------------------------------------
  localparam int FRQ_NLAG = 8;
  localparam int FRQ_LAG[FRQ_NLAG] = '{1, 4, 7, 10, 12, 14, 15, 16};
  localparam real FRQ_WEIGHT[FRQ_NLAG] = '{1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0};
  localparam int FRQ_GC = 64;  // coarse grid, steps per turn of g
  localparam int FRQ_IC = 20;  // coarse candidates -FRQ_IC to FRQ_IC
  localparam int FRQ_GF = 512;  // fine grid
  localparam int FRQ_JF = 4;  // fine candidates -FRQ_JF to FRQ_JF

  // ---------------------------------------------------------------------------
  // Derived sizes and formats
  // ---------------------------------------------------------------------------
  localparam int FRQ_NC = 2 * FRQ_IC + 1;
  localparam int FRQ_NF = 2 * FRQ_JF + 1;
  localparam int FRQ_QUARTER = FRQ_GC / 4;
  localparam int FRQ_IDX_W = $clog2(FRQ_NC);
  localparam int FRQ_LAG_W = $clog2(FRQ_NLAG);

  localparam int FRQ_ACC_W = 32;  // lag sums over the window
  localparam int FRQ_R_W = 16;  // normalized lag sums, within +/-2^14
  localparam int FRQ_R_TOP = 13;  // top magnitude bit after normalization
  localparam int FRQ_TW_W = 14;  // twiddle, signed, 1.0 = 2^FRQ_TW_FRAC
  localparam int FRQ_TW_FRAC = 12;
  localparam int FRQ_Q_SH = 10;  // product truncation, leaves 2 fraction bits
  localparam int FRQ_Q_W = 18;  // truncated product
  localparam int FRQ_J_W = 21;  // periodogram value
  localparam int FRQ_PROD_W = FRQ_R_W + FRQ_TW_W;
  localparam int FRQ_NPOL = 2;
  localparam int FRQ_POW_W = 16;  // normalized z^2 and z^4
  localparam int FRQ_LAG_SH = 12;  // lag product scaling
  localparam int FRQ_LANE_W = 2 * FRQ_POW_W - FRQ_LAG_SH + 2;  // lag term of one lane
  localparam int FRQ_MUL_W = 16;
  localparam int FRQ_NCO_TABLE_W = 10;  // phase bits used by the NCO table

  // Coarse positions i >= 0 are scanned FRQ_SLOTS at a time over FRQ_GROUPS
  // cycles. Slot s takes position s + FRQ_SLOTS * g in group g.
  localparam int FRQ_SLOTS = 11;
  localparam int FRQ_GROUPS = (FRQ_IC + FRQ_SLOTS) / FRQ_SLOTS;

  // Pipeline stages from the lag sums to the fine periodogram registers.
  localparam int FRQ_COARSE_STAGES = 5 + FRQ_GROUPS;
  localparam int FRQ_FINE_STAGES = 3;

  typedef logic [FRQ_LAG_W-1:0] osd_frq_lag_t;
  typedef logic signed [FRQ_TW_W-1:0] osd_frq_tw_t;
  typedef logic signed [FREQ_W-1:0] osd_frq_est_t;

  localparam real FRQ_PI = 3.14159265358979323846;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // The operands are sign-extended by hand. With signed typed operands some
  // products came out unsigned in Verilator 5.052.
  function automatic logic signed [2*FRQ_MUL_W-1:0] frq_mul(input logic [FRQ_MUL_W-1:0] left,
                                                            input logic [FRQ_MUL_W-1:0] right);
    logic signed [2*FRQ_MUL_W-1:0] left_wide;
    logic signed [2*FRQ_MUL_W-1:0] right_wide;
    left_wide  = {{FRQ_MUL_W{left[FRQ_MUL_W-1]}}, left};
    right_wide = {{FRQ_MUL_W{right[FRQ_MUL_W-1]}}, right};
    return left_wide * right_wide;
  endfunction

  function automatic logic [FRQ_MUL_W-1:0] frq_sym_wide(input logic [SYM_W-1:0] value);
    return {{(FRQ_MUL_W - SYM_W) {value[SYM_W-1]}}, value};
  endfunction

  function automatic logic [FRQ_MUL_W-1:0] frq_tw_wide(input logic [FRQ_TW_W-1:0] value);
    return {{(FRQ_MUL_W - FRQ_TW_W) {value[FRQ_TW_W-1]}}, value};
  endfunction

  // ---------------------------------------------------------------------------
  // Longest lag and largest weight
  // ---------------------------------------------------------------------------
  function automatic int frq_hist();
    int longest;
    longest = 1;
    for (int k = 0; k < FRQ_NLAG; k++) begin
      if (FRQ_LAG[k] > longest) begin
        longest = FRQ_LAG[k];
      end
    end
    return longest;
  endfunction

  localparam int FRQ_HIST = frq_hist();

  function automatic real frq_weight(input osd_frq_lag_t k);
    real largest;
    largest = 0.0;
    for (int n = 0; n < FRQ_NLAG; n++) begin
      if (FRQ_WEIGHT[n] > largest) begin
        largest = FRQ_WEIGHT[n];
      end
    end
    return FRQ_WEIGHT[k] / largest;
  endfunction

  // ---------------------------------------------------------------------------
  // Twiddles, rounded to nearest with ties away from zero
  // ---------------------------------------------------------------------------
  function automatic osd_frq_tw_t frq_cos(input real weight, input real turns);
    return osd_frq_tw_t'(int'(real'(1 << FRQ_TW_FRAC) * weight * $cos(2.0 * FRQ_PI * turns)));
  endfunction

  function automatic osd_frq_tw_t frq_sin(input real weight, input real turns);
    return osd_frq_tw_t'(int'(real'(1 << FRQ_TW_FRAC) * weight * $sin(2.0 * FRQ_PI * turns)));
  endfunction

  // coarse phase index of candidate i at lag k, (i m_k) mod G_C
  function automatic int frq_phase(input int i, input osd_frq_lag_t k);
    int a;
    a = (i * FRQ_LAG[k]) % FRQ_GC;
    return (a < 0) ? a + FRQ_GC : a;
  endfunction

  // Coarse twiddles reuse the products with round(2^12 w_k cos(2 pi n / G_C))
  // for n = 0 to G_C / 4. A phase index maps to one of them and a sign.
  function automatic int frq_quarter_index(input int a);
    return ((a / FRQ_QUARTER) % 2 == 0) ? a % FRQ_QUARTER : FRQ_QUARTER - a % FRQ_QUARTER;
  endfunction

  function automatic bit frq_quarter_negative(input int a);
    return (a / FRQ_QUARTER == 1) || (a / FRQ_QUARTER == 2);
  endfunction

  function automatic int frq_sin_phase(input int a);
    return (a + 3 * FRQ_QUARTER) % FRQ_GC;
  endfunction

  function automatic int frq_twiddle_phase(input int i, input osd_frq_lag_t k, input bit sin_part);
    return sin_part ? frq_sin_phase(frq_phase(i, k)) : frq_phase(i, k);
  endfunction

  function automatic osd_frq_tw_t frq_coarse_mag(input osd_frq_lag_t k, input int n);
    return frq_cos(frq_weight(k), real'(n) / real'(FRQ_GC));
  endfunction

  // fine twiddles for j = 0 to FRQ_JF, negative j by symmetry
  function automatic osd_frq_tw_t frq_fine_cos(input int j, input osd_frq_lag_t k);
    return frq_cos(frq_weight(k), real'(j * FRQ_LAG[k]) / real'(FRQ_GF));
  endfunction

  function automatic osd_frq_tw_t frq_fine_sin(input int j, input osd_frq_lag_t k);
    return frq_sin(frq_weight(k), real'(j * FRQ_LAG[k]) / real'(FRQ_GF));
  endfunction

  // ---------------------------------------------------------------------------
  // Constant tables
  // ---------------------------------------------------------------------------
  localparam int FRQ_MAG_IDX_W = $clog2(FRQ_QUARTER + 1);

  typedef logic [FRQ_NLAG-1:0][FRQ_QUARTER:0][FRQ_TW_W-1:0] osd_frq_mag_tab_t;
  typedef logic [FRQ_IC:0][FRQ_NLAG-1:0][FRQ_MAG_IDX_W-1:0] osd_frq_idx_tab_t;
  typedef logic [FRQ_IC:0][FRQ_NLAG-1:0] osd_frq_neg_tab_t;
  typedef logic [FRQ_NC-1:0][FRQ_NLAG-1:0][FRQ_MAG_IDX_W-1:0] osd_frq_derot_idx_tab_t;
  typedef logic [FRQ_NC-1:0][FRQ_NLAG-1:0] osd_frq_derot_neg_tab_t;
  typedef logic [FRQ_JF:0][FRQ_NLAG-1:0][FRQ_TW_W-1:0] osd_frq_fine_tab_t;
  typedef logic [FRQ_NC-1:0][FRQ_NF-1:0][FREQ_W-1:0] osd_frq_est_tab_t;

  // weighted coarse twiddle magnitudes, lag k and n = 0 to G_C / 4
  function automatic osd_frq_mag_tab_t frq_mag_table();
    osd_frq_mag_tab_t table_value;
    for (int k = 0; k < FRQ_NLAG; k++) begin
      for (int n = 0; n <= FRQ_QUARTER; n++) begin
        table_value[k][n] = frq_coarse_mag(osd_frq_lag_t'(k), n);
      end
    end
    return table_value;
  endfunction

  // magnitude index and sign of the cos (sin_part = 0) or sin twiddle of
  // candidate i >= 0 at lag k
  function automatic osd_frq_idx_tab_t frq_index_table(input bit sin_part);
    osd_frq_idx_tab_t table_value;
    int a;
    for (int i = 0; i <= FRQ_IC; i++) begin
      for (int k = 0; k < FRQ_NLAG; k++) begin
        a = frq_twiddle_phase(i, osd_frq_lag_t'(k), sin_part);
        table_value[i][k] = FRQ_MAG_IDX_W'(frq_quarter_index(a));
      end
    end
    return table_value;
  endfunction

  function automatic osd_frq_neg_tab_t frq_negative_table(input bit sin_part);
    osd_frq_neg_tab_t table_value;
    int a;
    for (int i = 0; i <= FRQ_IC; i++) begin
      for (int k = 0; k < FRQ_NLAG; k++) begin
        a = frq_twiddle_phase(i, osd_frq_lag_t'(k), sin_part);
        table_value[i][k] = frq_quarter_negative(a);
      end
    end
    return table_value;
  endfunction

  // Derotation by the coarse peak reuses the coarse products, which holds
  // only while every weight is the same. Magnitude index and sign of the cos
  // (sin_part = 0) or sin twiddle of coarse position p = i + FRQ_IC at lag k.
  function automatic osd_frq_derot_idx_tab_t frq_derot_index_table(input bit sin_part);
    osd_frq_derot_idx_tab_t table_value;
    int a;
    for (int p = 0; p < FRQ_NC; p++) begin
      for (int k = 0; k < FRQ_NLAG; k++) begin
        a = frq_twiddle_phase(p - FRQ_IC, osd_frq_lag_t'(k), sin_part);
        table_value[p][k] = FRQ_MAG_IDX_W'(frq_quarter_index(a));
      end
    end
    return table_value;
  endfunction

  function automatic osd_frq_derot_neg_tab_t frq_derot_negative_table(input bit sin_part);
    osd_frq_derot_neg_tab_t table_value;
    int a;
    for (int p = 0; p < FRQ_NC; p++) begin
      for (int k = 0; k < FRQ_NLAG; k++) begin
        a = frq_twiddle_phase(p - FRQ_IC, osd_frq_lag_t'(k), sin_part);
        table_value[p][k] = frq_quarter_negative(a);
      end
    end
    return table_value;
  endfunction

  function automatic bit frq_uniform_weights();
    for (int k = 1; k < FRQ_NLAG; k++) begin
      if (FRQ_WEIGHT[k] != FRQ_WEIGHT[0]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // weighted fine twiddles, j = 0 to FRQ_JF
  function automatic osd_frq_fine_tab_t frq_fine_table(input bit sin_part);
    osd_frq_fine_tab_t table_value;
    for (int j = 0; j <= FRQ_JF; j++) begin
      for (int k = 0; k < FRQ_NLAG; k++) begin
        table_value[j][k] = sin_part ? frq_fine_sin(j, osd_frq_lag_t'(k)) :
            frq_fine_cos(j, osd_frq_lag_t'(k));
      end
    end
    return table_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Estimate of a grid point, FREQ code of g / 4, saturated to the format
  // ---------------------------------------------------------------------------
  function automatic osd_frq_est_t frq_estimate(input int i, input int j);
    real g;
    int  code;
    g = real'(i) / real'(FRQ_GC) + real'(j) / real'(FRQ_GF);
    code = int'(g * real'(1 << (FREQ_FRAC - 2)));
    if (code > (1 << (FREQ_W - 1)) - 1) begin
      code = (1 << (FREQ_W - 1)) - 1;
    end else if (code < -(1 << (FREQ_W - 1))) begin
      code = -(1 << (FREQ_W - 1));
    end
    return osd_frq_est_t'(code);
  endfunction

  // estimates of coarse position p and fine position q = j + FRQ_JF
  function automatic osd_frq_est_tab_t frq_estimate_table();
    osd_frq_est_tab_t table_value;
    for (int p = 0; p < FRQ_NC; p++) begin
      for (int q = 0; q < FRQ_NF; q++) begin
        table_value[p][q] = frq_estimate(p - FRQ_IC, q - FRQ_JF);
      end
    end
    return table_value;
  endfunction

endpackage
