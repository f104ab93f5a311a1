// =============================================================================
// osd_model_gen.c : burst generator, channel and ADC
// =============================================================================

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "osd_model.h"

// -----------------------------------------------------------------------------
// Sequences and mapping
// -----------------------------------------------------------------------------
int osd_lfsr_step(uint32_t *state) {
  int bit = ((*state >> 14) ^ (*state >> 13)) & 1;
  *state = ((*state << 1) | (uint32_t)bit) & 0x7FFFu;
  return bit;
}

// bits[2i] = b0 and bits[2i+1] = b1 of symbol i
void osd_lfsr_pairs(uint32_t seed, int count, uint8_t *bits) {
  uint32_t state = seed;
  for (int i = 0; i < 2 * count; i++) bits[i] = (uint8_t)osd_lfsr_step(&state);
}

osd_cplx osd_qpsk(int b0, int b1) {
  return ((1.0 - 2.0 * b0) + I * (1.0 - 2.0 * b1)) / sqrt(2.0);
}

// Gray per axis, b0 b2 on the real axis and b1 b3 on the imaginary axis
osd_cplx osd_qam16(int bits) {
  int b0 = bits & 1, b1 = (bits >> 1) & 1, b2 = (bits >> 2) & 1, b3 = (bits >> 3) & 1;
  double re = (1.0 - 2.0 * b0) * (1.0 + 2.0 * b2);
  double im = (1.0 - 2.0 * b1) * (1.0 + 2.0 * b3);
  return (re + I * im) / sqrt(10.0);
}

// nearest point, per axis, levels +/-1 and +/-3 over sqrt(10)
osd_cplx osd_qam16_decide(osd_cplx z, int *bits) {
  const double a = 1.0 / sqrt(10.0);
  double re = creal(z), im = cimag(z);
  int b0 = re < 0.0, b1 = im < 0.0;
  int b2 = fabs(re) > 2.0 * a, b3 = fabs(im) > 2.0 * a;
  int v = b0 | (b1 << 1) | (b2 << 2) | (b3 << 3);
  if (bits) *bits = v;
  return osd_qam16(v);
}

// Root-raised-cosine spectrum with unit energy, frequency in symbol-rate units
double osd_rrc_amplitude(double f_sym) {
  double f = fabs(f_sym);
  double lo = (1.0 - OSD_ROLLOFF) / 2.0;
  double hi = (1.0 + OSD_ROLLOFF) / 2.0;
  if (f <= lo) return 1.0;
  if (f >= hi) return 0.0;
  return sqrt(0.5 * (1.0 + cos(M_PI / OSD_ROLLOFF * (f - lo))));
}

double osd_symbol_rate(int p) { return OSD_CLOCK_HZ * p; }

// -----------------------------------------------------------------------------
// Polarization helpers
// -----------------------------------------------------------------------------
void osd_random_su2(osd_rng_t *rng, osd_cplx m[2][2]) {
  double g[4];
  double norm = 0.0;
  for (int i = 0; i < 4; i++) {
    g[i] = osd_rng_gauss(rng);
    norm += g[i] * g[i];
  }
  norm = sqrt(norm);
  osd_cplx a = (g[0] + I * g[1]) / norm;
  osd_cplx b = (g[2] + I * g[3]) / norm;
  m[0][0] = a;
  m[0][1] = b;
  m[1][0] = -conj(b);
  m[1][1] = conj(a);
}

void osd_stokes_of(osd_cplx x, osd_cplx y, double s[3]) {
  osd_cplx c = x * conj(y);
  s[0] = creal(x * conj(x)) - creal(y * conj(y));
  s[1] = 2.0 * creal(c);
  s[2] = -2.0 * cimag(c);
}

static void mat_mul(osd_cplx r[2][2], osd_cplx a[2][2], osd_cplx b[2][2]) {
  osd_cplx t[2][2];
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) t[i][j] = a[i][0] * b[0][j] + a[i][1] * b[1][j];
  memcpy(r, t, sizeof(t));
}

static void mat_herm(osd_cplx r[2][2], osd_cplx a[2][2]) {
  osd_cplx t[2][2];
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) t[i][j] = conj(a[j][i]);
  memcpy(r, t, sizeof(t));
}

// -----------------------------------------------------------------------------
// Burst set-up: symbols and the random channel draws
// -----------------------------------------------------------------------------
void osd_burst_setup(osd_burst_t *b) {
  b->ready = 0;
  b->bits[0] = b->bits[1] = NULL;
  for (int i = 0; i < 4; i++) b->wave[i] = NULL;
  b->jones_set = 0;
  b->psp_set = 0;
  b->mode = OSD_MODE_NORMAL;
  b->trunc_symbols = -1;
  b->step_symbol = -1;
  b->step_db = 0.0;
  b->rot_rad_s = 0.0;
  b->lock_known = 0;
  b->lock = 0;
}

void osd_burst_make_symbols(osd_burst_t *b) {
  if (b->ready) return;
  int p = b->p;
  b->nsym = b->length * p;
  b->nsym_pre = OSD_PRE_CYCLES * p;
  if (b->nsym_pre > b->nsym) b->nsym_pre = b->nsym;
  b->nsym_tx = b->nsym;
  if (b->trunc_symbols >= 0 && b->trunc_symbols < b->nsym) b->nsym_tx = b->trunc_symbols;

  // 4 bits per symbol, QPSK uses the low two
  int npay = b->nsym - b->nsym_pre;
  int npil = (npay + OSD_PILOT_PERIOD - 1) / OSD_PILOT_PERIOD;
  uint8_t *pre[2], *pil[2];
  const uint32_t pre_seed[2] = {OSD_SEED_PRE_X, OSD_SEED_PRE_Y};
  const uint32_t pil_seed[2] = {OSD_SEED_PIL_X, OSD_SEED_PIL_Y};
  for (int pol = 0; pol < 2; pol++) {
    b->bits[pol] = (uint8_t *)calloc((size_t)b->nsym, 1);
    pre[pol] = (uint8_t *)malloc((size_t)(2 * b->nsym_pre + 2));
    pil[pol] = (uint8_t *)malloc((size_t)(2 * npil + 2));
    osd_lfsr_pairs(pre_seed[pol], b->nsym_pre, pre[pol]);
    osd_lfsr_pairs(pil_seed[pol], npil, pil[pol]);
  }

  osd_rng_t data;
  osd_rng_seed(&data, b->burst_seed);
  for (int n = 0; n < b->nsym; n++) {
    uint64_t word = 0;
    if (n >= b->nsym_pre) word = osd_rng_next(&data);
    for (int pol = 0; pol < 2; pol++) {
      int v;
      if (n < b->nsym_pre) {
        v = pre[pol][2 * n] | (pre[pol][2 * n + 1] << 1);
      } else {
        int k = n - b->nsym_pre;
        if (k % OSD_PILOT_PERIOD == 0) {
          int m = k / OSD_PILOT_PERIOD;
          v = pil[pol][2 * m] | (pil[pol][2 * m + 1] << 1);
        } else {
          v = (int)((word >> (8 * pol)) & (b->fmt ? 0xF : 0x3));
        }
      }
      // degenerate formats keep the bit meaning so the payload check still holds
      if (b->mode == OSD_MODE_LINE) v = (v & 0x5) | ((v & 0x5) << 1);
      if (b->mode == OSD_MODE_POINT) v = 0;
      b->bits[pol][n] = (uint8_t)v;
    }
  }
  for (int pol = 0; pol < 2; pol++) {
    free(pre[pol]);
    free(pil[pol]);
  }

  // channel draws
  osd_rng_t rng;
  osd_rng_seed(&rng, b->channel_key);
  osd_cplx haar[2][2];
  osd_random_su2(&rng, haar);
  double common = 2.0 * M_PI * osd_rng_uniform(&rng);
  if (b->jones_set) {
    double norm = sqrt(creal(b->jones_a * conj(b->jones_a)) + creal(b->jones_b * conj(b->jones_b)));
    if (norm == 0.0) norm = 1.0;
    osd_cplx a = b->jones_a / norm, bb = b->jones_b / norm;
    b->jones[0][0] = a;
    b->jones[0][1] = bb;
    b->jones[1][0] = -conj(bb);
    b->jones[1][1] = conj(a);
  } else {
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 2; j++) b->jones[i][j] = haar[i][j] * cexp(I * common);
  }

  osd_cplx basis[2][2], basis_h[2][2], gains[2][2];
  osd_random_su2(&rng, basis);
  mat_herm(basis_h, basis);
  double ratio = pow(10.0, -b->pdl_db / 20.0);
  double norm = sqrt(2.0 / (1.0 + ratio * ratio));
  gains[0][0] = norm;
  gains[0][1] = 0.0;
  gains[1][0] = 0.0;
  gains[1][1] = norm * ratio;
  mat_mul(b->pdl, basis, gains);
  mat_mul(b->pdl, b->pdl, basis_h);

  osd_random_su2(&rng, b->psp_basis);
  if (b->psp_set) {
    // principal state given as a Stokes vector: rotate s1 onto it
    double n = sqrt(b->psp[0] * b->psp[0] + b->psp[1] * b->psp[1] + b->psp[2] * b->psp[2]);
    double s1 = n > 0 ? b->psp[0] / n : 1.0;
    double s2 = n > 0 ? b->psp[1] / n : 0.0;
    double s3 = n > 0 ? b->psp[2] / n : 0.0;
    double theta = acos(fmax(-1.0, fmin(1.0, s1)));
    double phi = atan2(s3, s2);
    osd_cplx c = cos(theta / 2.0), s = sin(theta / 2.0) * cexp(I * phi);
    // rows of the basis are the conjugated principal states
    b->psp_basis[0][0] = conj(c);
    b->psp_basis[0][1] = conj(s);
    b->psp_basis[1][0] = -s;
    b->psp_basis[1][1] = c;
  }

  double rx = osd_rng_gauss(&rng), ry = osd_rng_gauss(&rng), rz = osd_rng_gauss(&rng);
  double rn = sqrt(rx * rx + ry * ry + rz * rz);
  b->rot_axis[0] = rx / rn;
  b->rot_axis[1] = ry / rn;
  b->rot_axis[2] = rz / rn;
  b->phase0 = 2.0 * M_PI * osd_rng_uniform(&rng);

  // normal: received state of transmitted X at zero frequency
  osd_cplx total[2][2];
  mat_mul(total, b->jones, b->pdl);
  double s[3];
  osd_stokes_of(total[0][0], total[1][0], s);
  double sn = sqrt(s[0] * s[0] + s[1] * s[1] + s[2] * s[2]);
  for (int i = 0; i < 3; i++) b->normal[i] = s[i] / sn;

  b->ready = 1;
}

osd_cplx osd_burst_symbol(const osd_burst_t *b, int pol, int n) {
  if (n < 0 || n >= b->nsym_tx) return 0.0;
  int v = b->bits[pol][n];
  if (n >= b->nsym_pre && b->fmt && ((n - b->nsym_pre) % OSD_PILOT_PERIOD != 0))
    return osd_qam16(v);
  return osd_qpsk(v & 1, (v >> 1) & 1);
}

int osd_burst_payload_bit(const osd_burst_t *b, int pol, int n, int bit) {
  int idx = b->nsym_pre + n;
  if (pol < 0 || pol > 1 || idx < b->nsym_pre || idx >= b->nsym || bit < 0 || bit > 3) return 0;
  return (b->bits[pol][idx] >> bit) & 1;
}

// -----------------------------------------------------------------------------
// Waveform: pulse, dispersion, DGD, PDL and Jones in frequency, then rotation,
// carrier, ASE, power and skew in time
// -----------------------------------------------------------------------------
static void apply_skew(osd_cplx *sig, int n, double d_re, double d_im) {
  if (d_re == 0.0 && d_im == 0.0) return;
  osd_cplx *spec = (osd_cplx *)malloc(sizeof(osd_cplx) * (size_t)n);
  memcpy(spec, sig, sizeof(osd_cplx) * (size_t)n);
  osd_fft(spec, n, 0);
  for (int k = 0; k < n; k++) {
    int kk = k < n / 2 ? k : k - n;
    double nu = (double)kk / n;
    osd_cplx h_re = cexp(-2.0 * M_PI * I * nu * d_re);
    osd_cplx h_im = cexp(-2.0 * M_PI * I * nu * d_im);
    if (k == n / 2) {
      h_re = cos(M_PI * d_re);
      h_im = cos(M_PI * d_im);
    }
    int mirror = (n - k) % n;
    osd_cplx direct = 0.5 * (h_re + h_im) * spec[k];
    osd_cplx image = 0.5 * (h_re - h_im) * conj(spec[mirror]);
    sig[k] = direct + image;
  }
  osd_fft(sig, n, 1);
  for (int k = 0; k < n; k++) sig[k] /= n;
  free(spec);
}

void osd_burst_generate(osd_burst_t *b) {
  osd_burst_make_symbols(b);
  if (b->wave[0]) return;

  int pad = OSD_WAVE_PAD;
  int span = 2 * b->nsym + 2 * pad;
  int n = osd_next_pow2(span);
  double rs = osd_symbol_rate(b->p);
  osd_cplx *sig[2];
  for (int pol = 0; pol < 2; pol++) {
    sig[pol] = (osd_cplx *)calloc((size_t)n, sizeof(osd_cplx));
    for (int s = 0; s < b->nsym_tx; s++) sig[pol][pad + 2 * s] = osd_burst_symbol(b, pol, s);
    osd_fft(sig[pol], n, 0);
  }

  // static channel in frequency, f in symbol-rate units
  osd_cplx front[2][2], psp_h[2][2];
  mat_mul(front, b->jones, b->pdl);
  mat_herm(psp_h, b->psp_basis);
  double cd_coef = M_PI * OSD_LAMBDA_M * OSD_LAMBDA_M * (b->cd_ps_nm * 1e-3) / OSD_LIGHT_M_S;
  for (int k = 0; k < n; k++) {
    int kk = k < n / 2 ? k : k - n;
    double f = 2.0 * kk / n;
    double f_hz = f * rs;
    osd_cplx scalar = 2.0 * osd_rrc_amplitude(f) * cexp(I * cd_coef * f_hz * f_hz) *
                      cexp(-2.0 * M_PI * I * (f / 2.0) * b->frac);
    if (scalar == 0.0) {
      sig[0][k] = sig[1][k] = 0.0;
      continue;
    }
    osd_cplx dgd[2][2] = {{cexp(-I * M_PI * f * b->dgd_sym), 0.0}, {0.0, cexp(I * M_PI * f * b->dgd_sym)}};
    osd_cplx h[2][2];
    mat_mul(h, dgd, b->psp_basis);
    mat_mul(h, psp_h, h);
    mat_mul(h, front, h);
    osd_cplx x = sig[0][k], y = sig[1][k];
    sig[0][k] = scalar * (h[0][0] * x + h[0][1] * y);
    sig[1][k] = scalar * (h[1][0] * x + h[1][1] * y);
  }
  for (int pol = 0; pol < 2; pol++) {
    osd_fft(sig[pol], n, 1);
    for (int k = 0; k < n; k++) sig[pol][k] /= n;
  }

  // time-varying part
  osd_rng_t noise;
  osd_rng_seed(&noise, osd_hash(b->channel_key, 0xA5E));
  double amp = OSD_NOMINAL_RMS * sqrt(2.0) * pow(10.0, b->power_db / 20.0);
  double esn0 = pow(10.0, b->esn0_db / 10.0);
  double ase_sigma = amp * sqrt(1.0 / esn0);
  double pn_sigma = sqrt(2.0 * M_PI * b->linewidth_hz / (2.0 * rs));
  double f_turns = b->freq_hz / rs;
  double step_gain = pow(10.0, b->step_db / 20.0);
  double phase_noise = 0.0;
  int gate_lo = pad - 8;
  int gate_hi = pad + 2 * b->nsym_tx + 8;
  for (int i = 0; i < n; i++) {
    double t_sym = (i - pad) / 2.0;
    osd_cplx x = sig[0][i], y = sig[1][i];
    if (b->rot_rad_s != 0.0) {
      double alpha = 0.5 * b->rot_rad_s * t_sym / rs;
      double c = cos(alpha), s = sin(alpha);
      const double *ax = b->rot_axis;
      // exp(-j alpha n.sigma) with sigma3 the Pauli Y matrix
      osd_cplx u00 = c - I * s * ax[0];
      osd_cplx u11 = c + I * s * ax[0];
      osd_cplx u01 = -I * s * ax[1] - s * ax[2];
      osd_cplx u10 = -I * s * ax[1] + s * ax[2];
      osd_cplx xr = u00 * x + u01 * y;
      osd_cplx yr = u10 * x + u11 * y;
      x = xr;
      y = yr;
    }
    if (i > 0) phase_noise += pn_sigma * osd_rng_gauss(&noise);
    osd_cplx rot = cexp(I * (b->phase0 + 2.0 * M_PI * f_turns * t_sym + phase_noise));
    double gain = amp;
    if (b->step_symbol >= 0 && t_sym >= b->step_symbol - 0.5) gain *= step_gain;
    x *= rot * gain;
    y *= rot * gain;
    if (i >= gate_lo && i < gate_hi) {
      double g = ase_sigma * gain / amp;
      double n0 = osd_rng_gauss(&noise), n1 = osd_rng_gauss(&noise);
      double n2 = osd_rng_gauss(&noise), n3 = osd_rng_gauss(&noise);
      x += g * (n0 + I * n1);
      y += g * (n2 + I * n3);
    }
    sig[0][i] = x;
    sig[1][i] = y;
  }

  apply_skew(sig[0], n, b->skew[0], b->skew[1]);
  apply_skew(sig[1], n, b->skew[2], b->skew[3]);

  b->wave_begin = b->start_sample - pad;
  b->wave_len = span;
  for (int lane = 0; lane < 4; lane++) {
    b->wave[lane] = (double *)malloc(sizeof(double) * (size_t)span);
    const osd_cplx *src = sig[lane / 2];
    for (int i = 0; i < span; i++) b->wave[lane][i] = (lane & 1) ? cimag(src[i]) : creal(src[i]);
  }
  free(sig[0]);
  free(sig[1]);
}

void osd_burst_free_wave(osd_burst_t *b) {
  for (int i = 0; i < 4; i++) {
    free(b->wave[i]);
    b->wave[i] = NULL;
  }
}

void osd_burst_free(osd_burst_t *b) {
  osd_burst_free_wave(b);
  free(b->bits[0]);
  free(b->bits[1]);
  b->bits[0] = b->bits[1] = NULL;
  b->ready = 0;
}

// -----------------------------------------------------------------------------
// Truth
// -----------------------------------------------------------------------------
// Stokes vector v turned by the channel's rotation up to the given symbol
static double rotated_state(const osd_burst_t *b, const double v[3], double symbol, int i) {
  if (b->rot_rad_s == 0.0) return v[i];
  double angle = b->rot_rad_s * symbol / osd_symbol_rate(b->p);
  const double *k = b->rot_axis;
  double cross[3] = {k[1] * v[2] - k[2] * v[1], k[2] * v[0] - k[0] * v[2], k[0] * v[1] - k[1] * v[0]};
  double dot = k[0] * v[0] + k[1] * v[1] + k[2] * v[2];
  return v[i] * cos(angle) + cross[i] * sin(angle) + k[i] * dot * (1.0 - cos(angle));
}

double osd_burst_true(const osd_burst_t *b, int what) {
  double rs = osd_symbol_rate(b->p);
  double pos = (double)b->start_sample + b->frac;
  switch (what) {
    case OSD_TRUE_FREQ:
      return b->freq_hz / rs;
    case OSD_TRUE_GAIN: {
      // analytic power per polarization seen by the gain window, FE LSB = ADC LSB / 4
      double amp = OSD_NOMINAL_RMS * sqrt(2.0) * pow(10.0, b->power_db / 20.0);
      double esn0 = pow(10.0, b->esn0_db / 10.0);
      double pol_power = amp * amp * (1.0 + 2.0 / esn0) + 2.0 * b->floor_rms * b->floor_rms + 2.0 / 12.0;
      return 512.0 * 2048.0 / (4.0 * sqrt(pol_power));
    }
    case OSD_TRUE_TAU: {
      double tau = fmod(pos / 2.0, 1.0);
      return tau < 0 ? tau + 1.0 : tau;
    }
    case OSD_TRUE_S1:
    case OSD_TRUE_S2:
    case OSD_TRUE_S3:
      // state rotated to the middle of the Stokes window (preamble symbol 9 P)
      return rotated_state(b, b->normal, 9.0 * b->p, what - OSD_TRUE_S1);
    case OSD_TRUE_PSP1:
    case OSD_TRUE_PSP2:
    case OSD_TRUE_PSP3: {
      // slow principal state at the receiver, rotated to the middle of the clock window
      osd_cplx u[2] = {conj(b->psp_basis[0][0]), conj(b->psp_basis[0][1])}, v[2], w[2];
      for (int r = 0; r < 2; r++) v[r] = b->pdl[r][0] * u[0] + b->pdl[r][1] * u[1];
      for (int r = 0; r < 2; r++) w[r] = b->jones[r][0] * v[0] + b->jones[r][1] * v[1];
      double s[3];
      osd_stokes_of(w[0], w[1], s);
      double n = sqrt(s[0] * s[0] + s[1] * s[1] + s[2] * s[2]);
      for (int i = 0; i < 3; i++) s[i] /= n;
      return rotated_state(b, s, 16.0 * b->p, what - OSD_TRUE_PSP1);
    }
    case OSD_TRUE_PDL:
      return b->pdl_db;
    case OSD_TRUE_DGD:
      return b->dgd_sym;
    case OSD_TRUE_START:
      return pos / 2.0;
    default:
      return 0.0;
  }
}

// -----------------------------------------------------------------------------
// ADC
// -----------------------------------------------------------------------------
double osd_floor_sample(uint32_t seed, int64_t sample, int lane, double rms) {
  if (rms == 0.0) return 0.0;
  return rms * osd_hash_gauss(((uint64_t)seed << 2) | (uint64_t)lane, (uint64_t)sample);
}

int osd_adc_quantize(double v) {
  if (v > 127.0) v = 127.0;
  if (v < -127.0) v = -127.0;
  return (int)lround(v);
}

void osd_render_analog(const osd_burst_t *const *bursts, int count, uint32_t seed, double floor_rms,
                       int64_t first, int len, double *lanes[4]) {
  for (int lane = 0; lane < 4; lane++) {
    double *acc = lanes[lane];
    for (int i = 0; i < len; i++) acc[i] = osd_floor_sample(seed, first + i, lane, floor_rms);
    for (int j = 0; j < count; j++) {
      const osd_burst_t *b = bursts[j];
      if (!b->wave[lane]) continue;
      int64_t lo = b->wave_begin > first ? b->wave_begin : first;
      int64_t hi = b->wave_begin + b->wave_len;
      if (hi > first + len) hi = first + len;
      for (int64_t s = lo; s < hi; s++) acc[s - first] += b->wave[lane][s - b->wave_begin];
    }
  }
}

void osd_render_adc(const osd_burst_t *const *bursts, int count, uint32_t seed, double floor_rms,
                    int64_t first, int len, int8_t *lanes[4]) {
  double *acc[4];
  for (int lane = 0; lane < 4; lane++) acc[lane] = (double *)malloc(sizeof(double) * (size_t)len);
  osd_render_analog(bursts, count, seed, floor_rms, first, len, acc);
  for (int lane = 0; lane < 4; lane++) {
    for (int i = 0; i < len; i++) lanes[lane][i] = (int8_t)osd_adc_quantize(acc[lane][i]);
    free(acc[lane]);
  }
}

// -----------------------------------------------------------------------------
// Pre-compensation taps: matched filter with inverse dispersion, fitted over
// 9 half-symbol taps and scaled to a unit main cursor
// -----------------------------------------------------------------------------
#define PRECOMP_GRID 4096

// The taps also advance the signal by advance_sym symbols, and the cursor is
// taken on a pulse delayed by the same amount, so a PMD filter keeps unit gain.
void osd_precomp_fit(int p, double cd_ps_nm, double advance_sym, osd_cplx taps[OSD_NTAPS]) {
  double rs = osd_symbol_rate(p);
  double cd_coef = M_PI * OSD_LAMBDA_M * OSD_LAMBDA_M * (cd_ps_nm * 1e-3) / OSD_LIGHT_M_S;
  osd_cplx a[OSD_NTAPS * OSD_NTAPS];
  osd_cplx rhs[OSD_NTAPS];
  memset(a, 0, sizeof(a));
  memset(rhs, 0, sizeof(rhs));

  // weighted least squares over the sample band, weight = transmit spectrum
  double df = 2.0 / PRECOMP_GRID;
  for (int g = 0; g < PRECOMP_GRID; g++) {
    double f = -1.0 + (g + 0.5) * df;
    double rrc = osd_rrc_amplitude(f);
    double w = rrc * rrc + 1e-3;
    osd_cplx target = rrc * cexp(-I * cd_coef * (f * rs) * (f * rs)) * cexp(2.0 * M_PI * I * f * advance_sym);
    osd_cplx e[OSD_NTAPS];
    for (int k = 0; k < OSD_NTAPS; k++) e[k] = cexp(-I * M_PI * f * (k - 4));
    for (int k = 0; k < OSD_NTAPS; k++) {
      rhs[k] += w * conj(e[k]) * target * df;
      for (int j = 0; j < OSD_NTAPS; j++) a[k * OSD_NTAPS + j] += w * conj(e[k]) * e[j] * df;
    }
  }
  osd_solve_cplx(OSD_NTAPS, a, rhs);

  // main cursor of pulse, dispersion, delay and taps at the symbol centre
  osd_cplx cursor = 0.0;
  for (int g = 0; g < PRECOMP_GRID; g++) {
    double f = -1.0 + (g + 0.5) * df;
    osd_cplx resp = 0.0;
    for (int k = 0; k < OSD_NTAPS; k++) resp += rhs[k] * cexp(-I * M_PI * f * (k - 4));
    cursor += osd_rrc_amplitude(f) * cexp(I * cd_coef * (f * rs) * (f * rs)) * cexp(-2.0 * M_PI * I * f * advance_sym) *
              resp * df;
  }
  for (int k = 0; k < OSD_NTAPS; k++) taps[k] = rhs[k] / cursor;
}

void osd_precomp_taps(int p, double cd_ps_nm, osd_cplx taps[OSD_NTAPS]) { osd_precomp_fit(p, cd_ps_nm, 0.0, taps); }

int osd_precomp_code(int p, double cd_ps_nm, int k, int part) {
  osd_cplx taps[OSD_NTAPS];
  if (k < 0 || k >= OSD_NTAPS) return 0;
  osd_precomp_taps(p, cd_ps_nm, taps);
  double v = (part ? cimag(taps[k]) : creal(taps[k])) * 8192.0;
  long code = lround(v);
  if (code > 32767) code = 32767;
  if (code < -32768) code = -32768;
  return (int)code;
}
