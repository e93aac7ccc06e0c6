/* Bit-exact reference model of the detector, from the algorithm and interface specifications */
#ifndef DH_MODEL_H
#define DH_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#ifndef DH_N_ANT
#define DH_N_ANT 4
#endif
#ifndef DH_K_MAX
#define DH_K_MAX 12
#endif
#ifndef DH_N_CAND
#define DH_N_CAND 16
#endif
#ifndef DH_N_TONES
#define DH_N_TONES 1024
#endif

#define DH_N_OFF (DH_N_ANT * (DH_N_ANT - 1) / 2)
#define DH_N_CHILD 16
#define DH_LANES 8
#define DH_N_LANES (DH_N_ANT * DH_LANES)
#ifndef DH_MET_W
#define DH_MET_W 28
#endif
#define DH_MET_MAX ((1 << DH_MET_W) - 1)
#define DH_FLOOR2 (1 << 14)
#define DH_DIAG_LOAD (1 << 16)
#define DH_INVN_MAX ((1 << 23) - 1)
#define DH_EXP_MAX 15

/* Modulation codes */
#define DH_MOD_QPSK 0
#define DH_MOD_16QAM 1
#define DH_MOD_64QAM 2
#define DH_MOD_256QAM 3

/* Error codes */
#define DH_ERR_NONE 0
#define DH_ERR_NO_SET 1
#define DH_ERR_TONE 2
#define DH_ERR_UNWRITTEN 3

/* STATUS bits */
#define DH_ST_VEC_NO_SET (1 << 0)
#define DH_ST_VEC_TONE (1 << 1)
#define DH_ST_VEC_UNWRITTEN (1 << 2)
#define DH_ST_CHAN_ALIGN (1 << 3)
#define DH_ST_CHAN_ORDER (1 << 4)
#define DH_ST_CHAN_TONE (1 << 5)
#define DH_ST_CHAN_TLAST (1 << 6)
#define DH_ST_SET_COMMIT (1 << 7)

typedef struct {
  int64_t re;
  int64_t im;
} dh_cplx_t;

/* Channel record in layer order, layer N_ANT-1 is the root */
typedef struct {
  int perm[DH_N_ANT];
  dh_cplx_t qh[DH_N_ANT][DH_N_ANT]; /* [layer][row] */
  int64_t r_diag[DH_N_ANT];
  int64_t inv_r[DH_N_ANT];
  dh_cplx_t r_off[DH_N_OFF]; /* r_ij (i < j) at j(j-1)/2 + i */
  int64_t gain[DH_N_ANT];
  int64_t nvar;
  int64_t inv_nvar;
  int bexp; /* r_diag, inv_r and r_off belong to the channel scaled by 2^bexp */
} dh_rec_t;

/* Configuration snapshot */
typedef struct {
  int modulation[DH_N_ANT]; /* by stream */
  int k;
  int t1;
  int t2;
  int tb;
  int clip;
} dh_cfg_t;

typedef struct {
  int k;
  int t1;
  int t2;
  int tb;
  int modulation;
  int64_t gain;
  int64_t weight;
  dh_cplx_t ztg;
  dh_cplx_t rhog[DH_N_ANT]; /* N_ANT-1 used, entry j-i-1 */
} dh_layer_param_t;

typedef struct {
  int err;
  int clip;
  int64_t inv_nvar;
  int64_t corr[DH_N_ANT];   /* by layer */
  int modulation[DH_N_ANT]; /* by stream */
  int perm[DH_N_ANT];
} dh_so_param_t;

typedef struct {
  int valid;
  int64_t metric;
  dh_cplx_t sym[DH_N_ANT]; /* by layer, grid units */
} dh_surv_t;

typedef struct {
  dh_surv_t entry[DH_K_MAX];
} dh_list_t;

typedef struct {
  int rank;
  int valid[DH_N_CHILD];
  int64_t metric[DH_N_CHILD];
  dh_cplx_t sym[DH_N_CHILD];
} dh_children_t;

/* One output beat payload: lane 8s+b holds bit b of stream s */
typedef struct {
  int llr[DH_N_LANES];
  int keep[DH_N_LANES];
} dh_llr_t;

/* Box of one survivor in level indices, before and after dynamic sizing */
typedef struct {
  dh_cplx_t es;     /* slicer's clamped estimate */
  int k0[2];        /* sliced level, I then Q */
  int keep[2][2];   /* cluster (I window, Q window) kept, 0 lower and 1 upper window */
  int fallback;     /* all four clusters were removed */
  int box_lo[2];    /* box of the kept clusters */
  int box_hi[2];
  int near_high[2];
  int lo[2];        /* after dynamic sizing */
  int hi[2];
  int dropped;      /* a shrunk box lost one corner */
  int drop[2];      /* offsets of that corner from lo, I then Q */
} dh_box_t;

/* Arithmetic primitives */
int64_t dh_rnd(int64_t x, int s);
int64_t dh_sat(int64_t x, int w);
int64_t dh_usat(int64_t x, int w);
int64_t dh_isqrt(int64_t x);
int64_t dh_div(int64_t a, int64_t b);
int dh_levels(int modulation);
int dh_bits_per_axis(int modulation);
int dh_gray(int k);
extern const int64_t dh_ka[4];
extern const int64_t dh_ia2[4];
extern const int64_t dh_kr[4][4];

/* Units */
int dh_block_exponent(const dh_cplx_t h[DH_N_ANT][DH_N_ANT], int64_t nvar);
void dh_preproc(const dh_cplx_t h[DH_N_ANT][DH_N_ANT], int64_t nvar, dh_rec_t *rec);
void dh_rotate(const dh_rec_t *rec, const dh_cplx_t y[DH_N_ANT], const dh_cfg_t *cfg, int err,
               dh_layer_param_t param[DH_N_ANT], dh_so_param_t *so);
dh_cplx_t dh_estimate(const dh_layer_param_t *param, int layer, const dh_surv_t *surv);
void dh_box(const dh_layer_param_t *param, dh_cplx_t e, dh_box_t *box);
int64_t dh_ped(int64_t weight, dh_cplx_t es, dh_cplx_t sym);
void dh_child_gen(const dh_layer_param_t *param, int layer, int rank, const dh_surv_t *surv,
                  dh_children_t *children);
void dh_relative_list(const dh_list_t *in, dh_list_t *out);
/* Called at the end of every dh_layer with its relative input list, children and output list */
typedef void (*dh_layer_hook_t)(void *context, const dh_layer_param_t *param, int layer, const dh_list_t *in,
                                const dh_children_t children[DH_K_MAX], const dh_list_t *out);
void dh_set_layer_hook(dh_layer_hook_t hook, void *context);
void dh_layer(const dh_layer_param_t *param, int layer, const dh_list_t *in, dh_list_t *out);
void dh_root_list(dh_list_t *list);
void dh_soft_out(const dh_so_param_t *so, const dh_list_t *list, dh_llr_t *out);
void dh_detect(const dh_rec_t *rec, const dh_cplx_t y[DH_N_ANT], const dh_cfg_t *cfg, int err,
               dh_llr_t *out);
void dh_cfg_default(dh_cfg_t *cfg);

/* Transaction level */
typedef struct {
  dh_llr_t llr;
  int tuser;
  int tlast;
} dh_beat_t;

void dh_tlm_reset(void);
void dh_tlm_chan_beat(const dh_cplx_t column[DH_N_ANT], uint32_t tuser, int tlast);
void dh_tlm_commit(void);
void dh_tlm_vector(const dh_cplx_t y[DH_N_ANT], uint32_t tuser, int tlast, const dh_cfg_t *cfg);
int dh_tlm_expect(dh_beat_t *beat);
int dh_tlm_status_events(void);
uint32_t dh_tlm_tones_dropped(void);
uint32_t dh_tlm_sets(void);
uint32_t dh_tlm_vec_err(void);
uint32_t dh_tlm_protocol_errors(void);
uint32_t dh_tlm_vec_in(void);
int dh_tlm_bank_state(void);
void dh_tlm_quiet(int quiet);
int dh_tlm_pending(void);
const dh_rec_t *dh_tlm_record(int bank, int tone);

#ifdef __cplusplus
}
#endif

#endif
