// =============================================================================
// osd_model.h : reference model declarations
// =============================================================================

#ifndef OSD_MODEL_H
#define OSD_MODEL_H

#include <complex.h>
#include <stdint.h>

typedef double complex osd_cplx;

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define OSD_CLOCK_HZ       400.0e6
#define OSD_PRE_CYCLES     32
#define OSD_PILOT_PERIOD   64
#define OSD_QAM_CFG_RESET  0x000F0899u
#define OSD_ERR_TRAIL      26       // cycles from an equalizer output to its error at the tap update
#define OSD_CMA_SCALE_FROM 14       // first preamble window cycle of the 3/4 CMA step, cma_pre_scale 1
#define OSD_NTAPS          9
#define OSD_ROLLOFF        0.5
#define OSD_NOMINAL_RMS    16.0     // ADC LSB per lane at power 0 dB, signal only
#define OSD_DEFAULT_FLOOR  1.0      // ADC LSB per lane
#define OSD_WAVE_PAD       256      // samples of tail kept either side of a burst
#define OSD_LAMBDA_M       1550.0e-9
#define OSD_LIGHT_M_S      299792458.0
#define OSD_ROT_PI         25736    // pi, Q2.13
#define OSD_ROT_SIXTH      10923    // 1/6, U0.16

enum { OSD_MODE_NORMAL = 0, OSD_MODE_LINE = 1, OSD_MODE_POINT = 2 };

enum {
  OSD_TRUE_FREQ   = 0,
  OSD_TRUE_GAIN   = 1,
  OSD_TRUE_TAU    = 2,
  OSD_TRUE_S1     = 3,
  OSD_TRUE_S2     = 4,
  OSD_TRUE_S3     = 5,
  OSD_TRUE_PDL    = 6,
  OSD_TRUE_DGD    = 7,
  OSD_TRUE_START  = 8,
  OSD_TRUE_PSP1   = 9,
  OSD_TRUE_PSP2   = 10,
  OSD_TRUE_PSP3   = 11
};

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
typedef struct {
  uint64_t s[4];
} osd_rng_t;

uint64_t osd_splitmix(uint64_t *state);
uint64_t osd_hash(uint64_t a, uint64_t b);
void     osd_rng_seed(osd_rng_t *rng, uint64_t seed);
uint64_t osd_rng_next(osd_rng_t *rng);
double   osd_rng_uniform(osd_rng_t *rng);
double   osd_rng_gauss(osd_rng_t *rng);
double   osd_hash_gauss(uint64_t key_a, uint64_t key_b);

// -----------------------------------------------------------------------------
// FFT and small linear algebra
// -----------------------------------------------------------------------------
void osd_fft(osd_cplx *data, int n, int inverse);
int  osd_next_pow2(int n);
void osd_eigen_sym3(const double a[3][3], double values[3], double vectors[3][3]);
int  osd_solve_cplx(int n, osd_cplx *a, osd_cplx *b);

// -----------------------------------------------------------------------------
// Sequences and symbols
// -----------------------------------------------------------------------------
#define OSD_SEED_PRE_X 0x7B3Du
#define OSD_SEED_PRE_Y 0x1C6Au
#define OSD_SEED_PIL_X 0x5E21u
#define OSD_SEED_PIL_Y 0x33F4u

int      osd_lfsr_step(uint32_t *state);
void     osd_lfsr_pairs(uint32_t seed, int count, uint8_t *bits);
osd_cplx osd_qpsk(int b0, int b1);
osd_cplx osd_qam16(int bits);
osd_cplx osd_qam16_decide(osd_cplx z, int *bits);
double   osd_rrc_amplitude(double f_sym);

// -----------------------------------------------------------------------------
// Burst and channel
// -----------------------------------------------------------------------------
typedef struct {
  // parameters of osd_model_add_burst
  int       p;
  int64_t   start_sample;
  double    frac;
  int       length;
  int       fmt;
  double    esn0_db;
  double    power_db;
  double    freq_hz;
  double    linewidth_hz;
  double    dgd_sym;
  double    pdl_db;
  double    cd_ps_nm;
  uint32_t  burst_seed;
  uint64_t  channel_key;
  double    floor_rms;
  double    skew[4];

  // options
  int       jones_set;
  osd_cplx  jones_a;
  osd_cplx  jones_b;
  int       psp_set;
  double    psp[3];
  int       mode;
  int       trunc_symbols;
  int       step_symbol;
  double    step_db;
  double    rot_rad_s;

  // symbols
  int       ready;
  int       nsym;
  int       nsym_pre;
  int       nsym_tx;
  uint8_t  *bits[2];
  osd_cplx  jones[2][2];
  osd_cplx  pdl[2][2];
  osd_cplx  psp_basis[2][2];
  double    rot_axis[3];
  double    phase0;
  double    normal[3];

  // waveform, lanes XI XQ YI YQ in ADC LSB from wave_begin
  int64_t   wave_begin;
  int       wave_len;
  double   *wave[4];

  int       lock_known;
  int       lock;
} osd_burst_t;

void     osd_burst_setup(osd_burst_t *b);
void     osd_burst_make_symbols(osd_burst_t *b);
void     osd_burst_generate(osd_burst_t *b);
void     osd_burst_free_wave(osd_burst_t *b);
void     osd_burst_free(osd_burst_t *b);
osd_cplx osd_burst_symbol(const osd_burst_t *b, int pol, int n);
int      osd_burst_payload_bit(const osd_burst_t *b, int pol, int n, int bit);
double   osd_burst_true(const osd_burst_t *b, int what);
double   osd_symbol_rate(int p);
void     osd_random_su2(osd_rng_t *rng, osd_cplx m[2][2]);
void     osd_stokes_of(osd_cplx x, osd_cplx y, double s[3]);

double   osd_floor_sample(uint32_t seed, int64_t sample, int lane, double rms);
int      osd_adc_quantize(double v);
void     osd_render_adc(const osd_burst_t *const *bursts, int count, uint32_t seed,
                        double floor_rms, int64_t first, int len, int8_t *lanes[4]);
void     osd_render_analog(const osd_burst_t *const *bursts, int count, uint32_t seed,
                           double floor_rms, int64_t first, int len, double *lanes[4]);

// pre-compensation taps
void     osd_precomp_fit(int p, double cd_ps_nm, double advance_sym, osd_cplx taps[OSD_NTAPS]);
void     osd_precomp_taps(int p, double cd_ps_nm, osd_cplx taps[OSD_NTAPS]);
int      osd_precomp_code(int p, double cd_ps_nm, int k, int part);
void     osd_precomp_codes(int p, double cd_ps_nm, int codes[OSD_NTAPS][2]);

// -----------------------------------------------------------------------------
// Double-precision receiver
// -----------------------------------------------------------------------------
#define OSD_FRQ_MAX_LAGS   8
#define OSD_FRQ_LAG_LIMIT  16
#define OSD_FRQ_CYCLES     16       // window cycles with per-cycle lag sums kept

// periodogram frequency search of the frequency unit
typedef struct {
  int    count;                      // K
  int    lag[OSD_FRQ_MAX_LAGS];      // m_k
  double weight[OSD_FRQ_MAX_LAGS];   // w_k
  int    coarse_div;                 // G_C
  int    coarse_half;                // I_C
  int    fine_div;                   // G_F
  int    fine_half;                  // J_F
  int    first_cycle;                // T_FRQ_FIRST
  int    last_cycle;                 // T_FRQ_LAST
  int    nco_valid;                  // T_NCO_VALID
} osd_freq_search_t;

// lost-burst causes, in the order they are judged
enum {
  OSD_LOSS_NONE        = 0,
  OSD_LOSS_DETECTION   = 1,
  OSD_LOSS_GAIN        = 2,
  OSD_LOSS_CLOCK       = 3,
  OSD_LOSS_NORMAL      = 4,
  OSD_LOSS_FREQUENCY   = 5,
  OSD_LOSS_SYNC        = 6,
  OSD_LOSS_SLIP        = 7,
  OSD_LOSS_CONVERGENCE = 8,
  OSD_LOSS_CAUSES      = 9
};

// bounds of the loss rules
#define OSD_LOSS_PLACE_SYM   16.0
#define OSD_LOSS_GAIN_DB     3.0
#define OSD_LOSS_CLOCK_SYM   0.25
#define OSD_LOSS_NORMAL_DEG  20.0
#define OSD_LOSS_FREQ_HZ     40.0e6

typedef struct {
  int    p;
  double det_on;          // sub-block power, FE units
  int    det_count;
  double clk_line_min;    // fraction of the squared line reference
  double conf_min;        // least lambda_mid / lambda_max
  double power_min;       // least lambda_max / mean_0^2
  double sync_min;
  int    vv_half;         // sub-blocks of 4 symbols
  double clk_weight;      // weight of the adjacent-product line
  int    slip_pilots;
  int    cma_delay;
  int    dd_delay;
  int    cma_shift;
  int    cma_fast_shift;
  int    cma_fast_cycles;
  int    dd_shift;
  int    quad_cycles;     // quadrant and noise cycles from T_NCO_VALID
  int    ng;
  double ctx_tau;
  double cd_ps_nm;
  int    fb_delay;
  double fb_gain;
  int    trial_enable;
  osd_freq_search_t frq;
  double skew[4];

  // DP-16QAM payload, fields of QAM_CFG
  int    fmt;
  int    rde_shift;
  int    dd16_shift;
  int    rde_cycles;
  int    bps_half;       // sub-blocks of 4 symbols
  int    dd_enable;

  // payload schedule studies, off in normal runs
  int    rde_fast_shift;  // radius-directed step of the first payload cycles
  int    rde_fast_cycles;
  int    cma_keep_cycles; // CMA error in place of the radius-directed one
  int    rde_keep;        // radius-directed error beside the decision-directed one, 1 every cycle, 2 alternating
  int    rde_delay;       // loop delay of the radius-directed error, cma_delay when 0
  int    pdl_scale_off;   // steps without the PDL scale of the tap update
  int    cma_pre_scale;   // 1: preamble CMA at 3/4 from OSD_CMA_SCALE_FROM, as on the payload

  // study switches, off in normal runs
  int    interp_sinc;     // 32-tap windowed sinc in place of the cubic Farrow
  int    adapt_off;       // taps stay at the seed
  int    ls_bound;        // least-squares 9-tap fit to the sent symbols, needs the burst

  // truth in place of an estimate, needs the burst
  int    oracle_normal;
  int    oracle_freq;
  int    oracle_half;

  // first-order PMD in the seed
  int    pmd_mode;        // OSD_PMD_OFF, _EXACT or _TRUTH
  int    trial_score;     // 0 summed output power on the PMD filter, 1 each output on the full seed
  int    offset_fix;      // OSD_FIX_NONE, _ESTIMATE, _CONTEXT or _SEED
  int    stored_set;      // _SEED takes stored_turns in place of the true offset
  double stored_turns;
  int    pmd_table;       // filters from the tap update's table and seed engine, else exact
  int    estimates_only;  // stops after the seed, for estimator studies
} osd_rx_cfg_t;

typedef struct {
  int     detected;
  int64_t placed;
  int64_t t0;
  double  gain_code;
  double  tau;
  int     clk_weak;
  double  line_level;
  double  normal[3];
  double  conf_ratio;
  int     confident;
  int     trial_done;
  int     shift;
  double  trial_d0;
  double  trial_dh;
  double  freq_est;
  osd_cplx lag_sum[OSD_FRQ_CYCLES][OSD_FRQ_LAG_LIMIT + 1];
  int     sync_ok;
  int     sync_offset[2];   // first preamble symbol of output X and Y
  int     swap;
  double  sync_metric;
  double  noise;
  int     slips_corrected;

  // judged against the channel's truth
  int     truth_valid;
  double  freq_err_hz;
  double  normal_err_deg;
  double  tau_err;          // clock phase with the trial shift, symbols
  double  gain_err_db;
  double  place_err;        // placed start, symbols
  int     sync_correct;
  int     bad_blocks;
  int     late_bad_blocks;  // bad blocks after a good block of the same output
  long    bit_errors;
  long    bits;
  double  snr_db;
  double  evm_sum;          // sum of |z - s|^2 over payload symbols
  long    evm_count;
  double  eff_snr_db;       // -10 log10 of the mean of |z - s|^2
  double  ls_err;           // residual of the least-squares taps, summed
  long    ls_count;
  int     acquired;
  int     loss;

  // first-order PMD
  osd_cplx clk_line[4];     // clock lines C0 .. C3
  double  pmd_entry[8];     // Rxx, Ryy, Re Rxy, Im Rxy, Qxx, Qyy, Re Qxy, Im Qxy
  double  pmd_power;        // sum of abs(x)^2 + abs(y)^2 over the same samples
  int     pmd_tau_code;     // estimate of the timing unit, LSB 2^-8 symbol
  int     pmd_p_code[3];    // 1.0 = 16384
  double  pmd_dgd;          // DGD in the seed, symbols
  double  pmd_p[3];         // principal state in the seed
  double  pmd_dgd_err;      // against the truth, symbols
  double  pmd_angle_deg;    // principal state in the seed against the truth
  double  pmd_est_angle_deg; // the same on the half of the clock phase

  // stored offset of the ONU context in the seed
  int     offset_valid;
  int     offset_code;      // LSB 2^-22 turns per symbol
  int     clk_step_code;    // group delay added to the clock phase, LSB 2^-16 turns
} osd_rx_result_t;

enum { OSD_PMD_OFF = 0, OSD_PMD_EXACT = 1, OSD_PMD_TRUTH = 2, OSD_PMD_FIXED = 3 };
#define OSD_PMD_ENTRIES 8

// correction of the PMD rotation and the dispersion group delay at the offset
enum { OSD_FIX_NONE = 0, OSD_FIX_ESTIMATE = 1, OSD_FIX_CONTEXT = 2, OSD_FIX_SEED = 3 };

void   osd_freq_default(osd_freq_search_t *s);
double osd_freq_search(const osd_freq_search_t *s, const osd_cplx *sums);
void osd_rx_default_cfg(osd_rx_cfg_t *cfg, int p);
void osd_rx_set_qam_cfg(osd_rx_cfg_t *cfg, uint32_t word);
void osd_rx_run(const osd_rx_cfg_t *cfg, int length, int8_t *const lanes[4], int64_t first, int len,
                const osd_burst_t *truth, osd_rx_result_t *res);
void osd_rx_run_analog(const osd_rx_cfg_t *cfg, int length, double *const lanes[4], int64_t first, int len,
                       const osd_burst_t *truth, osd_rx_result_t *res);
int  osd_rx_predict(const osd_burst_t *b, uint32_t seed, osd_rx_result_t *res);
int  osd_rx_predict_qam(const osd_burst_t *b, uint32_t seed, uint32_t qam_cfg, osd_rx_result_t *res);
int  osd_rx_predict_offset(const osd_burst_t *b, uint32_t seed, uint32_t qam_cfg, int dd_enable, int offset_fix,
                           osd_rx_result_t *res);
osd_cplx osd_interp_cubic(const osd_cplx *v, int64_t len, double pos);

// first-order PMD
void osd_pmd_filters_exact(int p, double cd_ps_nm, double dgd_sym, osd_cplx a[OSD_NTAPS], osd_cplx d[OSD_NTAPS]);
void osd_pmd_taps(const osd_cplx m[4], const osd_cplx a[OSD_NTAPS], const osd_cplx d[OSD_NTAPS], const double pv[3],
                  int sign, osd_cplx h[4][OSD_NTAPS]);
void osd_pmd_estimate_exact(const osd_cplx line[4], double tau, double *dgd_sym, double pv[3]);
int  osd_pmd_trial(int p, osd_cplx *const in[2], int64_t start, double gain, double tau, int score_mode,
                   const osd_cplx taps[2][4][OSD_NTAPS], double score[2]);
void osd_pmd_seed(const osd_rx_cfg_t *cfg, const osd_burst_t *truth, const osd_cplx m[4], osd_rx_result_t *res,
                  osd_cplx seed[2][4][OSD_NTAPS], osd_cplx trial[2][4][OSD_NTAPS]);
void osd_pmd_table_entry(int i, int a[3], int d[3]);
void osd_pmd_line_entries(const osd_cplx *x, const osd_cplx *y, int64_t start, int cycles, int p,
                          osd_rx_result_t *res);
void osd_pmd_estimate_fixed(const osd_rx_result_t *res, int *tau_code, int p_code[3]);
void osd_pmd_seed_engine(const int m[4][2], const int pv[3], int entry, const int precomp[OSD_NTAPS][2],
                         int taps[2][4][OSD_NTAPS][2]);
void osd_pmd_seed_engine_rot(const int m[4][2], const int pv[3], int entry, int rot_cos, int rot_sin,
                             const int precomp[OSD_NTAPS][2], int taps[2][4][OSD_NTAPS][2]);
void osd_pmd_rotation(int offset_code, int entry, int *rot_cos, int *rot_sin);
int  osd_gd_coef(int p, double cd_ps_nm);
int  osd_clk_step(int offset_code, int gd_coef);
void osd_pmd_judge(const osd_burst_t *truth, osd_rx_result_t *res);
double osd_pmd_offset_fix(const osd_rx_result_t *res, int shift, double f_turns, int p, double cd_ps_nm,
                          osd_cplx h[4][OSD_NTAPS]);
int  osd_rx_predict_ctrl(const osd_burst_t *b, uint32_t seed, uint32_t qam_cfg, int dd_enable,
                         osd_rx_result_t *res);

#endif
