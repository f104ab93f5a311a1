// =============================================================================
// osd_model_dpi.c : DPI-C entry points of the reference model
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "osd_model.h"
#include "svdpi.h"

// -----------------------------------------------------------------------------
// Model state
// -----------------------------------------------------------------------------
typedef struct {
  osd_burst_t     burst;
  int             finished;
  int             predicted;
  int             offset_fix;
  osd_rx_result_t rx;
} entry_t;

static struct {
  int       p;
  uint32_t  seed;
  double    floor_rms;
  double    skew[4];
  double    dc[4];
  uint32_t  qam_cfg;
  int       dd_enable;
  entry_t **entries;
  int       count;
  int       capacity;
  int64_t   last_t;
  int       warned;
} model = {64, 1, OSD_DEFAULT_FLOOR, {0, 0, 0, 0}, {0, 0, 0, 0}, OSD_QAM_CFG_RESET, 1, NULL, 0, 0, -1, 0};

static entry_t *lookup(int h) {
  if (h < 0 || h >= model.count) {
    fprintf(stderr, "osd_model: unknown burst handle %d\n", h);
    return NULL;
  }
  return model.entries[h];
}

// options only take effect before the burst is drawn
static osd_burst_t *open_options(int h) {
  entry_t *e = lookup(h);
  if (!e) return NULL;
  if (e->burst.ready) {
    if (!model.warned) fprintf(stderr, "osd_model: option for burst %d after it was drawn, ignored\n", h);
    model.warned = 1;
    return NULL;
  }
  return &e->burst;
}

static void release_all(void) {
  for (int i = 0; i < model.count; i++) {
    osd_burst_free(&model.entries[i]->burst);
    free(model.entries[i]);
  }
  free(model.entries);
  model.entries = NULL;
  model.count = 0;
  model.capacity = 0;
}

// -----------------------------------------------------------------------------
// Set-up
// -----------------------------------------------------------------------------
void osd_model_init(int p, unsigned int seed) {
  release_all();
  if (p < 1 || p > 64) {
    fprintf(stderr, "osd_model: P = %d outside 1 .. 64, using 64\n", p);
    p = 64;
  }
  model.p = p;
  model.seed = seed;
  model.floor_rms = OSD_DEFAULT_FLOOR;
  for (int i = 0; i < 4; i++) {
    model.skew[i] = 0.0;
    model.dc[i] = 0.0;
  }
  model.qam_cfg = OSD_QAM_CFG_RESET;
  model.dd_enable = 1;
  model.last_t = -1;
  model.warned = 0;
}

void osd_model_set_floor(double rms_lsb) { model.floor_rms = rms_lsb < 0 ? 0.0 : rms_lsb; }

// QAM_CFG word of the receiver for every later prediction
void osd_model_set_qam_cfg(unsigned int word) { model.qam_cfg = word; }

// dd_enable of CTRL for every later prediction
void osd_model_set_dd_enable(int enable) { model.dd_enable = enable != 0; }

void osd_model_set_skew(int lane, double samples) {
  if (lane >= 0 && lane < 4) model.skew[lane] = samples;
}

// ADC offset of one lane from the next rendered cycle. The receiver
// predictions stay those of a receiver that has removed it.
void osd_model_set_dc(int lane, double lsb) {
  if (lane >= 0 && lane < 4) model.dc[lane] = lsb;
}

int osd_model_add_burst(long long start_sample, double frac, int length, int fmt, double esn0_db, double power_db,
                        double freq_hz, double linewidth_hz, double dgd_sym, double pdl_db, double cd_ps_nm,
                        unsigned int burst_seed) {
  if (model.count == model.capacity) {
    model.capacity = model.capacity ? 2 * model.capacity : 64;
    model.entries = (entry_t **)realloc(model.entries, sizeof(entry_t *) * (size_t)model.capacity);
  }
  entry_t *e = (entry_t *)calloc(1, sizeof(entry_t));
  osd_burst_t *b = &e->burst;
  osd_burst_setup(b);
  b->p = model.p;
  b->start_sample = start_sample;
  b->frac = frac < 0 ? 0 : (frac >= 1.0 ? 0.999999 : frac);
  b->length = length < 1 ? 1 : length;
  b->fmt = fmt ? 1 : 0;
  b->esn0_db = esn0_db;
  b->power_db = power_db;
  b->freq_hz = freq_hz;
  b->linewidth_hz = linewidth_hz < 0 ? 0 : linewidth_hz;
  b->dgd_sym = dgd_sym;
  b->pdl_db = pdl_db;
  b->cd_ps_nm = cd_ps_nm;
  b->burst_seed = burst_seed;
  int h = model.count;
  b->channel_key = osd_hash(((uint64_t)model.seed << 32) | burst_seed, (uint64_t)h);
  b->floor_rms = model.floor_rms;
  for (int i = 0; i < 4; i++) b->skew[i] = model.skew[i];
  model.entries[model.count++] = e;
  return h;
}

// -----------------------------------------------------------------------------
// Channel options
// -----------------------------------------------------------------------------
void osd_model_set_jones(int h, double a_re, double a_im, double b_re, double b_im) {
  osd_burst_t *b = open_options(h);
  if (!b) return;
  b->jones_set = 1;
  b->jones_a = a_re + I * a_im;
  b->jones_b = b_re + I * b_im;
}

void osd_model_set_mode(int h, int mode) {
  osd_burst_t *b = open_options(h);
  if (b) b->mode = (mode >= 0 && mode <= 2) ? mode : OSD_MODE_NORMAL;
}

void osd_model_truncate(int h, int symbols) {
  osd_burst_t *b = open_options(h);
  if (b) b->trunc_symbols = symbols < 0 ? 0 : symbols;
}

void osd_model_set_step(int h, int symbol, double step_db) {
  osd_burst_t *b = open_options(h);
  if (!b) return;
  b->step_symbol = symbol;
  b->step_db = step_db;
}

void osd_model_set_rotation(int h, double rad_per_s) {
  osd_burst_t *b = open_options(h);
  if (b) b->rot_rad_s = rad_per_s;
}

void osd_model_set_psp(int h, double s1, double s2, double s3) {
  osd_burst_t *b = open_options(h);
  if (!b) return;
  b->psp_set = 1;
  b->psp[0] = s1;
  b->psp[1] = s2;
  b->psp[2] = s3;
}

// -----------------------------------------------------------------------------
// ADC lanes of one cycle
// -----------------------------------------------------------------------------
void osd_model_adc(long long t, svBitVecVal *xi, svBitVecVal *xq, svBitVecVal *yi, svBitVecVal *yq) {
  const int ns = 2 * model.p;
  const int64_t first = (int64_t)t * ns;
  if (t < model.last_t && !model.warned) {
    fprintf(stderr, "osd_model: cycle %lld requested after %lld\n", t, (long long)model.last_t);
    model.warned = 1;
  }
  model.last_t = t;

  const osd_burst_t *active[64];
  int count = 0;
  for (int i = 0; i < model.count; i++) {
    entry_t *e = model.entries[i];
    osd_burst_t *b = &e->burst;
    if (e->finished) continue;
    int64_t begin = b->start_sample - OSD_WAVE_PAD;
    int64_t end = b->start_sample + 2LL * b->length * model.p + OSD_WAVE_PAD;
    if (end <= first) {
      osd_burst_free_wave(b);
      e->finished = 1;
      continue;
    }
    if (begin >= first + ns) continue;
    if (!b->wave[0]) osd_burst_generate(b);
    if (count < 64) active[count++] = b;
  }

  // offset ahead of clipping and rounding
  double analog[4][128];
  double *lanes[4] = {analog[0], analog[1], analog[2], analog[3]};
  osd_render_analog(active, count, model.seed, model.floor_rms, first, ns, lanes);

  svBitVecVal *out[4] = {xi, xq, yi, yq};
  for (int lane = 0; lane < 4; lane++) {
    for (int w = 0; w < 32; w++) out[lane][w] = 0;
    for (int k = 0; k < ns; k++) {
      int8_t code = (int8_t)osd_adc_quantize(analog[lane][k] + model.dc[lane]);
      out[lane][k / 4] |= (svBitVecVal)(uint8_t)code << (8 * (k % 4));
    }
  }
}

// -----------------------------------------------------------------------------
// Bits, truth, pre-compensation and predictions
// -----------------------------------------------------------------------------
int osd_model_bit(int h, int pol, int n, int b) {
  entry_t *e = lookup(h);
  if (!e) return 0;
  osd_burst_make_symbols(&e->burst);
  return osd_burst_payload_bit(&e->burst, pol, n, b);
}

double osd_model_true(int h, int what) {
  entry_t *e = lookup(h);
  if (!e) return 0.0;
  osd_burst_make_symbols(&e->burst);
  return osd_burst_true(&e->burst, what);
}

int osd_model_precomp(double cd_ps_nm, int k, int part) { return osd_precomp_code(model.p, cd_ps_nm, k, part); }

int osd_model_gd_coef(double cd_ps_nm) { return osd_gd_coef(model.p, cd_ps_nm); }

static entry_t *predicted(int h) {
  entry_t *e = lookup(h);
  if (!e) return NULL;
  if (!e->predicted) {
    osd_burst_t *b = &e->burst;
    int had_wave = b->wave[0] != NULL;
    osd_burst_generate(b);
    osd_rx_predict_offset(b, model.seed, model.qam_cfg, model.dd_enable, e->offset_fix, &e->rx);
    if (!had_wave && e->finished) osd_burst_free_wave(b);
    e->predicted = 1;
  }
  return e;
}

// The receiver's ONU context holds a valid offset for this burst. The model
// takes the true offset in its place, so set it before any prediction.
void osd_model_set_stored_offset(int h, int valid) {
  entry_t *e = lookup(h);
  if (!e) return;
  e->offset_fix = valid ? OSD_FIX_SEED : OSD_FIX_NONE;
  e->predicted = 0;
}

int osd_model_predict_lock(int h) {
  entry_t *e = predicted(h);
  return e ? e->rx.acquired : 0;
}

double osd_model_estimate(int h, int what) {
  entry_t *e = predicted(h);
  if (!e) return 0.0;
  const osd_rx_result_t *r = &e->rx;
  switch (what) {
    case OSD_TRUE_FREQ:  return r->freq_est;
    case OSD_TRUE_GAIN:  return r->gain_code;
    case OSD_TRUE_TAU:   return r->tau;
    case OSD_TRUE_S1:    return r->normal[0];
    case OSD_TRUE_S2:    return r->normal[1];
    case OSD_TRUE_S3:    return r->normal[2];
    case 6:              return r->conf_ratio;
    case 7:              return r->clk_weak;
    case 8:              return r->detected ? (double)r->placed / 2.0 : -1.0;
    case 9:              return r->shift;
    case 10:             return (double)r->bit_errors;
    case 11:             return (double)r->bits;
    case 12:             return r->eff_snr_db;
    case 13:             return r->pmd_tau_code;
    case 14:             return r->pmd_p_code[0];
    case 15:             return r->pmd_p_code[1];
    case 16:             return r->pmd_p_code[2];
    case 17:             return r->clk_weak;
    default:             return 0.0;
  }
}

// -----------------------------------------------------------------------------
// PMD filter table and seed engine of the tap update
// -----------------------------------------------------------------------------
// what 0 to 4 gives a[0], a[1], a[2], d[1] and d[2] of table entry i
int osd_model_pmd_table(int entry, int what) {
  int a[3], d[3];
  if (entry < 0 || entry > 128 || what < 0 || what > 4) return 0;
  osd_pmd_table_entry(entry, a, d);
  return what < 3 ? a[what] : d[what - 2];
}

// Tap code of the plus (minus = 0) or minus seed buffer for the seed matrix
// from (a, b, confident), the PMD fields and the PRECOMP codes of cd_ps_nm
int osd_model_pmd_tap(int a_re, int a_im, int b_re, int b_im, int confident, int pmd_tau, int p1, int p2, int p3,
                      int pmd_weak, double cd_ps_nm, int minus, int f, int k, int part) {
  if (f < 0 || f > 3 || k < 0 || k >= OSD_NTAPS || part < 0 || part > 1) return 0;
  if (!confident) {
    a_re = 16384;
    a_im = b_re = b_im = 0;
  }
  int neg_b_re = -b_re > 32767 ? 32767 : -b_re, neg_a_im = -a_im > 32767 ? 32767 : -a_im;
  const int m[4][2] = {{a_re, a_im}, {b_re, b_im}, {neg_b_re, b_im}, {a_re, neg_a_im}};
  int pv[3] = {p1, p2, p3};
  if (pmd_weak) {
    pmd_tau = 0;
    pv[0] = 16384;
    pv[1] = pv[2] = 0;
  }
  int precomp[OSD_NTAPS][2], taps[2][4][OSD_NTAPS][2];
  osd_precomp_codes(model.p, cd_ps_nm, precomp);
  osd_pmd_seed_engine(m, pv, pmd_tau > 128 ? 128 : pmd_tau, precomp, taps);
  return taps[minus ? 1 : 0][f][k][part];
}
