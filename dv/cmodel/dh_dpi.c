/* DPI-C wrappers: packing of the dh_pkg types and the exported model functions */
#include <stdio.h>
#include <string.h>

#include "dh_model.h"
#include "svdpi.h"

/* Widths of dh_pkg */
#define ANT_W (DH_N_ANT > 4 ? 3 : (DH_N_ANT > 2 ? 2 : 1))
#define IQ_W 16
#define Q_W 16
#define RD_W (DH_N_ANT > 4 ? 18 : 17)
#define RO_W 20
#define INVR_W 22
#define GAIN_W 16
#define INVN_W 23
#define NVAR_W 16
#define E_W 24
#define RHOG_W 24
#define WT_W 24
#define MET_W DH_MET_W
#define SYM_W 5
#define CORR_W 20
#define THR_W 16
#define KREG_W 5
#define CLIP_W 5
#define RANK_W 4
#define ERR_W 2
#define MOD_W 2
#define BEXP_W 4

#define REC_W                                                                                    \
  (BEXP_W + INVN_W + NVAR_W + DH_N_ANT * GAIN_W + DH_N_OFF * 2 * RO_W + DH_N_ANT * INVR_W +     \
   DH_N_ANT * RD_W + DH_N_ANT * DH_N_ANT * 2 * Q_W + DH_N_ANT * ANT_W)
#define CFG_W (DH_N_ANT * MOD_W + KREG_W + 3 * THR_W + CLIP_W)
#define LAYER_PARAM_W \
  (KREG_W + 3 * THR_W + MOD_W + GAIN_W + WT_W + 2 * E_W + (DH_N_ANT - 1) * 2 * RHOG_W)
#define SO_PARAM_W (ERR_W + CLIP_W + INVN_W + DH_N_ANT * CORR_W + DH_N_ANT * MOD_W + DH_N_ANT * ANT_W)
#define SURV_W (1 + MET_W + DH_N_ANT * 2 * SYM_W)
#define LIST_W (DH_K_MAX * SURV_W)
#define CHILDREN_W (RANK_W + DH_N_CHILD + DH_N_CHILD * MET_W + DH_N_CHILD * 2 * SYM_W)
#define LLR_DATA_W (DH_N_ANT * DH_LANES * 8)
#define LLR_KEEP_W (DH_N_ANT * DH_LANES)

static const dh_cplx_t zero_cplx = {0, 0};

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Field cursor: fields are visited from the LSB, so in reverse declaration order */
typedef struct {
  const svBitVecVal *in;
  svBitVecVal *out;
  int pos;
} cursor_t;

static cursor_t reader(const svBitVecVal *v) {
  cursor_t c;
  c.in = v;
  c.out = 0;
  c.pos = 0;
  return c;
}

static cursor_t writer(svBitVecVal *v, int width) {
  cursor_t c;
  memset(v, 0, sizeof(svBitVecVal) * (size_t)((width + 31) / 32));
  c.in = 0;
  c.out = v;
  c.pos = 0;
  return c;
}

static uint64_t get_u(cursor_t *c, int width) {
  uint64_t x = 0;
  int b;
  for (b = 0; b < width; b++) {
    int bit = c->pos + b;
    x |= (uint64_t)((c->in[bit >> 5] >> (bit & 31)) & 1u) << b;
  }
  c->pos += width;
  return x;
}

static int64_t get_s(cursor_t *c, int width) {
  uint64_t x = get_u(c, width);
  if ((x >> (width - 1)) & 1u) {
    return (int64_t)x - ((int64_t)1 << width);
  }
  return (int64_t)x;
}

static void put(cursor_t *c, int width, int64_t value) {
  uint64_t x = (uint64_t)value;
  int b;
  for (b = 0; b < width; b++) {
    int bit = c->pos + b;
    if ((x >> b) & 1u) {
      c->out[bit >> 5] |= 1u << (bit & 31);
    }
  }
  c->pos += width;
}

/* Complex fields are declared im first, so re sits below im */
static dh_cplx_t get_cplx(cursor_t *c, int width) {
  dh_cplx_t v;
  v.re = get_s(c, width);
  v.im = get_s(c, width);
  return v;
}

static void put_cplx(cursor_t *c, int width, dh_cplx_t v) {
  put(c, width, v.re);
  put(c, width, v.im);
}

/* dh_iq_t [N_ANT-1:0] */
static void unpack_iq_vector(const svBitVecVal *v, dh_cplx_t y[DH_N_ANT]) {
  cursor_t c = reader(v);
  int r;
  for (r = 0; r < DH_N_ANT; r++) {
    y[r] = get_cplx(&c, IQ_W);
  }
}

/* dh_iq_t [N_ANT-1:0][N_ANT-1:0], [column][row] */
static void unpack_iq_matrix(const svBitVecVal *v, dh_cplx_t h[DH_N_ANT][DH_N_ANT]) {
  cursor_t c = reader(v);
  int col, r;
  for (col = 0; col < DH_N_ANT; col++) {
    for (r = 0; r < DH_N_ANT; r++) {
      h[col][r] = get_cplx(&c, IQ_W);
    }
  }
}

/* dh_chan_rec_t */
static void pack_rec(svBitVecVal *v, const dh_rec_t *rec) {
  cursor_t c = writer(v, REC_W);
  int i, r;
  for (i = 0; i < DH_N_ANT; i++) {
    put(&c, ANT_W, rec->perm[i]);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    for (r = 0; r < DH_N_ANT; r++) {
      put_cplx(&c, Q_W, rec->qh[i][r]);
    }
  }
  for (i = 0; i < DH_N_ANT; i++) {
    put(&c, RD_W, rec->r_diag[i]);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    put(&c, INVR_W, rec->inv_r[i]);
  }
  for (i = 0; i < DH_N_OFF; i++) {
    put_cplx(&c, RO_W, rec->r_off[i]);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    put(&c, GAIN_W, rec->gain[i]);
  }
  put(&c, NVAR_W, rec->nvar);
  put(&c, INVN_W, rec->inv_nvar);
  put(&c, BEXP_W, rec->bexp);
}

static void unpack_rec(const svBitVecVal *v, dh_rec_t *rec) {
  cursor_t c = reader(v);
  int i, r;
  memset(rec, 0, sizeof(*rec));
  for (i = 0; i < DH_N_ANT; i++) {
    rec->perm[i] = (int)get_u(&c, ANT_W);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    for (r = 0; r < DH_N_ANT; r++) {
      rec->qh[i][r] = get_cplx(&c, Q_W);
    }
  }
  for (i = 0; i < DH_N_ANT; i++) {
    rec->r_diag[i] = (int64_t)get_u(&c, RD_W);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    rec->inv_r[i] = (int64_t)get_u(&c, INVR_W);
  }
  for (i = 0; i < DH_N_OFF; i++) {
    rec->r_off[i] = get_cplx(&c, RO_W);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    rec->gain[i] = (int64_t)get_u(&c, GAIN_W);
  }
  rec->nvar = (int64_t)get_u(&c, NVAR_W);
  rec->inv_nvar = (int64_t)get_u(&c, INVN_W);
  rec->bexp = (int)get_u(&c, BEXP_W);
}

/* dh_cfg_t */
static void unpack_cfg(const svBitVecVal *v, dh_cfg_t *cfg) {
  cursor_t c = reader(v);
  int s;
  cfg->clip = (int)get_u(&c, CLIP_W);
  cfg->tb = (int)get_u(&c, THR_W);
  cfg->t2 = (int)get_u(&c, THR_W);
  cfg->t1 = (int)get_u(&c, THR_W);
  cfg->k = (int)get_u(&c, KREG_W);
  for (s = 0; s < DH_N_ANT; s++) {
    cfg->modulation[s] = (int)get_u(&c, MOD_W);
  }
}

/* dh_layer_param_t, one element at a time */
static void pack_layer_param(cursor_t *c, const dh_layer_param_t *p) {
  int j;
  for (j = 0; j < DH_N_ANT - 1; j++) {
    put_cplx(c, RHOG_W, p->rhog[j]);
  }
  put_cplx(c, E_W, p->ztg);
  put(c, WT_W, p->weight);
  put(c, GAIN_W, p->gain);
  put(c, MOD_W, p->modulation);
  put(c, THR_W, p->tb);
  put(c, THR_W, p->t2);
  put(c, THR_W, p->t1);
  put(c, KREG_W, p->k);
}

static void unpack_layer_param(cursor_t *c, dh_layer_param_t *p) {
  int j;
  memset(p, 0, sizeof(*p));
  for (j = 0; j < DH_N_ANT - 1; j++) {
    p->rhog[j] = get_cplx(c, RHOG_W);
  }
  p->ztg = get_cplx(c, E_W);
  p->weight = (int64_t)get_u(c, WT_W);
  p->gain = (int64_t)get_u(c, GAIN_W);
  p->modulation = (int)get_u(c, MOD_W);
  p->tb = (int)get_u(c, THR_W);
  p->t2 = (int)get_u(c, THR_W);
  p->t1 = (int)get_u(c, THR_W);
  p->k = (int)get_u(c, KREG_W);
}

/* dh_so_param_t */
static void pack_so_param(svBitVecVal *v, const dh_so_param_t *so) {
  cursor_t c = writer(v, SO_PARAM_W);
  int i;
  for (i = 0; i < DH_N_ANT; i++) {
    put(&c, ANT_W, so->perm[i]);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    put(&c, MOD_W, so->modulation[i]);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    put(&c, CORR_W, so->corr[i]);
  }
  put(&c, INVN_W, so->inv_nvar);
  put(&c, CLIP_W, so->clip);
  put(&c, ERR_W, so->err);
}

static void unpack_so_param(const svBitVecVal *v, dh_so_param_t *so) {
  cursor_t c = reader(v);
  int i;
  memset(so, 0, sizeof(*so));
  for (i = 0; i < DH_N_ANT; i++) {
    so->perm[i] = (int)get_u(&c, ANT_W);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    so->modulation[i] = (int)get_u(&c, MOD_W);
  }
  for (i = 0; i < DH_N_ANT; i++) {
    so->corr[i] = (int64_t)get_u(&c, CORR_W);
  }
  so->inv_nvar = (int64_t)get_u(&c, INVN_W);
  so->clip = (int)get_u(&c, CLIP_W);
  so->err = (int)get_u(&c, ERR_W);
}

/* dh_surv_t and dh_list_t; an invalid entry is packed as all zero */
static void pack_surv(cursor_t *c, const dh_surv_t *s) {
  int i;
  for (i = 0; i < DH_N_ANT; i++) {
    put_cplx(c, SYM_W, s->valid ? s->sym[i] : zero_cplx);
  }
  put(c, MET_W, s->valid ? s->metric : 0);
  put(c, 1, s->valid ? 1 : 0);
}

static void unpack_surv(cursor_t *c, dh_surv_t *s) {
  int i;
  for (i = 0; i < DH_N_ANT; i++) {
    s->sym[i] = get_cplx(c, SYM_W);
  }
  s->metric = (int64_t)get_u(c, MET_W);
  s->valid = (int)get_u(c, 1);
}

static void pack_list(svBitVecVal *v, const dh_list_t *list) {
  cursor_t c = writer(v, LIST_W);
  int p;
  for (p = 0; p < DH_K_MAX; p++) {
    pack_surv(&c, &list->entry[p]);
  }
}

static void unpack_list(const svBitVecVal *v, dh_list_t *list) {
  cursor_t c = reader(v);
  int p;
  for (p = 0; p < DH_K_MAX; p++) {
    unpack_surv(&c, &list->entry[p]);
  }
}

/* dh_children_t; invalid slots carry metric 0 and symbol 0 */
static void pack_children(svBitVecVal *v, const dh_children_t *ch) {
  cursor_t c = writer(v, CHILDREN_W);
  int s;
  for (s = 0; s < DH_N_CHILD; s++) {
    put_cplx(&c, SYM_W, ch->valid[s] ? ch->sym[s] : zero_cplx);
  }
  for (s = 0; s < DH_N_CHILD; s++) {
    put(&c, MET_W, ch->valid[s] ? ch->metric[s] : 0);
  }
  for (s = 0; s < DH_N_CHILD; s++) {
    put(&c, 1, ch->valid[s] ? 1 : 0);
  }
  put(&c, RANK_W, ch->rank);
}

/* LLR beat: byte lane 8s+b, keep bit per lane */
static void pack_llr(svBitVecVal *data, svBitVecVal *keep, const dh_llr_t *llr) {
  cursor_t d = writer(data, LLR_DATA_W);
  cursor_t k = writer(keep, LLR_KEEP_W);
  int lane;
  for (lane = 0; lane < DH_N_LANES; lane++) {
    put(&d, 8, llr->llr[lane]);
    put(&k, 1, llr->keep[lane] ? 1 : 0);
  }
}

/* Widths as the C side sees them, for a check against $bits in the testbench */
int dh_dpi_width(int which) {
  switch (which) {
    case 0: return REC_W;
    case 1: return CFG_W;
    case 2: return LAYER_PARAM_W;
    case 3: return SO_PARAM_W;
    case 4: return SURV_W;
    case 5: return LIST_W;
    case 6: return CHILDREN_W;
    case 7: return LLR_DATA_W;
    case 8: return LLR_KEEP_W;
    default: return -1;
  }
}

/* Unpack and pack again, for the testbench's check of the field layout: 0 record, 1 layer
   parameters, 2 soft-output parameters, 3 list */
void dh_dpi_roundtrip(int which, const svBitVecVal *in, svBitVecVal *out) {
  dh_rec_t record;
  dh_layer_param_t param;
  dh_so_param_t so;
  dh_list_t list;
  cursor_t reading = reader(in);
  cursor_t writing;
  writer(out, 4096);
  switch (which) {
    case 0:
      unpack_rec(in, &record);
      pack_rec(out, &record);
      break;
    case 1:
      unpack_layer_param(&reading, &param);
      writing = writer(out, LAYER_PARAM_W);
      pack_layer_param(&writing, &param);
      break;
    case 2:
      unpack_so_param(in, &so);
      pack_so_param(out, &so);
      break;
    default:
      unpack_list(in, &list);
      pack_list(out, &list);
      break;
  }
}

/* Unit level */
void dh_dpi_preproc(const svBitVecVal *h, int nvar, svBitVecVal *rec) {
  dh_cplx_t matrix[DH_N_ANT][DH_N_ANT];
  dh_rec_t record;
  unpack_iq_matrix(h, matrix);
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])matrix, (int64_t)(nvar & 0xFFFF), &record);
  pack_rec(rec, &record);
}

void dh_dpi_rotate(const svBitVecVal *rec, const svBitVecVal *y, const svBitVecVal *cfg, int err,
                   svBitVecVal *layer_param, svBitVecVal *so_param) {
  dh_rec_t record;
  dh_cplx_t vector[DH_N_ANT];
  dh_cfg_t config;
  dh_layer_param_t param[DH_N_ANT];
  dh_so_param_t so;
  cursor_t c = writer(layer_param, DH_N_ANT * LAYER_PARAM_W);
  int i;
  unpack_rec(rec, &record);
  unpack_iq_vector(y, vector);
  unpack_cfg(cfg, &config);
  dh_rotate(&record, vector, &config, err & 3, param, &so);
  for (i = 0; i < DH_N_ANT; i++) {
    pack_layer_param(&c, &param[i]);
  }
  pack_so_param(so_param, &so);
}

void dh_dpi_child_gen(const svBitVecVal *param, int layer, int rank, const svBitVecVal *surv,
                      svBitVecVal *children) {
  dh_layer_param_t p;
  dh_surv_t s;
  dh_children_t ch;
  cursor_t pc = reader(param);
  cursor_t sc = reader(surv);
  if (layer < 0 || layer >= DH_N_ANT) {
    fprintf(stderr, "dh_dpi: ERROR: layer %d out of range\n", layer);
    writer(children, CHILDREN_W);
    return;
  }
  unpack_layer_param(&pc, &p);
  unpack_surv(&sc, &s);
  dh_child_gen(&p, layer, rank & 15, &s, &ch);
  pack_children(children, &ch);
}

void dh_dpi_layer(const svBitVecVal *param, int layer, const svBitVecVal *list_in,
                  svBitVecVal *list_out) {
  dh_layer_param_t p;
  dh_list_t in, out;
  cursor_t pc = reader(param);
  if (layer < 0 || layer >= DH_N_ANT) {
    fprintf(stderr, "dh_dpi: ERROR: layer %d out of range\n", layer);
    writer(list_out, LIST_W);
    return;
  }
  unpack_layer_param(&pc, &p);
  unpack_list(list_in, &in);
  dh_layer(&p, layer, &in, &out);
  pack_list(list_out, &out);
}

void dh_dpi_soft_out(const svBitVecVal *param, const svBitVecVal *list, svBitVecVal *data,
                     svBitVecVal *keep) {
  dh_so_param_t so;
  dh_list_t in;
  dh_llr_t llr;
  unpack_so_param(param, &so);
  unpack_list(list, &in);
  dh_soft_out(&so, &in, &llr);
  pack_llr(data, keep, &llr);
}

void dh_dpi_detect(const svBitVecVal *rec, const svBitVecVal *y, const svBitVecVal *cfg, int err,
                   svBitVecVal *data, svBitVecVal *keep) {
  dh_rec_t record;
  dh_cplx_t vector[DH_N_ANT];
  dh_cfg_t config;
  dh_llr_t llr;
  unpack_rec(rec, &record);
  unpack_iq_vector(y, vector);
  unpack_cfg(cfg, &config);
  dh_detect(&record, vector, &config, err & 3, &llr);
  pack_llr(data, keep, &llr);
}

/* Transaction level */
void dh_dpi_reset(void) { dh_tlm_reset(); }

void dh_dpi_chan_beat(const svBitVecVal *tdata, int tuser, int tlast) {
  dh_cplx_t column[DH_N_ANT];
  unpack_iq_vector(tdata, column);
  dh_tlm_chan_beat(column, (uint32_t)tuser, tlast);
}

void dh_dpi_commit(void) { dh_tlm_commit(); }

void dh_dpi_vector(const svBitVecVal *tdata, int tuser, int tlast, const svBitVecVal *cfg) {
  dh_cplx_t y[DH_N_ANT];
  dh_cfg_t config;
  unpack_iq_vector(tdata, y);
  unpack_cfg(cfg, &config);
  dh_tlm_vector(y, (uint32_t)tuser, tlast, &config);
}

int dh_dpi_expect(svBitVecVal *data, svBitVecVal *keep, int *tuser, int *tlast) {
  dh_beat_t beat;
  if (!dh_tlm_expect(&beat)) {
    writer(data, LLR_DATA_W);
    writer(keep, LLR_KEEP_W);
    *tuser = 0;
    *tlast = 0;
    return 0;
  }
  pack_llr(data, keep, &beat.llr);
  *tuser = beat.tuser;
  *tlast = beat.tlast;
  return 1;
}

int dh_dpi_status_events(void) { return dh_tlm_status_events(); }

int dh_dpi_tones_dropped(void) { return (int)dh_tlm_tones_dropped(); }

int dh_dpi_counter(int which) {
  switch (which) {
    case 0: return (int)dh_tlm_vec_in();
    case 1: return (int)dh_tlm_vec_err();
    case 2: return (int)dh_tlm_sets();
    case 3: return (int)dh_tlm_tones_dropped();
    case 4: return dh_tlm_pending();
    default: return (int)dh_tlm_protocol_errors();
  }
}

int dh_dpi_bank_state(void) { return dh_tlm_bank_state(); }

#ifdef __cplusplus
}
#endif
