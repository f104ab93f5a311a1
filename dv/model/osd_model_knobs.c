// =============================================================================
// osd_model_knobs.c : stimulus knobs beyond the reference model
// =============================================================================

#include "osd_model_knobs.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "osd_model.h"

// -----------------------------------------------------------------------------
// Knob state
// -----------------------------------------------------------------------------
typedef struct {
  osd_burst_t     burst;
  osd_burst_t     proto;  // parameters before any option, for the turned render
  int             scramble_first;
  int             scramble_count;
  int             degenerate_first;
  int             degenerate_count;
  int             degenerate_mode;
  int             lead_samples;
  double          lead_db;
  int             dim_samples;
  double          dim_db;
  int             turn_set;
  double          turn_psp[3];
  int             turn_first;
  int             turn_last;
  int             bits_done;
  int             built;
  int             finished;
  int             predicted;
  osd_rx_result_t rx;
} knob_t;

static struct {
  int      p;
  uint32_t seed;
  double   floor_rms;
  knob_t **entries;
  int      count;
  int      capacity;
} knobs = {64, 1, OSD_DEFAULT_FLOOR, NULL, 0, 0};

static knob_t *lookup(int h) {
  if (h < 0 || h >= knobs.count) {
    fprintf(stderr, "osd_knobs: unknown burst handle %d\n", h);
    return NULL;
  }
  return knobs.entries[h];
}

static knob_t *open_options(int h) {
  knob_t *k = lookup(h);
  if (k && k->bits_done) {
    fprintf(stderr, "osd_knobs: option for burst %d after its symbols were drawn, ignored\n", h);
    return NULL;
  }
  return k;
}

// -----------------------------------------------------------------------------
// Set-up
// -----------------------------------------------------------------------------
void osd_knobs_init(int p, unsigned int seed, double floor_rms) {
  for (int i = 0; i < knobs.count; i++) {
    osd_burst_free(&knobs.entries[i]->burst);
    free(knobs.entries[i]);
  }
  free(knobs.entries);
  knobs.entries = NULL;
  knobs.count = 0;
  knobs.capacity = 0;
  knobs.p = (p < 1 || p > 64) ? 64 : p;
  knobs.seed = seed;
  knobs.floor_rms = floor_rms < 0 ? 0.0 : floor_rms;
}

int osd_knobs_add_burst(long long start_sample, double frac, int length, double esn0_db, double power_db,
                        double freq_hz, double linewidth_hz, double dgd_sym, double cd_ps_nm,
                        unsigned int burst_seed) {
  if (knobs.count == knobs.capacity) {
    knobs.capacity = knobs.capacity ? 2 * knobs.capacity : 16;
    knobs.entries = (knob_t **)realloc(knobs.entries, sizeof(knob_t *) * (size_t)knobs.capacity);
  }
  knob_t *k = (knob_t *)calloc(1, sizeof(knob_t));
  osd_burst_t *b = &k->burst;
  osd_burst_setup(b);
  b->p = knobs.p;
  b->start_sample = start_sample;
  b->frac = frac < 0 ? 0 : (frac >= 1.0 ? 0.999999 : frac);
  b->length = length < 1 ? 1 : length;
  b->fmt = 0;
  b->esn0_db = esn0_db;
  b->power_db = power_db;
  b->freq_hz = freq_hz;
  b->linewidth_hz = linewidth_hz < 0 ? 0 : linewidth_hz;
  b->dgd_sym = dgd_sym;
  b->pdl_db = 0.0;
  b->cd_ps_nm = cd_ps_nm;
  b->burst_seed = burst_seed;
  int h = knobs.count;
  // Channel keys of their own, so knob bursts never repeat a model burst
  b->channel_key = osd_hash(((uint64_t)knobs.seed << 32) | burst_seed, 0x4B4E0000ull + (uint64_t)h);
  b->floor_rms = knobs.floor_rms;
  for (int i = 0; i < 4; i++) b->skew[i] = 0.0;
  k->proto = *b;
  k->scramble_count = 0;
  k->degenerate_count = 0;
  k->lead_samples = 0;
  k->dim_samples = 0;
  knobs.entries[knobs.count++] = k;
  return h;
}

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
void osd_knobs_set_jones(int h, double a_re, double a_im, double b_re, double b_im) {
  knob_t *k = open_options(h);
  if (!k) return;
  k->burst.jones_set = 1;
  k->burst.jones_a = a_re + I * a_im;
  k->burst.jones_b = b_re + I * b_im;
}

void osd_knobs_set_psp(int h, double s1, double s2, double s3) {
  knob_t *k = open_options(h);
  if (!k) return;
  k->burst.psp_set = 1;
  k->burst.psp[0] = s1;
  k->burst.psp[1] = s2;
  k->burst.psp[2] = s3;
}

// random symbols in place of the known ones, burst symbols first to first + count - 1
void osd_knobs_scramble(int h, int first, int count) {
  knob_t *k = open_options(h);
  if (!k) return;
  k->scramble_first = first;
  k->scramble_count = count;
}

// line or point symbols over a range of burst symbols, pilots kept
void osd_knobs_degenerate(int h, int first, int count, int mode) {
  knob_t *k = open_options(h);
  if (!k) return;
  k->degenerate_first = first;
  k->degenerate_count = count;
  k->degenerate_mode = mode;
}

// noise power on the samples start_sample - samples to start_sample - 2
void osd_knobs_lead_in(int h, int samples, double level_db) {
  knob_t *k = open_options(h);
  if (!k) return;
  k->lead_samples = samples;
  k->lead_db = level_db;
}

// burst attenuated on every sample before start_sample + samples
void osd_knobs_dim(int h, int samples, double atten_db) {
  knob_t *k = open_options(h);
  if (!k) return;
  k->dim_samples = samples;
  k->dim_db = atten_db;
}

// principal states turned to a new Stokes vector between two burst symbols
void osd_knobs_turn_psp(int h, double s1, double s2, double s3, int first, int last) {
  knob_t *k = open_options(h);
  if (!k) return;
  k->turn_set = 1;
  k->turn_psp[0] = s1;
  k->turn_psp[1] = s2;
  k->turn_psp[2] = s3;
  k->turn_first = first;
  k->turn_last = last > first ? last : first + 1;
}

// -----------------------------------------------------------------------------
// Symbols and waveform
// -----------------------------------------------------------------------------
static void shape_bits(const knob_t *k, osd_burst_t *b) {
  osd_rng_t rng;
  osd_rng_seed(&rng, osd_hash(b->channel_key, 0x5C4A));
  for (int n = k->scramble_first; n < k->scramble_first + k->scramble_count && n < b->nsym; n++) {
    if (n < 0) continue;
    for (int pol = 0; pol < 2; pol++) b->bits[pol][n] ^= (uint8_t)(osd_rng_next(&rng) & 0x3);
  }
  for (int n = k->degenerate_first; n < k->degenerate_first + k->degenerate_count && n < b->nsym; n++) {
    if (n < b->nsym_pre || (n - b->nsym_pre) % OSD_PILOT_PERIOD == 0) continue;
    for (int pol = 0; pol < 2; pol++) {
      int v = b->bits[pol][n];
      if (k->degenerate_mode == OSD_MODE_LINE) v = (v & 0x5) | ((v & 0x5) << 1);
      if (k->degenerate_mode == OSD_MODE_POINT) v = 0;
      b->bits[pol][n] = (uint8_t)v;
    }
  }
}

static void make_bits(knob_t *k) {
  if (k->bits_done) return;
  osd_burst_make_symbols(&k->burst);
  shape_bits(k, &k->burst);
  k->bits_done = 1;
}

static double preamble_rms(const osd_burst_t *b) {
  double sum = 0.0;
  int count = 0;
  int from = OSD_WAVE_PAD;
  int to = OSD_WAVE_PAD + 2 * b->nsym_pre;
  if (to > b->wave_len) to = b->wave_len;
  for (int lane = 0; lane < 4; lane++)
    for (int i = from; i < to; i++) {
      sum += b->wave[lane][i] * b->wave[lane][i];
      count++;
    }
  return count ? sqrt(sum / count) : 0.0;
}

static void build(knob_t *k) {
  if (k->built) return;
  make_bits(k);
  osd_burst_t *b = &k->burst;
  osd_burst_generate(b);

  // turned render of the same symbols, noise and Jones matrix, cross-faded in
  if (k->turn_set) {
    osd_burst_t turned = k->proto;
    turned.jones_set = b->jones_set;
    turned.jones_a = b->jones_a;
    turned.jones_b = b->jones_b;
    turned.psp_set = 1;
    for (int i = 0; i < 3; i++) turned.psp[i] = k->turn_psp[i];
    osd_burst_make_symbols(&turned);
    shape_bits(k, &turned);
    osd_burst_generate(&turned);
    double from = OSD_WAVE_PAD + 2.0 * k->turn_first;
    double to = OSD_WAVE_PAD + 2.0 * k->turn_last;
    for (int i = 0; i < b->wave_len; i++) {
      double w = i <= from ? 0.0 : (i >= to ? 1.0 : 0.5 - 0.5 * cos(M_PI * (i - from) / (to - from)));
      for (int lane = 0; lane < 4; lane++)
        b->wave[lane][i] = (1.0 - w) * b->wave[lane][i] + w * turned.wave[lane][i];
    }
    osd_burst_free(&turned);
  }

  if (k->lead_samples > 0) {
    osd_rng_t rng;
    osd_rng_seed(&rng, osd_hash(b->channel_key, 0x1EAD));
    double rms = preamble_rms(b) * pow(10.0, k->lead_db / 20.0);
    for (int i = OSD_WAVE_PAD - k->lead_samples; i < OSD_WAVE_PAD - 1; i++) {
      if (i < 0) continue;
      for (int lane = 0; lane < 4; lane++) b->wave[lane][i] += rms * osd_rng_gauss(&rng);
    }
  }

  if (k->dim_samples > 0) {
    double scale = pow(10.0, -k->dim_db / 20.0);
    int to = OSD_WAVE_PAD + k->dim_samples;
    if (to > b->wave_len) to = b->wave_len;
    for (int lane = 0; lane < 4; lane++)
      for (int i = 0; i < to; i++) b->wave[lane][i] *= scale;
  }
  k->built = 1;
}

// -----------------------------------------------------------------------------
// ADC lanes: knob bursts added to the model's samples of the same cycle
// -----------------------------------------------------------------------------
void osd_knobs_adc(long long t, svBitVecVal *xi, svBitVecVal *xq, svBitVecVal *yi, svBitVecVal *yq) {
  const int ns = 2 * knobs.p;
  const int64_t first = (int64_t)t * ns;
  double acc[4][128];
  int any = 0;
  memset(acc, 0, sizeof(acc));
  for (int i = 0; i < knobs.count; i++) {
    knob_t *k = knobs.entries[i];
    osd_burst_t *b = &k->burst;
    if (k->finished) continue;
    int64_t begin = b->start_sample - OSD_WAVE_PAD;
    int64_t end = b->start_sample + 2LL * b->length * knobs.p + OSD_WAVE_PAD;
    if (end <= first) {
      k->finished = 1;
      continue;
    }
    if (begin >= first + ns) continue;
    build(k);
    for (int lane = 0; lane < 4; lane++)
      for (int s = 0; s < ns; s++) {
        int64_t idx = first + s - b->wave_begin;
        if (idx >= 0 && idx < b->wave_len) acc[lane][s] += b->wave[lane][idx];
      }
    any = 1;
  }
  if (!any) return;

  // The model's samples are already quantized, so the knob waveform is
  // rounded once more on top of them.
  svBitVecVal *out[4] = {xi, xq, yi, yq};
  for (int lane = 0; lane < 4; lane++) {
    for (int s = 0; s < ns; s++) {
      int shift = 8 * (s % 4);
      int8_t old = (int8_t)((out[lane][s / 4] >> shift) & 0xFF);
      int value = osd_adc_quantize((double)old + acc[lane][s]);
      out[lane][s / 4] &= ~((svBitVecVal)0xFF << shift);
      out[lane][s / 4] |= (svBitVecVal)(uint8_t)(int8_t)value << shift;
    }
  }
}

// -----------------------------------------------------------------------------
// Bits, truth and predictions
// -----------------------------------------------------------------------------
int osd_knobs_bit(int h, int pol, int n, int b) {
  knob_t *k = lookup(h);
  if (!k) return 0;
  make_bits(k);
  return osd_burst_payload_bit(&k->burst, pol, n, b);
}

double osd_knobs_true(int h, int what) {
  knob_t *k = lookup(h);
  if (!k) return 0.0;
  make_bits(k);
  return osd_burst_true(&k->burst, what);
}

// 0 lock, 1 weak clock line, 2 confident preamble, 3 frame sync found
int osd_knobs_predict(int h, int what) {
  knob_t *k = lookup(h);
  if (!k) return 0;
  if (!k->predicted) {
    build(k);
    osd_rx_predict(&k->burst, knobs.seed, &k->rx);
    k->predicted = 1;
  }
  switch (what) {
    case 0:  return k->rx.acquired;
    case 1:  return k->rx.clk_weak;
    case 2:  return k->rx.confident;
    case 3:  return k->rx.sync_ok;
    default: return 0;
  }
}
