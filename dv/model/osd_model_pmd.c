// =============================================================================
// osd_model_pmd.c : first-order PMD estimate, seed and trial
// =============================================================================

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "osd_model.h"

static int64_t floor_shift(int64_t v, int n) { return v >= 0 ? v >> n : -((-v + (1LL << n) - 1) >> n); }

static int64_t saturate(int64_t v, int bits) {
  int64_t top = (1LL << (bits - 1)) - 1;
  return v > top ? top : (v < -top - 1 ? -top - 1 : v);
}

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
// Rotation at the stored offset, bit exact
// -----------------------------------------------------------------------------
// theta = pi f DGD stays below 0.2 rad, so cos and sin are taken from their
// series to theta^3 (cos to theta^2), in the steps of the tap update.
void osd_pmd_rotation(int offset_code, int entry, int *rot_cos, int *rot_sin) {
  int64_t turns = floor_shift(floor_shift(offset_code, 4) * entry, 7);
  int64_t theta = floor_shift(turns * OSD_ROT_PI, 15);
  int64_t square = floor_shift(theta * theta, 17);
  int64_t sixth = floor_shift(square * OSD_ROT_SIXTH, 16);
  int64_t cube = floor_shift(theta * sixth, 17);
  *rot_cos = (int)(16384 - floor_shift(square, 4));
  *rot_sin = (int)floor_shift(theta - cube, 3);
}

// Group delay of the pre-compensation per unit offset, lambda^2 D L Rs^2 / c
// in symbols per turn per symbol, Q3.12 as in DISP_CFG
int osd_gd_coef(int p, double cd_ps_nm) {
  double rs = osd_symbol_rate(p);
  double coef = OSD_LAMBDA_M * OSD_LAMBDA_M * (cd_ps_nm * 1e-3) * rs * rs / OSD_LIGHT_M_S;
  return (int)saturate(lround(coef * 4096.0), 16);
}

// clock phase step in 2^-16 turns, modulo one turn
int osd_clk_step(int offset_code, int gd_coef) {
  return (int)(floor_shift(floor_shift(offset_code, 4) * gd_coef, 14) & 0xFFFF);
}

// -----------------------------------------------------------------------------
// Seed engine of the tap update, bit exact
// -----------------------------------------------------------------------------
// m and pv in Jones codes (1.0 = 16384) as re, im pairs, precomp in tap codes,
// taps[s] for the plus (s = 0) and minus (s = 1) buffers in tap codes. The
// filter pair is turned by the rotation (c, s): a' = c a - j s d and
// d' = c d - j s a, which right-multiplies the plus taps by
// exp(-j theta p . sigma) and the minus taps by exp(+j theta p . sigma).
void osd_pmd_seed_engine_rot(const int m[4][2], const int pv[3], int entry, int rot_cos, int rot_sin,
                             const int precomp[OSD_NTAPS][2], int taps[2][4][OSD_NTAPS][2]) {
  int ta[3], td[3];
  osd_pmd_table_entry(entry, ta, td);
  int64_t fa[2][5], fd[2][5];
  for (int j = -2; j <= 2; j++) {
    for (int r = 0; r < 2; r++) {
      int64_t scale = r ? rot_sin : rot_cos;
      int64_t da = floor_shift(scale * td[abs(j)], 14);
      fa[r][j + 2] = floor_shift(scale * ta[abs(j)], 14);
      fd[r][j + 2] = j < 0 ? -da : da;
    }
  }

  // filtered pre-compensation, then the rotation
  int64_t big_a[OSD_NTAPS][2], big_d[OSD_NTAPS][2];
  for (int k = 0; k < OSD_NTAPS; k++) {
    int64_t ac[2] = {0, 0}, dc[2] = {0, 0}, as[2] = {0, 0}, ds[2] = {0, 0};
    for (int part = 0; part < 2; part++)
      for (int j = -2; j <= 2; j++) {
        if (k - j < 0 || k - j >= OSD_NTAPS) continue;
        int64_t v = precomp[k - j][part];
        ac[part] += fa[0][j + 2] * v;
        dc[part] += fd[0][j + 2] * v;
        as[part] += fa[1][j + 2] * v;
        ds[part] += fd[1][j + 2] * v;
      }
    big_a[k][0] = saturate(floor_shift(ac[0] + ds[1], 14), 16);
    big_a[k][1] = saturate(floor_shift(ac[1] - ds[0], 14), 16);
    big_d[k][0] = saturate(floor_shift(dc[0] + as[1], 14), 16);
    big_d[k][1] = saturate(floor_shift(dc[1] - as[0], 14), 16);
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

void osd_pmd_seed_engine(const int m[4][2], const int pv[3], int entry, const int precomp[OSD_NTAPS][2],
                         int taps[2][4][OSD_NTAPS][2]) {
  osd_pmd_seed_engine_rot(m, pv, entry, 16384, 0, precomp, taps);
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
// Line matrix entries of the timing unit
// -----------------------------------------------------------------------------
// Samples 0 to P - 1 of each cycle from start, with sample P as the partner of
// P - 1. The quadrature entries keep the upper cross term, as the hardware.
void osd_pmd_line_entries(const osd_cplx *x, const osd_cplx *y, int64_t start, int cycles, int p,
                          osd_rx_result_t *res) {
  double e[OSD_PMD_ENTRIES] = {0};
  double power = 0.0;
  for (int c = 0; c < cycles; c++)
    for (int l = 0; l < p; l++) {
      int64_t i = start + 2LL * p * c + l;
      double sign = (l & 1) ? -1.0 : 1.0;
      osd_cplx xa = x[i], ya = y[i], xb = x[i + 1], yb = y[i + 1];
      osd_cplx rxy = xa * conj(ya), qxy = xa * conj(yb);
      e[0] += sign * creal(xa * conj(xa));
      e[1] += sign * creal(ya * conj(ya));
      e[2] += sign * creal(rxy);
      e[3] += sign * cimag(rxy);
      e[4] += sign * creal(xa * conj(xb));
      e[5] += sign * creal(ya * conj(yb));
      e[6] += sign * creal(qxy);
      e[7] += sign * cimag(qxy);
      power += creal(xa * conj(xa) + ya * conj(ya));
    }
  memcpy(res->pmd_entry, e, sizeof(e));
  res->pmd_power = power;
}

// -----------------------------------------------------------------------------
// Estimate of the timing unit, bit exact from the line entries
// -----------------------------------------------------------------------------
static const int cordic_atan[8] = {8192, 4836, 2555, 1297, 651, 326, 163, 81};

static int64_t wrap_bits(int64_t v, int bits) {
  int64_t span = 1LL << bits;
  v &= span - 1;
  return v >= span / 2 ? v - span : v;
}

// vectoring (mode 1) leaves the angle of (x, y) in z, rotation (mode 0) turns
// (x, y) by the 16-bit angle a
static void cordic(int vectoring, int64_t *x, int64_t *y, int a, int64_t *z_out) {
  int64_t z = 0, u = *x, v = *y;
  if (vectoring) {
    if (u < 0) {
      u = ~u;
      v = ~v;
      z = 0x8000;
    }
  } else {
    int q = (((a >> 14) & 3) + ((a >> 13) & 1)) & 3;
    int64_t t;
    switch (q) {
      case 1: t = u; u = ~v; v = t; break;
      case 2: u = ~u; v = ~v; break;
      case 3: t = u; u = v; v = ~t; break;
      default: break;
    }
    z = wrap_bits(a, 14);
  }
  for (int i = 0; i < 8; i++) {
    int d = vectoring ? (v < 0 ? 1 : -1) : (z >= 0 ? 1 : -1);
    int64_t nu = u - d * (v >> i);
    int64_t nv = v + d * (u >> i);
    u = wrap_bits(nu, 30);
    v = wrap_bits(nv, 30);
    z -= d * cordic_atan[i];
  }
  *x = u;
  *y = v;
  if (z_out) *z_out = wrap_bits(z, 16);
}

void osd_pmd_estimate_fixed(const osd_rx_result_t *res, int *tau_code, int p_code[3]) {
  // normalization of the entries to 16 bits with one bit of headroom
  int shift = 0;
  while (floor(res->pmd_power / ldexp(1.0, shift)) >= 16384.0) shift++;
  int64_t n[OSD_PMD_ENTRIES];
  for (int k = 0; k < OSD_PMD_ENTRIES; k++) n[k] = saturate((int64_t)floor(res->pmd_entry[k] / ldexp(1.0, shift)), 16);

  // line components (re, im) in 17 bits, times 2^7
  int64_t line[4][2] = {{n[0] + n[1], n[4] + n[5]},
                        {n[0] - n[1], n[4] - n[5]},
                        {2 * n[2], 2 * n[6]},
                        {-2 * n[3], -2 * n[7]}};
  int phase = (int)(lround(res->tau * 65536.0) & 0xFFFF);
  int minus_psi = ~phase & 0xFFFF;
  int64_t u[4], w;
  for (int c = 0; c < 4; c++) {
    int64_t xr = line[c][0] * 128, yr = line[c][1] * 128;
    cordic(0, &xr, &yr, minus_psi, NULL);
    u[c] = c ? yr : xr;
  }
  w = u[0];

  // gain passes and vectoring of v
  int64_t u3 = u[3], zero = 0, r12 = u[1], y12 = u[2], phi, chi, theta;
  cordic(0, &u3, &zero, 0, NULL);
  cordic(1, &r12, &y12, 0, &phi);
  int64_t w2 = w, wy = 0;
  cordic(0, &w2, &wy, 0, NULL);
  int64_t r = r12, y3 = u3;
  cordic(1, &r, &y3, 0, &chi);
  int64_t w3 = w2;
  wy = 0;
  cordic(0, &w3, &wy, 0, NULL);
  int64_t g1 = 1546707, g2 = 0;
  cordic(0, &g1, &g2, (int)(chi & 0xFFFF), NULL);
  int64_t tx = w3 < 0 ? ~w3 : w3, ty = r;
  cordic(1, &tx, &ty, 0, &theta);
  int64_t e1 = g1, e2 = 0, e3 = g2, e3y = 0;
  cordic(0, &e1, &e2, (int)(phi & 0xFFFF), NULL);
  cordic(0, &e3, &e3y, 0, NULL);

  if (res->clk_weak) {
    *tau_code = 0;
    p_code[0] = 16384;
    p_code[1] = p_code[2] = 0;
    return;
  }
  int64_t t = (theta + 64) >> 7;
  *tau_code = (int)(t < 0 ? 0 : (t > 128 ? 128 : t));
  p_code[0] = (int)((e1 + 128) >> 8);
  p_code[1] = (int)((e2 + 128) >> 8);
  p_code[2] = (int)((e3 + 128) >> 8);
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
  osd_precomp_codes(cfg->p, cfg->cd_ps_nm, pc);
  for (int f = 0; f < 4; f++) {
    mc[f][0] = (int)saturate(lround(creal(m[f]) * 16384.0), 16);
    mc[f][1] = (int)saturate(lround(cimag(m[f]) * 16384.0), 16);
  }
  for (int i = 0; i < 3; i++) pv[i] = (int)saturate(lround(res->pmd_p[i] * 16384.0), 16);
  long entry = lround(res->pmd_dgd * 256.0);
  if (entry > 128) entry = 128;
  if (cfg->pmd_mode == OSD_PMD_OFF) entry = 0;
  res->pmd_dgd = entry / 256.0;
  int rot_cos = 16384, rot_sin = 0;
  if (res->offset_valid) osd_pmd_rotation(res->offset_code, (int)entry, &rot_cos, &rot_sin);
  osd_pmd_seed_engine_rot(mc, pv, (int)entry, rot_cos, rot_sin, pc, codes);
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
  } else if (cfg->pmd_mode == OSD_PMD_FIXED) {
    osd_pmd_estimate_fixed(res, &res->pmd_tau_code, res->pmd_p_code);
    dgd = res->pmd_tau_code / 256.0;
    for (int i = 0; i < 3; i++) pv[i] = res->pmd_p_code[i] / 16384.0;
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
  if (res->offset_valid && cfg->pmd_mode != OSD_PMD_OFF) {
    double theta = M_PI * res->offset_code / 4194304.0 * dgd;
    for (int k = 0; k < OSD_NTAPS; k++) {
      osd_cplx ak = a[k], dk = d[k];
      a[k] = cos(theta) * ak - I * sin(theta) * dk;
      d[k] = cos(theta) * dk - I * sin(theta) * ak;
    }
  }
  for (int s = 0; s < 2; s++) {
    osd_pmd_taps(m, a, d, pv, s ? -1 : 1, seed[s]);
    osd_pmd_taps(cfg->trial_score ? m : identity, a, d, pv, s ? -1 : 1, trial[s]);
  }
}

// -----------------------------------------------------------------------------
// Estimate in the seed against the channel
// -----------------------------------------------------------------------------
// The other half reads -Omega, so the state in the seed is compared with the
// sign of the half that the trial chose, and the estimate itself with the
// sign of the half of its clock phase.
static double state_angle(const osd_burst_t *truth, const double pv[3], double sign) {
  double dot = 0.0;
  for (int i = 0; i < 3; i++) dot += sign * pv[i] * osd_burst_true(truth, OSD_TRUE_PSP1 + i);
  return acos(fmax(-1.0, fmin(1.0, dot))) * 180.0 / M_PI;
}

void osd_pmd_judge(const osd_burst_t *truth, osd_rx_result_t *res) {
  double phase_err = res->tau - osd_burst_true(truth, OSD_TRUE_TAU);
  phase_err -= round(phase_err);
  res->pmd_dgd_err = res->pmd_dgd - osd_burst_true(truth, OSD_TRUE_DGD);
  res->pmd_angle_deg = state_angle(truth, res->pmd_p, res->shift ? -1.0 : 1.0);
  res->pmd_est_angle_deg = state_angle(truth, res->pmd_p, fabs(phase_err) > 0.25 ? -1.0 : 1.0);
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
