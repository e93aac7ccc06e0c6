/* Full-scale y over the strongest channels the formats carry: every layer's list against the K smallest
   unbounded keys, the root's and the last layer's children against the distance order of the unclamped
   estimate, and the LLR signs against exact ML */
#include "dh_worst_case.h"

#include <stdio.h>
#include <string.h>

#include "dh_ml_search.h"

typedef struct {
  dh_worst_result_t *result;
  int verbose;
  int vector;
} hook_state_t;

void dh_worst_channel(int kind, dh_cplx_t h[DH_N_ANT][DH_N_ANT]) {
  int c, r;
  for (c = 0; c < DH_N_ANT; c++) {
    for (r = 0; r < DH_N_ANT; r++) {
      /* Sylvester's Hadamard signs, so the columns are nearly orthogonal */
      int negative = __builtin_popcount((unsigned)(c & r)) & 1;
      int64_t value = negative ? 32767 : -32768;
      if (kind == 0) {
        value = c == r ? -32768 : 0;
      }
      h[c][r].re = value;
      h[c][r].im = value;
    }
  }
}

void dh_worst_y(int n, dh_cplx_t y[DH_N_ANT]) {
  unsigned pattern = ((unsigned)(n / 2) * 40503u) & ((1u << (2 * DH_N_ANT)) - 1u);
  int s;
  for (s = 0; s < DH_N_ANT; s++) {
    y[s].re = (pattern >> (2 * s)) & 1u ? -32768 : 32767;
    y[s].im = (pattern >> (2 * s + 1)) & 1u ? -32768 : 32767;
    if (n & 1) {
      y[s].im = (int64_t)((7919 * n + 104729 * s) % 65536) - 32768;
    }
  }
}

static int64_t abs64(int64_t x) { return x < 0 ? -x : x; }

/* Per-axis order of one parent's children: on an axis where two children share the other coordinate,
   the one nearer to the unclamped estimate must not have the higher metric, and two children tied at
   MET_MAX have lost their order */
static void check_order(hook_state_t *st, const dh_layer_param_t *param, int layer, const dh_surv_t *parent,
                        const dh_children_t *children) {
  dh_cplx_t e = dh_estimate(param, layer, parent);
  int a, b;
  for (a = 0; a < DH_N_CHILD; a++) {
    for (b = 0; b < DH_N_CHILD; b++) {
      int64_t da_i, db_i, da_q, db_q;
      __int128 dist_a, dist_b;
      if (a == b || !children->valid[a] || !children->valid[b]) {
        continue;
      }
      da_i = abs64(e.re - 256 * children->sym[a].re);
      db_i = abs64(e.re - 256 * children->sym[b].re);
      da_q = abs64(e.im - 256 * children->sym[a].im);
      db_q = abs64(e.im - 256 * children->sym[b].im);
      if (children->sym[a].im == children->sym[b].im && da_i < db_i) {
        st->result->order_pairs++;
        if (children->metric[a] > children->metric[b] ||
            (children->metric[a] == DH_MET_MAX && children->metric[b] == DH_MET_MAX)) {
          st->result->order_errors++;
          if (st->verbose) {
            printf("worst case: vector %d layer %d rank %d: I order of slots %d and %d broken\n", st->vector,
                   layer, children->rank, a, b);
          }
        }
      }
      if (children->sym[a].re == children->sym[b].re && da_q < db_q) {
        st->result->order_pairs++;
        if (children->metric[a] > children->metric[b] ||
            (children->metric[a] == DH_MET_MAX && children->metric[b] == DH_MET_MAX)) {
          st->result->order_errors++;
          if (st->verbose) {
            printf("worst case: vector %d layer %d rank %d: Q order of slots %d and %d broken\n", st->vector,
                   layer, children->rank, a, b);
          }
        }
      }
      dist_a = (__int128)da_i * da_i + (__int128)da_q * da_q;
      dist_b = (__int128)db_i * db_i + (__int128)db_q * db_q;
      if (dist_a < dist_b && children->metric[a] > children->metric[b]) {
        st->result->cross_inversions++;
      }
    }
  }
}

static void layer_hook(void *context, const dh_layer_param_t *param, int layer, const dh_list_t *in,
                       const dh_children_t children[DH_K_MAX], const dh_list_t *out) {
  hook_state_t *st = (hook_state_t *)context;
  int64_t key_metric[DH_K_MAX * DH_N_CHILD];
  int key_index[DH_K_MAX * DH_N_CHILD];
  int count = 0;
  int limit = param->k < DH_K_MAX ? param->k : DH_K_MAX;
  int p, s, n, bad = 0;

  /* unbounded metrics of every candidate, sorted by key */
  for (p = 0; p < DH_K_MAX; p++) {
    dh_box_t box;
    if (!in->entry[p].valid) {
      continue;
    }
    dh_box(param, dh_estimate(param, layer, &in->entry[p]), &box);
    if (layer == DH_N_ANT - 1 || layer == 0) {
      check_order(st, param, layer, &in->entry[p], &children[p]);
    }
    for (s = 0; s < DH_N_CHILD; s++) {
      int64_t metric;
      int pos;
      if (!children[p].valid[s]) {
        continue;
      }
      metric = in->entry[p].metric + dh_ped(param->weight, box.es, children[p].sym[s]);
      pos = count++;
      while (pos > 0 && (key_metric[pos - 1] > metric ||
                         (key_metric[pos - 1] == metric && key_index[pos - 1] > 16 * p + s))) {
        key_metric[pos] = key_metric[pos - 1];
        key_index[pos] = key_index[pos - 1];
        pos--;
      }
      key_metric[pos] = metric;
      key_index[pos] = 16 * p + s;
    }
  }

  st->result->layers++;
  for (n = 0; n < DH_K_MAX; n++) {
    int expect_valid = n < limit && n < count;
    if (out->entry[n].valid != expect_valid) {
      bad = 1;
      continue;
    }
    if (!expect_valid) {
      continue;
    }
    if (out->entry[n].metric >= DH_MET_MAX) {
      st->result->kept_saturated++;
    }
    if (out->entry[n].metric > st->result->largest_kept) {
      st->result->largest_kept = (int)out->entry[n].metric;
    }
    p = key_index[n] >> 4;
    s = key_index[n] & 15;
    if (out->entry[n].metric != key_metric[n] || out->entry[n].sym[layer].re != children[p].sym[s].re ||
        out->entry[n].sym[layer].im != children[p].sym[s].im) {
      bad = 1;
    }
  }
  if (bad) {
    st->result->list_errors++;
    if (st->verbose) {
      printf("worst case: vector %d layer %d: list differs from the K smallest unbounded keys\n", st->vector,
             layer);
    }
  }
}

void dh_worst_case_run(int vectors_per_case, int with_ml, int verbose, dh_worst_result_t *result) {
  hook_state_t st;
  int kind, m, n, s;

  memset(result, 0, sizeof(*result));
  st.result = result;
  st.verbose = verbose;
  st.vector = 0;
  dh_set_layer_hook(layer_hook, &st);

  /* channels 0 and 1 with zero noise, then with the largest noise variance */
  for (kind = 0; kind < 4; kind++) {
    dh_cplx_t h[DH_N_ANT][DH_N_ANT];
    dh_rec_t rec;
    double margin;
    dh_worst_channel(kind & 1, h);
    margin = dh_ml_margin((const dh_cplx_t(*)[DH_N_ANT])h);
    dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, kind < 2 ? 0 : 65535, &rec);
    /* QPSK to 256-QAM on every stream, then stream s at modulation s mod 4 */
    for (m = 0; m < 5; m++) {
      dh_cfg_t cfg;
      dh_cfg_default(&cfg);
      for (s = 0; s < DH_N_ANT; s++) {
        cfg.modulation[s] = m < 4 ? m : s % 4;
      }
      for (n = 0; n < vectors_per_case; n++) {
        dh_cplx_t y[DH_N_ANT];
        dh_llr_t llr;
        dh_ml_result_t ml;
        int lane;
        dh_worst_y(n, y);
        dh_detect(&rec, y, &cfg, DH_ERR_NONE, &llr);
        if (with_ml) {
          dh_ml_search((const dh_cplx_t(*)[DH_N_ANT])h, y, cfg.modulation, &ml);
        } else {
          memset(&ml, 0, sizeof(ml));
        }
        for (lane = 0; lane < DH_N_LANES; lane++) {
          if (!ml.used[lane]) {
            continue;
          }
          if (ml.margin[lane] < margin) {
            result->bits_masked++;
            continue;
          }
          result->bits++;
          if ((llr.llr[lane] < 0) != ml.bit[lane]) {
            result->bit_errors++;
            if (verbose) {
              printf("worst case: channel %d modulation %d vector %d lane %d: LLR %d, ML bit %d (margin %.4f)\n",
                     kind, m, n, lane, llr.llr[lane], ml.bit[lane], ml.margin[lane]);
            }
          }
        }
        result->vectors++;
        st.vector++;
      }
    }
  }
  dh_set_layer_hook(0, 0);
}
