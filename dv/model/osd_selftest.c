// =============================================================================
// osd_selftest.c : checks of the burst generator and channel
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "osd_model.h"
#include "svdpi.h"

void   osd_model_init(int p, unsigned int seed);
void   osd_model_set_floor(double rms_lsb);
int    osd_model_add_burst(long long start_sample, double frac, int length, int fmt, double esn0_db, double power_db,
                           double freq_hz, double linewidth_hz, double dgd_sym, double pdl_db, double cd_ps_nm,
                           unsigned int burst_seed);
void   osd_model_set_jones(int h, double a_re, double a_im, double b_re, double b_im);
void   osd_model_adc(long long t, svBitVecVal *xi, svBitVecVal *xq, svBitVecVal *yi, svBitVecVal *yq);
void   osd_model_set_dc(int lane, double lsb);
int    osd_model_bit(int h, int pol, int n, int b);
double osd_model_true(int h, int what);
int    osd_model_precomp(double cd_ps_nm, int k, int part);
int    osd_model_pmd_tap(int a_re, int a_im, int b_re, int b_im, int confident, int pmd_tau, int p1, int p2, int p3,
                         int pmd_weak, double cd_ps_nm, int minus, int f, int k, int part);

static int passed, failed;

static void check(int ok, const char *name, const char *fmt, double value) {
  if (ok) passed++;
  else failed++;
  printf("%-4s %-44s ", ok ? "ok" : "FAIL", name);
  printf(fmt, value);
  printf("\n");
}

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static void burst_init(osd_burst_t *b, int p, int length, double esn0_db, uint32_t seed) {
  memset(b, 0, sizeof(*b));
  osd_burst_setup(b);
  b->p = p;
  b->start_sample = 4096;
  b->frac = 0.3;
  b->length = length;
  b->esn0_db = esn0_db;
  b->cd_ps_nm = 340.0;
  b->burst_seed = seed;
  b->channel_key = osd_hash(seed, 7);
  b->floor_rms = 0.0;
}

static double lane_power(const osd_burst_t *b, int lane, int lo, int hi) {
  double acc = 0.0;
  for (int i = lo; i < hi; i++) acc += b->wave[lane][i] * b->wave[lane][i];
  return acc / (hi - lo);
}

// ISI of pulse, dispersion and taps, the pulse delayed by delay_sym symbols
static double isi_delayed_db(int p, double cd, double delay_sym, const osd_cplx taps[OSD_NTAPS], double *cursor) {
  double rs = osd_symbol_rate(p);
  double coef = M_PI * OSD_LAMBDA_M * OSD_LAMBDA_M * (cd * 1e-3) / OSD_LIGHT_M_S;
  double main2 = 0.0, rest = 0.0;
  const int grid = 2048;
  for (int n = -8; n <= 8; n++) {
    osd_cplx r = 0.0;
    for (int g = 0; g < grid; g++) {
      double f = -1.0 + (g + 0.5) * 2.0 / grid;
      osd_cplx resp = 0.0;
      for (int k = 0; k < OSD_NTAPS; k++) resp += taps[k] * cexp(-I * M_PI * f * (k - 4));
      r += osd_rrc_amplitude(f) * cexp(I * coef * (f * rs) * (f * rs)) * resp *
           cexp(2.0 * M_PI * I * f * (n - delay_sym)) * (2.0 / grid);
    }
    double m = creal(r * conj(r));
    if (n == 0) {
      main2 = m;
      if (cursor) *cursor = cabs(r);
    } else {
      rest += m;
    }
  }
  return 10.0 * log10(rest / main2);
}

static double isi_db(int p, double cd, const osd_cplx taps[OSD_NTAPS]) { return isi_delayed_db(p, cd, 0.0, taps, NULL); }

// -----------------------------------------------------------------------------
// Sequences
// -----------------------------------------------------------------------------
static void test_sequences(void) {
  const uint32_t seeds[4] = {OSD_SEED_PRE_X, OSD_SEED_PRE_Y, OSD_SEED_PIL_X, OSD_SEED_PIL_Y};
  const int count = 4096;
  int mismatches = 0;
  uint8_t *bits = (uint8_t *)malloc(2 * count);
  for (int s = 0; s < 4; s++) {
    // shift register as fifteen separate cells
    int cell[15];
    for (int i = 0; i < 15; i++) cell[i] = (seeds[s] >> i) & 1;
    osd_lfsr_pairs(seeds[s], count, bits);
    for (int i = 0; i < 2 * count; i++) {
      int fresh = cell[14] ^ cell[13];
      for (int j = 14; j > 0; j--) cell[j] = cell[j - 1];
      cell[0] = fresh;
      mismatches += fresh != bits[i];
    }
  }
  free(bits);
  check(mismatches == 0, "LFSR bits against the cell-by-cell rule", "%.0f mismatches", mismatches);

  uint32_t state = OSD_SEED_PRE_X;
  int period = 0;
  do {
    osd_lfsr_step(&state);
    period++;
  } while (state != OSD_SEED_PRE_X && period < 40000);
  check(period == 32767, "LFSR period", "%.0f steps", period);

  osd_cplx s00 = osd_qpsk(0, 0), s11 = osd_qpsk(1, 1), s10 = osd_qpsk(1, 0);
  int ok = cabs(s00 - (1 + I) / sqrt(2)) < 1e-12 && cabs(s11 + (1 + I) / sqrt(2)) < 1e-12 &&
           cabs(s10 - (-1 + I) / sqrt(2)) < 1e-12;
  check(ok, "QPSK mapping (b0 real, b1 imaginary)", "%.0f", ok);

  // interface mapping and the nearest-point decision on every point
  double energy = 0.0;
  int wrong = 0, round_trip = 0;
  for (int v = 0; v < 16; v++) {
    int b0 = v & 1, b1 = (v >> 1) & 1, b2 = (v >> 2) & 1, b3 = (v >> 3) & 1;
    osd_cplx expect = ((1 - 2 * b0) * (1 + 2 * b2) + I * (1 - 2 * b1) * (1 + 2 * b3)) / sqrt(10.0);
    osd_cplx point = osd_qam16(v);
    wrong += cabs(point - expect) > 1e-12;
    energy += creal(point * conj(point)) / 16.0;
    int bits;
    osd_qam16_decide(point + 0.1 * (1.0 - I), &bits);
    round_trip += bits == v;
  }
  check(wrong == 0, "16QAM mapping of interface 5.1", "%.0f mismatches", wrong);
  check(fabs(energy - 1.0) < 1e-12, "16QAM mean energy", "%.6f", energy);
  check(round_trip == 16, "16QAM decisions inside the decision cells", "%.0f of 16", round_trip);
}

// -----------------------------------------------------------------------------
// Payload, pilots and degenerate modes
// -----------------------------------------------------------------------------
static void test_payload(void) {
  osd_burst_t b;
  burst_init(&b, 64, 48, 30.0, 11);
  osd_burst_make_symbols(&b);
  int pilot_bad = 0;
  uint8_t pil[2][2 * 16];
  osd_lfsr_pairs(OSD_SEED_PIL_X, 16, pil[0]);
  osd_lfsr_pairs(OSD_SEED_PIL_Y, 16, pil[1]);
  for (int pol = 0; pol < 2; pol++)
    for (int m = 0; m < 16; m++)
      for (int bit = 0; bit < 2; bit++)
        pilot_bad += osd_burst_payload_bit(&b, pol, 64 * m, bit) != pil[pol][2 * m + bit];
  check(pilot_bad == 0, "pilots at n mod 64 = 0 from PIL_X and PIL_Y", "%.0f mismatches", pilot_bad);

  int ones = 0, total = 0;
  for (int n = 1; n < 16 * 64; n++) {
    if (n % 64 == 0) continue;
    for (int pol = 0; pol < 2; pol++)
      for (int bit = 0; bit < 2; bit++) {
        ones += osd_burst_payload_bit(&b, pol, n, bit);
        total++;
      }
  }
  double share = (double)ones / total;
  check(fabs(share - 0.5) < 0.03, "payload bits balanced", "%.3f ones", share);
  osd_burst_free(&b);

  burst_init(&b, 64, 48, 30.0, 11);
  b.mode = OSD_MODE_LINE;
  osd_burst_make_symbols(&b);
  int off_line = 0;
  for (int n = 0; n < b.nsym; n++)
    for (int pol = 0; pol < 2; pol++) {
      osd_cplx s = osd_burst_symbol(&b, pol, n);
      off_line += fabs(creal(s) - cimag(s)) > 1e-12;
    }
  check(off_line == 0, "line mode keeps every symbol on one diagonal", "%.0f off", off_line);
  osd_burst_free(&b);

  burst_init(&b, 64, 48, 30.0, 11);
  b.mode = OSD_MODE_POINT;
  osd_burst_make_symbols(&b);
  int moved = 0;
  for (int n = 0; n < b.nsym; n++)
    for (int pol = 0; pol < 2; pol++) moved += cabs(osd_burst_symbol(&b, pol, n) - osd_qpsk(0, 0)) > 1e-12;
  check(moved == 0, "point mode repeats one symbol", "%.0f moved", moved);
  osd_burst_free(&b);
}

// -----------------------------------------------------------------------------
// Channel matrices
// -----------------------------------------------------------------------------
static void test_jones(void) {
  double worst = 0.0, worst_pdl = 0.0;
  for (int i = 0; i < 1000; i++) {
    osd_burst_t b;
    burst_init(&b, 64, 48, 30.0, (uint32_t)i);
    b.pdl_db = 3.0;
    osd_burst_make_symbols(&b);
    for (int r = 0; r < 2; r++)
      for (int c = 0; c < 2; c++) {
        osd_cplx acc = 0.0;
        for (int k = 0; k < 2; k++) acc += conj(b.jones[k][r]) * b.jones[k][c];
        worst = fmax(worst, cabs(acc - (r == c ? 1.0 : 0.0)));
        acc = 0.0;
        for (int k = 0; k < 2; k++) acc += conj(b.psp_basis[k][r]) * b.psp_basis[k][c];
        worst = fmax(worst, cabs(acc - (r == c ? 1.0 : 0.0)));
      }
    // PDL from the singular values of the Hermitian PDL element
    double tr = creal(b.pdl[0][0] + b.pdl[1][1]);
    double det = creal(b.pdl[0][0] * b.pdl[1][1] - b.pdl[0][1] * b.pdl[1][0]);
    double disc = sqrt(fmax(0.0, tr * tr / 4.0 - det));
    double pdl = 20.0 * log10((tr / 2.0 + disc) / (tr / 2.0 - disc));
    worst_pdl = fmax(worst_pdl, fabs(pdl - 3.0));
    osd_burst_free(&b);
  }
  check(worst < 1e-12, "Jones and principal-state matrices unitary", "%.2e worst error", worst);
  check(worst_pdl < 1e-9, "PDL element gives the set PDL", "%.2e dB worst error", worst_pdl);

  // uniform on the sphere: mean of s1, s2, s3 near zero, mean square near 1/3
  double mean[3] = {0, 0, 0}, sq[3] = {0, 0, 0};
  const int draws = 4000;
  for (int i = 0; i < draws; i++) {
    osd_burst_t b;
    burst_init(&b, 64, 48, 30.0, (uint32_t)(i + 5000));
    osd_burst_make_symbols(&b);
    for (int a = 0; a < 3; a++) {
      mean[a] += b.normal[a] / draws;
      sq[a] += b.normal[a] * b.normal[a] / draws;
    }
    osd_burst_free(&b);
  }
  double dev = 0.0;
  for (int a = 0; a < 3; a++) dev = fmax(dev, fmax(fabs(mean[a]), fabs(sq[a] - 1.0 / 3.0)));
  check(dev < 0.03, "normals uniform on the Poincare sphere", "%.3f worst moment error", dev);
}

// -----------------------------------------------------------------------------
// Power, ASE and gain
// -----------------------------------------------------------------------------
static void test_power(void) {
  osd_burst_t clean, noisy;
  burst_init(&clean, 64, 64, 300.0, 21);
  clean.dgd_sym = 0.5;
  clean.freq_hz = 1.5e9;
  clean.linewidth_hz = 500e3;
  osd_burst_generate(&clean);
  int lo = OSD_WAVE_PAD + 2 * 256, hi = OSD_WAVE_PAD + 2 * (64 * 64 - 256);
  double pw = 0.0;
  for (int lane = 0; lane < 4; lane++) pw += lane_power(&clean, lane, lo, hi) / 4.0;
  double rms = sqrt(pw);
  check(fabs(rms / OSD_NOMINAL_RMS - 1.0) < 0.02, "signal RMS per lane at 0 dB", "%.2f LSB", rms);

  burst_init(&noisy, 64, 64, 7.0, 21);
  noisy.dgd_sym = 0.5;
  noisy.freq_hz = 1.5e9;
  noisy.linewidth_hz = 500e3;
  osd_burst_generate(&noisy);
  double ase = 0.0;
  for (int lane = 0; lane < 4; lane++)
    for (int i = lo; i < hi; i++) {
      double d = noisy.wave[lane][i] - clean.wave[lane][i];
      ase += d * d;
    }
  ase /= 2.0 * (hi - lo);
  double esn0 = 2.0 * pw * 2.0 / ase;
  check(fabs(10.0 * log10(esn0) - 7.0) < 0.1, "ASE per sample for Es/N0 7 dB", "%.3f dB", 10.0 * log10(esn0));

  // gain truth against the power the gain window sees
  double pol = 0.0;
  for (int lane = 0; lane < 4; lane++) pol += lane_power(&noisy, lane, lo, hi);
  pol /= 2.0;
  double gain = 512.0 * 2048.0 / (4.0 * sqrt(pol + 2.0 / 12.0));
  double expect = osd_burst_true(&noisy, OSD_TRUE_GAIN);
  check(fabs(gain / expect - 1.0) < 0.02, "expected gain code against measured power", "%.1f", expect);

  // power step
  osd_burst_t step;
  burst_init(&step, 64, 64, 300.0, 21);
  step.dgd_sym = 0.5;
  step.step_symbol = 2048;
  step.step_db = -10.0;
  osd_burst_generate(&step);
  double before = lane_power(&step, 0, OSD_WAVE_PAD + 2 * 1024, OSD_WAVE_PAD + 2 * 2000) +
                  lane_power(&step, 1, OSD_WAVE_PAD + 2 * 1024, OSD_WAVE_PAD + 2 * 2000);
  double after = lane_power(&step, 0, OSD_WAVE_PAD + 2 * 2100, OSD_WAVE_PAD + 2 * 3000) +
                 lane_power(&step, 1, OSD_WAVE_PAD + 2 * 2100, OSD_WAVE_PAD + 2 * 3000);
  double ratio = 10.0 * log10(after / before);
  check(fabs(ratio + 10.0) < 0.5, "power step of -10 dB", "%.2f dB", ratio);

  osd_burst_t cut;
  burst_init(&cut, 64, 64, 7.0, 21);
  cut.trunc_symbols = 1000;
  osd_burst_generate(&cut);
  double tail = lane_power(&cut, 0, OSD_WAVE_PAD + 2 * 1100, OSD_WAVE_PAD + 2 * 2000);
  check(tail < 1e-6, "truncated burst silent after the cut", "%.2e LSB^2", tail);

  // skew of one whole sample on XI only
  osd_burst_t skewed;
  burst_init(&skewed, 64, 64, 300.0, 21);
  skewed.dgd_sym = 0.5;
  skewed.freq_hz = 1.5e9;
  skewed.linewidth_hz = 500e3;
  skewed.skew[0] = 1.0;
  osd_burst_generate(&skewed);
  double shift_err = 0.0, other_err = 0.0;
  for (int i = lo; i < hi; i++) {
    shift_err = fmax(shift_err, fabs(skewed.wave[0][i] - clean.wave[0][i - 1]));
    other_err = fmax(other_err, fabs(skewed.wave[1][i] - clean.wave[1][i]));
  }
  check(shift_err < 1e-6 && other_err < 1e-6, "skew delays its own real lane only", "%.2e LSB",
        fmax(shift_err, other_err));
  osd_burst_free(&skewed);

  osd_burst_free(&clean);
  osd_burst_free(&noisy);
  osd_burst_free(&step);
  osd_burst_free(&cut);
}

// -----------------------------------------------------------------------------
// Pre-compensation taps
// -----------------------------------------------------------------------------
static void test_precomp(void) {
  osd_cplx t0[OSD_NTAPS], t1[OSD_NTAPS], t2[OSD_NTAPS];
  osd_precomp_taps(64, 0.0, t0);
  osd_precomp_taps(64, 340.0, t1);
  osd_precomp_taps(64, -340.0, t2);
  double asym = 0.0, imag = 0.0, conj_err = 0.0;
  for (int k = 0; k < OSD_NTAPS; k++) {
    asym = fmax(asym, cabs(t0[k] - t0[OSD_NTAPS - 1 - k]));
    imag = fmax(imag, fabs(cimag(t0[k])));
    conj_err = fmax(conj_err, cabs(t1[k] - conj(t2[k])));
  }
  check(asym < 1e-9 && imag < 1e-9, "matched filter taps real and symmetric", "%.2e", fmax(asym, imag));
  check(conj_err < 1e-9, "opposite dispersion gives conjugate taps", "%.2e", conj_err);
  double isi0 = isi_db(64, 0.0, t0), isi1 = isi_db(64, 340.0, t1);
  check(isi0 < -45.0, "residual ISI without dispersion", "%.1f dB", isi0);
  check(isi1 < -30.0, "residual ISI at 340 ps/nm", "%.1f dB", isi1);
  int centre = osd_model_precomp(0.0, 4, 0);
  check(centre > 4000 && centre < 5000, "centre code without dispersion", "%.0f", centre);
  int clipped = 0;
  for (int k = 0; k < OSD_NTAPS; k++)
    for (int part = 0; part < 2; part++) {
      int v = osd_model_precomp(340.0, k, part);
      clipped += v >= 32767 || v <= -32768;
    }
  check(clipped == 0, "codes at 340 ps/nm inside 16 bits", "%.0f clipped", clipped);
}

// -----------------------------------------------------------------------------
// DPI packing, determinism and the receiver on a clean burst
// -----------------------------------------------------------------------------
static void test_dpi(void) {
  osd_model_init(8, 5);
  osd_model_set_floor(0.0);
  int h = osd_model_add_burst(16 * 10 + 3, 0.25, 64, 0, 300.0, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0, 99);
  osd_model_set_jones(h, 1.0, 0.0, 0.0, 0.0);
  svBitVecVal lanes[4][32];
  int stray = 0, ranged = 1;
  double power = 0.0;
  for (long long t = 0; t < 80; t++) {
    osd_model_adc(t, lanes[0], lanes[1], lanes[2], lanes[3]);
    for (int l = 0; l < 4; l++) {
      for (int w = 4; w < 32; w++) stray += lanes[l][w] != 0;
      for (int k = 0; k < 16; k++) {
        int v = (int8_t)((lanes[l][k / 4] >> (8 * (k % 4))) & 0xFF);
        ranged &= v >= -127 && v <= 127;
        if (t >= 20 && t < 60) power += (double)v * v / (40.0 * 16 * 4);
      }
    }
  }
  check(stray == 0, "ADC bits above 2P samples are zero at P = 8", "%.0f nonzero words", stray);
  check(ranged, "ADC codes inside +/-127", "%.0f", ranged);
  check(fabs(sqrt(power) / OSD_NOMINAL_RMS - 1.0) < 0.05, "ADC RMS through the DPI path", "%.2f LSB",
        sqrt(power));
  double tau = osd_model_true(h, OSD_TRUE_TAU);
  check(fabs(tau - 0.625) < 1e-12, "clock phase of start 163.25", "%.4f turns", tau);
  uint8_t pilot[2];
  osd_lfsr_pairs(OSD_SEED_PIL_Y, 1, pilot);
  int same = osd_model_bit(h, 1, 0, 0) == pilot[0] && osd_model_bit(h, 1, 0, 1) == pilot[1];
  check(same, "payload symbol 0 of Y is pilot 0 of PIL_Y", "%.0f", same);
}

// -----------------------------------------------------------------------------
// ADC offsets through the DPI path
// -----------------------------------------------------------------------------
static int adc_code(const svBitVecVal *lane, int k) { return (int8_t)((lane[k / 4] >> (8 * (k % 4))) & 0xFF); }

static void test_dc(void) {
  const double offset[4] = {24.5, -31.25, 12.75, -200.0};
  const int ns = 16;
  svBitVecVal lanes[4][32];
  double mean[4] = {0, 0, 0, 0};
  int clipped = 1, plain = 1;

  // zero offsets leave the codes of the plain render
  osd_model_init(8, 9);
  int8_t buf[4][128];
  int8_t *ref[4] = {buf[0], buf[1], buf[2], buf[3]};
  for (long long t = 0; t < 20; t++) {
    osd_model_adc(t, lanes[0], lanes[1], lanes[2], lanes[3]);
    osd_render_adc(NULL, 0, 9, OSD_DEFAULT_FLOOR, t * ns, ns, ref);
    for (int l = 0; l < 4; l++)
      for (int k = 0; k < ns; k++) plain &= adc_code(lanes[l], k) == buf[l][k];
  }
  check(plain, "zero offsets give the plain ADC codes", "%.0f", plain);

  // static offsets, the last one past full scale
  for (int l = 0; l < 4; l++) osd_model_set_dc(l, offset[l]);
  for (long long t = 20; t < 220; t++) {
    osd_model_adc(t, lanes[0], lanes[1], lanes[2], lanes[3]);
    for (int l = 0; l < 4; l++)
      for (int k = 0; k < ns; k++) mean[l] += adc_code(lanes[l], k) / (200.0 * ns);
    for (int k = 0; k < ns; k++) clipped &= adc_code(lanes[3], k) == -127;
  }
  double worst = 0.0;
  for (int l = 0; l < 3; l++) worst = fmax(worst, fabs(mean[l] - offset[l]));
  check(worst < 0.05, "lane means follow the offsets", "%.3f LSB", worst);
  check(clipped, "offset past full scale clips at -127", "%.0f", clipped);

  // a step acts from the next cycle
  osd_model_set_dc(0, -10.0);
  osd_model_adc(220, lanes[0], lanes[1], lanes[2], lanes[3]);
  double step = 0.0;
  for (int k = 0; k < ns; k++) step += adc_code(lanes[0], k) / (double)ns;
  check(fabs(step + 10.0) < 1.0, "step in the next cycle", "%.2f LSB", step);

  // init clears every offset
  osd_model_init(8, 9);
  double after[4] = {0, 0, 0, 0};
  for (long long t = 0; t < 200; t++) {
    osd_model_adc(t, lanes[0], lanes[1], lanes[2], lanes[3]);
    for (int l = 0; l < 4; l++)
      for (int k = 0; k < ns; k++) after[l] += adc_code(lanes[l], k) / (200.0 * ns);
  }
  worst = 0.0;
  for (int l = 0; l < 4; l++) worst = fmax(worst, fabs(after[l]));
  check(worst < 0.1, "init clears the offsets", "%.3f LSB", worst);
}

// -----------------------------------------------------------------------------
// Frequency search on noiseless lag sums
// -----------------------------------------------------------------------------
static void test_freq_search(void) {
  osd_freq_search_t s;
  osd_freq_default(&s);
  const double rs = osd_symbol_rate(64);
  const double step = rs / (4.0 * s.fine_div);
  const double offsets_hz[] = {0.0, 2.0e9, -2.0e9, 1.234e9, -0.777e9, 3.1e6};
  double worst = 0.0;
  for (unsigned i = 0; i < sizeof(offsets_hz) / sizeof(offsets_hz[0]); i++) {
    double f = offsets_hz[i] / rs;
    osd_cplx sums[OSD_FRQ_MAX_LAGS];
    for (int k = 0; k < s.count; k++) sums[k] = 1000.0 * cexp(2.0 * M_PI * I * 4.0 * f * s.lag[k]);
    worst = fmax(worst, fabs(osd_freq_search(&s, sums) - f) * rs);
  }
  check(worst <= step / 2.0 + 1.0, "frequency search: tones to half a fine step", "%.2e Hz", worst);

  // every candidate ties, so both steps keep their lowest index
  osd_cplx zero[OSD_FRQ_MAX_LAGS] = {0};
  double expect = (-(double)s.coarse_half / s.coarse_div - (double)s.fine_half / s.fine_div) / 4.0;
  double got = osd_freq_search(&s, zero);
  check(got == expect, "frequency search: ties to the lower index", "%.6f turns", got);
}

static void test_receiver(void) {
  osd_burst_t a, b;
  burst_init(&a, 64, 64, 300.0, 31);
  burst_init(&b, 64, 64, 300.0, 31);
  a.cd_ps_nm = b.cd_ps_nm = 0.0;
  osd_burst_generate(&a);
  osd_burst_generate(&b);
  double diff = 0.0;
  for (int lane = 0; lane < 4; lane++)
    for (int i = 0; i < a.wave_len; i++) diff = fmax(diff, fabs(a.wave[lane][i] - b.wave[lane][i]));
  check(diff == 0.0, "generation repeats exactly", "%.2e", diff);
  osd_burst_free(&b);

  a.floor_rms = 1.0;
  osd_rx_result_t r;
  osd_rx_predict(&a, 3, &r);
  check(fabs(r.tau_err) < 0.01, "clean burst: clock phase error", "%.4f turns", r.tau_err);
  check(r.normal_err_deg < 2.0, "clean burst: normal error", "%.2f deg", r.normal_err_deg);
  check(fabs(r.freq_err_hz) < 5e6, "clean burst: frequency error", "%.2e Hz", r.freq_err_hz);
  check(r.acquired && r.bit_errors == 0, "clean burst: locked without errors", "%.0f bit errors",
        (double)r.bit_errors);
  check(fabs(r.gain_code / osd_burst_true(&a, OSD_TRUE_GAIN) - 1.0) < 0.03, "clean burst: gain code", "%.1f",
        r.gain_code);
  osd_burst_free(&a);

  // DP-16QAM payload, 4 bits per data symbol and 2 per pilot
  burst_init(&a, 64, 64, 300.0, 32);
  a.fmt = 1;
  a.floor_rms = 1.0;
  osd_burst_generate(&a);
  osd_rx_predict(&a, 3, &r);
  long npay = 32L * 64;
  long expect_bits = 2 * (4 * npay - 2 * (npay / OSD_PILOT_PERIOD));
  check(r.bits == expect_bits, "clean 16QAM burst: bits counted", "%.0f", (double)r.bits);
  check(r.acquired && r.bit_errors == 0 && r.slips_corrected == 0, "clean 16QAM burst: locked without errors",
        "%.0f bit errors", (double)r.bit_errors);
  check(r.eff_snr_db > 18.0, "clean 16QAM burst: effective SNR", "%.2f dB", r.eff_snr_db);
  osd_burst_free(&a);
}

// -----------------------------------------------------------------------------
// First-order PMD: filter pair, seed and estimate
// -----------------------------------------------------------------------------
static void rx_burst(osd_burst_t *b, const osd_rx_cfg_t *cfg, osd_rx_result_t *r) {
  int ns = 2 * b->p;
  int64_t first = (b->start_sample / ns - 40) * ns;
  int len = (b->length + 88) * ns;
  int8_t *lanes[4];
  for (int i = 0; i < 4; i++) lanes[i] = (int8_t *)malloc((size_t)len);
  const osd_burst_t *list[1] = {b};
  osd_burst_generate(b);
  osd_render_adc(list, 1, 5, b->floor_rms, first, len, lanes);
  osd_rx_run(cfg, b->length, lanes, first, len, b, r);
  for (int i = 0; i < 4; i++) free(lanes[i]);
}

// Noiseless line components of first-order PMD at clock phase tau
static void ideal_lines(double tau, double dgd, const double pv[3], osd_rx_result_t *r) {
  osd_cplx turn = 3000.0 * cexp(2.0 * M_PI * I * tau);
  osd_cplx c0 = 2.0 * turn * cos(M_PI * dgd), c[3];
  for (int i = 0; i < 3; i++) c[i] = 2.0 * I * turn * sin(M_PI * dgd) * pv[i];
  memset(r, 0, sizeof(*r));
  r->pmd_entry[0] = creal(c0 + c[0]) / 2.0;
  r->pmd_entry[1] = creal(c0 - c[0]) / 2.0;
  r->pmd_entry[4] = cimag(c0 + c[0]) / 2.0;
  r->pmd_entry[5] = cimag(c0 - c[0]) / 2.0;
  r->pmd_entry[2] = creal(c[1]) / 2.0;
  r->pmd_entry[6] = cimag(c[1]) / 2.0;
  r->pmd_entry[3] = -creal(c[2]) / 2.0;
  r->pmd_entry[7] = -cimag(c[2]) / 2.0;
  r->pmd_power = 20000.0;
  r->tau = tau;
}

static double golden(int i, double step) { return i * step - floor(i * step); }

static void test_pmd(void) {
  // the slow state is delayed by DGD / 2 and sees a + d, the fast one a - d
  osd_cplx a[OSD_NTAPS], d[OSD_NTAPS], slow[OSD_NTAPS], fast[OSD_NTAPS];
  double worst = -99.0, gain_err = 0.0;
  for (int i = 1; i <= 4; i++) {
    double dgd = 0.125 * i, cursor;
    osd_pmd_filters_exact(64, 340.0, dgd, a, d);
    for (int k = 0; k < OSD_NTAPS; k++) {
      slow[k] = a[k] + d[k];
      fast[k] = a[k] - d[k];
    }
    worst = fmax(worst, isi_delayed_db(64, 340.0, dgd / 2.0, slow, &cursor));
    gain_err = fmax(gain_err, fabs(cursor - 1.0));
    worst = fmax(worst, isi_delayed_db(64, 340.0, -dgd / 2.0, fast, &cursor));
    gain_err = fmax(gain_err, fabs(cursor - 1.0));
  }
  check(worst < -25.0, "PMD filter pair: ISI of each state to 0.5", "%.1f dB", worst);
  check(gain_err < 1e-6, "PMD filter pair: unit cursor", "%.2e", gain_err);

  // filter table: entry 0 is no filter, the fit error per component as specified
  int ta[3], td[3];
  osd_pmd_table_entry(0, ta, td);
  check(ta[0] == 16384 && !ta[1] && !ta[2] && !td[1] && !td[2], "PMD table: entry 0 is a unit tap", "%.0f", ta[0]);
  double fit[2];
  const int entries[2] = {32, 128};
  for (int e = 0; e < 2; e++) {
    osd_pmd_table_entry(entries[e], ta, td);
    double err = 0.0;
    for (int f = 0; f <= 400; f++) {
      double w = 0.75 * M_PI * f / 400.0;
      osd_cplx resp = 0.0;
      for (int j = -2; j <= 2; j++) resp += (ta[abs(j)] - (j < 0 ? -td[-j] : td[j])) / 16384.0 * cexp(-I * w * j);
      resp -= cexp(-I * w * entries[e] / 256.0);
      err += creal(resp * conj(resp)) / 2.0;
    }
    fit[e] = sqrt(err / 401.0);
  }
  check(fit[0] < 0.014 && fit[1] < 0.038, "PMD table: fit error at 1/8 and 1/2 sample", "%.4f", fit[1]);

  // seed engine at entry 0 gives floor(M precomp / 2^14), as the seed without PMD
  int mc[4][2] = {{9000, -4000}, {-12000, 3500}, {12000, 3500}, {9000, 4000}}, pv[3] = {0, 16384, 0};
  int pc[OSD_NTAPS][2], taps[2][4][OSD_NTAPS][2], bad = 0;
  osd_model_init(64, 1);
  for (int k = 0; k < OSD_NTAPS; k++)
    for (int part = 0; part < 2; part++) pc[k][part] = osd_model_precomp(340.0, k, part);
  osd_pmd_seed_engine(mc, pv, 0, pc, taps);
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < OSD_NTAPS; k++) {
      long long re = (long long)mc[f][0] * pc[k][0] - (long long)mc[f][1] * pc[k][1];
      long long im = (long long)mc[f][0] * pc[k][1] + (long long)mc[f][1] * pc[k][0];
      bad += taps[0][f][k][0] != (int)(re >> 14) || taps[0][f][k][1] != (int)(im >> 14);
      bad += taps[1][f][k][0] != taps[0][f][k][0] || taps[1][f][k][1] != taps[0][f][k][1];
    }
  check(bad == 0, "PMD seed engine: entry 0 is the seed without PMD", "%.0f taps off", bad);

  // rotation pair: the plus taps times exp(-j theta p . sigma), the minus taps
  // times exp(+j theta p . sigma), against the engine without the pair
  int rot_taps[2][4][OSD_NTAPS][2], rot_cos, rot_sin;
  const int pv_oblique[3] = {9459, -9459, 9459};
  double rot_err = 0.0;
  for (int sign = 0; sign < 2; sign++) {
    osd_pmd_rotation(sign ? -327680 : 327680, 128, &rot_cos, &rot_sin);
    osd_pmd_seed_engine(mc, pv_oblique, 128, pc, taps);
    osd_pmd_seed_engine_rot(mc, pv_oblique, 128, rot_cos, rot_sin, pc, rot_taps);
    double theta = M_PI * (sign ? -327680 : 327680) / 4194304.0 * 0.5, n[3];
    for (int i = 0; i < 3; i++) n[i] = pv_oblique[i] / 16384.0;
    const osd_cplx ps[4] = {n[0], n[1] - I * n[2], n[1] + I * n[2], -n[0]};
    for (int s = 0; s < 2; s++) {
      osd_cplx r[4];
      for (int i = 0; i < 4; i++) r[i] = (i == 0 || i == 3 ? cos(theta) : 0.0) - (s ? -1.0 : 1.0) * I * sin(theta) * ps[i];
      for (int row = 0; row < 2; row++)
        for (int k = 0; k < OSD_NTAPS; k++) {
          osd_cplx u = taps[s][2 * row][k][0] + I * taps[s][2 * row][k][1];
          osd_cplx v = taps[s][2 * row + 1][k][0] + I * taps[s][2 * row + 1][k][1];
          osd_cplx want[2] = {u * r[0] + v * r[2], u * r[1] + v * r[3]};
          for (int c = 0; c < 2; c++) {
            osd_cplx seen = rot_taps[s][2 * row + c][k][0] + I * rot_taps[s][2 * row + c][k][1];
            rot_err = fmax(rot_err, cabs(seen - want[c]));
          }
        }
    }
  }
  check(rot_err < 4.0, "PMD seed engine: rotation pair at +/-2 GHz, both halves", "%.1f tap LSB", rot_err);

  // DPI taps: identity when not confident, and Omega dropped on a weak line
  bad = 0;
  for (int k = 0; k < OSD_NTAPS; k++)
    for (int part = 0; part < 2; part++) {
      bad += osd_model_pmd_tap(0, 0, 0, 0, 0, 0, 16384, 0, 0, 0, 340.0, 0, 0, k, part) != pc[k][part];
      bad += osd_model_pmd_tap(0, 0, 0, 0, 0, 0, 16384, 0, 0, 0, 340.0, 1, 1, k, part) != 0;
      bad += osd_model_pmd_tap(5000, 0, 0, 0, 1, 90, 0, 16384, 0, 1, 340.0, 1, 2, k, part) != 0;
    }
  check(bad == 0, "PMD DPI taps: fallbacks", "%.0f taps off", bad);

  // estimate on noiseless lines: 1.2 LSB of DGD and 0.02 per state component
  osd_rx_result_t lines;
  double tau_err = 0.0, comp_err = 0.0;
  for (int i = 0; i < 2000; i++) {
    double dgd = 0.5 * golden(i, 0.7548776662), phi = 2.0 * M_PI * golden(i, 0.569840291);
    double s1 = 2.0 * golden(i, 0.41) - 1.0, p[3] = {s1, sqrt(1.0 - s1 * s1) * cos(phi), sqrt(1.0 - s1 * s1) * sin(phi)};
    int code, pcode[3];
    ideal_lines(golden(i, 0.6180339887), dgd, p, &lines);
    osd_pmd_estimate_fixed(&lines, &code, pcode);
    tau_err = fmax(tau_err, fabs(code / 256.0 - dgd));
    if (dgd > 0.02)
      for (int c = 0; c < 3; c++) comp_err = fmax(comp_err, fabs(pcode[c] / 16384.0 - p[c]));
  }
  check(tau_err <= 1.2 / 256.0, "PMD estimate: DGD on noiseless lines", "%.4f symbol", tau_err);
  check(comp_err <= 0.02, "PMD estimate: state on noiseless lines", "%.4f", comp_err);
  lines.clk_weak = 1;
  int code, pcode[3];
  osd_pmd_estimate_fixed(&lines, &code, pcode);
  check(code == 0 && pcode[0] == 16384 && !pcode[1] && !pcode[2], "PMD estimate: weak line gives Omega 0", "%.0f",
        code);

  // noiseless bursts without dispersion: estimate against the channel, and the
  // seed alone at half a symbol with an even split
  osd_burst_t b;
  osd_rx_cfg_t cfg;
  osd_rx_result_t off, on, table, est;
  double snr_gain = 0.0, snr_on = 0.0, snr_table = 0.0, dgd_err = 0.0, angle = 0.0;
  for (int i = 0; i < 2; i++) {
    burst_init(&b, 64, 64, 300.0, 41 + i);
    b.cd_ps_nm = 0.0;
    b.dgd_sym = 0.5 - 0.2 * i;
    b.psp_set = 1;
    b.psp[0] = 0.0;
    b.psp[1] = i ? 0.6 : 1.0;
    b.psp[2] = i ? 0.8 : 0.0;
    osd_rx_default_cfg(&cfg, 64);
    cfg.cd_ps_nm = 0.0;
    cfg.adapt_off = 1;
    cfg.oracle_normal = cfg.oracle_freq = cfg.oracle_half = 1;
    cfg.ctx_tau = osd_burst_true(&b, OSD_TRUE_TAU);
    rx_burst(&b, &cfg, &est);
    dgd_err = fmax(dgd_err, fabs(est.pmd_dgd_err));
    angle = fmax(angle, est.pmd_est_angle_deg);
    cfg.pmd_mode = OSD_PMD_OFF;
    rx_burst(&b, &cfg, &off);
    cfg.pmd_mode = OSD_PMD_TRUTH;
    rx_burst(&b, &cfg, &table);
    cfg.pmd_table = 0;
    rx_burst(&b, &cfg, &on);
    snr_gain = i ? fmin(snr_gain, on.eff_snr_db - off.eff_snr_db) : on.eff_snr_db - off.eff_snr_db;
    snr_on = i ? fmin(snr_on, on.eff_snr_db) : on.eff_snr_db;
    snr_table = i ? fmin(snr_table, table.eff_snr_db) : table.eff_snr_db;
    osd_burst_free(&b);
  }
  check(dgd_err < 0.01, "PMD estimate: DGD of a noiseless burst", "%.4f symbol", dgd_err);
  check(angle < 3.0, "PMD estimate: state of a noiseless burst", "%.2f deg", angle);
  check(snr_on > 22.0, "true Omega seed inverts the DGD, seed alone", "%.2f dB", snr_on);
  check(snr_gain > 10.0, "true Omega seed gain over no PMD seed", "%.2f dB", snr_gain);
  check(snr_table > 20.0, "true Omega through the table, seed alone", "%.2f dB", snr_table);
}

int main(void) {
  test_sequences();
  test_payload();
  test_jones();
  test_power();
  test_precomp();
  test_dpi();
  test_dc();
  test_freq_search();
  test_receiver();
  test_pmd();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
