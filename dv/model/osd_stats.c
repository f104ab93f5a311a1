// =============================================================================
// osd_stats.c : acquisition statistics of the double-precision receiver
// =============================================================================

#include <math.h>
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "osd_model.h"

// -----------------------------------------------------------------------------
// Run settings
// -----------------------------------------------------------------------------
typedef struct {
  int      bursts;
  int      threads;
  int      p;
  int      length;
  uint32_t seed;
  double   esn0_db;
  double   spread_db;
  double   freq_max_hz;
  double   dgd_max;
  int      dgd_fixed;
  int      even_split;
  double   linewidth_hz;
  double   pdl_db;
  double   cd_ps_nm;
  double   floor_rms;
  double   target;
  double   conf_min;
  int      mode;
  int      slip_pilots;
  double   clk_line_min;
  int      oracle_normal;
  int      oracle_freq;
  int      oracle_half;
  int      trial_off;
  int      cma_fast_shift;
  int      cma_fast_cycles;
  int      cma_delay;
  int      frq_set;
  osd_freq_search_t frq;
  const char *dump;
  const char *replay;
  int      vv_half;
  double   fb_gain;
  double   det_on;
  int      cma_shift;
  int      dd_shift;
  int      fb_shift;
  int      track_shift;
  int      fmt;
  uint32_t qam_cfg;
  int      rde_shift;
  int      dd16_shift;
  int      rde_cycles;
  int      bps_half;
  int      no_round;
  int      no_clip;
  int      interp_sinc;
  int      adapt_off;
  int      ls_bound;
  int      dd_off;
  double   rotation;
  int      rde_fast_shift;
  int      rde_fast_cycles;
  int      cma_keep_cycles;
  int      rde_keep;
  int      dd_delay;
  int      rde_delay;
  int      pdl_scale_off;
  int      cma_pre_scale;
  int      verbose;
  int      pmd_mode;
  int      trial_score;
  int      offset_fix;
  int      stored_set;
  double   stored_hz;
  int      offset_fixed;
  int      pmd_table;
  int      estimates_only;
} settings_t;

typedef struct {
  double          dgd;
  double          freq_true;
  osd_rx_result_t rx;
} record_t;

static settings_t cfg;
static record_t  *records;
static int        next_index;
static pthread_mutex_t lock = PTHREAD_MUTEX_INITIALIZER;

// -----------------------------------------------------------------------------
// One burst, every draw keyed on the run seed and the burst index
// -----------------------------------------------------------------------------
static void run_one(int index, record_t *rec) {
  osd_rng_t rng;
  osd_rng_seed(&rng, osd_hash(cfg.seed, (uint64_t)index));
  int ns = 2 * cfg.p;

  osd_burst_t b;
  memset(&b, 0, sizeof(b));
  osd_burst_setup(&b);
  b.p = cfg.p;
  b.start_sample = 40LL * ns + (int64_t)(osd_rng_uniform(&rng) * ns);
  b.frac = osd_rng_uniform(&rng);
  b.length = cfg.length;
  b.fmt = cfg.fmt;
  b.esn0_db = cfg.esn0_db;
  b.power_db = (osd_rng_uniform(&rng) - 0.5) * cfg.spread_db;
  b.freq_hz = (2.0 * osd_rng_uniform(&rng) - 1.0) * cfg.freq_max_hz;
  if (cfg.offset_fixed) b.freq_hz = cfg.freq_max_hz;
  b.linewidth_hz = cfg.linewidth_hz;
  b.dgd_sym = cfg.dgd_fixed ? cfg.dgd_max : osd_rng_uniform(&rng) * cfg.dgd_max;
  b.pdl_db = cfg.pdl_db;
  b.cd_ps_nm = cfg.cd_ps_nm;
  b.burst_seed = (uint32_t)osd_rng_next(&rng);
  b.channel_key = osd_rng_next(&rng);
  b.floor_rms = cfg.floor_rms;
  b.mode = cfg.mode;
  b.rot_rad_s = cfg.rotation;
  if (cfg.even_split) {
    double phi = 2.0 * M_PI * osd_rng_uniform(&rng);
    b.psp_set = 1;
    b.psp[0] = 0.0;
    b.psp[1] = cos(phi);
    b.psp[2] = sin(phi);
  }
  osd_burst_generate(&b);

  int64_t first = 0;
  int len = (int)(b.start_sample / ns + cfg.length + 48) * ns;
  double *lanes[4];
  for (int i = 0; i < 4; i++) lanes[i] = (double *)malloc(sizeof(double) * (size_t)len);
  const osd_burst_t *list[1] = {&b};
  osd_render_analog(list, 1, cfg.seed ^ (uint32_t)index, cfg.floor_rms, first, len, lanes);
  for (int lane = 0; lane < 4; lane++)
    for (int i = 0; i < len; i++) {
      double v = lanes[lane][i];
      if (!cfg.no_clip) v = fmax(-127.0, fmin(127.0, v));
      if (!cfg.no_round) v = round(v);
      lanes[lane][i] = v;
    }

  osd_rx_cfg_t rx;
  osd_rx_default_cfg(&rx, cfg.p);
  rx.cd_ps_nm = cfg.cd_ps_nm;
  if (cfg.conf_min >= 0) rx.conf_min = cfg.conf_min;
  if (cfg.slip_pilots >= 0) rx.slip_pilots = cfg.slip_pilots;
  if (cfg.det_on > 0) rx.det_on = cfg.det_on;
  if (cfg.cma_shift > 0) rx.cma_shift = cfg.cma_shift;
  if (cfg.dd_shift > 0) rx.dd_shift = cfg.dd_shift;
  if (cfg.cma_fast_shift > 0) rx.cma_fast_shift = cfg.cma_fast_shift;
  if (cfg.cma_fast_cycles >= 0) rx.cma_fast_cycles = cfg.cma_fast_cycles;
  if (cfg.cma_delay > 0) rx.cma_delay = cfg.cma_delay;
  if (cfg.fb_shift >= 0 || cfg.track_shift >= 0)
    rx.fb_gain = ldexp(1.0, -((cfg.fb_shift >= 0 ? cfg.fb_shift : 0) + (cfg.track_shift >= 0 ? cfg.track_shift : 5)));
  if (cfg.clk_line_min >= 0) rx.clk_line_min = cfg.clk_line_min;
  if (cfg.vv_half > 0) rx.vv_half = cfg.vv_half;
  if (cfg.fb_gain > 0) rx.fb_gain = cfg.fb_gain;
  if (cfg.frq_set) rx.frq = cfg.frq;
  rx.oracle_normal = cfg.oracle_normal;
  rx.oracle_freq = cfg.oracle_freq;
  rx.oracle_half = cfg.oracle_half || cfg.pmd_mode == OSD_PMD_TRUTH;
  if (cfg.pmd_mode >= 0) rx.pmd_mode = cfg.pmd_mode;
  if (cfg.trial_score >= 0) rx.trial_score = cfg.trial_score;
  rx.offset_fix = cfg.offset_fix;
  rx.stored_set = cfg.stored_set;
  rx.stored_turns = cfg.stored_hz / osd_symbol_rate(cfg.p);
  if (cfg.pmd_table >= 0) rx.pmd_table = cfg.pmd_table;
  rx.estimates_only = cfg.estimates_only;
  rx.trial_enable = !cfg.trial_off;
  rx.interp_sinc = cfg.interp_sinc;
  rx.adapt_off = cfg.adapt_off;
  rx.ls_bound = cfg.ls_bound;
  rx.fmt = cfg.fmt;
  osd_rx_set_qam_cfg(&rx, cfg.qam_cfg);
  if (cfg.rde_shift >= 0) rx.rde_shift = cfg.rde_shift;
  if (cfg.dd16_shift >= 0) rx.dd16_shift = cfg.dd16_shift;
  if (cfg.rde_cycles >= 0) rx.rde_cycles = cfg.rde_cycles;
  if (cfg.bps_half >= 0) rx.bps_half = cfg.bps_half;
  rx.dd_enable = !cfg.dd_off;
  rx.rde_fast_shift = cfg.rde_fast_shift;
  rx.rde_fast_cycles = cfg.rde_fast_cycles;
  rx.cma_keep_cycles = cfg.cma_keep_cycles;
  rx.rde_keep = cfg.rde_keep;
  if (cfg.dd_delay > 0) rx.dd_delay = cfg.dd_delay;
  rx.rde_delay = cfg.rde_delay;
  rx.pdl_scale_off = cfg.pdl_scale_off;
  if (cfg.cma_pre_scale >= 0) rx.cma_pre_scale = cfg.cma_pre_scale;
  rx.ctx_tau = osd_burst_true(&b, OSD_TRUE_TAU);
  osd_rx_run_analog(&rx, cfg.length, lanes, first, len, &b, &rec->rx);
  rec->dgd = b.dgd_sym;
  rec->freq_true = osd_burst_true(&b, OSD_TRUE_FREQ);

  if (cfg.verbose)
    printf("burst %d pwr %.1f f %.0f dgd %.2f det %d tau_err %.3f shift %d line %.4f weak %d conf %.3f "
           "nerr %.2f ferr %.1fMHz sync %d/%.2f swap %d slips %d bad %d snr %.2f eff %.2f ber %.4f acq %d loss %d\n",
           index, b.power_db, b.freq_hz / 1e6, b.dgd_sym, rec->rx.detected, rec->rx.tau_err, rec->rx.shift,
           rec->rx.line_level, rec->rx.clk_weak, rec->rx.conf_ratio, rec->rx.normal_err_deg,
           rec->rx.freq_err_hz / 1e6, rec->rx.sync_correct, rec->rx.sync_metric, rec->rx.swap,
           rec->rx.slips_corrected, rec->rx.bad_blocks, rec->rx.snr_db, rec->rx.eff_snr_db,
           rec->rx.bits ? (double)rec->rx.bit_errors / rec->rx.bits : 1.0, rec->rx.acquired, rec->rx.loss);

  for (int i = 0; i < 4; i++) free(lanes[i]);
  osd_burst_free(&b);
}

static void *worker(void *arg) {
  (void)arg;
  for (;;) {
    pthread_mutex_lock(&lock);
    int index = next_index++;
    pthread_mutex_unlock(&lock);
    if (index >= cfg.bursts) break;
    run_one(index, &records[index]);
  }
  return NULL;
}

// -----------------------------------------------------------------------------
// Summary
// -----------------------------------------------------------------------------
static const char *const loss_names[OSD_LOSS_CAUSES] = {
    "", "detection", "gain", "clock phase, half symbol", "normal", "frequency", "frame sync", "slips",
    "convergence"};

static int cmp_double(const void *a, const void *b) {
  double x = *(const double *)a, y = *(const double *)b;
  return (x > y) - (x < y);
}

static double percentile(double *sorted, int n, double q) {
  if (n == 0) return 0.0;
  int i = (int)ceil(q * n) - 1;
  if (i < 0) i = 0;
  if (i >= n) i = n - 1;
  return sorted[i];
}

static double summarize(const char *title, int *members, int n) {
  double *ferr = (double *)malloc(sizeof(double) * (size_t)(n + 1));
  double *nerr = (double *)malloc(sizeof(double) * (size_t)(n + 1));
  double *perr = (double *)malloc(sizeof(double) * (size_t)(n + 1));
  double *eerr = (double *)malloc(sizeof(double) * (size_t)(n + 1));
  double d2 = 0.0, d1 = 0.0;
  int np = 0, pmd_weak = 0;
  int acquired = 0, detected = 0, sync = 0, slipped = 0, weak = 0, confident = 0, placed_out = 0;
  int shifted = 0, half_wrong = 0, freq_out = 0;
  int lost[OSD_LOSS_CAUSES] = {0};
  double f2 = 0.0, n2 = 0.0;
  int nf = 0, nn = 0;
  long errors = 0, bits = 0;
  double evm_sum = 0.0, eff_db = 0.0, fit_db = 0.0, ls_err = 0.0;
  long ls_count = 0;
  long evm_count = 0;
  int measured = 0;
  for (int i = 0; i < n; i++) {
    const osd_rx_result_t *r = &records[members[i]].rx;
    acquired += r->acquired;
    if (r->sync_correct && r->slips_corrected == 0) {
      errors += r->bit_errors;
      bits += r->bits;
    }
    if (r->sync_correct && r->slips_corrected == 0 && r->bad_blocks == 0 && r->evm_count > 0) {
      evm_sum += r->evm_sum;
      evm_count += r->evm_count;
      eff_db += r->eff_snr_db;
      fit_db += r->snr_db;
      ls_err += r->ls_err;
      ls_count += r->ls_count;
      measured++;
    }
    if (!r->acquired) lost[r->loss]++;
    if (!r->detected) continue;
    detected++;
    confident += r->confident;
    placed_out += fabs(r->place_err) > OSD_LOSS_PLACE_SYM;
    sync += r->sync_correct;
    slipped += r->bad_blocks > 0 || r->slips_corrected > 0;
    weak += r->clk_weak;
    shifted += r->shift != 0;
    half_wrong += fabs(r->tau_err) > OSD_LOSS_CLOCK_SYM;
    freq_out += fabs(r->freq_err_hz) > OSD_LOSS_FREQ_HZ;
    ferr[nf++] = fabs(r->freq_err_hz);
    f2 += r->freq_err_hz * r->freq_err_hz;
    nerr[nn++] = r->normal_err_deg;
    d2 += r->pmd_dgd_err * r->pmd_dgd_err;
    d1 += r->pmd_dgd_err;
    pmd_weak += r->clk_weak;
    if (records[members[i]].dgd > 0.0) {
      eerr[np] = r->pmd_est_angle_deg;
      perr[np++] = r->pmd_angle_deg;
    }
    n2 += r->normal_err_deg * r->normal_err_deg;
  }
  qsort(ferr, (size_t)nf, sizeof(double), cmp_double);
  qsort(nerr, (size_t)nn, sizeof(double), cmp_double);
  qsort(perr, (size_t)np, sizeof(double), cmp_double);
  qsort(eerr, (size_t)np, sizeof(double), cmp_double);
  double rate = n ? (double)acquired / n : 0.0;
  printf("%s\n", title);
  printf("  bursts                  %d\n", n);
  printf("  detected                %d\n", detected);
  printf("  acquired                %d (%.3f %%)\n", acquired, 100.0 * rate);
  printf("  frame sync correct      %d\n", sync);
  printf("  slipped or bad block    %d\n", slipped);
  printf("  clock line weak         %d\n", weak);
  printf("  trial shift taken       %d\n", shifted);
  printf("  clock error over 1/4    %d\n", half_wrong);
  printf("  confident               %d\n", confident);
  printf("  placed beyond 16 sym    %d\n", placed_out);
  for (int c = 1; c < OSD_LOSS_CAUSES; c++)
    printf("  lost: %-24s %d (%.2f %%)\n", loss_names[c], lost[c], n ? 100.0 * lost[c] / n : 0.0);
  printf("  freq error rms          %.1f MHz\n", nf ? sqrt(f2 / nf) / 1e6 : 0.0);
  printf("  freq error 99 %%         %.1f MHz\n", percentile(ferr, nf, 0.99) / 1e6);
  printf("  freq error 99.9 %%       %.1f MHz\n", percentile(ferr, nf, 0.999) / 1e6);
  printf("  freq error over %.0f MHz %d\n", OSD_LOSS_FREQ_HZ / 1e6, freq_out);
  printf("  payload BER             %.4e (%ld bits, frame sync correct and no slip)\n",
         bits ? (double)errors / bits : 0.0, bits);
  printf("  effective SNR, pooled   %.2f dB (%d bursts without slip or bad block)\n",
         evm_sum > 0 ? -10.0 * log10(evm_sum / evm_count) : 0.0, measured);
  printf("  effective SNR, mean     %.2f dB per burst\n", measured ? eff_db / measured : 0.0);
  printf("  fitted-gain SNR, mean   %.2f dB per burst\n", measured ? fit_db / measured : 0.0);
  if (ls_count > 0) printf("  9-tap LS bound, pooled  %.2f dB\n", -10.0 * log10(ls_err / ls_count));
  printf("  normal error rms        %.3f deg\n", nn ? sqrt(n2 / nn) : 0.0);
  printf("  normal error 99 %%       %.3f deg\n", percentile(nerr, nn, 0.99));
  printf("  normal error max        %.3f deg\n", nn ? nerr[nn - 1] : 0.0);
  if (cfg.pmd_mode > 0) {
    double a2 = 0.0, e2 = 0.0;
    for (int i = 0; i < np; i++) {
      a2 += perr[i] * perr[i];
      e2 += eerr[i] * eerr[i];
    }
    printf("  PMD DGD error rms, mean %.4f, %.4f symbol\n", nn ? sqrt(d2 / nn) : 0.0, nn ? d1 / nn : 0.0);
    printf("  PMD state error rms     %.2f deg estimate, %.2f deg seed\n", np ? sqrt(e2 / np) : 0.0,
           np ? sqrt(a2 / np) : 0.0);
    printf("  PMD state error 99 %%    %.2f deg estimate, %.2f deg seed\n", percentile(eerr, np, 0.99),
           percentile(perr, np, 0.99));
    printf("  PMD lines weak          %d\n", pmd_weak);
  }
  free(ferr);
  free(nerr);
  free(perr);
  free(eerr);
  return rate;
}

static int cmp_dgd(const void *a, const void *b) {
  double x = records[*(const int *)a].dgd, y = records[*(const int *)b].dgd;
  if (x != y) return (x > y) - (x < y);
  return *(const int *)a - *(const int *)b;
}

// -----------------------------------------------------------------------------
// Lag sums on file, for sweeps of the frequency search alone
// -----------------------------------------------------------------------------
typedef struct {
  double   dgd;
  double   freq_true;
  osd_cplx lag_sum[OSD_FRQ_CYCLES][OSD_FRQ_LAG_LIMIT + 1];
} lag_record_t;

static int dump_lags(const char *path) {
  FILE *f = fopen(path, "wb");
  if (!f) return -1;
  for (int i = 0; i < cfg.bursts; i++) {
    const record_t *r = &records[i];
    if (!r->rx.truth_valid) continue;
    lag_record_t out;
    out.dgd = r->dgd;
    out.freq_true = r->freq_true;
    memcpy(out.lag_sum, r->rx.lag_sum, sizeof(out.lag_sum));
    fwrite(&out, sizeof(out), 1, f);
  }
  fclose(f);
  return 0;
}

static int replay_lags(const char *path) {
  FILE *f = fopen(path, "rb");
  if (!f) {
    fprintf(stderr, "cannot read %s\n", path);
    return 2;
  }
  const osd_freq_search_t *s = &cfg.frq;
  double rs = osd_symbol_rate(cfg.p);
  int n = 0, over[4] = {0};
  const double bound[4] = {25e6, 40e6, 100e6, 400e6};
  double f2 = 0.0, *err = NULL;
  lag_record_t rec;
  while (fread(&rec, sizeof(rec), 1, f) == 1) {
    osd_cplx sums[OSD_FRQ_MAX_LAGS] = {0};
    for (int k = 0; k < s->count; k++)
      for (int c = s->first_cycle; c <= s->last_cycle && c < OSD_FRQ_CYCLES; c++) sums[k] += rec.lag_sum[c][s->lag[k]];
    double e = (osd_freq_search(s, sums) - rec.freq_true) * rs;
    err = (double *)realloc(err, sizeof(double) * (size_t)(n + 1));
    err[n++] = fabs(e);
    f2 += e * e;
    for (int b = 0; b < 4; b++) over[b] += fabs(e) > bound[b];
  }
  fclose(f);
  qsort(err, (size_t)n, sizeof(double), cmp_double);
  printf("replay %d bursts: rms %.1f MHz, 99 %% %.1f MHz, over 25/40/100/400 MHz %d %d %d %d\n", n,
         n ? sqrt(f2 / n) / 1e6 : 0.0, percentile(err, n, 0.99) / 1e6, over[0], over[1], over[2], over[3]);
  free(err);
  return 0;
}

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
static int parse_list(const char *text, double *values, int limit) {
  int count = 0;
  const char *c = text;
  while (*c && count < limit) {
    char *end;
    values[count++] = strtod(c, &end);
    if (end == c) return -1;
    c = *end == ',' ? end + 1 : end;
    if (*end && *end != ',') return -1;
  }
  return count;
}

static int parse_pair(const char *text, int *a, int *b) {
  double v[2];
  if (parse_list(text, v, 2) != 2) return -1;
  *a = (int)v[0];
  *b = (int)v[1];
  return 0;
}

static void usage(void) {
  fprintf(stderr,
          "osd_stats [-n bursts] [-j threads] [-p P] [-l cycles] [-s seed] [-e esn0_db] [-w spread_db]\n"
          "          [-f freq_max_hz] [-d dgd_max] [-D] [-E] [-L linewidth_hz] [-g pdl_db] [-c cd_ps_nm]\n"
          "          [-F floor_lsb] [-t target] [-M mode] [-v]\n"
          "  receiver settings, register reset values unless given:\n"
          "          [-C conf_min] [-S slip_pilots] [-K clk_line_min] [-V vv_half] [-G freq_feedback_gain]\n"
          "          [-O det_on] [-A cma_shift] [-B dd_shift] [-a cma_fast_shift] [-b cma_fast_cycles]\n"
          "          [-W cma_delay] [-H freq_fb_shift] [-R freq_track_shift] [-X]\n"
          "  frequency search, the specification's values unless given:\n"
          "          [--lags m,...] [--weights w,...] [--coarse G_C,I_C] [--fine G_F,J_F]\n"
          "          [--window first,last] [--nco cycle]\n"
          "  truth in place of an estimate:\n"
          "          [-T] normal  [-Q] frequency  [-U] clock phase with the half symbol\n"
          "          [-P] first-order PMD in the seed, with the clock phase and half symbol\n"
          "  PMD in the seed: [--pmd 0|1|2|3] off, exact estimate, truth, fixed-point estimate  [--trial-score 0|1] summed power, each output\n"
          "          [--pmd-table 0|1] exact filters, or the tap update's table and seed engine\n"
          "          [--estimates-only] receiver stops after the seed and the trial\n"
          "          [--offset hz] every burst at this offset  [--offset-fix 0..3] PMD rotation and group delay  [--stored-offset hz] mode 3 offset\n"
          "          at the offset not corrected, corrected from the estimate, or from the context (true offset)\n"
          "  DP-16QAM payload: [-q | --qam16] [--qam-cfg word] [--rde-shift n] [--dd16-shift n]\n"
          "          [--rde-cycles n] [--bps-half n]\n"
          "  payload studies: [--rotation rad_per_s] [--no-dd] radius-directed error to the end,\n"
          "          [--rde-fast shift,cycles] [--cma-keep cycles] [--rde-keep 1|2] [--rde-delay cycles]\n"
          "          [--dd-delay cycles] [--no-pdl-scale] steps without the PDL scale\n"
          "          [--cma-pre-scale 0|1] preamble CMA at the full step, or at 3/4 from window cycle 14\n"
          "  floor study: [--no-round] [--no-clip] ADC without rounding or clipping,\n"
          "          [--sinc] 32-tap windowed-sinc interpolator, [--no-adapt] taps stay at the seed,\n"
          "          [--ls-bound] least-squares 9-tap bound (no offset or phase noise)\n"
          "  [--dump file] writes the lag sums, [--replay file] runs the frequency search on them\n"
          "  -D  every burst at the maximum DGD   -E  even principal-state split\n"
          "  -X  no half-symbol trial             -v  one line per burst\n");
}

int main(int argc, char **argv) {
  cfg.bursts = 20000;
  cfg.threads = 8;
  cfg.p = 64;
  cfg.length = 128;
  cfg.seed = 1;
  cfg.esn0_db = 7.0;
  cfg.spread_db = 15.0;
  cfg.freq_max_hz = 2.0e9;
  cfg.dgd_max = 0.5;
  cfg.linewidth_hz = 500e3;
  cfg.pdl_db = 0.0;
  cfg.cd_ps_nm = 340.0;
  cfg.floor_rms = OSD_DEFAULT_FLOOR;
  cfg.target = 0.99;
  cfg.conf_min = -1.0;
  cfg.slip_pilots = -1;
  cfg.clk_line_min = -1.0;
  cfg.fb_shift = -1;
  cfg.track_shift = -1;
  cfg.cma_fast_cycles = -1;
  cfg.qam_cfg = OSD_QAM_CFG_RESET;
  cfg.rde_shift = cfg.dd16_shift = cfg.rde_cycles = cfg.bps_half = -1;
  cfg.pmd_mode = cfg.trial_score = cfg.pmd_table = -1;
  cfg.cma_pre_scale = -1;
  osd_freq_default(&cfg.frq);

  int esn0_set = 0;
  for (int i = 1; i < argc; i++) {
    const char *a = argv[i];
    const char *v = i + 1 < argc ? argv[i + 1] : "0";
    int bad = 0;
    if (!strcmp(a, "-n")) cfg.bursts = atoi(v), i++;
    else if (!strcmp(a, "-j")) cfg.threads = atoi(v), i++;
    else if (!strcmp(a, "-p")) cfg.p = atoi(v), i++;
    else if (!strcmp(a, "-l")) cfg.length = atoi(v), i++;
    else if (!strcmp(a, "-s")) cfg.seed = (uint32_t)strtoul(v, NULL, 0), i++;
    else if (!strcmp(a, "-e")) cfg.esn0_db = atof(v), esn0_set = 1, i++;
    else if (!strcmp(a, "-w")) cfg.spread_db = atof(v), i++;
    else if (!strcmp(a, "-f")) cfg.freq_max_hz = atof(v), i++;
    else if (!strcmp(a, "-d")) cfg.dgd_max = atof(v), i++;
    else if (!strcmp(a, "-L")) cfg.linewidth_hz = atof(v), i++;
    else if (!strcmp(a, "-g")) cfg.pdl_db = atof(v), i++;
    else if (!strcmp(a, "-c")) cfg.cd_ps_nm = atof(v), i++;
    else if (!strcmp(a, "-F")) cfg.floor_rms = atof(v), i++;
    else if (!strcmp(a, "-t")) cfg.target = atof(v), i++;
    else if (!strcmp(a, "-C")) cfg.conf_min = atof(v), i++;
    else if (!strcmp(a, "-M")) cfg.mode = atoi(v), i++;
    else if (!strcmp(a, "-S")) cfg.slip_pilots = atoi(v), i++;
    else if (!strcmp(a, "-K")) cfg.clk_line_min = atof(v), i++;
    else if (!strcmp(a, "-D")) cfg.dgd_fixed = 1;
    else if (!strcmp(a, "-T")) cfg.oracle_normal = 1;
    else if (!strcmp(a, "-Q")) cfg.oracle_freq = 1;
    else if (!strcmp(a, "-U")) cfg.oracle_half = 1;
    else if (!strcmp(a, "-X")) cfg.trial_off = 1;
    else if (!strcmp(a, "-P")) cfg.pmd_mode = OSD_PMD_TRUTH;
    else if (!strcmp(a, "--pmd-table")) cfg.pmd_table = atoi(v), bad = cfg.pmd_table < 0 || cfg.pmd_table > 1, i++;
    else if (!strcmp(a, "--estimates-only")) cfg.estimates_only = 1;
    else if (!strcmp(a, "--offset")) cfg.freq_max_hz = atof(v), cfg.offset_fixed = 1, i++;
    else if (!strcmp(a, "--stored-offset")) cfg.stored_hz = atof(v), cfg.stored_set = 1, i++;
    else if (!strcmp(a, "--offset-fix")) cfg.offset_fix = atoi(v), bad = cfg.offset_fix < 0 || cfg.offset_fix > 3, i++;
    else if (!strcmp(a, "--pmd")) cfg.pmd_mode = atoi(v), bad = cfg.pmd_mode < 0 || cfg.pmd_mode > 3, i++;
    else if (!strcmp(a, "--trial-score")) cfg.trial_score = atoi(v), bad = cfg.trial_score < 0 || cfg.trial_score > 1, i++;
    else if (!strcmp(a, "-V")) cfg.vv_half = atoi(v), i++;
    else if (!strcmp(a, "-G")) cfg.fb_gain = atof(v), i++;
    else if (!strcmp(a, "-E")) cfg.even_split = 1;
    else if (!strcmp(a, "-O")) cfg.det_on = atof(v), i++;
    else if (!strcmp(a, "-A")) cfg.cma_shift = atoi(v), i++;
    else if (!strcmp(a, "-B")) cfg.dd_shift = atoi(v), i++;
    else if (!strcmp(a, "-a")) cfg.cma_fast_shift = atoi(v), i++;
    else if (!strcmp(a, "-b")) cfg.cma_fast_cycles = atoi(v), i++;
    else if (!strcmp(a, "-W")) cfg.cma_delay = atoi(v), i++;
    else if (!strcmp(a, "-H")) cfg.fb_shift = atoi(v), i++;
    else if (!strcmp(a, "-R")) cfg.track_shift = atoi(v), i++;
    else if (!strcmp(a, "-v")) cfg.verbose++;
    else if (!strcmp(a, "-q") || !strcmp(a, "--qam16")) cfg.fmt = 1;
    else if (!strcmp(a, "--qam-cfg")) cfg.qam_cfg = (uint32_t)strtoul(v, NULL, 0), i++;
    else if (!strcmp(a, "--rde-shift")) cfg.rde_shift = atoi(v), i++;
    else if (!strcmp(a, "--dd16-shift")) cfg.dd16_shift = atoi(v), i++;
    else if (!strcmp(a, "--rde-cycles")) cfg.rde_cycles = atoi(v), i++;
    else if (!strcmp(a, "--bps-half")) cfg.bps_half = atoi(v), i++;
    else if (!strcmp(a, "--no-round")) cfg.no_round = 1;
    else if (!strcmp(a, "--no-clip")) cfg.no_clip = 1;
    else if (!strcmp(a, "--sinc")) cfg.interp_sinc = 1;
    else if (!strcmp(a, "--no-adapt")) cfg.adapt_off = 1;
    else if (!strcmp(a, "--ls-bound")) cfg.ls_bound = 1;
    else if (!strcmp(a, "--no-dd")) cfg.dd_off = 1;
    else if (!strcmp(a, "--rotation")) cfg.rotation = atof(v), i++;
    else if (!strcmp(a, "--rde-fast")) bad = parse_pair(v, &cfg.rde_fast_shift, &cfg.rde_fast_cycles), i++;
    else if (!strcmp(a, "--cma-keep")) cfg.cma_keep_cycles = atoi(v), i++;
    else if (!strcmp(a, "--rde-keep")) cfg.rde_keep = atoi(v), i++;
    else if (!strcmp(a, "--dd-delay")) cfg.dd_delay = atoi(v), i++;
    else if (!strcmp(a, "--rde-delay")) cfg.rde_delay = atoi(v), i++;
    else if (!strcmp(a, "--no-pdl-scale")) cfg.pdl_scale_off = 1;
    else if (!strcmp(a, "--cma-pre-scale")) cfg.cma_pre_scale = atoi(v), bad = cfg.cma_pre_scale < 0 || cfg.cma_pre_scale > 1, i++;
    else if (!strcmp(a, "--dump")) cfg.dump = v, i++;
    else if (!strcmp(a, "--replay")) cfg.replay = v, i++;
    else if (!strcmp(a, "--lags")) {
      double list[OSD_FRQ_MAX_LAGS];
      int count = parse_list(v, list, OSD_FRQ_MAX_LAGS);
      bad = count < 1;
      for (int k = 0; k < count; k++) {
        cfg.frq.lag[k] = (int)list[k];
        cfg.frq.weight[k] = 1.0;
        bad |= cfg.frq.lag[k] < 1 || cfg.frq.lag[k] > OSD_FRQ_LAG_LIMIT;
      }
      cfg.frq.count = count;
      cfg.frq_set = 1, i++;
    } else if (!strcmp(a, "--weights")) {
      bad = parse_list(v, cfg.frq.weight, OSD_FRQ_MAX_LAGS) != cfg.frq.count;
      cfg.frq_set = 1, i++;
    } else if (!strcmp(a, "--coarse")) {
      bad = parse_pair(v, &cfg.frq.coarse_div, &cfg.frq.coarse_half);
      cfg.frq_set = 1, i++;
    } else if (!strcmp(a, "--fine")) {
      bad = parse_pair(v, &cfg.frq.fine_div, &cfg.frq.fine_half);
      cfg.frq_set = 1, i++;
    } else if (!strcmp(a, "--window")) {
      bad = parse_pair(v, &cfg.frq.first_cycle, &cfg.frq.last_cycle) || cfg.frq.first_cycle < 0 ||
            cfg.frq.last_cycle >= OSD_FRQ_CYCLES || cfg.frq.last_cycle < cfg.frq.first_cycle;
      cfg.frq_set = 1, i++;
    } else if (!strcmp(a, "--nco")) {
      cfg.frq.nco_valid = atoi(v);
      cfg.frq_set = 1, i++;
    } else {
      bad = 1;
    }
    if (bad) {
      usage();
      return 2;
    }
  }
  if (cfg.fmt && !esn0_set) cfg.esn0_db = 14.0;
  if (cfg.threads < 1) cfg.threads = 1;
  if (cfg.p < 1 || cfg.p > 64 || (cfg.p & (cfg.p - 1))) {
    fprintf(stderr, "P must be a power of two up to 64\n");
    return 2;
  }
  if (cfg.replay) return replay_lags(cfg.replay);

  printf("osd_stats: %s, %d bursts, P %d, %d cycles, Es/N0 %.1f dB, spread %.1f dB, offset +/-%.2f GHz, "
         "DGD %s%.2f symbol%s, linewidth %.0f kHz, CD %.0f ps/nm, seed %u, %d threads\n",
         cfg.fmt ? "DP-16QAM" : "DP-QPSK", cfg.bursts, cfg.p, cfg.length, cfg.esn0_db, cfg.spread_db, cfg.freq_max_hz / 1e9,
         cfg.dgd_fixed ? "" : "up to ", cfg.dgd_max, cfg.even_split ? " even split" : "", cfg.linewidth_hz / 1e3,
         cfg.cd_ps_nm, cfg.seed, cfg.threads);
  fflush(stdout);

  records = (record_t *)calloc((size_t)cfg.bursts, sizeof(record_t));
  pthread_t *tid = (pthread_t *)malloc(sizeof(pthread_t) * (size_t)cfg.threads);
  for (int t = 0; t < cfg.threads; t++) pthread_create(&tid[t], NULL, worker, NULL);
  for (int t = 0; t < cfg.threads; t++) pthread_join(tid[t], NULL);
  if (cfg.dump && dump_lags(cfg.dump)) fprintf(stderr, "cannot write %s\n", cfg.dump);

  int *all = (int *)malloc(sizeof(int) * (size_t)cfg.bursts);
  for (int i = 0; i < cfg.bursts; i++) all[i] = i;
  double rate = summarize("all bursts", all, cfg.bursts);

  qsort(all, (size_t)cfg.bursts, sizeof(int), cmp_dgd);
  int decile = cfg.bursts / 10;
  if (decile > 0 && !cfg.dgd_fixed) summarize("worst DGD decile", all + cfg.bursts - decile, decile);

  int pass = rate >= cfg.target;
  printf("%s: acquisition %.3f %% against the %.1f %% target\n", pass ? "PASS" : "FAIL", 100.0 * rate,
         100.0 * cfg.target);
  free(all);
  free(tid);
  free(records);
  return pass ? 0 : 1;
}
