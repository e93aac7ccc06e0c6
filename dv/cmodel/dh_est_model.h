/* Bit-exact transaction-level reference model of the channel estimator */
#ifndef DH_EST_MODEL_H
#define DH_EST_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#ifndef DH_N_ANT
#define DH_N_ANT 4
#endif
#ifndef DH_N_TONES
#define DH_N_TONES 1024
#endif

#define DH_EST_N_LTF DH_N_ANT
#define DH_EST_LTF_SHIFT (DH_N_ANT == 8 ? 3 : (DH_N_ANT == 4 ? 2 : 1))
#ifdef DH_EST_SLOTS
#define DH_EST_N_SLOTS DH_EST_SLOTS
#else
#define DH_EST_N_SLOTS (DH_N_ANT == 2 ? 6 : (DH_N_ANT == 4 ? 8 : 18))
#endif
#define DH_EST_N_CTX 2
#define DH_EST_MAX_PILOTS 16
#define DH_EST_POLARITY_LEN 127
#define DH_EST_ANGLE_BITS 24
#define DH_EST_CORDIC_ITER 18
#define DH_EST_CORDIC_X0 19898
#define DH_EST_GAIN_SHIFT_MAX 23

/* Register addresses */
#define DH_EST_REG_ID 0x000
#define DH_EST_REG_VERSION 0x004
#define DH_EST_REG_BUILD 0x008
#define DH_EST_REG_CTRL 0x00C
#define DH_EST_REG_CMD 0x010
#define DH_EST_REG_TAPS 0x014
#define DH_EST_REG_NOISE_VAR 0x018
#define DH_EST_REG_PILOT_SIGNS 0x01C
#define DH_EST_REG_PILOT_CFG 0x020
#define DH_EST_REG_LOOP_GAIN 0x024
#define DH_EST_REG_COMMIT_TIMEOUT 0x028
#define DH_EST_REG_TMAP_INDEX 0x02C
#define DH_EST_REG_TMAP_DATA 0x030
#define DH_EST_REG_TMAP_COUNT 0x034
#define DH_EST_REG_STATUS 0x038
#define DH_EST_REG_IRQ_ENABLE 0x03C
#define DH_EST_REG_SETS 0x040
#define DH_EST_REG_SYMBOLS 0x044
#define DH_EST_REG_DROPPED 0x048
#define DH_EST_REG_BAD_PACKETS 0x04C
#define DH_EST_REG_TIMEOUTS 0x050
#define DH_EST_REG_NO_TRAINED 0x054
#define DH_EST_REG_SATURATION 0x058
#define DH_EST_REG_NO_PILOT 0x05C
#define DH_EST_REG_LAST_NOISE 0x060
#define DH_EST_REG_LAST_PHASE 0x064
#define DH_EST_REG_LAST_SLOPE 0x068

/* CTRL fields */
#define DH_EST_CTRL_SMOOTH (1u << 0)
#define DH_EST_CTRL_NOISE_REG (1u << 1)
#define DH_EST_CTRL_SLOPE (1u << 2)
#define DH_EST_CTRL_PILOT_ROTATE (1u << 3)
#define DH_EST_CTRL_POLARITY (1u << 4)

/* STATUS bits */
#define DH_EST_ST_TONE_ORDER (1u << 0)
#define DH_EST_ST_TLAST (1u << 1)
#define DH_EST_ST_BAD_PACKET (1u << 2)
#define DH_EST_ST_NO_PACKET (1u << 3)
#define DH_EST_ST_NO_TRAINED (1u << 4)
#define DH_EST_ST_SATURATION (1u << 5)
#define DH_EST_ST_NO_PILOT (1u << 6)
#define DH_EST_ST_COMMIT_TIMEOUT (1u << 7)
#define DH_EST_ST_SET_SENT (1u << 8)
#define DH_EST_STATUS_MASK 0x1FFu

/* Tone map entry fields */
#define DH_EST_KIND_NULL 0
#define DH_EST_KIND_DATA 1
#define DH_EST_KIND_PILOT 2
#define DH_EST_TRAIN_NONE 0
#define DH_EST_TRAIN_PLUS 1
#define DH_EST_TRAIN_MINUS 2
#define DH_EST_TMAP_ENTRY(kind, train, noise) ((kind) | ((train) << 2) | ((noise) << 4))

/* s_fft TUSER fields */
#define DH_EST_FFT_TONE_MASK 0xFFFu
#define DH_EST_FFT_TRAIN (1u << 12)
#define DH_EST_FFT_FIRST (1u << 13)
#define DH_EST_FFT_TAG_SHIFT 14

/* Flags returned for an s_fft beat */
#define DH_EST_BEAT_OPENS (1 << 0)    /* the beat opened a packet and took a context */
#define DH_EST_BEAT_CTX_HELD (1 << 1) /* ... while the model still held that context */
#define DH_EST_BEAT_DROPPED (1 << 2)  /* the beat belongs to a symbol that is dropped */

typedef struct {
  int64_t re;
  int64_t im;
} dh_est_cplx_t;

/* One m_chan beat: column col of H at tone, rows 0 .. N_ANT-1 */
typedef struct {
  dh_est_cplx_t h[DH_N_ANT];
  int tone;
  int col;
  int nvar;
  int last;
  int packet; /* set number since reset */
} dh_est_chan_beat_t;

/* One m_y beat */
typedef struct {
  dh_est_cplx_t y[DH_N_ANT];
  int tone;
  int tag;
  int last;
  int packet; /* set number of its packet */
  int symbol; /* data symbol number since reset */
} dh_est_y_beat_t;

/* What the channel pass derives for one packet, in the order in which sets are queued */
typedef struct {
  int ctx;
  int tag;
  int n_pilots;
  int pilot_tone[DH_EST_MAX_PILOTS];
  dh_est_cplx_t gref[DH_EST_MAX_PILOTS][DH_N_ANT];
  int kbar;
  int64_t q;
  int q_zero;
  int64_t inv_q;
  int q_bits;
  int64_t noise_sum;
  int64_t noise_count;
  int nvar;
} dh_est_packet_info_t;

/* What the pilot pass derives for one data symbol, in the order in which data symbols are queued */
typedef struct {
  int packet;
  int number; /* n within the packet, dropped symbols included */
  uint32_t phase;
  uint32_t slope;
  int no_pilot;
} dh_est_symbol_info_t;

/* Arithmetic steps of the algorithm specification */
void dh_est_cordic_rot(int64_t x, int64_t y, uint32_t angle, int64_t *xo, int64_t *yo);
uint32_t dh_est_cordic_vec(int64_t x, int64_t y);
int dh_est_p_sign(int stream, int symbol);
int dh_est_polarity_sign(int index);
void dh_est_recip(int64_t d, int64_t *r, int *e);
int dh_est_rotate_tone(const dh_est_cplx_t y[DH_N_ANT], int tone, uint32_t phase, uint32_t slope, int kbar,
                       dh_est_cplx_t out[DH_N_ANT]);

/* Transaction level. Calls follow the rising edges in order. At one edge, a bench reports the m_y beats
   accepted first, then dh_est_model_clock, then the m_chan beats accepted, s_fft beats and APB accesses.
   An s_fft beat and a register write at the same edge go beat first, because the snapshot takes the old
   value. dh_est_model_clock opens an edge: a STATUS event reported after it survives a STATUS write of one
   at that edge. The model sets the events of the inputs, of SET_SENT and of COMMIT_TIMEOUT at their edge,
   and the computed ones (NO_TRAINED, SATURATION, NO_PILOT) when a set or symbol is queued. */
void dh_est_model_reset(void);
int dh_est_model_apb(int write, uint32_t addr, uint32_t wdata, uint32_t *rdata); /* returns PSLVERR */
int dh_est_model_fft_beat(const dh_est_cplx_t samples[DH_N_ANT], uint32_t tuser, int tlast);
void dh_est_model_clock(int commit);

int dh_est_model_chan_pending(void);
int dh_est_model_chan_peek(dh_est_chan_beat_t *beat);
int dh_est_model_chan_pop(dh_est_chan_beat_t *beat);
int dh_est_model_chan_tlast_allowed(void);

int dh_est_model_y_pending(void);
int dh_est_model_y_peek(dh_est_y_beat_t *beat);
int dh_est_model_y_pop(dh_est_y_beat_t *beat);
int dh_est_model_y_released(void);

int dh_est_model_busy(void);
int dh_est_model_next_ctx_busy(void); /* the context that the next packet would take is held */
int dh_est_model_in_symbol(void);

int dh_est_model_packets(void);
const dh_est_packet_info_t *dh_est_model_packet_info(int index);
int dh_est_model_symbols(void);
const dh_est_symbol_info_t *dh_est_model_symbol_info(int index);

/* Self-test of the arithmetic steps; returns the number of failures */
int dh_est_model_self_test(int verbose);

#ifdef __cplusplus
}
#endif

#endif
