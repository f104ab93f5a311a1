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
  double   cma_mu;
  double   dd_mu;
  int      oracle;
  int      vv_half;
  double   fb_gain;
  double   det_on;
  int      cma_shift;
  int      dd_shift;
  int      fb_shift;
  int      track_shift;
  int      verbose;
} settings_t;

typedef struct {
  double          dgd;
  double          place_err;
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
  b.fmt = 0;
  b.esn0_db = cfg.esn0_db;
  b.power_db = (osd_rng_uniform(&rng) - 0.5) * cfg.spread_db;
  b.freq_hz = (2.0 * osd_rng_uniform(&rng) - 1.0) * cfg.freq_max_hz;
  b.linewidth_hz = cfg.linewidth_hz;
  b.dgd_sym = cfg.dgd_fixed ? cfg.dgd_max : osd_rng_uniform(&rng) * cfg.dgd_max;
  b.pdl_db = cfg.pdl_db;
  b.cd_ps_nm = cfg.cd_ps_nm;
  b.burst_seed = (uint32_t)osd_rng_next(&rng);
  b.channel_key = osd_rng_next(&rng);
  b.floor_rms = cfg.floor_rms;
  b.mode = cfg.mode;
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
  int8_t *lanes[4];
  for (int i = 0; i < 4; i++) lanes[i] = (int8_t *)malloc((size_t)len);
  const osd_burst_t *list[1] = {&b};
  osd_render_adc(list, 1, cfg.seed ^ (uint32_t)index, cfg.floor_rms, first, len, lanes);

  osd_rx_cfg_t rx;
  osd_rx_default_cfg(&rx, cfg.p);
  rx.cd_ps_nm = cfg.cd_ps_nm;
  if (cfg.conf_min >= 0) rx.conf_min = cfg.conf_min;
  if (cfg.slip_pilots >= 0) rx.slip_pilots = cfg.slip_pilots;
  if (cfg.det_on > 0) rx.det_on = cfg.det_on;
  if (cfg.cma_shift > 0) rx.cma_mu = ldexp(1.0, 2 - cfg.cma_shift);
  if (cfg.dd_shift > 0) rx.dd_mu = ldexp(1.0, 3 - cfg.dd_shift);
  if (cfg.fb_shift >= 0 || cfg.track_shift >= 0)
    rx.fb_gain = ldexp(1.0, -((cfg.fb_shift >= 0 ? cfg.fb_shift : 10) + (cfg.track_shift >= 0 ? cfg.track_shift : 10)));
  if (cfg.clk_line_min >= 0) rx.clk_line_min = cfg.clk_line_min;
  if (cfg.cma_mu > 0) rx.cma_mu = cfg.cma_mu;
  if (cfg.dd_mu > 0) rx.dd_mu = cfg.dd_mu;
  rx.oracle_normal = cfg.oracle;
  if (cfg.vv_half > 0) rx.vv_half = cfg.vv_half;
  if (cfg.fb_gain > 0) rx.fb_gain = cfg.fb_gain;
  rx.ctx_tau = osd_burst_true(&b, OSD_TRUE_TAU);
  osd_rx_run(&rx, cfg.length, lanes, first, len, &b, &rec->rx);
  rec->dgd = b.dgd_sym;
  rec->place_err = (double)rec->rx.placed / 2.0 - osd_burst_true(&b, OSD_TRUE_START);

  if (cfg.verbose)
    printf("burst %d pwr %.1f f %.0f dgd %.2f det %d tau_err %.3f line %.4f weak %d conf %.3f nerr %.2f "
           "ferr %.1fMHz sync %d/%.2f swap %d slips %d bad %d snr %.2f ber %.4f acq %d\n",
           index, b.power_db, b.freq_hz / 1e6, b.dgd_sym, rec->rx.detected, rec->rx.tau_err, rec->rx.line_level,
           rec->rx.clk_weak, rec->rx.conf_ratio, rec->rx.normal_err_deg, rec->rx.freq_err_hz / 1e6,
           rec->rx.sync_correct, rec->rx.sync_metric, rec->rx.swap, rec->rx.slips_corrected, rec->rx.bad_blocks,
           rec->rx.snr_db, rec->rx.bits ? (double)rec->rx.bit_errors / rec->rx.bits : 1.0, rec->rx.acquired);
  if (cfg.verbose > 1)
    printf("  lags %.5f %.5f %.5f %.5f %.5f true %.5f\n", rec->rx.freq_lag[0], rec->rx.freq_lag[1],
           rec->rx.freq_lag[2], rec->rx.freq_lag[3], rec->rx.freq_lag[4], osd_burst_true(&b, OSD_TRUE_FREQ));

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
  int acquired = 0, detected = 0, lag_fail = 0, sync = 0, slipped = 0, weak = 0, confident = 0;
  int placed_out = 0, lost_detect = 0, lost_lag = 0, lost_lag_normal = 0, lost_sync = 0, lost_slip = 0;
  int lost_rest = 0, lost_normal = 0, lost_half = 0;
  double f2 = 0.0, n2 = 0.0;
  int nf = 0, nn = 0;
  for (int i = 0; i < n; i++) {
    const osd_rx_result_t *r = &records[members[i]].rx;
    acquired += r->acquired;
    int poor_normal = !r->confident || r->normal_err_deg > 20.0;
    if (!r->acquired) {
      if (!r->detected) lost_detect++;
      else if (r->lag_fail) lost_lag++, lost_lag_normal += poor_normal;
      else if (!r->sync_correct) lost_sync++;
      else if (r->slips_corrected > 0) lost_slip++;
      else lost_rest++;
      if (r->detected) lost_normal += poor_normal, lost_half += fabs(r->tau_err) > 0.25;
    }
    if (!r->detected) continue;
    detected++;
    confident += r->confident;
    placed_out += fabs(records[members[i]].place_err) > 16.0;
    lag_fail += r->lag_fail;
    sync += r->sync_correct;
    slipped += r->bad_blocks > 0 || r->slips_corrected > 0;
    weak += r->clk_weak;
    ferr[nf++] = fabs(r->freq_err_hz);
    f2 += r->freq_err_hz * r->freq_err_hz;
    nerr[nn++] = r->normal_err_deg;
    n2 += r->normal_err_deg * r->normal_err_deg;
  }
  qsort(ferr, (size_t)nf, sizeof(double), cmp_double);
  qsort(nerr, (size_t)nn, sizeof(double), cmp_double);
  double rate = n ? (double)acquired / n : 0.0;
  printf("%s\n", title);
  printf("  bursts                 %d\n", n);
  printf("  detected               %d\n", detected);
  printf("  acquired               %d (%.3f %%)\n", acquired, 100.0 * rate);
  printf("  frame sync correct     %d\n", sync);
  printf("  slipped                %d\n", slipped);
  printf("  clock line weak        %d\n", weak);
  printf("  confident              %d\n", confident);
  printf("  placed beyond 16 sym   %d\n", placed_out);
  printf("  lost: detection        %d\n", lost_detect);
  printf("  lost: freq unwrap      %d (%d with normal error above 20 deg or identity seed)\n", lost_lag,
         lost_lag_normal);
  printf("  lost: frame sync       %d\n", lost_sync);
  printf("  lost: slip corrected   %d\n", lost_slip);
  printf("  lost: errors or noise  %d\n", lost_rest);
  printf("  lost with poor normal  %d\n", lost_normal);
  printf("  lost with half-symbol clock error %d\n", lost_half);
  printf("  freq error rms         %.1f MHz\n", nf ? sqrt(f2 / nf) / 1e6 : 0.0);
  printf("  freq error 99 %%        %.1f MHz\n", percentile(ferr, nf, 0.99) / 1e6);
  printf("  freq error 99.9 %%      %.1f MHz\n", percentile(ferr, nf, 0.999) / 1e6);
  printf("  lag unwrap failures    %d\n", lag_fail);
  printf("  normal error rms       %.3f deg\n", nn ? sqrt(n2 / nn) : 0.0);
  printf("  normal error 99 %%      %.3f deg\n", percentile(nerr, nn, 0.99));
  printf("  normal error max       %.3f deg\n", nn ? nerr[nn - 1] : 0.0);
  free(ferr);
  free(nerr);
  return rate;
}

static int cmp_dgd(const void *a, const void *b) {
  double x = records[*(const int *)a].dgd, y = records[*(const int *)b].dgd;
  if (x != y) return (x > y) - (x < y);
  return *(const int *)a - *(const int *)b;
}

static void usage(void) {
  fprintf(stderr,
          "osd_stats [-n bursts] [-j threads] [-p P] [-l cycles] [-s seed] [-e esn0_db] [-w spread_db]\n"
          "          [-f freq_max_hz] [-d dgd_max] [-D] [-E] [-L linewidth_hz] [-g pdl_db] [-c cd_ps_nm]\n"
          "          [-F floor_lsb] [-t target] [-M mode] [-v]\n"
          "  receiver settings, register reset values unless given:\n"
          "          [-C conf_min] [-S slip_pilots] [-K clk_line_min] [-V vv_half] [-a cma_mu] [-b dd_mu]\n"
          "          [-G freq_feedback_gain] [-O det_on] [-A cma_shift] [-B dd_shift] [-H freq_fb_shift]\n"
          "          [-R freq_track_shift] [-T]\n"
          "  -D  every burst at the maximum DGD   -E  even principal-state split\n"
          "  -T  seed from the true normal        -v  one line per burst\n");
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

  for (int i = 1; i < argc; i++) {
    const char *a = argv[i];
    const char *v = i + 1 < argc ? argv[i + 1] : "0";
    if (!strcmp(a, "-n")) cfg.bursts = atoi(v), i++;
    else if (!strcmp(a, "-j")) cfg.threads = atoi(v), i++;
    else if (!strcmp(a, "-p")) cfg.p = atoi(v), i++;
    else if (!strcmp(a, "-l")) cfg.length = atoi(v), i++;
    else if (!strcmp(a, "-s")) cfg.seed = (uint32_t)strtoul(v, NULL, 0), i++;
    else if (!strcmp(a, "-e")) cfg.esn0_db = atof(v), i++;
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
    else if (!strcmp(a, "-a")) cfg.cma_mu = atof(v), i++;
    else if (!strcmp(a, "-b")) cfg.dd_mu = atof(v), i++;
    else if (!strcmp(a, "-D")) cfg.dgd_fixed = 1;
    else if (!strcmp(a, "-T")) cfg.oracle = 1;
    else if (!strcmp(a, "-V")) cfg.vv_half = atoi(v), i++;
    else if (!strcmp(a, "-G")) cfg.fb_gain = atof(v), i++;
    else if (!strcmp(a, "-E")) cfg.even_split = 1;
    else if (!strcmp(a, "-O")) cfg.det_on = atof(v), i++;
    else if (!strcmp(a, "-A")) cfg.cma_shift = atoi(v), i++;
    else if (!strcmp(a, "-B")) cfg.dd_shift = atoi(v), i++;
    else if (!strcmp(a, "-H")) cfg.fb_shift = atoi(v), i++;
    else if (!strcmp(a, "-R")) cfg.track_shift = atoi(v), i++;
    else if (!strcmp(a, "-v")) cfg.verbose++;
    else {
      usage();
      return 2;
    }
  }
  if (cfg.threads < 1) cfg.threads = 1;
  if (cfg.p < 1 || cfg.p > 64 || (cfg.p & (cfg.p - 1))) {
    fprintf(stderr, "P must be a power of two up to 64\n");
    return 2;
  }

  printf("osd_stats: %d bursts, P %d, %d cycles, Es/N0 %.1f dB, spread %.1f dB, offset +/-%.2f GHz, "
         "DGD %s%.2f symbol%s, linewidth %.0f kHz, CD %.0f ps/nm, seed %u, %d threads\n",
         cfg.bursts, cfg.p, cfg.length, cfg.esn0_db, cfg.spread_db, cfg.freq_max_hz / 1e9,
         cfg.dgd_fixed ? "" : "up to ", cfg.dgd_max, cfg.even_split ? " even split" : "", cfg.linewidth_hz / 1e3,
         cfg.cd_ps_nm, cfg.seed, cfg.threads);
  fflush(stdout);

  records = (record_t *)calloc((size_t)cfg.bursts, sizeof(record_t));
  pthread_t *tid = (pthread_t *)malloc(sizeof(pthread_t) * (size_t)cfg.threads);
  for (int t = 0; t < cfg.threads; t++) pthread_create(&tid[t], NULL, worker, NULL);
  for (int t = 0; t < cfg.threads; t++) pthread_join(tid[t], NULL);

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
