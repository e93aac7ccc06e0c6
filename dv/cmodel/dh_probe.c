/* Random probe of R^H R against H^H H + sigma^2 I on nearly equal column pairs with zero noise */
#include "dh_probe.h"

#include <stdio.h>
#include <string.h>

/* Seed from a readable name (FNV-1a) */
uint64_t dh_probe_seed(const char *name) {
  uint64_t hash = 0xcbf29ce484222325ull;
  while (*name) {
    hash ^= (uint8_t)*name++;
    hash *= 0x100000001b3ull;
  }
  return hash;
}

/* splitmix64 */
static uint64_t next_random(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

/* Uniform in lo .. hi */
static int64_t uniform(uint64_t *state, int64_t lo, int64_t hi) {
  return lo + (int64_t)(next_random(state) % (uint64_t)(hi - lo + 1));
}

/* Square root by Newton steps, so that the DPI library needs no math library */
static double root(double x) {
  double y = x > 1.0 ? x : 1.0;
  int n;
  if (x <= 0.0) {
    return 0.0;
  }
  for (n = 0; n < 200; n++) {
    double next = 0.5 * (y + x / y);
    if (next >= y) {
      break;
    }
    y = next;
  }
  return y;
}

static int64_t sat16(int64_t x) { return x > 32767 ? 32767 : (x < -32768 ? -32768 : x); }

/* A random channel whose components span up to 2^b LSBs (b of 1 to 16, so the block exponent takes
   every value), with one column a copy of another that differs by 0 to 3 LSBs per component. */
void dh_probe_near_pair(uint64_t *state, dh_cplx_t h[DH_N_ANT][DH_N_ANT]) {
  int bits = (int)uniform(state, 1, 16);
  int64_t amplitude = ((int64_t)1 << (bits - 1));
  int spread = (int)uniform(state, 0, 3);
  int first = (int)uniform(state, 0, DH_N_ANT - 1);
  int second = (int)uniform(state, 0, DH_N_ANT - 2);
  int c, r;
  if (second >= first) {
    second++;
  }
  for (c = 0; c < DH_N_ANT; c++) {
    for (r = 0; r < DH_N_ANT; r++) {
      h[c][r].re = uniform(state, -amplitude, amplitude - 1);
      h[c][r].im = uniform(state, -amplitude, amplitude - 1);
    }
  }
  for (r = 0; r < DH_N_ANT; r++) {
    h[second][r].re = sat16(h[first][r].re + uniform(state, -spread, spread));
    h[second][r].im = sat16(h[first][r].im + uniform(state, -spread, spread));
  }
}

/* Largest |R^H R - (H P)^H (H P) - sigma^2 I| over the largest |element| of the latter, with R the
   tone's own R (2^-bexp times the stored one). Integers throughout, in LSB 2^-(24 + 2 bexp). */
double dh_probe_rhr_ratio(const dh_cplx_t h[DH_N_ANT][DH_N_ANT], int64_t nvar, const dh_rec_t *rec) {
  dh_cplx_t r[DH_N_ANT][DH_N_ANT];
  double largest = 0.0;
  double worst = 0.0;
  int i, j, k;

  memset(r, 0, sizeof(r));
  for (i = 0; i < DH_N_ANT; i++) {
    r[i][i].re = rec->r_diag[i];
    for (j = i + 1; j < DH_N_ANT; j++) {
      r[i][j] = rec->r_off[j * (j - 1) / 2 + i];
    }
  }

  for (i = 0; i < DH_N_ANT; i++) {
    for (j = 0; j < DH_N_ANT; j++) {
      int64_t g_re = 0, g_im = 0, p_re = 0, p_im = 0;
      double g, d;
      const dh_cplx_t *a = h[rec->perm[i]];
      const dh_cplx_t *b = h[rec->perm[j]];
      for (k = 0; k < DH_N_ANT; k++) {
        g_re += a[k].re * b[k].re + a[k].im * b[k].im;
        g_im += a[k].re * b[k].im - a[k].im * b[k].re;
      }
      if (i == j) {
        g_re += nvar << 10;
      }
      for (k = 0; k < DH_N_ANT; k++) {
        p_re += r[k][i].re * r[k][j].re + r[k][i].im * r[k][j].im;
        p_im += r[k][i].re * r[k][j].im - r[k][i].im * r[k][j].re;
      }
      /* the Gram matrix in the LSB of the scaled R */
      g_re *= (int64_t)1 << (2 * rec->bexp);
      g_im *= (int64_t)1 << (2 * rec->bexp);
      g = root((double)g_re * (double)g_re + (double)g_im * (double)g_im);
      d = root((double)(p_re - g_re) * (double)(p_re - g_re) + (double)(p_im - g_im) * (double)(p_im - g_im));
      largest = g > largest ? g : largest;
      worst = d > worst ? d : worst;
    }
  }
  if (largest == 0.0) {
    return worst == 0.0 ? 0.0 : 1.0e30;
  }
  return worst / largest;
}

void dh_probe_run(const char *seed_name, int pairs, int verbose, dh_probe_result_t *result) {
  uint64_t state = dh_probe_seed(seed_name);
  int n, i;

  memset(result, 0, sizeof(*result));
  for (n = 0; n < pairs; n++) {
    dh_cplx_t h[DH_N_ANT][DH_N_ANT];
    dh_rec_t rec;
    double ratio;
    dh_probe_near_pair(&state, h);
    dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
    ratio = dh_probe_rhr_ratio((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
    result->tones++;
    for (i = 0; i < DH_N_ANT; i++) {
      int r, zero = 1;
      for (r = 0; r < DH_N_ANT; r++) {
        zero = zero && rec.qh[i][r].re == 0 && rec.qh[i][r].im == 0;
      }
      if (zero) {
        result->floored++;
        break;
      }
    }
    if (ratio > DH_PROBE_LIMIT) {
      result->above++;
      if (verbose) {
        printf("probe: tone %d ratio %.3e (bexp %d)\n", n, ratio, rec.bexp);
      }
    }
    if (ratio > result->worst) {
      result->worst = ratio;
      result->worst_tone = n;
    }
  }
}
