/* Exact max-log ML search: QR of H by modified Gram-Schmidt in double precision, then a depth-first
   search over every symbol vector, pruned only by the best metric found so far */
#include "dh_ml_search.h"

#include <string.h>

typedef struct {
  double re;
  double im;
} dcplx_t;

typedef struct {
  int count;
  dcplx_t point[256];
  int level_i[256];
  int level_q[256];
} point_set_t;

typedef struct {
  dcplx_t r[DH_N_ANT][DH_N_ANT];
  dcplx_t z[DH_N_ANT];
  point_set_t set[DH_N_ANT];
  double best;
  int best_index[DH_N_ANT];
  int index[DH_N_ANT];
  dcplx_t chosen[DH_N_ANT];
} search_t;

static const double grid_factor[4] = {1.4142135623730951, 3.1622776601683795, 6.48074069840786,
                                      13.038404810405298};

static double square_root(double x) {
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

double dh_ml_margin(const dh_cplx_t h[DH_N_ANT][DH_N_ANT]) {
  double largest = 0.0;
  int c, r;
  for (c = 0; c < DH_N_ANT; c++) {
    double energy = 0.0;
    for (r = 0; r < DH_N_ANT; r++) {
      energy += ((double)h[c][r].re * h[c][r].re + (double)h[c][r].im * h[c][r].im) / (4096.0 * 4096.0);
    }
    largest = energy > largest ? energy : largest;
  }
  return DH_ML_MARGIN * largest;
}

static int gray(int k) { return k ^ (k >> 1); }

/* Bit b of a point of a stream with m bits per axis, I bits first, most significant first */
static int point_bit(int level_i, int level_q, int m, int b) {
  int level = b < m ? level_i : level_q;
  return (gray(level) >> (m - 1 - (b % m))) & 1;
}

/* Points of a modulation, optionally only those whose bit b is value */
static void make_set(int modulation, int b, int value, point_set_t *set) {
  int levels = 2 << modulation;
  int m = modulation + 1;
  int ki, kq;
  set->count = 0;
  for (ki = 0; ki < levels; ki++) {
    for (kq = 0; kq < levels; kq++) {
      if (b >= 0 && point_bit(ki, kq, m, b) != value) {
        continue;
      }
      set->point[set->count].re = (2 * ki - (levels - 1)) / grid_factor[modulation];
      set->point[set->count].im = (2 * kq - (levels - 1)) / grid_factor[modulation];
      set->level_i[set->count] = ki;
      set->level_q[set->count] = kq;
      set->count++;
    }
  }
}

/* Layer i of the search, with the layers above already chosen */
static void descend(search_t *s, int i, double partial) {
  double cost[256];
  dcplx_t centre = s->z[i];
  int n, visited;
  const point_set_t *set = &s->set[i];

  for (n = i + 1; n < DH_N_ANT; n++) {
    centre.re -= s->r[i][n].re * s->chosen[n].re - s->r[i][n].im * s->chosen[n].im;
    centre.im -= s->r[i][n].re * s->chosen[n].im + s->r[i][n].im * s->chosen[n].re;
  }
  for (n = 0; n < set->count; n++) {
    double dre = centre.re - s->r[i][i].re * set->point[n].re;
    double dim = centre.im - s->r[i][i].re * set->point[n].im;
    cost[n] = dre * dre + dim * dim;
  }
  /* nearest first, so the bound tightens early; a visited point is marked with a negative cost */
  for (visited = 0; visited < set->count; visited++) {
    int pick = -1;
    double total;
    for (n = 0; n < set->count; n++) {
      if (cost[n] >= 0.0 && (pick < 0 || cost[n] < cost[pick])) {
        pick = n;
      }
    }
    total = partial + cost[pick];
    if (total >= s->best) {
      break;
    }
    cost[pick] = -1.0;
    s->index[i] = pick;
    s->chosen[i] = set->point[pick];
    if (i == 0) {
      s->best = total;
      memcpy(s->best_index, s->index, sizeof(s->index));
    } else {
      descend(s, i - 1, total);
    }
  }
}

static double search(search_t *s) {
  s->best = 1.0e300;
  descend(s, DH_N_ANT - 1, 0.0);
  return s->best;
}

/* QR of the columns of H in the given order (layer i holds stream order[i]), z = Q^H y, and the part of
   |y|^2 outside the span of Q */
static double prepare(search_t *s, const dh_cplx_t h[DH_N_ANT][DH_N_ANT], const dh_cplx_t y[DH_N_ANT],
                      const int order[DH_N_ANT]) {
  dcplx_t q[DH_N_ANT][DH_N_ANT]; /* [layer][row] */
  dcplx_t v[DH_N_ANT][DH_N_ANT];
  double residual = 0.0;
  int i, j, r;

  memset(s->r, 0, sizeof(s->r));
  memset(s->z, 0, sizeof(s->z));

  /* modified Gram-Schmidt; a column in the span of the earlier ones gets a zero q */
  for (j = 0; j < DH_N_ANT; j++) {
    for (r = 0; r < DH_N_ANT; r++) {
      v[j][r].re = h[order[j]][r].re / 4096.0;
      v[j][r].im = h[order[j]][r].im / 4096.0;
    }
  }
  for (i = 0; i < DH_N_ANT; i++) {
    double norm = 0.0;
    for (r = 0; r < DH_N_ANT; r++) {
      norm += v[i][r].re * v[i][r].re + v[i][r].im * v[i][r].im;
    }
    norm = square_root(norm);
    s->r[i][i].re = norm;
    for (r = 0; r < DH_N_ANT; r++) {
      q[i][r].re = norm > 1.0e-9 ? v[i][r].re / norm : 0.0;
      q[i][r].im = norm > 1.0e-9 ? v[i][r].im / norm : 0.0;
    }
    for (j = i + 1; j < DH_N_ANT; j++) {
      dcplx_t dot = {0.0, 0.0};
      for (r = 0; r < DH_N_ANT; r++) {
        dot.re += q[i][r].re * v[j][r].re + q[i][r].im * v[j][r].im;
        dot.im += q[i][r].re * v[j][r].im - q[i][r].im * v[j][r].re;
      }
      s->r[i][j] = dot;
      for (r = 0; r < DH_N_ANT; r++) {
        v[j][r].re -= dot.re * q[i][r].re - dot.im * q[i][r].im;
        v[j][r].im -= dot.re * q[i][r].im + dot.im * q[i][r].re;
      }
    }
  }

  for (r = 0; r < DH_N_ANT; r++) {
    double yre = y[r].re / 4096.0;
    double yim = y[r].im / 4096.0;
    residual += yre * yre + yim * yim;
  }
  for (i = 0; i < DH_N_ANT; i++) {
    for (r = 0; r < DH_N_ANT; r++) {
      double yre = y[r].re / 4096.0;
      double yim = y[r].im / 4096.0;
      s->z[i].re += q[i][r].re * yre + q[i][r].im * yim;
      s->z[i].im += q[i][r].re * yim - q[i][r].im * yre;
    }
    residual -= s->z[i].re * s->z[i].re + s->z[i].im * s->z[i].im;
  }
  return residual;
}

void dh_ml_search(const dh_cplx_t h[DH_N_ANT][DH_N_ANT], const dh_cplx_t y[DH_N_ANT],
                  const int modulation[DH_N_ANT], dh_ml_result_t *result) {
  static search_t s;
  int order[DH_N_ANT];
  double best, residual;
  int i, stream, b;

  memset(result, 0, sizeof(*result));
  memset(&s, 0, sizeof(s));

  /* ML vector, stream i in layer i */
  for (i = 0; i < DH_N_ANT; i++) {
    order[i] = i;
    make_set(modulation[i] & 3, -1, 0, &s.set[i]);
  }
  residual = prepare(&s, h, y, order);
  best = search(&s);
  result->metric = best + residual;
  for (stream = 0; stream < DH_N_ANT; stream++) {
    int m = (modulation[stream] & 3) + 1;
    int ki = s.set[stream].level_i[s.best_index[stream]];
    int kq = s.set[stream].level_q[s.best_index[stream]];
    for (b = 0; b < 2 * m; b++) {
      result->bit[DH_LANES * stream + b] = point_bit(ki, kq, m, b);
      result->used[DH_LANES * stream + b] = 1;
    }
  }

  /* Best vector with each bit flipped. The stream of the bit is searched first (top layer), which keeps
     the search small when the flipped bit costs much. */
  for (stream = 0; stream < DH_N_ANT; stream++) {
    int m = (modulation[stream] & 3) + 1;
    int layer = 0;
    for (i = 0; i < DH_N_ANT; i++) {
      if (i != stream) {
        order[layer] = i;
        make_set(modulation[i] & 3, -1, 0, &s.set[layer]);
        layer++;
      }
    }
    order[DH_N_ANT - 1] = stream;
    prepare(&s, h, y, order);
    for (b = 0; b < 2 * m; b++) {
      int lane = DH_LANES * stream + b;
      make_set(modulation[stream] & 3, b, 1 - result->bit[lane], &s.set[DH_N_ANT - 1]);
      result->margin[lane] = search(&s) - best;
    }
  }
}
