// =============================================================================
// osd_model_rx.c : double-precision receiver of the architecture
// =============================================================================

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "osd_model.h"

void osd_freq_default(osd_freq_search_t *s) {
  static const int lags[] = {1, 4, 7, 10, 12, 14, 15, 16};
  memset(s, 0, sizeof(*s));
  s->count = 8;
  for (int k = 0; k < s->count; k++) {
    s->lag[k] = lags[k];
    s->weight[k] = 1.0;
  }
  s->coarse_div = 64;
  s->coarse_half = 20;
  s->fine_div = 512;
  s->fine_half = 4;
  s->first_cycle = 1;
  s->last_cycle = 7;
  s->nco_valid = 28;
}

void osd_rx_default_cfg(osd_rx_cfg_t *cfg, int p) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->p = p;
  cfg->det_on = 8192.0;
  cfg->det_count = 2;
  cfg->clk_line_min = 1024.0 / 65536.0;
  cfg->clk_weight = 1.0;
  // the layout build's Stokes window holds a quarter of the vectors, so its
  // confidence limits are lower (register reset values of STK_CFG)
  cfg->conf_min = (p < 64 ? 39322.0 : 51200.0) / 65536.0;
  cfg->power_min = (p < 64 ? 26624.0 : 24576.0) / 65536.0;
  cfg->sync_min = 16384.0 / 65536.0;
  cfg->vv_half = 8;
  cfg->slip_pilots = 4;
  cfg->cma_delay = 14;
  cfg->dd_delay = 38;
  cfg->cma_shift = 7;
  cfg->cma_fast_shift = 6;
  cfg->cma_fast_cycles = 8;
  cfg->cma_pre_scale = 0;
  cfg->dd_shift = 9;
  cfg->quad_cycles = 4;
  cfg->ng = p < 16 ? p : 16;
  cfg->ctx_tau = 0.0;
  cfg->cd_ps_nm = 340.0;
  cfg->fb_delay = 25;
  cfg->fb_gain = 1.0 / 32.0;
  cfg->trial_enable = 1;
  cfg->dd_enable = 1;
  cfg->pmd_mode = OSD_PMD_FIXED;
  cfg->pmd_table = 1;
  cfg->trial_score = 0;
  osd_freq_default(&cfg->frq);
  osd_rx_set_qam_cfg(cfg, OSD_QAM_CFG_RESET);
}

void osd_rx_set_qam_cfg(osd_rx_cfg_t *cfg, uint32_t word) {
  cfg->rde_shift = (int)(word & 0xF);
  cfg->dd16_shift = (int)((word >> 4) & 0xF);
  cfg->rde_cycles = (int)((word >> 8) & 0xFF);
  cfg->bps_half = (int)((word >> 16) & 0xF);
}

// Squared distance to the nearest point after a turn of k/64. QPSK symbols
// take the QPSK grid because a QPSK point sits on a 16QAM point 26.6 degrees
// away, which would pull the search off the preamble and pilots.
static double bps_metric(osd_cplx z, int k, int data16) {
  const double a = data16 ? 1.0 / sqrt(10.0) : 1.0 / sqrt(2.0);
  const double top = data16 ? 3.0 * a : a;
  osd_cplx r = z * cexp(-2.0 * M_PI * I * k / 64.0);
  double d = 0.0;
  double v[2] = {creal(r), cimag(r)};
  for (int axis = 0; axis < 2; axis++) {
    double level = 2.0 * a * floor(v[axis] / (2.0 * a)) + a;
    level = fmax(-top, fmin(top, level));
    double gap = fmin(fabs(v[axis] - level), 255.0 / 512.0);
    d += gap * gap;
  }
  return d;
}

// -----------------------------------------------------------------------------
// Periodogram peak over the lag sums, coarse grid then fine grid
// -----------------------------------------------------------------------------
static double periodogram(const osd_freq_search_t *s, const osd_cplx *sums, double g) {
  double j = 0.0;
  for (int k = 0; k < s->count; k++) j += s->weight[k] * creal(sums[k] * cexp(-2.0 * M_PI * I * g * s->lag[k]));
  return j;
}

double osd_freq_search(const osd_freq_search_t *s, const osd_cplx *sums) {
  int coarse = -s->coarse_half;
  double best = -INFINITY;
  for (int i = -s->coarse_half; i <= s->coarse_half; i++) {
    double j = periodogram(s, sums, (double)i / s->coarse_div);
    if (j > best) {
      best = j;
      coarse = i;
    }
  }

  osd_cplx turned[OSD_FRQ_MAX_LAGS];
  for (int k = 0; k < s->count; k++)
    turned[k] = sums[k] * cexp(-2.0 * M_PI * I * (double)coarse * s->lag[k] / s->coarse_div);
  int fine = -s->fine_half;
  best = -INFINITY;
  for (int i = -s->fine_half; i <= s->fine_half; i++) {
    double j = periodogram(s, turned, (double)i / s->fine_div);
    if (j > best) {
      best = j;
      fine = i;
    }
  }
  return ((double)coarse / s->coarse_div + (double)fine / s->fine_div) / 4.0;
}

static int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

static double wrap_half(double v) {
  v = fmod(v, 1.0);
  if (v >= 0.5) v -= 1.0;
  if (v < -0.5) v += 1.0;
  return v;
}

// cubic Lagrange over points i-1 .. i+2
static osd_cplx interp(const osd_cplx *v, int64_t len, double pos) {
  int64_t i = (int64_t)floor(pos);
  double mu = pos - (double)i;
  if (i - 1 < 0 || i + 2 >= len) return 0.0;
  double c0 = -mu * (mu - 1.0) * (mu - 2.0) / 6.0;
  double c1 = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0;
  double c2 = -(mu + 1.0) * mu * (mu - 2.0) / 2.0;
  double c3 = (mu + 1.0) * mu * (mu - 1.0) / 6.0;
  return c0 * v[i - 1] + c1 * v[i] + c2 * v[i + 1] + c3 * v[i + 2];
}

osd_cplx osd_interp_cubic(const osd_cplx *v, int64_t len, double pos) { return interp(v, len, pos); }

// windowed sinc over 32 points, for the interpolator study only
static osd_cplx interp_sinc(const osd_cplx *v, int64_t len, double pos) {
  int64_t i = (int64_t)floor(pos);
  double mu = pos - (double)i;
  if (i - 15 < 0 || i + 16 >= len) return 0.0;
  osd_cplx acc = 0.0;
  for (int k = -15; k <= 16; k++) {
    double t = (double)k - mu;
    double sinc = fabs(t) < 1e-12 ? 1.0 : sin(M_PI * t) / (M_PI * t);
    double window = 0.5 + 0.5 * cos(M_PI * t / 17.0);
    acc += sinc * window * v[i + k];
  }
  return acc;
}

static osd_cplx decide_qpsk(osd_cplx z, int *bits) {
  int b0 = creal(z) < 0.0;
  int b1 = cimag(z) < 0.0;
  *bits = b0 | (b1 << 1);
  return osd_qpsk(b0, b1);
}

// -----------------------------------------------------------------------------
// Cause of a lost burst, the first estimate outside its bound
// -----------------------------------------------------------------------------
// At a DGD above a quarter symbol with each transmitted polarization mostly on
// one principal state, both halves serve, so the clock rule is waived there.
// -----------------------------------------------------------------------------
// Step scale from the preamble PDL estimate
// -----------------------------------------------------------------------------
// PDL of the Stokes cloud of the input samples over [begin, end), noise
// included, as the Stokes unit reports it
static double pdl_estimate_db(const osd_cplx *x, const osd_cplx *y, int64_t begin, int64_t end) {
  double mean[4] = {0.0, 0.0, 0.0, 0.0};
  for (int64_t i = begin; i < end; i++) {
    double st[3];
    osd_stokes_of(x[i], y[i], st);
    mean[0] += creal(x[i] * conj(x[i]) + y[i] * conj(y[i]));
    for (int a = 0; a < 3; a++) mean[a + 1] += st[a];
  }
  if (mean[0] <= 0.0) return 0.0;
  double r = sqrt(mean[1] * mean[1] + mean[2] * mean[2] + mean[3] * mean[3]) / mean[0];
  if (r >= 65535.0 / 65536.0) return 32767.0 / 256.0;
  return 10.0 * log10((1.0 + r) / (1.0 - r));
}

// scale s in U1.8, 1 / (1 + r) of the estimate in 1/8 dB steps up to 4 dB
static int step_scale_code(double pdl_db) {
  int q88 = (int)floor(pdl_db * 256.0);
  int k = (int)floor((q88 + 16) / 32.0);
  k = k < 0 ? 0 : (k > 32 ? 32 : k);
  return (int)lround(128.0 * (1.0 + pow(10.0, -k / 80.0)));
}

// scale of a CMA step, three quarters of s on the payload and, with
// cma_pre_scale, on the closed part of the preamble loop
static double cma_scale(const osd_rx_cfg_t *cfg, int s_code, int c) {
  int first = cfg->cma_pre_scale ? OSD_CMA_SCALE_FROM : OSD_PRE_CYCLES;
  return (c < first ? s_code : s_code - s_code / 4) / 256.0;
}

// CMA runs over the preamble, and over a DP-QPSK payload with dd_enable low
static int cma_cycle(const osd_rx_cfg_t *cfg, int c, int qam) {
  return c < OSD_PRE_CYCLES || (!qam && !cfg->dd_enable);
}

static int loss_cause(const osd_rx_result_t *res, const osd_burst_t *truth) {
  double split = creal(truth->psp_basis[0][0] * conj(truth->psp_basis[0][0]));
  int both_halves = truth->dgd_sym > 0.25 && fabs(2.0 * split - 1.0) >= 0.6;
  if (!res->detected || !res->truth_valid || fabs(res->place_err) > OSD_LOSS_PLACE_SYM) return OSD_LOSS_DETECTION;
  if (fabs(res->gain_err_db) > OSD_LOSS_GAIN_DB) return OSD_LOSS_GAIN;
  if (fabs(res->tau_err) > OSD_LOSS_CLOCK_SYM && !both_halves) return OSD_LOSS_CLOCK;
  if (!res->confident || res->normal_err_deg > OSD_LOSS_NORMAL_DEG) return OSD_LOSS_NORMAL;
  if (fabs(res->freq_err_hz) > OSD_LOSS_FREQ_HZ) return OSD_LOSS_FREQUENCY;
  if (!res->sync_correct) return OSD_LOSS_SYNC;
  if (res->slips_corrected > 0 || res->late_bad_blocks > 0) return OSD_LOSS_SLIP;
  return OSD_LOSS_CONVERGENCE;
}

static void farrow(const osd_rx_cfg_t *cfg, osd_cplx *const in[2], int64_t len, double base, double gain, int from,
                   int to, osd_cplx *z[2]) {
  for (int pol = 0; pol < 2; pol++)
    for (int m = from; m < to; m++) {
      double pos = base + m;
      z[pol][m] = gain * (cfg->interp_sinc ? interp_sinc(in[pol], len, pos) : interp(in[pol], len, pos));
    }
}

void osd_rx_run(const osd_rx_cfg_t *cfg, int length, int8_t *const lanes[4], int64_t first, int len,
                const osd_burst_t *truth, osd_rx_result_t *res) {
  double *analog[4];
  for (int lane = 0; lane < 4; lane++) {
    analog[lane] = (double *)malloc(sizeof(double) * (size_t)len);
    for (int i = 0; i < len; i++) analog[lane][i] = lanes[lane][i];
  }
  osd_rx_run_analog(cfg, length, analog, first, len, truth, res);
  for (int lane = 0; lane < 4; lane++) free(analog[lane]);
}

void osd_rx_run_analog(const osd_rx_cfg_t *cfg, int length, double *const lanes[4], int64_t first, int len,
                       const osd_burst_t *truth, osd_rx_result_t *res) {
  memset(res, 0, sizeof(*res));
  const int p = cfg->p;
  const int ns = 2 * p;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  osd_cplx *in[2];
  for (int pol = 0; pol < 2; pol++) {
    in[pol] = (osd_cplx *)malloc(sizeof(osd_cplx) * (size_t)len);
    for (int i = 0; i < len; i++) in[pol][i] = lanes[2 * pol][i] + I * lanes[2 * pol + 1][i];
  }
  int any_skew = 0;
  for (int lane = 0; lane < 4; lane++) any_skew |= cfg->skew[lane] != 0.0;
  if (any_skew) {
    for (int pol = 0; pol < 2; pol++) {
      osd_cplx *re = (osd_cplx *)malloc(sizeof(osd_cplx) * (size_t)len);
      osd_cplx *im = (osd_cplx *)malloc(sizeof(osd_cplx) * (size_t)len);
      for (int i = 0; i < len; i++) {
        re[i] = creal(in[pol][i]);
        im[i] = cimag(in[pol][i]);
      }
      for (int i = 0; i < len; i++)
        in[pol][i] = creal(interp(re, len, i + cfg->skew[2 * pol])) +
                     I * creal(interp(im, len, i + cfg->skew[2 * pol + 1]));
      free(re);
      free(im);
    }
  }
  osd_cplx *x = in[0], *y = in[1];

  // ---------------------------------------------------------------------------
  // Detection on 16-sample sub-blocks, power in FE units (ADC LSB / 4)
  // ---------------------------------------------------------------------------
  int run = 0;
  int64_t placed = -1;
  for (int j = 0; j + 16 <= len; j += 16) {
    double pw = 0.0;
    for (int i = j; i < j + 16; i++) pw += creal(x[i] * conj(x[i]) + y[i] * conj(y[i]));
    pw *= 16.0;
    run = pw > cfg->det_on ? run + 1 : 0;
    if (run == cfg->det_count) {
      placed = first + j - 16 * (cfg->det_count - 1);
      break;
    }
  }
  osd_cplx *z[2] = {NULL, NULL};
  osd_cplx *yo[2] = {NULL, NULL};
  osd_cplx *dd[2] = {NULL, NULL};
  double *phi[2] = {NULL, NULL};
  osd_cplx *sub4[2] = {NULL, NULL};
  double *bps[2] = {NULL, NULL};
  osd_cplx *pre_sym[2] = {NULL, NULL};
  int *block_err = NULL;
  osd_cplx (*pending)[4][OSD_NTAPS] = NULL;
  if (placed < 0) goto done;
  res->detected = 1;
  res->placed = placed;
  int64_t t0 = floor_div(placed, ns);
  res->t0 = t0;
  int64_t win0 = floor_div(placed - 32, ns) * ns;
  int nwin = length + 1 + (34 + p - 1) / p;
  if ((t0 + 31) * ns - first >= len || win0 - 16 < first || win0 + (int64_t)nwin * ns + 16 - first > len)
    goto done;

  // ---------------------------------------------------------------------------
  // Burst gain over t0 + 2 .. t0 + 5
  // ---------------------------------------------------------------------------
  // The total T covers 8P samples, so the mean sample power is T / (8 P).
  double total = 0.0;
  for (int64_t s = (t0 + 2) * ns; s < (t0 + 6) * ns; s++) {
    int64_t i = s - first;
    total += 16.0 * creal(x[i] * conj(x[i]) + y[i] * conj(y[i]));
  }
  double sample_power = total / (8.0 * p);
  double gain_code = sample_power > 0.0 ? round(2048.0 * 512.0 * sqrt(2.0 / sample_power)) : 65535.0;
  if (gain_code > 65535.0) gain_code = 65535.0;
  res->gain_code = gain_code;
  double gain = 4.0 * gain_code / (2048.0 * 512.0);

  // ---------------------------------------------------------------------------
  // Clock phase from the four-Stokes line over t0 + 2 .. t0 + 30
  // ---------------------------------------------------------------------------
  {
    osd_cplx c[4] = {0, 0, 0, 0};
    double s0_sum = 0.0;
    for (int64_t s = (t0 + 2) * ns; s < (t0 + 31) * ns; s++) {
      if (s - floor_div(s, ns) * ns >= p) continue;
      int64_t i = s - first;
      double sign = (s & 1) ? -1.0 : 1.0;
      osd_cplx xa = x[i], ya = y[i], xb = x[i + 1], yb = y[i + 1];
      double sp[4], sx[4];
      sp[0] = creal(xa * conj(xa) + ya * conj(ya));
      sp[1] = creal(xa * conj(xa) - ya * conj(ya));
      sp[2] = 2.0 * creal(xa * conj(ya));
      sp[3] = -2.0 * cimag(xa * conj(ya));
      sx[0] = creal(xa * conj(xb) + ya * conj(yb));
      sx[1] = creal(xa * conj(xb) - ya * conj(yb));
      sx[2] = creal(xa * conj(yb) + xb * conj(ya));
      sx[3] = -cimag(xa * conj(yb) + xb * conj(ya));
      for (int k = 0; k < 4; k++) c[k] += sign * (sp[k] + I * cfg->clk_weight * sx[k]);
      s0_sum += sp[0];
    }
    osd_cplx zc = c[0] * c[0] - c[1] * c[1] - c[2] * c[2] - c[3] * c[3];
    double angle = carg(zc) / 2.0;
    double tau = angle / (2.0 * M_PI);
    if (creal(c[0] * cexp(-I * angle)) < 0.0) tau += 0.5;
    tau = fmod(tau, 1.0);
    if (tau < 0) tau += 1.0;
    for (int k = 0; k < 4; k++) res->clk_line[k] = c[k];
    res->line_level = sqrt(cabs(zc)) / s0_sum;
    res->clk_weak = res->line_level < cfg->clk_line_min;
    res->tau = res->clk_weak ? cfg->ctx_tau : tau;
  }
  osd_pmd_line_entries(x, y, (t0 + 2) * ns - first, 29, p, res);
  if (cfg->oracle_half && truth) res->tau = osd_burst_true(truth, OSD_TRUE_TAU);
  double tau = res->tau;

  // ---------------------------------------------------------------------------
  // Stokes plane fit over every sample of t0 + 2 .. t0 + 16
  // ---------------------------------------------------------------------------
  osd_cplx seed_a = 1.0, seed_b = 0.0;
  {
    double mean[4] = {0, 0, 0, 0}, mom[3][3] = {{0}};
    int count = 0;
    for (int64_t cyc = t0 + 2; cyc <= t0 + 16; cyc++) {
      for (int j = 0; j < ns; j++) {
        int64_t i = cyc * ns + j - first;
        double st[3];
        osd_stokes_of(x[i], y[i], st);
        mean[0] += creal(x[i] * conj(x[i]) + y[i] * conj(y[i]));
        for (int a = 0; a < 3; a++) {
          mean[a + 1] += st[a];
          for (int b = 0; b < 3; b++) mom[a][b] += st[a] * st[b];
        }
        count++;
      }
    }
    double cov[3][3];
    for (int a = 0; a < 4; a++) mean[a] /= count;
    for (int a = 0; a < 3; a++)
      for (int b = 0; b < 3; b++) cov[a][b] = mom[a][b] / count - mean[a + 1] * mean[b + 1];
    double values[3], vectors[3][3];
    osd_eigen_sym3(cov, values, vectors);
    double sign = (vectors[0][0] + vectors[0][2] < 0) ? -1.0 : 1.0;
    for (int a = 0; a < 3; a++) res->normal[a] = sign * vectors[0][a];
    res->conf_ratio = (values[1] > 0 && values[0] < values[1]) ? values[0] / values[1] : 1.0;
    // flat (not a line), not a point, not a ball
    double spread = (values[2] > 0 && values[1] < values[2]) ? values[1] / values[2] : 1.0;
    res->confident = spread >= cfg->conf_min && values[2] >= cfg->power_min * mean[0] * mean[0] &&
                     res->conf_ratio < 65470.0 / 65536.0;
    if (cfg->oracle_normal && truth) {
      double dot = 0.0;
      for (int a = 0; a < 3; a++) dot += truth->normal[a] * res->normal[a];
      for (int a = 0; a < 3; a++) res->normal[a] = (dot < 0 ? -1.0 : 1.0) * truth->normal[a];
      res->confident = 1;
    }
    if (res->confident) {
      const double *n = res->normal;
      if (n[0] > -1.0 + 1e-12) {
        seed_a = sqrt((1.0 + n[0]) / 2.0);
        seed_b = (n[1] - I * n[2]) / sqrt(2.0 * (1.0 + n[0]));
      } else {
        seed_a = 0.0;
        seed_b = 1.0;
      }
    }
  }

  // ---------------------------------------------------------------------------
  // Farrow output, gained, samples -8 .. nwin * ns + 8 of the window
  // ---------------------------------------------------------------------------
  // Stored offset of the ONU context, stood in for by the true offset in the
  // context's format. The group delay moves a measured clock phase only, after
  // the PMD estimate has been taken on the raw phase.
  double tau_interp = tau;
  res->offset_valid = cfg->offset_fix == OSD_FIX_SEED && truth;
  if (res->offset_valid) {
    double stored = cfg->stored_set ? cfg->stored_turns : osd_burst_true(truth, OSD_TRUE_FREQ);
    double code = round(stored * 4194304.0);
    res->offset_code = (int)fmax(-524288.0, fmin(524287.0, code));
    res->clk_step_code = res->clk_weak ? 0 : osd_clk_step(res->offset_code, osd_gd_coef(p, cfg->cd_ps_nm));
    int phase = (int)(lround(tau * 65536.0) & 0xFFFF);
    if (res->clk_step_code) tau_interp = ((phase + res->clk_step_code) & 0xFFFF) / 65536.0;
  }

  const int zoff = 8;
  const int zlen = nwin * ns + 16;
  double farrow_base = (double)(win0 - first) - zoff + 2.0 * tau_interp;
  for (int pol = 0; pol < 2; pol++) z[pol] = (osd_cplx *)malloc(sizeof(osd_cplx) * (size_t)zlen);
  farrow(cfg, in, len, farrow_base, gain, 0, zlen, z);

  // ---------------------------------------------------------------------------
  // Seeded taps, with the PMD filter of each half
  // ---------------------------------------------------------------------------
  osd_cplx h[4][OSD_NTAPS];
  osd_cplx seed_taps[2][4][OSD_NTAPS], trial_taps[2][4][OSD_NTAPS];
  const osd_cplx seed[4] = {seed_a, seed_b, -conj(seed_b), conj(seed_a)};
  osd_pmd_seed(cfg, truth, seed, res, seed_taps, trial_taps);
  const int stride = p / cfg->ng;

  // ---------------------------------------------------------------------------
  // Half-symbol trial on the snapshot of t0 + 4 and t0 + 5
  // ---------------------------------------------------------------------------
  int shift = 0;
  if (cfg->trial_enable && !(cfg->oracle_half && truth)) {
    double score[2];
    shift = osd_pmd_trial(p, in, (t0 + 4) * ns - first, gain, tau_interp, cfg->trial_score, trial_taps, score);
    res->trial_d0 = score[0];
    res->trial_dh = score[1];
    res->trial_done = 1;
  }
  memcpy(h, seed_taps[shift != 0], sizeof(h));
  res->shift = shift;
  if (cfg->estimates_only) {
    if (truth) osd_pmd_judge(truth, res);
    goto done;
  }

  // ---------------------------------------------------------------------------
  // Step scale of the burst, from the Stokes window of the seed
  // ---------------------------------------------------------------------------
  const int s_code =
      cfg->pdl_scale_off ? 256 : step_scale_code(pdl_estimate_db(x, y, (t0 + 2) * ns - first, (t0 + 17) * ns - first));

  // ---------------------------------------------------------------------------
  // Per-burst state
  // ---------------------------------------------------------------------------
  const osd_freq_search_t *frq = &cfg->frq;
  const int nco_valid = frq->nco_valid;
  const int nsw = nwin * p;
  const int nsub = nsw / 4;
  const int pending_len = nwin + cfg->dd_delay + 2;
  pending = calloc((size_t)pending_len, sizeof(*pending));
  for (int pol = 0; pol < 2; pol++) {
    yo[pol] = (osd_cplx *)calloc((size_t)nsw, sizeof(osd_cplx));
    dd[pol] = (osd_cplx *)calloc((size_t)nsw, sizeof(osd_cplx));
    phi[pol] = (double *)calloc((size_t)nsub, sizeof(double));
    sub4[pol] = (osd_cplx *)calloc((size_t)nsub, sizeof(osd_cplx));
  }
  double *nco_ph = (double *)calloc((size_t)nsw, sizeof(double));
  double *fb_step = (double *)calloc((size_t)(nwin + cfg->fb_delay + 2), sizeof(double));

  const int npre = OSD_PRE_CYCLES * p;
  const uint32_t pre_seed[2] = {OSD_SEED_PRE_X, OSD_SEED_PRE_Y};
  for (int s = 0; s < 2; s++) {
    uint8_t *bits = (uint8_t *)malloc((size_t)(2 * npre));
    pre_sym[s] = (osd_cplx *)malloc(sizeof(osd_cplx) * (size_t)npre);
    osd_lfsr_pairs(pre_seed[s], npre, bits);
    for (int q = 0; q < npre; q++) pre_sym[s][q] = osd_qpsk(bits[2 * q], bits[2 * q + 1]);
    free(bits);
  }
  uint32_t pil_state[2] = {OSD_SEED_PIL_X, OSD_SEED_PIL_Y};

  const int c_det = (int)((placed - win0) / 2);
  const int npay = (length - OSD_PRE_CYCLES) * p;
  const int nblocks = (npay + OSD_PILOT_PERIOD - 1) / OSD_PILOT_PERIOD;
  block_err = (int *)calloc((size_t)(2 * nblocks + 2), sizeof(int));
  const int nco_first = nco_valid * p;
  const int sub_first = nco_first / 4;
  const int quad_last = (nco_valid + cfg->quad_cycles) * p / 4 - 1;
  const int hw = cfg->vv_half < 15 ? (cfg->vv_half < p / 4 ? cfg->vv_half : p / 4) : (15 < p / 4 ? 15 : p / 4);
  const int frq_last = frq->last_cycle < OSD_FRQ_CYCLES ? frq->last_cycle : OSD_FRQ_CYCLES - 1;

  int sync_done = 0, swap = 0, quad_done = 0;
  int l0[2] = {c_det, c_det};
  int quad[2] = {0, 0};
  int burst_end[2] = {c_det + length * p, c_det + length * p};
  int sub_next = sub_first, sym_next = sub_first;
  double theta_prev[2] = {0, 0};
  int slip_run[2] = {0, 0}, slip_rot[2] = {0, 0};
  double fest = 0.0, nco_acc = 0.0;
  osd_cplx snr_cross = 0.0;
  double snr_power = 0.0;
  long snr_count = 0;

  // 16QAM payload state
  const int qam = cfg->fmt == 1;
  const int hb = cfg->bps_half < p / 4 ? cfg->bps_half : p / 4;
  const int lag = qam && hb > hw ? hb : hw;
  const int dd_first_cycle = OSD_PRE_CYCLES + (qam ? cfg->rde_cycles : 0);
  int dd_first_cycle_taken = -1;
  if (qam)
    for (int pol = 0; pol < 2; pol++) bps[pol] = (double *)calloc((size_t)nsub * 16, sizeof(double));

  // ---------------------------------------------------------------------------
  // Main path, cycle by cycle
  // ---------------------------------------------------------------------------
  for (int c = 0; c < nwin; c++) {
    for (int f = 0; f < 4; f++)
      for (int k = 0; k < OSD_NTAPS; k++) h[f][k] += pending[c][f][k];

    // PMD rotation and group delay at the frequency offset, once it is known
    if ((cfg->offset_fix == OSD_FIX_ESTIMATE || cfg->offset_fix == OSD_FIX_CONTEXT) &&
        c == (cfg->offset_fix == OSD_FIX_CONTEXT ? 0 : nco_valid)) {
      double f_turns = cfg->offset_fix == OSD_FIX_CONTEXT && truth ? osd_burst_true(truth, OSD_TRUE_FREQ) : res->freq_est;
      farrow_base += osd_pmd_offset_fix(res, shift, f_turns, p, cfg->cd_ps_nm, h);
      int from = 2 * c * p + zoff - 8;
      farrow(cfg, in, len, farrow_base, gain, from < 0 ? 0 : from, zlen, z);
    }

    // butterfly at the burst's shift
    for (int l = 0; l < p; l++) {
      int n = c * p + l;
      osd_cplx out[2] = {0, 0};
      for (int k = 0; k < OSD_NTAPS; k++) {
        int m = 2 * n + 4 - k + zoff + shift;
        out[0] += h[0][k] * z[0][m] + h[1][k] * z[1][m];
        out[1] += h[2][k] * z[0][m] + h[3][k] * z[1][m];
      }
      yo[0][n] = out[0];
      yo[1][n] = out[1];
    }

    // delayed block CMA, fast step first
    if (cma_cycle(cfg, c, qam) && c + cfg->cma_delay < pending_len && !cfg->adapt_off) {
      int step_shift = c < cfg->cma_fast_cycles ? cfg->cma_fast_shift : cfg->cma_shift;
      double mu = ldexp(1.0, 2 - step_shift) * cma_scale(cfg, s_code, c) / cfg->ng;
      for (int g = 0; g < cfg->ng; g++) {
        int n = c * p + g * stride;
        for (int r = 0; r < 2; r++) {
          osd_cplx e = yo[r][n] * fmax(1.0 - creal(yo[r][n] * conj(yo[r][n])), -2.0);
          for (int q = 0; q < 2; q++)
            for (int k = 0; k < OSD_NTAPS; k++)
              pending[c + cfg->cma_delay][2 * r + q][k] += mu * e * conj(z[q][2 * n + 4 - k + zoff + shift]);
        }
      }
    }

    // radius-directed LMS on 16QAM payloads until the first decision-directed error reaches the tap
    // update, where the first two errors take the places of the two cycles before them
    int rde_live = cfg->rde_keep || !(dd_first_cycle_taken >= 0 && c >= dd_first_cycle_taken + OSD_ERR_TRAIL - 2);
    if (cfg->rde_keep == 2 && (c & 1)) rde_live = 0;
    const int rde_delay = cfg->rde_delay > 0 ? cfg->rde_delay : cfg->cma_delay;
    if (qam && c >= OSD_PRE_CYCLES && rde_live && c + rde_delay < pending_len && !cfg->adapt_off &&
        c * p + (cfg->ng - 1) * stride < c_det + length * p) {
      int payload_cycle = c - OSD_PRE_CYCLES;
      int fast = payload_cycle < cfg->rde_fast_cycles;
      int cma_kept = payload_cycle < cfg->cma_keep_cycles;
      int step_shift = cma_kept ? cfg->cma_shift : (fast ? cfg->rde_fast_shift : cfg->rde_shift);
      double mu = ldexp(1.0, 2 - step_shift) * (s_code / 256.0) / cfg->ng;
      for (int g = 0; g < cfg->ng; g++) {
        int n = c * p + g * stride;
        for (int r = 0; r < 2; r++) {
          double power = creal(yo[r][n] * conj(yo[r][n]));
          double ring = cma_kept ? 1.0 : (power < 0.6 ? 0.2 : (power < 1.4 ? 1.0 : 1.8));
          osd_cplx e = yo[r][n] * fmax(ring - power, -2.0);
          for (int q = 0; q < 2; q++)
            for (int k = 0; k < OSD_NTAPS; k++)
              pending[c + rde_delay][2 * r + q][k] += mu * e * conj(z[q][2 * n + 4 - k + zoff + shift]);
        }
      }
    }

    // fourth-power lag sums per cycle, every lag up to 16
    if (c < OSD_FRQ_CYCLES) {
      for (int n = c * p; n < (c + 1) * p; n++)
        for (int lag = 1; lag <= OSD_FRQ_LAG_LIMIT; lag++) {
          if (n - lag < 0) continue;
          for (int r = 0; r < 2; r++) {
            osd_cplx v = yo[r][n] * conj(yo[r][n - lag]);
            v = v * v;
            res->lag_sum[c][lag] += v * v;
          }
        }
    }
    if (c == frq_last) {
      osd_cplx sums[OSD_FRQ_MAX_LAGS] = {0};
      for (int k = 0; k < frq->count; k++)
        for (int cc = frq->first_cycle; cc <= frq_last; cc++) sums[k] += res->lag_sum[cc][frq->lag[k]];
      res->freq_est = osd_freq_search(frq, sums);
      if (cfg->oracle_freq && truth) res->freq_est = osd_burst_true(truth, OSD_TRUE_FREQ);
    }

    // frame sync on positions c_det + 19 .. 20 P - 1, each output on its own
    if (c == 19) {
      enum { SPAN = 18, CANDS = 2 * SPAN + 1 };
      double energy = 0.0;
      int j_lo = c_det + 19, j_hi = 20 * p;
      for (int j = j_lo; j < j_hi; j++)
        for (int r = 0; r < 2; r++) energy += cabs(yo[r][j] * conj(yo[r][j - 1]));
      osd_cplx corr[2][2][CANDS];
      memset(corr, 0, sizeof(corr));
      for (int e = -SPAN; e <= SPAN; e++) {
        int q0 = c_det + e;
        for (int j = j_lo; j < j_hi; j++) {
          int q = j - q0;
          if (q < 1 || q >= npre) continue;
          for (int r = 0; r < 2; r++) {
            osd_cplx d = yo[r][j] * conj(yo[r][j - 1]);
            for (int order = 0; order < 2; order++) {
              int s = order ? 1 - r : r;
              corr[order][r][e + SPAN] += d * conj(pre_sym[s][q] * conj(pre_sym[s][q - 1]));
            }
          }
        }
      }
      double best = -1.0;
      int e_row[2] = {0, 0};
      for (int e0 = -SPAN; e0 <= SPAN; e0++)
        for (int e1 = e0 - 1; e1 <= e0 + 1; e1++) {
          if (e1 < -SPAN || e1 > SPAN) continue;
          for (int order = 0; order < 2; order++) {
            double metric = cabs(corr[order][0][e0 + SPAN] + corr[order][1][e1 + SPAN]);
            if (metric > best) {
              best = metric;
              e_row[0] = e0;
              e_row[1] = e1;
              swap = order;
            }
          }
        }
      res->sync_metric = energy > 0 ? best / energy : 0.0;
      res->sync_ok = energy > 0 && res->sync_metric >= cfg->sync_min;
      for (int pol = 0; pol < 2; pol++) l0[pol] = c_det + e_row[swap ? 1 - pol : pol];
      if (!res->sync_ok) {
        l0[0] = l0[1] = c_det;
        swap = 0;
      }
      for (int pol = 0; pol < 2; pol++) {
        res->sync_offset[pol] = l0[pol];
        burst_end[pol] = l0[pol] + length * p;
      }
      res->swap = swap;
      sync_done = 1;
    }

    if (c < nco_valid || !sync_done) continue;

    // NCO from T_NCO_VALID, residual frequency fed back after its delay
    if (c == nco_valid) fest = res->freq_est;
    fest += fb_step[c];
    for (int n = c * p; n < (c + 1) * p; n++) {
      nco_acc = (n == nco_first) ? 0.0 : nco_acc + fest;
      nco_ph[n] = nco_acc;
      for (int pol = 0; pol < 2; pol++)
        dd[pol][n] = yo[swap ? 1 - pol : pol][n] * cexp(-2.0 * M_PI * I * nco_acc);
    }

    // sub-block fourth-power sums
    for (int b = c * p / 4; b < (c + 1) * p / 4; b++)
      for (int pol = 0; pol < 2; pol++) {
        osd_cplx s = 0.0;
        if (4 * b + 3 < burst_end[pol])
          for (int i = 4 * b; i < 4 * b + 4; i++) {
            osd_cplx v = dd[pol][i] * dd[pol][i];
            s += v * v;
          }
        sub4[pol][b] = s;
        if (qam)
          for (int k = 0; k < 16; k++) {
            double m = 0.0;
            if (4 * b + 3 < burst_end[pol])
              for (int i = 4 * b; i < 4 * b + 4; i++) {
                int nn = i - l0[pol] - npre;
                m += bps_metric(dd[pol][i], k, nn >= 0 && nn < npay && nn % OSD_PILOT_PERIOD != 0);
              }
            bps[pol][16 * b + k] = m;
          }
      }

    // Viterbi-Viterbi per sub-block, lagging by the window half-width
    int sub_limit = (c == nwin - 1) ? nsub - 1 : (c + 1) * p / 4 - 1 - lag;
    for (; sub_next <= sub_limit; sub_next++) {
      int b = sub_next;
      for (int pol = 0; pol < 2; pol++) {
        osd_cplx wsum = 0.0;
        for (int k = b - hw; k <= b + hw; k++)
          if (k >= sub_first && k < nsub) wsum += sub4[pol][k];
        double theta = fmod((carg(wsum) / (2.0 * M_PI) + 1.5), 1.0) / 4.0;

        // blind phase search from the payload cycle on, lowest k on a tie
        if (qam && 4 * b / p >= OSD_PRE_CYCLES) {
          double best = INFINITY;
          int k_best = 0;
          for (int k = 0; k < 16; k++) {
            double m = 0.0;
            for (int j = b - hb; j <= b + hb; j++)
              if (j >= sub_first && j < nsub) m += bps[pol][16 * j + k];
            if (m < best) {
              best = m;
              k_best = k;
            }
          }
          theta = k_best / 64.0;
        }
        if (b == sub_first) {
          phi[pol][b] = theta;
        } else {
          double step = theta - theta_prev[pol];
          step -= 0.25 * round(step / 0.25);
          phi[pol][b] = phi[pol][b - 1] + step;
        }
        theta_prev[pol] = theta;
      }

      // quadrant and noise over the first quad_cycles cycles of the NCO
      if (b == quad_last) {
        double noise = 0.0;
        for (int pol = 0; pol < 2; pol++) {
          osd_cplx acc = 0.0;
          for (int bb = sub_first; bb <= b; bb++) {
            osd_cplx part = 0.0;
            double energy = 0.0;
            for (int i = 4 * bb; i < 4 * bb + 4; i++) {
              int q = i - l0[pol];
              energy += creal(dd[pol][i] * conj(dd[pol][i]));
              if (q >= 0 && q < npre) part += dd[pol][i] * conj(pre_sym[pol][q]);
            }
            acc += cexp(-2.0 * M_PI * I * phi[pol][bb]) * part;
            noise += energy - creal(part * conj(part)) / 4.0;
          }
          double score[4] = {creal(acc), cimag(acc), -creal(acc), -cimag(acc)};
          int k = 0;
          for (int t = 1; t < 4; t++)
            if (score[t] > score[k]) k = t;
          quad[pol] = k;
        }
        res->noise = noise / (1.5 * cfg->quad_cycles * p);
        quad_done = 1;
      }
      if (!quad_done) continue;

      // symbols of every sub-block up to this one
      for (; sym_next <= b; sym_next++) {
        int bs = sym_next;
        for (int i = 4 * bs; i < 4 * bs + 4; i++) {
          int lane = i % p;
          int wc = i / p;
          for (int pol = 0; pol < 2; pol++) {
            double ph = 2.0 * M_PI * phi[pol][bs];
            osd_cplx u = dd[pol][i] * cexp(-I * ph);
            int bits;
            int nn = i - l0[pol] - npre;
            int data16 = qam && nn >= 0 && nn < npay && nn % OSD_PILOT_PERIOD != 0;
            osd_cplx dec = data16 ? osd_qam16_decide(u, &bits) : decide_qpsk(u, &bits);
            osd_cplx corrected = u * cexp(-I * M_PI / 2.0 * quad[pol]);
            if (nn >= 0 && nn < npay) {
              int cbits;
              if (data16)
                osd_qam16_decide(corrected, &cbits);
              else
                decide_qpsk(corrected, &cbits);
              if (nn % OSD_PILOT_PERIOD == 0) {
                int b0 = osd_lfsr_step(&pil_state[pol]);
                int b1 = osd_lfsr_step(&pil_state[pol]);
                osd_cplx pilot = osd_qpsk(b0, b1);
                int rot = ((int)lround(carg(corrected * conj(pilot)) / (M_PI / 2.0)) % 4 + 4) % 4;
                if (rot == 0) {
                  slip_run[pol] = 0;
                } else {
                  slip_run[pol] = (rot == slip_rot[pol]) ? slip_run[pol] + 1 : 1;
                  slip_rot[pol] = rot;
                  int need = cfg->slip_pilots ? cfg->slip_pilots : 1;
                  if (slip_run[pol] >= need) {
                    quad[pol] = (quad[pol] + rot) % 4;
                    slip_run[pol] = 0;
                    res->slips_corrected++;
                  }
                }
              }
              if (truth && res->sync_ok) {
                osd_cplx sent = osd_burst_symbol(truth, pol, npre + nn);
                snr_cross += corrected * conj(sent);
                snr_power += creal(corrected * conj(corrected));
                snr_count++;
                res->evm_sum += creal((corrected - sent) * conj(corrected - sent));
                res->evm_count++;
                int wrong = 0;
                int nbits = data16 ? 4 : 2;
                for (int bit = 0; bit < nbits; bit++)
                  wrong += ((cbits >> bit) & 1) != osd_burst_payload_bit(truth, pol, nn, bit);
                res->bit_errors += wrong;
                res->bits += nbits;
                if (wrong) block_err[2 * (nn / OSD_PILOT_PERIOD) + pol]++;
              }
            }

            // decision-directed error of the lane that produced the symbol
            int last_lane_in = wc * p + (cfg->ng - 1) * stride < burst_end[pol];
            int dd_turn = !(qam && cfg->rde_keep == 2) || (wc & 1);
            if (res->sync_ok && cfg->dd_enable && dd_turn && wc >= dd_first_cycle && last_lane_in && lane % stride == 0 &&
                lane / stride < cfg->ng) {
              int row = swap ? 1 - pol : pol;
              osd_cplx e = (dec - u) * cexp(I * (ph + 2.0 * M_PI * nco_ph[i]));
              int land = wc + cfg->dd_delay;
              if (land <= c) land = c + 1;
              double mu = ldexp(1.0, 3 - (qam ? cfg->dd16_shift : cfg->dd_shift)) * (s_code / 256.0) / cfg->ng;
              if (dd_first_cycle_taken < 0) dd_first_cycle_taken = wc;
              if (land < pending_len && !cfg->adapt_off)
                for (int q = 0; q < 2; q++)
                  for (int k = 0; k < OSD_NTAPS; k++)
                    pending[land][2 * row + q][k] += mu * e * conj(z[q][2 * i + 4 - k + zoff + shift]);
            }
          }
        }
      }
    }

    // residual frequency, phase advance over the cycle averaged over X and Y
    int b_last = sub_next - 1;
    int end_min = burst_end[0] < burst_end[1] ? burst_end[0] : burst_end[1];
    if (c > nco_valid && b_last - p / 4 >= sub_first && c + cfg->fb_delay < nwin && (c + 1) * p <= end_min) {
      double adv = 0.0;
      for (int pol = 0; pol < 2; pol++) adv += (phi[pol][b_last] - phi[pol][b_last - p / 4]) / 2.0;
      fb_step[c + cfg->fb_delay] += cfg->fb_gain * adv / p;
    }
  }

  // ---------------------------------------------------------------------------
  // Judgement against the channel's truth
  // ---------------------------------------------------------------------------
  if (truth) {
    res->truth_valid = 1;
    double rs = osd_symbol_rate(p);
    double ftrue = osd_burst_true(truth, OSD_TRUE_FREQ);
    res->freq_err_hz = (res->freq_est - ftrue) * rs;
    double dot = 0.0;
    for (int a = 0; a < 3; a++) dot += res->normal[a] * truth->normal[a];
    res->normal_err_deg = acos(fmin(1.0, fabs(dot))) * 180.0 / M_PI;
    res->tau_err = wrap_half(tau + shift / 2.0 - osd_burst_true(truth, OSD_TRUE_TAU));
    osd_pmd_judge(truth, res);
    double pos0 = (double)(truth->start_sample - win0) + truth->frac;
    double first_true = (pos0 - 2.0 * tau_interp - shift) / 2.0;
    double reach = 0.6 + truth->dgd_sym / 2.0;
    res->sync_correct = res->sync_ok && fabs(l0[0] - first_true) <= reach && fabs(l0[1] - first_true) <= reach;
    for (int pol = 0; pol < 2; pol++) {
      int seen_good = 0;
      for (int m = 0; m < nblocks; m++) {
        int bad = block_err[2 * m + pol] * 2 > OSD_PILOT_PERIOD;
        res->bad_blocks += bad;
        if (bad && seen_good) res->late_bad_blocks++;
        seen_good |= !bad;
      }
    }
    if (snr_count > 0) {
      osd_cplx m = snr_cross / snr_count;
      double sig = creal(m * conj(m));
      double rest = snr_power / snr_count - sig;
      res->snr_db = rest > 0 ? 10.0 * log10(sig / rest) : 99.0;
    }
    if (res->evm_count > 0)
      res->eff_snr_db = res->evm_sum > 0 ? -10.0 * log10(res->evm_sum / res->evm_count) : 99.0;
    // Best 9-tap butterfly row for the sent payload, a bound for a channel
    // without carrier offset or phase noise because the taps absorb the phase.
    if (cfg->ls_bound && res->sync_ok) {
      for (int pol = 0; pol < 2; pol++) {
        enum { NU = 2 * OSD_NTAPS };
        osd_cplx a[NU * NU], rhs[NU];
        memset(a, 0, sizeof(a));
        memset(rhs, 0, sizeof(rhs));
        int lo = l0[pol] + npre, hi = l0[pol] + npre + npay;
        if (hi > nsw) hi = nsw;
        for (int pass = 0; pass < 2; pass++) {
          for (int i = lo; i < hi; i++) {
            osd_cplx v[NU];
            for (int q = 0; q < 2; q++)
              for (int k = 0; k < OSD_NTAPS; k++) v[q * OSD_NTAPS + k] = z[q][2 * i + 4 - k + zoff + shift];
            osd_cplx sent = osd_burst_symbol(truth, pol, i - l0[pol]);
            if (pass == 0) {
              for (int u = 0; u < NU; u++) {
                rhs[u] += conj(v[u]) * sent;
                for (int w = 0; w < NU; w++) a[u * NU + w] += conj(v[u]) * v[w];
              }
            } else {
              osd_cplx y = 0.0;
              for (int u = 0; u < NU; u++) y += rhs[u] * v[u];
              res->ls_err += creal((y - sent) * conj(y - sent));
              res->ls_count++;
            }
          }
          if (pass == 0) osd_solve_cplx(NU, a, rhs);
        }
      }
    }

    double ber = res->bits ? (double)res->bit_errors / res->bits : 1.0;
    res->acquired = res->sync_correct && res->noise <= 1.0 && res->bits > 0 && res->bad_blocks == 0 &&
                    res->slips_corrected == 0 && ber < 0.1;
  }
  free(nco_ph);
  free(fb_step);

done:
  if (truth) {
    if (res->detected) {
      res->place_err = (double)res->placed / 2.0 - osd_burst_true(truth, OSD_TRUE_START);
      res->gain_err_db = 20.0 * log10(fmax(res->gain_code, 1.0) / osd_burst_true(truth, OSD_TRUE_GAIN));
    }
    if (!res->acquired) res->loss = loss_cause(res, truth);
  }
  free(block_err);
  free(pending);
  for (int pol = 0; pol < 2; pol++) {
    free(in[pol]);
    free(z[pol]);
    free(yo[pol]);
    free(dd[pol]);
    free(phi[pol]);
    free(sub4[pol]);
    free(bps[pol]);
    free(pre_sym[pol]);
  }
}

// -----------------------------------------------------------------------------
// Lock prediction of one burst on its own, with the noise floor
// -----------------------------------------------------------------------------
int osd_rx_predict_qam(const osd_burst_t *b, uint32_t seed, uint32_t qam_cfg, osd_rx_result_t *res) {
  return osd_rx_predict_ctrl(b, seed, qam_cfg, 1, res);
}

int osd_rx_predict_ctrl(const osd_burst_t *b, uint32_t seed, uint32_t qam_cfg, int dd_enable, osd_rx_result_t *res) {
  return osd_rx_predict_offset(b, seed, qam_cfg, dd_enable, OSD_FIX_NONE, res);
}

// offset_fix stands for a valid offset in the ONU context when it is OSD_FIX_CONTEXT
int osd_rx_predict_offset(const osd_burst_t *b, uint32_t seed, uint32_t qam_cfg, int dd_enable, int offset_fix,
                          osd_rx_result_t *res) {
  int ns = 2 * b->p;
  int64_t first = (floor_div(b->start_sample, ns) - 40) * ns;
  int len = (b->length + 48) * ns + 40 * ns;
  int8_t *lanes[4];
  for (int i = 0; i < 4; i++) lanes[i] = (int8_t *)malloc((size_t)len);
  const osd_burst_t *list[1] = {b};
  osd_render_adc(list, 1, seed, b->floor_rms, first, len, lanes);
  osd_rx_cfg_t cfg;
  osd_rx_default_cfg(&cfg, b->p);
  cfg.cd_ps_nm = b->cd_ps_nm;
  cfg.fmt = b->fmt;
  osd_rx_set_qam_cfg(&cfg, qam_cfg);
  cfg.dd_enable = dd_enable;
  cfg.offset_fix = offset_fix;
  cfg.ctx_tau = osd_burst_true(b, OSD_TRUE_TAU);
  for (int i = 0; i < 4; i++) cfg.skew[i] = b->skew[i];
  osd_rx_run(&cfg, b->length, lanes, first, len, b, res);
  for (int i = 0; i < 4; i++) free(lanes[i]);
  return res->acquired;
}

int osd_rx_predict(const osd_burst_t *b, uint32_t seed, osd_rx_result_t *res) {
  return osd_rx_predict_qam(b, seed, OSD_QAM_CFG_RESET, res);
}
