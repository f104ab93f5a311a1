// =============================================================================
// osd_model_math.c : random numbers, FFT and small solvers
// =============================================================================

#include <math.h>
#include <string.h>

#include "osd_model.h"

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
uint64_t osd_splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t osd_hash(uint64_t a, uint64_t b) {
  uint64_t state = a * 0xD1B54A32D192ED03ull + b;
  osd_splitmix(&state);
  return osd_splitmix(&state);
}

void osd_rng_seed(osd_rng_t *rng, uint64_t seed) {
  uint64_t state = seed;
  for (int i = 0; i < 4; i++) rng->s[i] = osd_splitmix(&state);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t osd_rng_next(osd_rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double osd_rng_uniform(osd_rng_t *rng) {
  return ((double)(osd_rng_next(rng) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

double osd_rng_gauss(osd_rng_t *rng) {
  double u1 = osd_rng_uniform(rng);
  double u2 = osd_rng_uniform(rng);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

double osd_hash_gauss(uint64_t key_a, uint64_t key_b) {
  uint64_t h1 = osd_hash(key_a, key_b);
  uint64_t h2 = osd_hash(h1, key_b ^ 0x5851F42D4C957F2Dull);
  double u1 = ((double)(h1 >> 11) + 0.5) * (1.0 / 9007199254740992.0);
  double u2 = ((double)(h2 >> 11) + 0.5) * (1.0 / 9007199254740992.0);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

// -----------------------------------------------------------------------------
// Radix-2 FFT, unscaled in both directions
// -----------------------------------------------------------------------------
int osd_next_pow2(int n) {
  int m = 1;
  while (m < n) m <<= 1;
  return m;
}

void osd_fft(osd_cplx *data, int n, int inverse) {
  // bit reversal
  for (int i = 1, j = 0; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      osd_cplx t = data[i];
      data[i] = data[j];
      data[j] = t;
    }
  }

  // butterflies, twiddles recomputed per block to hold accuracy at large n
  double sign = inverse ? 1.0 : -1.0;
  for (int len = 2; len <= n; len <<= 1) {
    int half = len >> 1;
    double step = sign * 2.0 * M_PI / len;
    for (int k = 0; k < half; k++) {
      osd_cplx w = cos(step * k) + I * sin(step * k);
      for (int i = k; i < n; i += len) {
        osd_cplx u = data[i];
        osd_cplx v = data[i + half] * w;
        data[i] = u + v;
        data[i + half] = u - v;
      }
    }
  }
}

// -----------------------------------------------------------------------------
// Cyclic Jacobi on a symmetric 3x3 matrix, eigenvalues ascending
// -----------------------------------------------------------------------------
void osd_eigen_sym3(const double a_in[3][3], double values[3], double vectors[3][3]) {
  double a[3][3];
  double v[3][3] = {{1, 0, 0}, {0, 1, 0}, {0, 0, 1}};
  memcpy(a, a_in, sizeof(a));

  for (int sweep = 0; sweep < 50; sweep++) {
    double off = fabs(a[0][1]) + fabs(a[0][2]) + fabs(a[1][2]);
    double scale = fabs(a[0][0]) + fabs(a[1][1]) + fabs(a[2][2]);
    if (off <= 1e-15 * scale || off == 0.0) break;
    for (int p = 0; p < 2; p++) {
      for (int q = p + 1; q < 3; q++) {
        if (a[p][q] == 0.0) continue;
        double theta = (a[q][q] - a[p][p]) / (2.0 * a[p][q]);
        double t = (theta >= 0 ? 1.0 : -1.0) / (fabs(theta) + sqrt(theta * theta + 1.0));
        double c = 1.0 / sqrt(t * t + 1.0);
        double s = t * c;
        for (int k = 0; k < 3; k++) {
          double akp = a[k][p];
          double akq = a[k][q];
          a[k][p] = c * akp - s * akq;
          a[k][q] = s * akp + c * akq;
        }
        for (int k = 0; k < 3; k++) {
          double apk = a[p][k];
          double aqk = a[q][k];
          a[p][k] = c * apk - s * aqk;
          a[q][k] = s * apk + c * aqk;
        }
        for (int k = 0; k < 3; k++) {
          double vkp = v[k][p];
          double vkq = v[k][q];
          v[k][p] = c * vkp - s * vkq;
          v[k][q] = s * vkp + c * vkq;
        }
      }
    }
  }

  // sort ascending, vectors[i] is the eigenvector of values[i]
  int order[3] = {0, 1, 2};
  for (int i = 0; i < 3; i++)
    for (int j = i + 1; j < 3; j++)
      if (a[order[j]][order[j]] < a[order[i]][order[i]]) {
        int t = order[i];
        order[i] = order[j];
        order[j] = t;
      }
  for (int i = 0; i < 3; i++) {
    values[i] = a[order[i]][order[i]];
    for (int k = 0; k < 3; k++) vectors[i][k] = v[k][order[i]];
  }
}

// -----------------------------------------------------------------------------
// Complex linear system, Gaussian elimination with partial pivoting
// -----------------------------------------------------------------------------
int osd_solve_cplx(int n, osd_cplx *a, osd_cplx *b) {
  for (int c = 0; c < n; c++) {
    int pivot = c;
    for (int r = c + 1; r < n; r++)
      if (cabs(a[r * n + c]) > cabs(a[pivot * n + c])) pivot = r;
    if (cabs(a[pivot * n + c]) == 0.0) return -1;
    if (pivot != c) {
      for (int k = 0; k < n; k++) {
        osd_cplx t = a[c * n + k];
        a[c * n + k] = a[pivot * n + k];
        a[pivot * n + k] = t;
      }
      osd_cplx t = b[c];
      b[c] = b[pivot];
      b[pivot] = t;
    }
    for (int r = c + 1; r < n; r++) {
      osd_cplx f = a[r * n + c] / a[c * n + c];
      for (int k = c; k < n; k++) a[r * n + k] -= f * a[c * n + k];
      b[r] -= f * b[c];
    }
  }
  for (int r = n - 1; r >= 0; r--) {
    osd_cplx s = b[r];
    for (int k = r + 1; k < n; k++) s -= a[r * n + k] * b[k];
    b[r] = s / a[r * n + r];
  }
  return 0;
}
