/* Bit-exact reference model of the detector */
#include "dh_model.h"

#include <stdio.h>
#include <string.h>

#if DH_N_ANT < 2 || DH_N_ANT > 8
#error "DH_N_ANT must be 2 to 8"
#endif
#if DH_K_MAX < 1 || DH_K_MAX > 16
#error "DH_K_MAX must be 1 to 16"
#endif
#if DH_N_CAND < 9 || DH_N_CAND > 16
#error "DH_N_CAND must be 9 to 16"
#endif

/* Products of a 44-bit and a 22-bit value can pass 63 bits, so they are formed in 128 bits */
__extension__ typedef __int128 dh_wide_t;

/* Constellation constants */
const int64_t dh_ka[4] = {5793, 12953, 26545, 53405};
const int64_t dh_ia2[4] = {524288, 104858, 24966, 6168};
const int64_t dh_kr[4][4] = {{16384, 7327, 3575, 1777},
                             {36636, 16384, 7995, 3974},
                             {75081, 33577, 16384, 8144},
                             {151053, 67553, 32962, 16384}};

/* Arithmetic primitives */
static int64_t floor_shift(int64_t x, int s) {
  if (x >= 0) {
    return x >> s;
  }
  return -((-x - 1) >> s) - 1;
}

int64_t dh_rnd(int64_t x, int s) {
  if (s == 0) {
    return x;
  }
  return floor_shift(x + ((int64_t)1 << (s - 1)), s);
}

int64_t dh_sat(int64_t x, int w) {
  int64_t hi = ((int64_t)1 << (w - 1)) - 1;
  int64_t lo = -((int64_t)1 << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

int64_t dh_usat(int64_t x, int w) {
  int64_t hi = ((int64_t)1 << w) - 1;
  return x > hi ? hi : (x < 0 ? 0 : x);
}

int64_t dh_isqrt(int64_t x) {
  int64_t root = 0;
  int64_t bit = (int64_t)1 << 62;
  if (x <= 0) {
    return 0;
  }
  while (bit > x) {
    bit >>= 2;
  }
  while (bit != 0) {
    if (x >= root + bit) {
      x -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return root;
}

int64_t dh_div(int64_t a, int64_t b) { return a / b; }

/* sat(rnd(a b, s), w) with the product formed exactly */
static int64_t mul_rnd_sat(int64_t a, int64_t b, int s, int w) {
  dh_wide_t p = (dh_wide_t)a * (dh_wide_t)b;
  dh_wide_t r = (p + ((dh_wide_t)1 << (s - 1))) >> s;
  dh_wide_t hi = ((dh_wide_t)1 << (w - 1)) - 1;
  dh_wide_t lo = -((dh_wide_t)1 << (w - 1));
  if (r > hi) {
    r = hi;
  }
  if (r < lo) {
    r = lo;
  }
  return (int64_t)r;
}

int dh_levels(int modulation) { return 2 << (modulation & 3); }

int dh_bits_per_axis(int modulation) { return 1 + (modulation & 3); }

int dh_gray(int k) { return k ^ (k >> 1); }

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }

static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

static int64_t clamp64(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }

static dh_cplx_t cmul(dh_cplx_t a, dh_cplx_t b) {
  dh_cplx_t p;
  p.re = a.re * b.re - a.im * b.im;
  p.im = a.re * b.im + a.im * b.re;
  return p;
}

static dh_cplx_t conj_mul(dh_cplx_t a, dh_cplx_t b) {
  dh_cplx_t p;
  p.re = a.re * b.re + a.im * b.im;
  p.im = a.re * b.im - a.im * b.re;
  return p;
}

static int tri_index(int i, int j) { return j * (j - 1) / 2 + i; }

static int bit_length(int64_t x) {
  int n = 0;
  while (x > 0) {
    n++;
    x >>= 1;
  }
  return n;
}

int dh_block_exponent(const dh_cplx_t h[DH_N_ANT][DH_N_ANT], int64_t nvar) {
  int64_t amax = 0;
  int sh, sn, r, c;
  for (c = 0; c < DH_N_ANT; c++) {
    for (r = 0; r < DH_N_ANT; r++) {
      amax = max64(amax, h[c][r].re < 0 ? -h[c][r].re : h[c][r].re);
      amax = max64(amax, h[c][r].im < 0 ? -h[c][r].im : h[c][r].im);
    }
  }
  sh = amax > 0 ? 15 - bit_length(amax) : DH_EXP_MAX;
  if (sh < 0) {
    sh = 0;
  }
  sn = nvar > 0 ? (16 - bit_length(nvar)) / 2 : DH_EXP_MAX;
  return sh < sn ? sh : sn;
}

/* Channel preprocessing, h indexed [column][row] */
void dh_preproc(const dh_cplx_t h_in[DH_N_ANT][DH_N_ANT], int64_t nvar_in, dh_rec_t *rec) {
  dh_cplx_t h[DH_N_ANT][DH_N_ANT];
  int64_t nvar;
  int bexp;
  int64_t energy[DH_N_ANT];
  int64_t largest = 0;
  dh_cplx_t gram[DH_N_ANT][DH_N_ANT];
  dh_cplx_t roff[DH_N_ANT][DH_N_ANT];
  dh_cplx_t q[DH_N_ANT][DH_N_ANT];
  int i, j, k, r, c;

  memset(rec, 0, sizeof(*rec));
  memset(gram, 0, sizeof(gram));
  memset(roff, 0, sizeof(roff));
  memset(q, 0, sizeof(q));

  /* block exponent */
  bexp = dh_block_exponent(h_in, nvar_in);
  for (c = 0; c < DH_N_ANT; c++) {
    for (r = 0; r < DH_N_ANT; r++) {
      h[c][r].re = h_in[c][r].re * ((int64_t)1 << bexp);
      h[c][r].im = h_in[c][r].im * ((int64_t)1 << bexp);
    }
  }
  nvar = nvar_in << (2 * bexp);

  /* column energies */
  for (c = 0; c < DH_N_ANT; c++) {
    energy[c] = 0;
    for (r = 0; r < DH_N_ANT; r++) {
      int64_t element = h[c][r].re * h[c][r].re + h[c][r].im * h[c][r].im;
      energy[c] += element;
      largest = max64(largest, element);
    }
  }

  /* stable ascending sort */
  for (i = 0; i < DH_N_ANT; i++) {
    rec->perm[i] = i;
  }
  for (i = 1; i < DH_N_ANT; i++) {
    int stream = rec->perm[i];
    for (j = i; j > 0 && energy[rec->perm[j - 1]] > energy[stream]; j--) {
      rec->perm[j] = rec->perm[j - 1];
    }
    rec->perm[j] = stream;
  }

  /* layer gains */
  for (i = 0; i < DH_N_ANT; i++) {
    rec->gain[i] = largest == 0 ? 0 : dh_usat(dh_div(energy[rec->perm[i]] << 12, largest), 16);
  }

  /* Gram matrix of the augmented channel, with the noise term held at DIAG_LOAD or above */
  for (i = 0; i < DH_N_ANT; i++) {
    for (j = i; j < DH_N_ANT; j++) {
      for (r = 0; r < DH_N_ANT; r++) {
        dh_cplx_t p = conj_mul(h[rec->perm[i]][r], h[rec->perm[j]][r]);
        gram[i][j].re += p.re;
        gram[i][j].im += p.im;
      }
    }
    gram[i][i].re += max64(nvar << 10, DH_DIAG_LOAD);
  }

  /* Cholesky and forward substitution for Q */
  for (i = 0; i < DH_N_ANT; i++) {
    int64_t d = gram[i][i].re;
    int floored;
    for (k = 0; k < i; k++) {
      d -= roff[k][i].re * roff[k][i].re + roff[k][i].im * roff[k][i].im;
    }
    floored = d < DH_FLOOR2;
    /* the root rounded up */
    if (floored) {
      d = DH_FLOOR2;
    }
    rec->r_diag[i] = dh_isqrt(d);
    if (rec->r_diag[i] * rec->r_diag[i] < d) {
      rec->r_diag[i]++;
    }
    rec->inv_r[i] = dh_usat(dh_div((int64_t)1 << 28, rec->r_diag[i]), 22);

    for (j = i + 1; j < DH_N_ANT; j++) {
      dh_cplx_t num = gram[i][j];
      for (k = 0; k < i; k++) {
        dh_cplx_t p = conj_mul(roff[k][i], roff[k][j]);
        num.re -= p.re;
        num.im -= p.im;
      }
      if (floored) {
        roff[i][j].re = 0;
        roff[i][j].im = 0;
      } else {
        roff[i][j].re = mul_rnd_sat(num.re, rec->inv_r[i], 28, 20);
        roff[i][j].im = mul_rnd_sat(num.im, rec->inv_r[i], 28, 20);
      }
      rec->r_off[tri_index(i, j)] = roff[i][j];
    }

    for (r = 0; r < DH_N_ANT; r++) {
      dh_cplx_t t;
      t.re = h[rec->perm[i]][r].re * 16384;
      t.im = h[rec->perm[i]][r].im * 16384;
      for (k = 0; k < i; k++) {
        dh_cplx_t p = cmul(roff[k][i], q[k][r]);
        t.re -= p.re;
        t.im -= p.im;
      }
      if (floored) {
        q[i][r].re = 0;
        q[i][r].im = 0;
      } else {
        q[i][r].re = mul_rnd_sat(t.re, rec->inv_r[i], 28, 16);
        q[i][r].im = mul_rnd_sat(t.im, rec->inv_r[i], 28, 16);
      }
      rec->qh[i][r].re = q[i][r].re;
      /* negating -32768 saturates rather than wrapping */
      rec->qh[i][r].im = dh_sat(-q[i][r].im, 16);
    }
  }

  /* noise of the unscaled input */
  rec->nvar = nvar_in;
  rec->inv_nvar = nvar_in == 0 ? DH_INVN_MAX : dh_usat(dh_div((int64_t)1 << 22, nvar_in), 23);
  rec->bexp = bexp;
}

/* Rotation and per-layer parameters */
void dh_rotate(const dh_rec_t *rec_in, const dh_cplx_t y[DH_N_ANT], const dh_cfg_t *cfg, int err,
               dh_layer_param_t param[DH_N_ANT], dh_so_param_t *so) {
  dh_rec_t zero;
  const dh_rec_t *rec = rec_in;
  int lmod[DH_N_ANT];
  int i, j, r;

  if (err != DH_ERR_NONE) {
    memset(&zero, 0, sizeof(zero));
    rec = &zero;
  }
  memset(param, 0, sizeof(dh_layer_param_t) * DH_N_ANT);
  memset(so, 0, sizeof(*so));

  for (i = 0; i < DH_N_ANT; i++) {
    lmod[i] = cfg->modulation[rec->perm[i]] & 3;
  }

  for (i = 0; i < DH_N_ANT; i++) {
    dh_layer_param_t *p = &param[i];
    dh_cplx_t acc = {0, 0};
    dh_cplx_t z, zt;

    /* z = Q^H y */
    for (r = 0; r < DH_N_ANT; r++) {
      dh_cplx_t prod = cmul(rec->qh[i][r], y[r]);
      acc.re += prod.re;
      acc.im += prod.im;
    }
    z.re = dh_sat(dh_rnd(acc.re, 14), 20);
    z.im = dh_sat(dh_rnd(acc.im, 14), 20);
    zt.re = mul_rnd_sat(z.re, rec->inv_r[i], 16 - rec->bexp, 24);
    zt.im = mul_rnd_sat(z.im, rec->inv_r[i], 16 - rec->bexp, 24);
    p->ztg.re = mul_rnd_sat(zt.re, dh_ka[lmod[i]], 16, 24);
    p->ztg.im = mul_rnd_sat(zt.im, dh_ka[lmod[i]], 16, 24);

    /* interference ratios in the layer's grid */
    for (j = i + 1; j < DH_N_ANT; j++) {
      dh_cplx_t roff = rec->r_off[tri_index(i, j)];
      dh_cplx_t rho;
      rho.re = mul_rnd_sat(roff.re, rec->inv_r[i], 16, 22);
      rho.im = mul_rnd_sat(roff.im, rec->inv_r[i], 16, 22);
      p->rhog[j - i - 1].re = mul_rnd_sat(rho.re, dh_kr[lmod[i]][lmod[j]], 14, 24);
      p->rhog[j - i - 1].im = mul_rnd_sat(rho.im, dh_kr[lmod[i]][lmod[j]], 14, 24);
    }

    p->weight = dh_usat(dh_rnd(rec->r_diag[i] * rec->r_diag[i] * dh_ia2[lmod[i]], 28 + 2 * rec->bexp), 24);
    p->k = cfg->k;
    p->t1 = cfg->t1;
    p->t2 = cfg->t2;
    p->tb = cfg->tb;
    p->modulation = lmod[i];
    p->gain = rec->gain[i];

    so->corr[i] = dh_usat(dh_rnd(rec->nvar * dh_ia2[lmod[i]], 16), 20);
  }

  so->err = err;
  so->clip = cfg->clip;
  so->inv_nvar = rec->inv_nvar;
  for (i = 0; i < DH_N_ANT; i++) {
    so->modulation[i] = cfg->modulation[i] & 3;
    so->perm[i] = rec->perm[i];
  }
}

/* Per-survivor estimate, LSB 2^-8 grid units */
dh_cplx_t dh_estimate(const dh_layer_param_t *param, int layer, const dh_surv_t *surv) {
  dh_cplx_t acc, e;
  int j;
  acc.re = param->ztg.re * 16;
  acc.im = param->ztg.im * 16;
  for (j = layer + 1; j < DH_N_ANT; j++) {
    dh_cplx_t p = cmul(param->rhog[j - layer - 1], surv->sym[j]);
    acc.re -= p.re;
    acc.im -= p.im;
  }
  e.re = dh_sat(dh_rnd(acc.re, 4), 24);
  e.im = dh_sat(dh_rnd(acc.im, 4), 24);
  return e;
}

/* Outer boundary distances of the window starting at level a */
static void window_ratio(int64_t es, int levels, int a, int64_t *mn, int64_t *mx) {
  int64_t lo = (int64_t)(2 * a - levels) * 256;
  int64_t hi = (int64_t)(2 * a + 4 - levels) * 256;
  int64_t d1 = es - lo;
  int64_t d2 = hi - es;
  *mn = max64(min64(d1, d2), 0);
  *mx = max64(d1, d2);
}

/* Cluster selection and dynamic sizing of one survivor's box */
void dh_box(const dh_layer_param_t *param, dh_cplx_t e, dh_box_t *box) {
  int levels = dh_levels(param->modulation);
  int64_t es[2];
  int start[2][2];
  int64_t mn[2][2], mx[2][2];
  int ax, wi, wq, kept = 0;

  memset(box, 0, sizeof(*box));

  /* slicing and overlapped windows */
  for (ax = 0; ax < 2; ax++) {
    int64_t ev = ax == 0 ? e.re : e.im;
    es[ax] = clamp64(ev, -(int64_t)(levels + 1) * 256, (int64_t)(levels + 1) * 256);
    box->k0[ax] = (int)clamp64(floor_shift(es[ax] + 256 * levels, 9), 0, levels - 1);
    start[ax][0] = (int)min64(max64(box->k0[ax] - 1, 0), levels - 2);
    start[ax][1] = (int)min64(box->k0[ax], levels - 2);
    window_ratio(es[ax], levels, start[ax][0], &mn[ax][0], &mx[ax][0]);
    window_ratio(es[ax], levels, start[ax][1], &mn[ax][1], &mx[ax][1]);
  }
  box->es.re = es[0];
  box->es.im = es[1];

  /* edge-ratio removal */
  for (wi = 0; wi < 2; wi++) {
    for (wq = 0; wq < 2; wq++) {
      int64_t left = mn[0][wi] * mn[1][wq] * 65536;
      int64_t right = (int64_t)param->tb * mx[0][wi] * mx[1][wq];
      box->keep[wi][wq] = !(left < right);
      kept += box->keep[wi][wq];
    }
  }
  if (kept == 0) {
    int pick[2];
    box->fallback = 1;
    for (ax = 0; ax < 2; ax++) {
      pick[ax] = mn[ax][1] * mx[ax][0] > mn[ax][0] * mx[ax][1] ? 1 : 0;
    }
    box->keep[pick[0]][pick[1]] = 1;
  }

  /* box of the kept clusters */
  for (ax = 0; ax < 2; ax++) {
    box->box_lo[ax] = levels;
    box->box_hi[ax] = -1;
  }
  for (wi = 0; wi < 2; wi++) {
    for (wq = 0; wq < 2; wq++) {
      if (box->keep[wi][wq]) {
        box->box_lo[0] = (int)min64(box->box_lo[0], start[0][wi]);
        box->box_hi[0] = (int)max64(box->box_hi[0], start[0][wi] + 1);
        box->box_lo[1] = (int)min64(box->box_lo[1], start[1][wq]);
        box->box_hi[1] = (int)max64(box->box_hi[1], start[1][wq] + 1);
      }
    }
  }
  for (ax = 0; ax < 2; ax++) {
    box->near_high[ax] = es[ax] >= (int64_t)(box->box_lo[ax] + box->box_hi[ax] - (levels - 1)) * 256;
    box->lo[ax] = box->box_lo[ax];
    box->hi[ax] = box->box_hi[ax];
  }

  /* dynamic sizing */
  if (param->gain < param->t1) {
    for (ax = 0; ax < 2; ax++) {
      int width = box->hi[ax] - box->lo[ax] + 1;
      int other = box->hi[1 - ax] - box->lo[1 - ax] + 1;
      if (width < levels && (width + 1) * other <= DH_N_CAND) {
        if ((box->near_high[ax] && box->hi[ax] < levels - 1) || box->lo[ax] == 0) {
          box->hi[ax]++;
        } else {
          box->lo[ax]--;
        }
      }
    }
  } else if (param->gain > param->t2) {
    /* the corner farthest from the estimate leaves a box of more than 4 points */
    int width_i = box->hi[0] - box->lo[0] + 1;
    int width_q = box->hi[1] - box->lo[1] + 1;
    if (width_i * width_q > 4) {
      box->dropped = 1;
      box->drop[0] = box->near_high[0] ? 0 : width_i - 1;
      box->drop[1] = box->near_high[1] ? 0 : width_q - 1;
    }
  }
}

/* Weighted per axis on the clamped estimate */
int64_t dh_ped(int64_t weight, dh_cplx_t es, dh_cplx_t sym) {
  int64_t di = es.re - 256 * sym.re;
  int64_t dq = es.im - 256 * sym.im;
  int64_t ped_i = dh_rnd(weight * dh_rnd(di * di, 10), 8);
  int64_t ped_q = dh_rnd(weight * dh_rnd(dq * dq, 10), 8);
  return ped_i + ped_q;
}

/* Children of one survivor; an invalid survivor has no children */
void dh_child_gen(const dh_layer_param_t *param, int layer, int rank, const dh_surv_t *surv,
                  dh_children_t *children) {
  int levels = dh_levels(param->modulation);
  dh_box_t box;
  dh_cplx_t e;
  int slot;

  memset(children, 0, sizeof(*children));
  children->rank = rank;
  if (!surv->valid) {
    return;
  }
  e = dh_estimate(param, layer, surv);
  dh_box(param, e, &box);
  for (slot = 0; slot < DH_N_CHILD; slot++) {
    int io = slot & 3;
    int qo = slot >> 2;
    int corner = box.dropped && io == box.drop[0] && qo == box.drop[1];
    if (io <= box.hi[0] - box.lo[0] && qo <= box.hi[1] - box.lo[1] && !corner) {
      dh_cplx_t sym;
      sym.re = 2 * (box.lo[0] + io) - (levels - 1);
      sym.im = 2 * (box.lo[1] + qo) - (levels - 1);
      children->valid[slot] = 1;
      children->sym[slot] = sym;
      children->metric[slot] = min64(DH_MET_MAX, surv->metric + dh_ped(param->weight, box.es, sym));
    }
  }
}

void dh_root_list(dh_list_t *list) {
  memset(list, 0, sizeof(*list));
  list->entry[0].valid = 1;
}

/* Observer of every layer's children and output list, for the model's own tests */
static dh_layer_hook_t layer_hook;
static void *layer_hook_context;

void dh_set_layer_hook(dh_layer_hook_t hook, void *context) {
  layer_hook = hook;
  layer_hook_context = context;
}

/* Input list with every metric less that of position 0 */
void dh_relative_list(const dh_list_t *in, dh_list_t *out) {
  int64_t base = in->entry[0].metric;
  int p;
  *out = *in;
  for (p = 0; p < DH_K_MAX; p++) {
    out->entry[p].metric -= base;
  }
}

/* One tree layer: children of every survivor, then the K smallest keys */
void dh_layer(const dh_layer_param_t *param, int layer, const dh_list_t *in_absolute, dh_list_t *out) {
  static int64_t key_metric[DH_K_MAX * DH_N_CHILD];
  static int key_index[DH_K_MAX * DH_N_CHILD];
  static dh_children_t children[DH_K_MAX];
  static dh_list_t relative;
  const dh_list_t *in = &relative;
  int count = 0;
  int limit = param->k < DH_K_MAX ? param->k : DH_K_MAX;
  int p, s, n;

  dh_relative_list(in_absolute, &relative);
  for (p = 0; p < DH_K_MAX; p++) {
    dh_child_gen(param, layer, p, &in->entry[p], &children[p]);
    for (s = 0; s < DH_N_CHILD; s++) {
      if (children[p].valid[s]) {
        int pos = count++;
        /* insertion by key (metric, index) */
        while (pos > 0 && (key_metric[pos - 1] > children[p].metric[s] ||
                           (key_metric[pos - 1] == children[p].metric[s] &&
                            key_index[pos - 1] > 16 * p + s))) {
          key_metric[pos] = key_metric[pos - 1];
          key_index[pos] = key_index[pos - 1];
          pos--;
        }
        key_metric[pos] = children[p].metric[s];
        key_index[pos] = 16 * p + s;
      }
    }
  }

  memset(out, 0, sizeof(*out));
  for (n = 0; n < limit && n < count; n++) {
    int parent = key_index[n] >> 4;
    int slot = key_index[n] & 15;
    out->entry[n] = in->entry[parent];
    out->entry[n].valid = 1;
    out->entry[n].metric = key_metric[n];
    out->entry[n].sym[layer] = children[parent].sym[slot];
  }
  if (layer_hook) {
    layer_hook(layer_hook_context, param, layer, in, children, out);
  }
}

static int axis_level(int64_t sym, int levels) { return (int)(sym + levels - 1) / 2; }

/* Bit b (0 .. 2m-1) of a symbol with the Gray labels, I bits first */
static int symbol_bit(dh_cplx_t sym, int modulation, int b) {
  int levels = dh_levels(modulation);
  int m = dh_bits_per_axis(modulation);
  int level = axis_level(b < m ? sym.re : sym.im, levels);
  return (dh_gray(level) >> (m - 1 - (b % m))) & 1;
}

/* Max-log LLRs from the final list */
void dh_soft_out(const dh_so_param_t *so, const dh_list_t *list, dh_llr_t *out) {
  int64_t cm[DH_K_MAX];
  int best = -1;
  int p, i, s, b;

  memset(out, 0, sizeof(*out));
  for (s = 0; s < DH_N_ANT; s++) {
    for (b = 0; b < 2 * dh_bits_per_axis(so->modulation[s]); b++) {
      out->keep[DH_LANES * s + b] = 1;
    }
  }
  if (so->err != DH_ERR_NONE) {
    return;
  }

  /* corrected metrics and the best path */
  for (p = 0; p < DH_K_MAX; p++) {
    int64_t bias = 0;
    if (!list->entry[p].valid) {
      continue;
    }
    for (i = 0; i < DH_N_ANT; i++) {
      const dh_cplx_t *sym = &list->entry[p].sym[i];
      bias += so->corr[i] * (sym->re * sym->re + sym->im * sym->im);
    }
    cm[p] = list->entry[p].metric - dh_rnd(bias, 4);
    if (best < 0 || cm[p] < cm[best]) {
      best = p;
    }
  }
  /* A list without a valid path (only with K = 0) gives zero LLRs. */
  if (best < 0) {
    return;
  }

  /* per bit counter-hypothesis */
  for (i = 0; i < DH_N_ANT; i++) {
    int stream = so->perm[i];
    int modulation = so->modulation[stream];
    for (b = 0; b < 2 * dh_bits_per_axis(modulation); b++) {
      int x = symbol_bit(list->entry[best].sym[i], modulation, b);
      int found = 0;
      int64_t counter = 0;
      int64_t mag;
      for (p = 0; p < DH_K_MAX; p++) {
        if (list->entry[p].valid && symbol_bit(list->entry[p].sym[i], modulation, b) != x &&
            (!found || cm[p] < counter)) {
          counter = cm[p];
          found = 1;
        }
      }
      if (found) {
        mag = clamp64(dh_rnd((counter - cm[best]) * so->inv_nvar, 21), 1, 31);
      } else {
        mag = so->clip;
      }
      out->llr[DH_LANES * stream + b] = x ? (int)-mag : (int)mag;
    }
  }
}

void dh_detect(const dh_rec_t *rec, const dh_cplx_t y[DH_N_ANT], const dh_cfg_t *cfg, int err,
               dh_llr_t *out) {
  dh_layer_param_t param[DH_N_ANT];
  dh_so_param_t so;
  dh_list_t list[2];
  int layer;
  int cur = 0;

  dh_rotate(rec, y, cfg, err, param, &so);
  dh_root_list(&list[cur]);
  for (layer = DH_N_ANT - 1; layer >= 0; layer--) {
    dh_layer(&param[layer], layer, &list[cur], &list[1 - cur]);
    cur = 1 - cur;
  }
  dh_soft_out(&so, &list[cur], out);
}

void dh_cfg_default(dh_cfg_t *cfg) {
  int s;
  for (s = 0; s < DH_N_ANT; s++) {
    cfg->modulation[s] = DH_MOD_QPSK;
  }
  cfg->k = DH_K_MAX;
  cfg->t1 = 3277;
  cfg->t2 = 4915;
  cfg->tb = 1872;
  cfg->clip = 31;
}

/* Transaction level: channel assembly, banks, commit and the expected output beats */
#define DH_QUEUE_DEPTH 4096

static struct {
  dh_rec_t record[2][DH_N_TONES];
  uint8_t written[2][DH_N_TONES];
  int active_bank;
  int set_active;
  int loading;        /* a set has started and its TLAST has not come */
  int commit_pending; /* TLAST seen, commit not yet */
  int assembling;
  int tone;
  int next_column;
  int64_t nvar;
  dh_cplx_t column[DH_N_ANT][DH_N_ANT];
  dh_beat_t queue[DH_QUEUE_DEPTH];
  int head;
  int count;
  int events;
  uint32_t tones_dropped;
  uint32_t sets;
  uint32_t vec_in;
  uint32_t vec_err;
  uint32_t protocol_errors;
} tlm;

static int tlm_ready;
static int tlm_quiet;

/* Calls out of protocol order are counted and reported, so a log check catches them */
static void report(const char *message) {
  tlm.protocol_errors++;
  if (!tlm_quiet) {
    fprintf(stderr, "dh_model: ERROR: %s\n", message);
  }
}

void dh_tlm_quiet(int quiet) { tlm_quiet = quiet; }

void dh_tlm_reset(void) {
  tlm_ready = 1;
  memset(tlm.written, 0, sizeof(tlm.written));
  tlm.active_bank = 1;
  tlm.set_active = 0;
  tlm.loading = 0;
  tlm.commit_pending = 0;
  tlm.assembling = 0;
  tlm.tone = 0;
  tlm.next_column = 0;
  tlm.nvar = 0;
  tlm.head = 0;
  tlm.count = 0;
  tlm.events = 0;
  tlm.tones_dropped = 0;
  tlm.sets = 0;
  tlm.vec_in = 0;
  tlm.vec_err = 0;
  tlm.protocol_errors = 0;
}

static void tlm_start(void) {
  if (!tlm_ready) {
    dh_tlm_reset();
  }
}

static void drop_tone(int event) {
  tlm.assembling = 0;
  tlm.tones_dropped++;
  tlm.events |= event;
}

void dh_tlm_chan_beat(const dh_cplx_t column[DH_N_ANT], uint32_t tuser, int tlast) {
  int tone = (int)(tuser & 0xFFF);
  int index = (int)((tuser >> 12) & 7);
  int64_t nvar = (int64_t)((tuser >> 15) & 0xFFFF);
  int completed = 0;
  int r;

  tlm_start();
  if (tlm.commit_pending) {
    report("a channel beat was accepted while a commit is pending");
    return;
  }

  /* start of a set */
  if (!tlm.loading) {
    tlm.loading = 1;
    memset(tlm.written[1 - tlm.active_bank], 0, sizeof(tlm.written[0]));
  }

  /* order and tone index */
  if (tlm.assembling && (index != tlm.next_column || tone != tlm.tone)) {
    drop_tone(DH_ST_CHAN_ORDER);
  }

  if (!tlm.assembling && index != 0) {
    tlm.events |= DH_ST_CHAN_ALIGN;
  } else {
    if (!tlm.assembling) {
      tlm.assembling = 1;
      tlm.tone = tone;
      tlm.nvar = nvar;
      tlm.next_column = 0;
    }
    for (r = 0; r < DH_N_ANT; r++) {
      tlm.column[tlm.next_column][r] = column[r];
    }
    tlm.next_column++;
    if (tlm.next_column == DH_N_ANT) {
      completed = 1;
      tlm.assembling = 0;
      if (tlm.tone >= DH_N_TONES) {
        tlm.tones_dropped++;
        tlm.events |= DH_ST_CHAN_TONE;
      } else {
        int bank = 1 - tlm.active_bank;
        dh_preproc((const dh_cplx_t(*)[DH_N_ANT])tlm.column, tlm.nvar, &tlm.record[bank][tlm.tone]);
        tlm.written[bank][tlm.tone] = 1;
      }
    }
  }

  /* A TLAST beat that does not complete a tone raises CHAN_TLAST, also when the beat itself was
     discarded while waiting for column 0. */
  if (tlast) {
    if (!completed) {
      if (tlm.assembling) {
        tlm.tones_dropped++;
        tlm.assembling = 0;
      }
      tlm.events |= DH_ST_CHAN_TLAST;
    }
    tlm.loading = 0;
    tlm.commit_pending = 1;
  }
}

void dh_tlm_commit(void) {
  tlm_start();
  if (!tlm.commit_pending) {
    report("a commit came with no set pending");
    return;
  }
  tlm.commit_pending = 0;
  tlm.active_bank = 1 - tlm.active_bank;
  tlm.set_active = 1;
  tlm.sets++;
  tlm.events |= DH_ST_SET_COMMIT;
}

void dh_tlm_vector(const dh_cplx_t y[DH_N_ANT], uint32_t tuser, int tlast, const dh_cfg_t *cfg) {
  static dh_rec_t zero;
  int tone = (int)(tuser & 0xFFF);
  int err = DH_ERR_NONE;
  const dh_rec_t *rec = &zero;
  dh_beat_t *beat;

  tlm_start();
  if (!tlm.set_active) {
    err = DH_ERR_NO_SET;
    tlm.events |= DH_ST_VEC_NO_SET;
  } else if (tone >= DH_N_TONES) {
    err = DH_ERR_TONE;
    tlm.events |= DH_ST_VEC_TONE;
  } else if (!tlm.written[tlm.active_bank][tone]) {
    err = DH_ERR_UNWRITTEN;
    tlm.events |= DH_ST_VEC_UNWRITTEN;
  } else {
    rec = &tlm.record[tlm.active_bank][tone];
  }
  tlm.vec_in++;
  if (err != DH_ERR_NONE) {
    tlm.vec_err++;
  }

  if (tlm.count == DH_QUEUE_DEPTH) {
    report("the expected-beat queue overflowed");
    return;
  }
  beat = &tlm.queue[(tlm.head + tlm.count) % DH_QUEUE_DEPTH];
  tlm.count++;
  /* With no set committed the beat carries the active bank bit as reset (1). */
  beat->tuser = (int)(((uint32_t)err << 29) | ((uint32_t)tlm.active_bank << 28) | (tuser & 0x0FFFFFFF));
  beat->tlast = tlast ? 1 : 0;
  dh_detect(rec, y, cfg, err, &beat->llr);
}

int dh_tlm_expect(dh_beat_t *beat) {
  if (tlm.count == 0) {
    return 0;
  }
  *beat = tlm.queue[tlm.head];
  tlm.head = (tlm.head + 1) % DH_QUEUE_DEPTH;
  tlm.count--;
  return 1;
}

int dh_tlm_status_events(void) {
  int events = tlm.events;
  tlm.events = 0;
  return events;
}

uint32_t dh_tlm_tones_dropped(void) { return tlm.tones_dropped; }

uint32_t dh_tlm_sets(void) { return tlm.sets; }

uint32_t dh_tlm_vec_err(void) { return tlm.vec_err; }

uint32_t dh_tlm_protocol_errors(void) { return tlm.protocol_errors; }

uint32_t dh_tlm_vec_in(void) { return tlm.vec_in; }

/* BANK_STATE: a set counts as loading from its first beat until its TLAST beat, and a commit as
   pending from the TLAST beat until the commit. */
int dh_tlm_bank_state(void) {
  tlm_start();
  return tlm.active_bank | (tlm.set_active << 1) | (tlm.loading << 2) | (tlm.commit_pending << 3);
}

int dh_tlm_pending(void) { return tlm.count; }

/* Record of a written tone in a bank, or null */
const dh_rec_t *dh_tlm_record(int bank, int tone) {
  if (bank < 0 || bank > 1 || tone < 0 || tone >= DH_N_TONES || !tlm.written[bank][tone]) {
    return 0;
  }
  return &tlm.record[bank][tone];
}
