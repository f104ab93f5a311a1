// =============================================================================
// osd_model_pmd.c : first-order PMD estimate, seed and trial
// =============================================================================

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "osd_model.h"

// -----------------------------------------------------------------------------
// Filter pair in double precision
// -----------------------------------------------------------------------------
// a and d are half the sum and half the difference of the pre-compensation
// advanced and delayed by DGD / 2, each fitted over the nine taps on its own.
void osd_pmd_filters_exact(int p, double cd_ps_nm, double dgd_sym, osd_cplx a[OSD_NTAPS], osd_cplx d[OSD_NTAPS]) {
  osd_cplx advance[OSD_NTAPS], delay[OSD_NTAPS];
  osd_precomp_fit(p, cd_ps_nm, dgd_sym / 2.0, advance);
  osd_precomp_fit(p, cd_ps_nm, -dgd_sym / 2.0, delay);
  for (int k = 0; k < OSD_NTAPS; k++) {
    a[k] = (advance[k] + delay[k]) / 2.0;
    d[k] = (advance[k] - delay[k]) / 2.0;
  }
}

// -----------------------------------------------------------------------------
// Filter table of the tap update, entry i for a delay of i / 256 samples
// -----------------------------------------------------------------------------
// The five-tap delay g is fitted to exp(-j w delta) over 0 <= w <= 0.75 pi
// with its taps summing to exactly 1 (a Lagrange multiplier in the last row).
void osd_pmd_table_entry(int i, int a[3], int d[3]) {
  enum { TAPS = 5, N = TAPS + 1, FREQS = 401 };
  const double delta = i / 256.0;
  osd_cplx m[N * N], rhs[N];
  memset(m, 0, sizeof(m));
  memset(rhs, 0, sizeof(rhs));
  for (int f = 0; f < FREQS; f++) {
    double w = 0.75 * M_PI * f / (FREQS - 1);
    double row_re[TAPS], row_im[TAPS];
    for (int j = 0; j < TAPS; j++) {
      row_re[j] = cos(w * (j - 2));
      row_im[j] = sin(w * (j - 2));
    }
    for (int j = 0; j < TAPS; j++) {
      rhs[j] += row_re[j] * cos(w * delta) + row_im[j] * sin(w * delta);
      for (int k = 0; k < TAPS; k++) m[j * N + k] += row_re[j] * row_re[k] + row_im[j] * row_im[k];
    }
  }
  for (int j = 0; j < TAPS; j++) {
    m[j * N + TAPS] = 1.0;
    m[TAPS * N + j] = 1.0;
  }
  rhs[TAPS] = 1.0;
  osd_solve_cplx(N, m, rhs);

  // g[j] sits at rhs[j + 2], and the advance is g mirrored
  for (int j = 0; j < 3; j++) {
    double g_neg = creal(rhs[2 - j]), g_pos = creal(rhs[2 + j]);
    a[j] = (int)lround((g_neg + g_pos) / 2.0 * 16384.0);
    d[j] = (int)lround((g_neg - g_pos) / 2.0 * 16384.0);
  }
  d[0] = 0;
}

// -----------------------------------------------------------------------------
// Seed engine of the tap update, bit exact
// -----------------------------------------------------------------------------
static int64_t floor_shift(int64_t v, int n) { return v >= 0 ? v >> n : -((-v + (1LL << n) - 1) >> n); }

static int64_t saturate(int64_t v, int bits) {
  int64_t top = (1LL << (bits - 1)) - 1;
  return v > top ? top : (v < -top - 1 ? -top - 1 : v);
}

// m and pv in Jones codes (1.0 = 16384) as re, im pairs, precomp in tap codes,
// taps[s] for the plus (s = 0) and minus (s = 1) buffers in tap codes
void osd_pmd_seed_engine(const int m[4][2], const int pv[3], int entry, const int precomp[OSD_NTAPS][2],
                         int taps[2][4][OSD_NTAPS][2]) {
  int ta[3], td[3];
  osd_pmd_table_entry(entry, ta, td);
  int64_t fa[5], fd[5];
  for (int j = -2; j <= 2; j++) {
    fa[j + 2] = ta[abs(j)];
    fd[j + 2] = j < 0 ? -td[-j] : td[j];
  }

  // filtered pre-compensation
  int64_t big_a[OSD_NTAPS][2], big_d[OSD_NTAPS][2];
  for (int k = 0; k < OSD_NTAPS; k++)
    for (int part = 0; part < 2; part++) {
      int64_t sa = 0, sd = 0;
      for (int j = -2; j <= 2; j++) {
        if (k - j < 0 || k - j >= OSD_NTAPS) continue;
        sa += fa[j + 2] * precomp[k - j][part];
        sd += fd[j + 2] * precomp[k - j][part];
      }
      big_a[k][part] = saturate(floor_shift(sa, 14), 16);
      big_d[k][part] = saturate(floor_shift(sd, 14), 16);
    }

  // K = M (p . sigma)
  const int64_t ps[4][2] = {{pv[0], 0}, {pv[1], -pv[2]}, {pv[1], pv[2]}, {-pv[0], 0}};
  int64_t k_mat[4][2];
  for (int r = 0; r < 2; r++)
    for (int c = 0; c < 2; c++) {
      int64_t re = 0, im = 0;
      for (int j = 0; j < 2; j++) {
        const int *u = m[2 * r + j];
        const int64_t *v = ps[2 * j + c];
        re += u[0] * v[0] - u[1] * v[1];
        im += u[0] * v[1] + u[1] * v[0];
      }
      k_mat[2 * r + c][0] = saturate(floor_shift(re, 14), 16);
      k_mat[2 * r + c][1] = saturate(floor_shift(im, 14), 16);
    }

  for (int f = 0; f < 4; f++)
    for (int k = 0; k < OSD_NTAPS; k++) {
      int64_t am_re = big_a[k][0] * m[f][0] - big_a[k][1] * m[f][1];
      int64_t am_im = big_a[k][0] * m[f][1] + big_a[k][1] * m[f][0];
      int64_t dk_re = big_d[k][0] * k_mat[f][0] - big_d[k][1] * k_mat[f][1];
      int64_t dk_im = big_d[k][0] * k_mat[f][1] + big_d[k][1] * k_mat[f][0];
      for (int s = 0; s < 2; s++) {
        int64_t sign = s ? -1 : 1;
        taps[s][f][k][0] = (int)floor_shift(saturate(floor_shift(am_re + sign * dk_re, 6), 24), 8);
        taps[s][f][k][1] = (int)floor_shift(saturate(floor_shift(am_im + sign * dk_im, 6), 24), 8);
      }
    }
}

// -----------------------------------------------------------------------------
// Taps m (a I + sign d (p . sigma)), m in row order xx, xy, yx, yy
// -----------------------------------------------------------------------------
void osd_pmd_taps(const osd_cplx m[4], const osd_cplx a[OSD_NTAPS], const osd_cplx d[OSD_NTAPS], const double pv[3],
                  int sign, osd_cplx h[4][OSD_NTAPS]) {
  // p . sigma with sigma3 the Pauli Y matrix, as in the Stokes mapping
  const osd_cplx ps[4] = {pv[0], pv[1] - I * pv[2], pv[1] + I * pv[2], -pv[0]};
  osd_cplx mp[4];
  for (int r = 0; r < 2; r++)
    for (int c = 0; c < 2; c++) mp[2 * r + c] = m[2 * r] * ps[c] + m[2 * r + 1] * ps[2 + c];
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < OSD_NTAPS; k++) h[f][k] = m[f] * a[k] + sign * mp[f] * d[k];
}

// -----------------------------------------------------------------------------
// Estimate from the clock lines, double precision
// -----------------------------------------------------------------------------
// The lines are turned by the clock phase of the chosen half, so the trace is
// cos(pi DGD) and the vector part j sin(pi DGD) p.
void osd_pmd_estimate_exact(const osd_cplx line[4], double tau, double *dgd_sym, double pv[3]) {
  osd_cplx turn = cexp(-2.0 * M_PI * I * tau);
  double trace = fabs(creal(line[0] * turn));
  double v[3], norm = 0.0;
  for (int i = 0; i < 3; i++) {
    v[i] = cimag(line[i + 1] * turn);
    norm += v[i] * v[i];
  }
  norm = sqrt(norm);
  *dgd_sym = atan2(norm, trace) / M_PI;
  for (int i = 0; i < 3; i++) pv[i] = norm > 0.0 ? v[i] / norm : (i == 0);
}

// -----------------------------------------------------------------------------
// Half-symbol trial on the held snapshot of t0 + 4 and t0 + 5
// -----------------------------------------------------------------------------
// The snapshot holds its two cycles only, so lanes whose Farrow or equalizer
// window leaves it are not scored. Score 0 is the dispersion of the output
// power summed over both polarizations, score 1 that of each output.
int osd_pmd_trial(int p, osd_cplx *const in[2], int64_t start, double gain, double tau, int score_mode,
                  const osd_cplx taps[2][4][OSD_NTAPS], double score[2]) {
  const int ns = 2 * p;
  const int snap = 2 * ns;
  const double offset = 2.0 * tau;
  const int other = offset < 1.0 ? 1 : -1;
  osd_cplx *raw = (osd_cplx *)malloc(sizeof(osd_cplx) * (size_t)snap);
  osd_cplx *held[2];
  for (int pol = 0; pol < 2; pol++) {
    held[pol] = (osd_cplx *)malloc(sizeof(osd_cplx) * (size_t)snap);
    for (int i = 0; i < snap; i++) raw[i] = in[pol][start + i];
    for (int i = 0; i < snap; i++) held[pol][i] = gain * osd_interp_cubic(raw, snap, i + offset);
  }

  score[0] = score[1] = 0.0;
  for (int pass = 0; pass < 2; pass++) {
    const int s = pass ? other : 0;
    const osd_cplx(*h)[OSD_NTAPS] = taps[pass];
    for (int cyc = 0; cyc < 2; cyc++)
      for (int l = 0; l < p; l++) {
        if ((cyc == 0 && l < 3) || (cyc == 1 && l > p - 5)) continue;
        int n = cyc * p + l;
        osd_cplx out[2] = {0, 0};
        for (int k = 0; k < OSD_NTAPS; k++) {
          int m = 2 * n + 4 - k + s;
          out[0] += h[0][k] * held[0][m] + h[1][k] * held[1][m];
          out[1] += h[2][k] * held[0][m] + h[3][k] * held[1][m];
        }
        double px = creal(out[0] * conj(out[0])), py = creal(out[1] * conj(out[1]));
        score[pass] += score_mode ? fabs(px - 1.0) + fabs(py - 1.0) : fabs(px + py - 2.0);
      }
  }
  free(raw);
  free(held[0]);
  free(held[1]);
  return score[1] < score[0] ? other : 0;
}

// Seed through the table and the engine, with the DGD and state as codes.
// The DGD in the result becomes that of the table entry.
static void seed_from_table(const osd_rx_cfg_t *cfg, const osd_cplx m[4], osd_rx_result_t *res,
                            osd_cplx taps[2][4][OSD_NTAPS]) {
  int mc[4][2], pc[OSD_NTAPS][2], pv[3], codes[2][4][OSD_NTAPS][2];
  osd_cplx fit[OSD_NTAPS];
  osd_precomp_taps(cfg->p, cfg->cd_ps_nm, fit);
  for (int f = 0; f < 4; f++) {
    mc[f][0] = (int)saturate(lround(creal(m[f]) * 16384.0), 16);
    mc[f][1] = (int)saturate(lround(cimag(m[f]) * 16384.0), 16);
  }
  for (int k = 0; k < OSD_NTAPS; k++)
    for (int part = 0; part < 2; part++)
      pc[k][part] = (int)saturate(lround((part ? cimag(fit[k]) : creal(fit[k])) * 8192.0), 16);
  for (int i = 0; i < 3; i++) pv[i] = (int)saturate(lround(res->pmd_p[i] * 16384.0), 16);
  long entry = lround(res->pmd_dgd * 256.0);
  if (entry > 128) entry = 128;
  if (cfg->pmd_mode == OSD_PMD_OFF) entry = 0;
  res->pmd_dgd = entry / 256.0;
  osd_pmd_seed_engine(mc, pv, (int)entry, pc, codes);
  for (int s = 0; s < 2; s++)
    for (int f = 0; f < 4; f++)
      for (int k = 0; k < OSD_NTAPS; k++) taps[s][f][k] = (codes[s][f][k][0] + I * codes[s][f][k][1]) / 8192.0;
}

// -----------------------------------------------------------------------------
// Seed and trial taps of a burst
// -----------------------------------------------------------------------------
// seed[s] is the handover seed and trial[s] the trial filter at shift 0 (s = 0)
// and at the other half (s = 1), whose reading of the clock lines is -Omega.
void osd_pmd_seed(const osd_rx_cfg_t *cfg, const osd_burst_t *truth, const osd_cplx m[4], osd_rx_result_t *res,
                  osd_cplx seed[2][4][OSD_NTAPS], osd_cplx trial[2][4][OSD_NTAPS]) {
  osd_cplx pc[OSD_NTAPS], a[OSD_NTAPS], d[OSD_NTAPS];
  osd_precomp_taps(cfg->p, cfg->cd_ps_nm, pc);
  for (int k = 0; k < OSD_NTAPS; k++) {
    pc[k] = (round(creal(pc[k]) * 8192.0) + I * round(cimag(pc[k]) * 8192.0)) / 8192.0;
    a[k] = pc[k];
    d[k] = 0.0;
  }
  double pv[3] = {1.0, 0.0, 0.0};
  double dgd = 0.0;

  if (cfg->pmd_mode == OSD_PMD_TRUTH && truth) {
    dgd = osd_burst_true(truth, OSD_TRUE_DGD);
    for (int i = 0; i < 3; i++) pv[i] = osd_burst_true(truth, OSD_TRUE_PSP1 + i);
  } else if (cfg->pmd_mode == OSD_PMD_EXACT && !res->clk_weak) {
    osd_pmd_estimate_exact(res->clk_line, res->tau, &dgd, pv);
  }
  res->pmd_dgd = dgd;
  for (int i = 0; i < 3; i++) res->pmd_p[i] = pv[i];

  const osd_cplx identity[4] = {1.0, 0.0, 0.0, 1.0};
  if (cfg->pmd_table) {
    seed_from_table(cfg, m, res, seed);
    seed_from_table(cfg, cfg->trial_score ? m : identity, res, trial);
    return;
  }
  if (cfg->pmd_mode != OSD_PMD_OFF && dgd > 0.0) osd_pmd_filters_exact(cfg->p, cfg->cd_ps_nm, dgd, a, d);
  for (int s = 0; s < 2; s++) {
    osd_pmd_taps(m, a, d, pv, s ? -1 : 1, seed[s]);
    osd_pmd_taps(cfg->trial_score ? m : identity, a, d, pv, s ? -1 : 1, trial[s]);
  }
}

// -----------------------------------------------------------------------------
// Estimate in the seed against the channel
// -----------------------------------------------------------------------------
// The other half reads -Omega, so the state is compared with the sign of the
// half that the trial chose.
void osd_pmd_judge(const osd_burst_t *truth, osd_rx_result_t *res) {
  double sign = res->shift ? -1.0 : 1.0, dot = 0.0;
  for (int i = 0; i < 3; i++) dot += sign * res->pmd_p[i] * osd_burst_true(truth, OSD_TRUE_PSP1 + i);
  res->pmd_dgd_err = res->pmd_dgd - osd_burst_true(truth, OSD_TRUE_DGD);
  res->pmd_angle_deg = acos(fmax(-1.0, fmin(1.0, dot))) * 180.0 / M_PI;
}

// -----------------------------------------------------------------------------
// Correction at the frequency offset
// -----------------------------------------------------------------------------
// The seed is centred on the oscillator, so at an offset f it leaves the
// rotation exp(j pi f Omega . sigma) and the dispersion group delay at f.
// The taps are right-multiplied by the inverse rotation, and the returned
// step in samples moves the interpolator by the group delay.
double osd_pmd_offset_fix(const osd_rx_result_t *res, int shift, double f_turns, int p, double cd_ps_nm,
                          osd_cplx h[4][OSD_NTAPS]) {
  double alpha = M_PI * f_turns * res->pmd_dgd * (shift ? -1.0 : 1.0);
  const double *pv = res->pmd_p;
  const osd_cplx ps[4] = {pv[0], pv[1] - I * pv[2], pv[1] + I * pv[2], -pv[0]};
  osd_cplx rot[4];
  for (int i = 0; i < 4; i++) rot[i] = (i == 0 || i == 3 ? cos(alpha) : 0.0) - I * sin(alpha) * ps[i];
  for (int k = 0; k < OSD_NTAPS; k++)
    for (int r = 0; r < 2; r++) {
      osd_cplx u = h[2 * r][k], v = h[2 * r + 1][k];
      h[2 * r][k] = u * rot[0] + v * rot[2];
      h[2 * r + 1][k] = u * rot[1] + v * rot[3];
    }

  double rs = osd_symbol_rate(p);
  double delay_s = OSD_LAMBDA_M * OSD_LAMBDA_M * (cd_ps_nm * 1e-3) * (f_turns * rs) / OSD_LIGHT_M_S;
  return 2.0 * delay_s * rs;
}
