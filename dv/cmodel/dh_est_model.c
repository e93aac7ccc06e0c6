/* Bit-exact transaction-level reference model of the channel estimator, from its interface and algorithm
   specifications */
#include "dh_est_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define N_ANT DH_N_ANT
#define N_TONES DH_N_TONES
#define N_LTF DH_EST_N_LTF
#define ANGLE_MOD (1 << DH_EST_ANGLE_BITS)
#define ANGLE_MASK (ANGLE_MOD - 1)

static const int64_t atan_table[DH_EST_CORDIC_ITER] = {
    2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
    5215,    2608,    1304,   652,    326,    163,   81,    41,    20,
};

/* Arithmetic helpers */
static int64_t asr(int64_t x, int s) {
  if (s <= 0) {
    return x;
  }
  if (s >= 63) {
    return x < 0 ? -1 : 0;
  }
  return x >= 0 ? (x >> s) : ~((~x) >> s);
}

static int64_t rnd(int64_t x, int s) {
  if (s <= 0) {
    return x;
  }
  return asr(x + ((int64_t)1 << (s - 1)), s);
}

static int64_t sat_flag(int64_t x, int w, int *saturated) {
  int64_t hi = ((int64_t)1 << (w - 1)) - 1;
  int64_t lo = -((int64_t)1 << (w - 1));
  if (x > hi) {
    *saturated = 1;
    return hi;
  }
  if (x < lo) {
    *saturated = 1;
    return lo;
  }
  return x;
}

static uint32_t wrap(int64_t x) { return (uint32_t)((uint64_t)x & ANGLE_MASK); }

static int64_t swrap(int64_t x) {
  int64_t v = (int64_t)wrap(x);
  return v >= (ANGLE_MOD >> 1) ? v - ANGLE_MOD : v;
}

static int bit_length(uint64_t x) {
  int n = 0;
  while (x) {
    n++;
    x >>= 1;
  }
  return n;
}

/* CORDIC */
void dh_est_cordic_rot(int64_t x, int64_t y, uint32_t angle, int64_t *xo, int64_t *yo) {
  int64_t t = (int64_t)(angle & ANGLE_MASK);
  int q = (int)(((t + (1 << 21)) >> 22) & 3);
  int64_t z = swrap(t - (int64_t)q * (1 << 22));
  int64_t px = x;
  int64_t py = y;
  int i;
  switch (q) {
    case 1:
      px = -y;
      py = x;
      break;
    case 2:
      px = -x;
      py = -y;
      break;
    case 3:
      px = y;
      py = -x;
      break;
    default:
      break;
  }
  for (i = 0; i < DH_EST_CORDIC_ITER; i++) {
    int64_t nx;
    int64_t ny;
    if (z >= 0) {
      nx = px - asr(py, i);
      ny = py + asr(px, i);
      z -= atan_table[i];
    } else {
      nx = px + asr(py, i);
      ny = py - asr(px, i);
      z += atan_table[i];
    }
    px = nx;
    py = ny;
  }
  *xo = px;
  *yo = py;
}

uint32_t dh_est_cordic_vec(int64_t x, int64_t y) {
  int64_t z = 0;
  int i;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 1 << 23;
  }
  for (i = 0; i < DH_EST_CORDIC_ITER; i++) {
    int64_t nx;
    int64_t ny;
    if (y < 0) {
      nx = x - asr(y, i);
      ny = y + asr(x, i);
      z -= atan_table[i];
    } else {
      nx = x + asr(y, i);
      ny = y - asr(x, i);
      z += atan_table[i];
    }
    x = nx;
    y = ny;
  }
  return wrap(z);
}

/* 802.11 P matrix, built from its 4 x 4 block */
int dh_est_p_sign(int stream, int symbol) {
  static const int p4[4][4] = {{1, -1, 1, 1}, {1, 1, -1, 1}, {1, 1, 1, -1}, {-1, 1, 1, 1}};
  int v = p4[stream % 4][symbol % 4];
  if (stream >= 4 && symbol >= 4) {
    v = -v;
  }
  return v;
}

/* Pilot polarity from the x^7 + x^4 + 1 scrambler, all ones at the start, 1 read as -1 */
int dh_est_polarity_sign(int index) {
  static int table[DH_EST_POLARITY_LEN];
  static int ready;
  if (!ready) {
    int state = 0x7F;
    int i;
    for (i = 0; i < DH_EST_POLARITY_LEN; i++) {
      int out = ((state >> 6) ^ (state >> 3)) & 1;
      state = ((state << 1) | out) & 0x7F;
      table[i] = out ? -1 : 1;
    }
    ready = 1;
  }
  return table[((index % DH_EST_POLARITY_LEN) + DH_EST_POLARITY_LEN) % DH_EST_POLARITY_LEN];
}

void dh_est_recip(int64_t d, int64_t *r, int *e) {
  int lg = bit_length((uint64_t)d) - 1;
  *e = 10 - lg;
  *r = ((int64_t)1 << 27) / (d << *e);
}

int dh_est_rotate_tone(const dh_est_cplx_t y[DH_N_ANT], int tone, uint32_t phase, uint32_t slope, int kbar,
                       dh_est_cplx_t out[DH_N_ANT]) {
  uint32_t theta = wrap((int64_t)phase + (int64_t)slope * (int64_t)(tone - kbar));
  int64_t c;
  int64_t s;
  int saturated = 0;
  int r;
  dh_est_cordic_rot(DH_EST_CORDIC_X0, 0, wrap(-(int64_t)theta), &c, &s);
  for (r = 0; r < N_ANT; r++) {
    int64_t re = y[r].re * c - y[r].im * s;
    int64_t im = y[r].re * s + y[r].im * c;
    out[r].re = sat_flag(rnd(re, 15), 16, &saturated);
    out[r].im = sat_flag(rnd(im, 15), 16, &saturated);
  }
  return saturated;
}

/* Growable queues */
typedef struct {
  void *items;
  size_t size;
  size_t head;
  size_t count;
  size_t capacity;
} queue_t;

static void queue_push(queue_t *q, const void *item) {
  if (q->head + q->count == q->capacity) {
    if (q->head > 0) {
      memmove(q->items, (char *)q->items + q->head * q->size, q->count * q->size);
      q->head = 0;
    }
    if (q->count == q->capacity) {
      q->capacity = q->capacity ? 2 * q->capacity : 1024;
      q->items = realloc(q->items, q->capacity * q->size);
      if (!q->items) {
        fprintf(stderr, "ERROR: estimator model out of memory\n");
        exit(1);
      }
    }
  }
  memcpy((char *)q->items + (q->head + q->count) * q->size, item, q->size);
  q->count++;
}

static void *queue_front(queue_t *q) { return q->count ? (char *)q->items + q->head * q->size : NULL; }

static void queue_pop(queue_t *q) {
  if (q->count) {
    q->head++;
    q->count--;
    if (!q->count) {
      q->head = 0;
    }
  }
}

static void queue_clear(queue_t *q, size_t size) {
  q->size = size;
  q->head = 0;
  q->count = 0;
}

/* Configuration snapshot */
typedef struct {
  uint32_t ctrl;
  int taps[4];
  int noise_var;
  uint32_t pilot_signs;
  int polarity_offset;
  uint32_t stream_signs;
  int phase_shift;
  int slope_shift;
} cfg_t;

/* Packet states at the input */
enum { PKT_NONE, PKT_TRAINING, PKT_DATA, PKT_BAD };
/* What the symbol in progress is */
enum { SYM_TRAIN, SYM_DATA, SYM_DROP };

typedef struct {
  int busy;
  int ended;
  int set_queued; /* the packet's set has been queued */
  int pass_ended; /* the channel pass has formed the packet's pilot constants */
  int released;   /* the set's vectors may leave */
  int pending_y;  /* m_y beats queued and not yet accepted */
  int order;      /* opening order, to tell the older context */
  int packet;     /* set number, once queued */
  int tag;
  int number;     /* next data symbol number n */
  cfg_t cfg;
  uint32_t phi;
  uint32_t delta;
  uint32_t rphi;
  uint32_t rdelta;
} ctx_t;

/* Counter indices */
enum { CNT_SETS, CNT_SYMBOLS, CNT_DROPPED, CNT_BAD, CNT_TIMEOUTS, CNT_NO_TRAINED, CNT_SATURATION,
       CNT_NO_PILOT, CNT_COUNT };

static struct {
  /* Registers */
  uint32_t ctrl;
  uint32_t taps;
  uint32_t noise_var;
  uint32_t pilot_signs;
  uint32_t polarity_offset;
  uint32_t stream_signs;
  uint32_t loop_gain;
  uint32_t commit_timeout;
  uint32_t tmap_index;
  uint32_t status;
  uint32_t status_now;
  uint32_t irq_enable;
  uint32_t counter[CNT_COUNT];
  uint32_t last_noise;
  uint32_t last_phase;
  uint32_t last_slope;
  uint8_t tmap[N_TONES];

  /* Symbol in progress */
  int in_symbol;
  int sym_kind;
  int sym_malformed;
  int sym_next_tone;
  int sym_train_index;
  int sym_ctx;
  int close_pending;
  dh_est_cplx_t sym_samples[N_TONES][N_ANT];

  /* Packet at the input */
  int pkt_state;
  int pkt_ctx;
  int pkt_trained;
  int next_ctx;
  int opened;
  int64_t noise_sum;
  int64_t noise_count;
  int32_t train[N_LTF][N_TONES][N_ANT][2];

  ctx_t ctx[DH_EST_N_CTX];

  /* Commit window of the set whose TLAST was accepted last */
  int window_active;
  int window_ctx;
  uint32_t window_count;
  uint32_t window_limit;

  /* Outputs */
  queue_t chan;
  queue_t y;
  dh_est_packet_info_t *packets;
  int n_packets;
  int packets_capacity;
  dh_est_symbol_info_t *symbols;
  int n_symbols;
  int symbols_capacity;
} m;

/* STATUS bits set at the current edge survive a write of one at that edge */
static void event(uint32_t status_bit, int counter) {
  m.status |= status_bit;
  m.status_now |= status_bit;
  if (counter >= 0) {
    m.counter[counter]++;
  }
}

void dh_est_model_reset(void) {
  free(m.chan.items);
  free(m.y.items);
  free(m.packets);
  free(m.symbols);
  memset(&m, 0, sizeof(m));
  queue_clear(&m.chan, sizeof(dh_est_chan_beat_t));
  queue_clear(&m.y, sizeof(dh_est_y_beat_t));
  m.ctrl = 0x1D;
  m.taps = 0x01020304;
  m.noise_var = 0x100;
  m.polarity_offset = 4;
  m.stream_signs = N_ANT == 2 ? 0x00 : (N_ANT == 4 ? 0x08 : 0x88);
  m.loop_gain = 0x0202;
  m.commit_timeout = 256;
}

/* Tone map */
static int tmap_kind(int k) { return m.tmap[k] & 3; }
static int tmap_train(int k) {
  int t = (m.tmap[k] >> 2) & 3;
  return t == DH_EST_TRAIN_PLUS ? 1 : (t == DH_EST_TRAIN_MINUS ? -1 : 0);
}
static int tmap_noise(int k) { return (m.tmap[k] >> 4) & 1; }

static int count_kind(int kind) {
  int k;
  int n = 0;
  for (k = 0; k < N_TONES; k++) {
    n += tmap_kind(k) == kind;
  }
  return n;
}

/* A context is freed when its packet has ended, its channel pass has ended, its set has been released and
   its last m_y beat has been accepted */
static void ctx_try_free(int c) {
  ctx_t *x = &m.ctx[c];
  if (x->busy && x->ended && x->pass_ended && x->released && x->pending_y == 0) {
    x->busy = 0;
  }
}

static void ctx_drop(int c) { memset(&m.ctx[c], 0, sizeof(ctx_t)); }

static void snapshot(cfg_t *cfg) {
  cfg->ctrl = m.ctrl;
  cfg->taps[0] = m.taps & 0xFF;
  cfg->taps[1] = (m.taps >> 8) & 0xFF;
  cfg->taps[2] = (m.taps >> 16) & 0xFF;
  cfg->taps[3] = (m.taps >> 24) & 0xFF;
  cfg->noise_var = (int)m.noise_var;
  cfg->pilot_signs = m.pilot_signs;
  cfg->polarity_offset = (int)m.polarity_offset;
  cfg->stream_signs = m.stream_signs;
  cfg->phase_shift = (int)(m.loop_gain & 0x1F);
  cfg->slope_shift = (int)((m.loop_gain >> 8) & 0x1F);
}

/* The open packet ends. One still in training is discarded with its context. */
static void end_packet(void) {
  if (m.pkt_state == PKT_TRAINING) {
    ctx_drop(m.pkt_ctx);
  } else if (m.pkt_state == PKT_DATA) {
    m.ctx[m.pkt_ctx].ended = 1;
    ctx_try_free(m.pkt_ctx);
  }
  m.pkt_state = m.pkt_state == PKT_BAD ? PKT_BAD : PKT_NONE;
}

/* Channel pass of a packet whose training is complete */
static void channel_pass(int c) {
  static int64_t ls[N_TONES][N_ANT][N_ANT][2];
  static dh_est_cplx_t h[N_TONES][N_ANT][N_ANT];
  ctx_t *x = &m.ctx[c];
  const cfg_t *cfg = &x->cfg;
  dh_est_packet_info_t info;
  int taps[4] = {1, 0, 0, 0};
  int k;
  int r;
  int s;
  int n;
  int last_data = -1;
  int nvar;

  memset(&info, 0, sizeof(info));
  info.ctx = c;
  info.tag = x->tag;
  if (cfg->ctrl & DH_EST_CTRL_SMOOTH) {
    memcpy(taps, cfg->taps, sizeof(taps));
  }

  /* LS sums */
  for (k = 0; k < N_TONES; k++) {
    int l = tmap_train(k);
    if (!l) {
      continue;
    }
    for (r = 0; r < N_ANT; r++) {
      for (s = 0; s < N_ANT; s++) {
        int64_t re = 0;
        int64_t im = 0;
        for (n = 0; n < N_LTF; n++) {
          re += dh_est_p_sign(s, n) * (int64_t)m.train[n][k][r][0];
          im += dh_est_p_sign(s, n) * (int64_t)m.train[n][k][r][1];
        }
        ls[k][r][s][0] = l * re;
        ls[k][r][s][1] = l * im;
      }
    }
  }

  /* Noise variance */
  info.noise_sum = m.noise_sum;
  info.noise_count = m.noise_count;
  if ((cfg->ctrl & DH_EST_CTRL_NOISE_REG) || m.noise_count == 0) {
    nvar = cfg->noise_var;
  } else {
    int64_t h_round = m.noise_count * N_ANT * 512;
    int shift = 10 + DH_EST_LTF_SHIFT;
    int64_t q = ((m.noise_sum + h_round) >> shift) / m.noise_count;
    if (q < 65536) {
      nvar = (int)q;
    } else {
      nvar = 65535;
      event(DH_EST_ST_SATURATION, CNT_SATURATION);
    }
  }
  info.nvar = nvar;
  m.last_noise = (uint32_t)nvar;

  /* Smoothing and normalization of data and pilot tones */
  for (k = 0; k < N_TONES; k++) {
    int kind = tmap_kind(k);
    int64_t d = 0;
    int j;
    if (kind != DH_EST_KIND_DATA && kind != DH_EST_KIND_PILOT) {
      continue;
    }
    for (j = -3; j <= 3; j++) {
      int t = k + j;
      if (t >= 0 && t < N_TONES && tmap_train(t)) {
        d += taps[j < 0 ? -j : j];
      }
    }
    if (d == 0) {
      memset(h[k], 0, sizeof(h[k]));
      if (kind == DH_EST_KIND_DATA) {
        event(DH_EST_ST_NO_TRAINED, CNT_NO_TRAINED);
      }
    } else {
      int64_t recip;
      int e;
      int saturated = 0;
      dh_est_recip(d, &recip, &e);
      for (r = 0; r < N_ANT; r++) {
        for (s = 0; s < N_ANT; s++) {
          int64_t nre = 0;
          int64_t nim = 0;
          for (j = -3; j <= 3; j++) {
            int t = k + j;
            if (t >= 0 && t < N_TONES && tmap_train(t)) {
              int u = taps[j < 0 ? -j : j];
              nre += u * ls[t][r][s][0];
              nim += u * ls[t][r][s][1];
            }
          }
          h[k][r][s].re = sat_flag(rnd(nre * recip, 27 + DH_EST_LTF_SHIFT - e), 16, &saturated);
          h[k][r][s].im = sat_flag(rnd(nim * recip, 27 + DH_EST_LTF_SHIFT - e), 16, &saturated);
        }
      }
      if (saturated) {
        event(DH_EST_ST_SATURATION, CNT_SATURATION);
      }
    }
    if (kind == DH_EST_KIND_DATA) {
      last_data = k;
    }
  }

  /* m_chan beats */
  for (k = 0; k < N_TONES; k++) {
    if (tmap_kind(k) != DH_EST_KIND_DATA) {
      continue;
    }
    for (s = 0; s < N_ANT; s++) {
      dh_est_chan_beat_t beat;
      memset(&beat, 0, sizeof(beat));
      for (r = 0; r < N_ANT; r++) {
        beat.h[r] = h[k][r][s];
      }
      beat.tone = k;
      beat.col = s;
      beat.nvar = nvar;
      beat.last = k == last_data && s == N_ANT - 1;
      beat.packet = m.n_packets;
      queue_push(&m.chan, &beat);
    }
  }

  /* Pilot references and constants */
  {
    int64_t sum_k = 0;
    for (k = 0; k < N_TONES; k++) {
      if (tmap_kind(k) != DH_EST_KIND_PILOT) {
        continue;
      }
      if (info.n_pilots < DH_EST_MAX_PILOTS) {
        int m_index = info.n_pilots++;
        info.pilot_tone[m_index] = k;
        sum_k += k;
        for (r = 0; r < N_ANT; r++) {
          int64_t gre = 0;
          int64_t gim = 0;
          for (s = 0; s < N_ANT; s++) {
            int w = ((cfg->stream_signs >> s) & 1) ? -1 : 1;
            gre += w * h[k][r][s].re;
            gim += w * h[k][r][s].im;
          }
          info.gref[m_index][r].re = gre;
          info.gref[m_index][r].im = gim;
        }
      }
    }
    if (info.n_pilots > 0) {
      int p;
      info.kbar = (int)((sum_k + info.n_pilots / 2) / info.n_pilots);
      for (p = 0; p < info.n_pilots; p++) {
        int64_t dk = info.pilot_tone[p] - info.kbar;
        info.q += dk * dk;
      }
    }
    info.q_zero = info.q == 0;
    if (info.q > 0) {
      info.q_bits = bit_length((uint64_t)info.q);
      info.inv_q = ((int64_t)1 << (info.q_bits + 17)) / info.q;
    }
  }

  /* The model forms the pilot constants at once, so the channel pass ends here but for its set's TLAST beat,
     which the release waits for. The design forms them about 50 + N_P cycles after the pass's last tone,
     which can come after the release, so it never frees a context before the model does. */
  x->packet = m.n_packets;
  x->set_queued = 1;
  x->pass_ended = 1;
  if (m.n_packets == m.packets_capacity) {
    m.packets_capacity = m.packets_capacity ? 2 * m.packets_capacity : 64;
    m.packets = realloc(m.packets, (size_t)m.packets_capacity * sizeof(*m.packets));
  }
  m.packets[m.n_packets++] = info;

  /* A set with no data tone counts as sent and releases its packet when its pass ends */
  if (last_data < 0) {
    event(DH_EST_ST_SET_SENT, CNT_SETS);
    x->released = 1;
    ctx_try_free(c);
  }
}

/* Pilot pass and data pass of one data symbol */
static void data_pass(int c, int number) {
  ctx_t *x = &m.ctx[c];
  const cfg_t *cfg = &x->cfg;
  const dh_est_packet_info_t *info = &m.packets[x->packet];
  int slope_on = (cfg->ctrl & DH_EST_CTRL_SLOPE) != 0;
  uint32_t phi_p = wrap((int64_t)x->phi + x->rphi);
  uint32_t delta_p = slope_on ? wrap((int64_t)x->delta + x->rdelta) : 0;
  dh_est_cplx_t cm[DH_EST_MAX_PILOTS];
  dh_est_cplx_t am[DH_EST_MAX_PILOTS];
  int64_t big = 0;
  int64_t a_re = 0;
  int64_t a_im = 0;
  int64_t e0 = 0;
  int64_t e1 = 0;
  int no_pilot;
  int p;
  int r;
  int k;
  int sh;
  int last_data = -1;
  dh_est_symbol_info_t sinfo;

  /* Pilot correlations */
  for (p = 0; p < info->n_pilots; p++) {
    int tone = info->pilot_tone[p];
    int64_t re = 0;
    int64_t im = 0;
    for (r = 0; r < N_ANT; r++) {
      const dh_est_cplx_t *g = &info->gref[p][r];
      const dh_est_cplx_t *y = &m.sym_samples[tone][r];
      re += g->re * y->re + g->im * y->im;
      im += g->re * y->im - g->im * y->re;
    }
    cm[p].re = re;
    cm[p].im = im;
    if (llabs(re) > big) {
      big = llabs(re);
    }
    if (llabs(im) > big) {
      big = llabs(im);
    }
  }
  sh = bit_length((uint64_t)big) - 22;
  if (sh < 0) {
    sh = 0;
  }

  /* Pilots turned back by the prediction */
  for (p = 0; p < info->n_pilots; p++) {
    int polarity = 1;
    int psi;
    int index = p;
    uint32_t beta;
    int64_t x0;
    int64_t y0;
    if (cfg->ctrl & DH_EST_CTRL_POLARITY) {
      polarity = dh_est_polarity_sign(number + cfg->polarity_offset);
    }
    if (cfg->ctrl & DH_EST_CTRL_PILOT_ROTATE) {
      index = (p + number) % info->n_pilots;
    }
    psi = ((cfg->pilot_signs >> index) & 1) ? -1 : 1;
    x0 = polarity * psi * asr(cm[p].re, sh);
    y0 = polarity * psi * asr(cm[p].im, sh);
    beta = wrap((int64_t)phi_p + (int64_t)delta_p * (int64_t)(info->pilot_tone[p] - info->kbar));
    dh_est_cordic_rot(x0, y0, wrap(-(int64_t)beta), &am[p].re, &am[p].im);
    a_re += am[p].re;
    a_im += am[p].im;
  }

  /* Residual phase and slope */
  no_pilot = info->n_pilots == 0 || (a_re == 0 && a_im == 0);
  if (no_pilot) {
    event(DH_EST_ST_NO_PILOT, CNT_NO_PILOT);
  } else {
    int64_t t_sum = 0;
    e0 = dh_est_cordic_vec(a_re, a_im);
    for (p = 0; p < info->n_pilots; p++) {
      int64_t theta = 0;
      if (am[p].re != 0 || am[p].im != 0) {
        theta = swrap((int64_t)dh_est_cordic_vec(am[p].re, am[p].im) - e0);
      }
      t_sum += (int64_t)(info->pilot_tone[p] - info->kbar) * theta;
    }
    if (slope_on && !info->q_zero) {
      int dummy = 0;
      e1 = sat_flag(rnd(t_sum * info->inv_q, info->q_bits + 17), 24, &dummy);
    }
  }

  /* Correction and rates */
  x->phi = wrap((int64_t)phi_p + e0);
  x->delta = slope_on ? wrap((int64_t)delta_p + e1) : 0;
  x->rphi = wrap((int64_t)x->rphi + asr(swrap(e0), cfg->phase_shift));
  x->rdelta = slope_on ? wrap((int64_t)x->rdelta + asr(e1, cfg->slope_shift)) : 0;
  m.last_phase = x->phi;
  m.last_slope = x->delta;

  /* Rotated data tones */
  for (k = 0; k < N_TONES; k++) {
    if (tmap_kind(k) == DH_EST_KIND_DATA) {
      last_data = k;
    }
  }
  for (k = 0; k <= last_data; k++) {
    dh_est_y_beat_t beat;
    if (tmap_kind(k) != DH_EST_KIND_DATA) {
      continue;
    }
    memset(&beat, 0, sizeof(beat));
    if (dh_est_rotate_tone(m.sym_samples[k], k, x->phi, x->delta, info->kbar, beat.y)) {
      event(DH_EST_ST_SATURATION, CNT_SATURATION);
    }
    beat.tone = k;
    beat.tag = x->tag;
    beat.last = k == last_data;
    beat.packet = x->packet;
    beat.symbol = m.n_symbols;
    queue_push(&m.y, &beat);
    x->pending_y++;
  }

  sinfo.packet = x->packet;
  sinfo.number = number;
  sinfo.phase = x->phi;
  sinfo.slope = x->delta;
  sinfo.no_pilot = no_pilot;
  if (m.n_symbols == m.symbols_capacity) {
    m.symbols_capacity = m.symbols_capacity ? 2 * m.symbols_capacity : 256;
    m.symbols = realloc(m.symbols, (size_t)m.symbols_capacity * sizeof(*m.symbols));
  }
  m.symbols[m.n_symbols++] = sinfo;
}

/* First beat of a symbol: its outcome by the symbol and packet table */
static int start_symbol(uint32_t tuser) {
  int first = (tuser & DH_EST_FFT_FIRST) != 0;
  int train = (tuser & DH_EST_FFT_TRAIN) != 0;
  int flags = 0;
  m.in_symbol = 1;
  m.sym_malformed = 0;
  m.sym_next_tone = 0;
  m.sym_kind = SYM_DROP;
  if (first && train) {
    int c = m.next_ctx;
    end_packet();
    flags |= DH_EST_BEAT_OPENS;
    if (m.ctx[c].busy) {
      flags |= DH_EST_BEAT_CTX_HELD;
    }
    memset(&m.ctx[c], 0, sizeof(ctx_t));
    m.ctx[c].busy = 1;
    m.ctx[c].order = ++m.opened;
    m.ctx[c].tag = (int)((tuser >> DH_EST_FFT_TAG_SHIFT) & 0xFFFF);
    snapshot(&m.ctx[c].cfg);
    m.next_ctx = c ^ 1;
    m.pkt_state = PKT_TRAINING;
    m.pkt_ctx = c;
    m.pkt_trained = 0;
    m.noise_sum = 0;
    m.noise_count = 0;
    m.sym_kind = SYM_TRAIN;
  } else if (first) {
    end_packet();
    event(DH_EST_ST_BAD_PACKET, CNT_BAD);
    m.pkt_state = PKT_BAD;
  } else if (train) {
    if (m.pkt_state == PKT_TRAINING) {
      m.sym_kind = SYM_TRAIN;
    } else if (m.pkt_state == PKT_DATA) {
      event(DH_EST_ST_BAD_PACKET, CNT_BAD);
      m.ctx[m.pkt_ctx].ended = 1;
      ctx_try_free(m.pkt_ctx);
      m.pkt_state = PKT_BAD;
    } else if (m.pkt_state == PKT_NONE) {
      event(DH_EST_ST_NO_PACKET, -1);
    }
  } else {
    if (m.pkt_state == PKT_DATA) {
      m.sym_kind = SYM_DATA;
      m.sym_ctx = m.pkt_ctx;
      m.sym_train_index = m.ctx[m.pkt_ctx].number++;
    } else if (m.pkt_state == PKT_TRAINING) {
      event(DH_EST_ST_BAD_PACKET, CNT_BAD);
      ctx_drop(m.pkt_ctx);
      m.pkt_state = PKT_BAD;
    } else if (m.pkt_state == PKT_NONE) {
      event(DH_EST_ST_NO_PACKET, -1);
    }
  }
  if (m.sym_kind == SYM_DROP) {
    flags |= DH_EST_BEAT_DROPPED;
  }
  return flags;
}

/* TLAST beat of a symbol */
static void end_symbol(void) {
  m.in_symbol = 0;
  if (m.sym_malformed || m.sym_kind == SYM_DROP) {
    m.counter[CNT_DROPPED]++;
    if (m.sym_malformed && m.sym_kind == SYM_TRAIN && m.pkt_state == PKT_TRAINING) {
      event(DH_EST_ST_BAD_PACKET, CNT_BAD);
      ctx_drop(m.pkt_ctx);
      m.pkt_state = PKT_BAD;
    }
  } else if (m.sym_kind == SYM_TRAIN) {
    int k;
    int r;
    int n = m.pkt_trained++;
    for (k = 0; k < N_TONES; k++) {
      for (r = 0; r < N_ANT; r++) {
        m.train[n][k][r][0] = (int32_t)m.sym_samples[k][r].re;
        m.train[n][k][r][1] = (int32_t)m.sym_samples[k][r].im;
        if (tmap_noise(k)) {
          m.noise_sum += m.sym_samples[k][r].re * m.sym_samples[k][r].re +
                         m.sym_samples[k][r].im * m.sym_samples[k][r].im;
        }
      }
      if (tmap_noise(k)) {
        m.noise_count++;
      }
    }
    if (m.pkt_trained == N_LTF) {
      channel_pass(m.pkt_ctx);
      m.pkt_state = PKT_DATA;
    }
  } else {
    data_pass(m.sym_ctx, m.sym_train_index);
  }
  if (m.close_pending) {
    m.close_pending = 0;
    end_packet();
  }
}

int dh_est_model_fft_beat(const dh_est_cplx_t samples[DH_N_ANT], uint32_t tuser, int tlast) {
  int flags = 0;
  int tone = (int)(tuser & DH_EST_FFT_TONE_MASK);
  if (!m.in_symbol) {
    flags = start_symbol(tuser);
  } else if (m.sym_kind == SYM_DROP) {
    flags = DH_EST_BEAT_DROPPED;
  }
  if (!m.sym_malformed) {
    if (tone != m.sym_next_tone) {
      m.sym_malformed = 1;
      event(DH_EST_ST_TONE_ORDER, -1);
    } else if ((tlast != 0) != (tone == N_TONES - 1)) {
      m.sym_malformed = 1;
      event(DH_EST_ST_TLAST, -1);
    } else {
      memcpy(m.sym_samples[tone], samples, sizeof(m.sym_samples[tone]));
      m.sym_next_tone++;
    }
  }
  if (tlast) {
    end_symbol();
  }
  return flags;
}

/* Commit window, one edge */
void dh_est_model_clock(int commit) {
  m.status_now = 0;
  if (!m.window_active) {
    return;
  }
  m.window_count++;
  if (commit || m.window_count >= m.window_limit) {
    ctx_t *x = &m.ctx[m.window_ctx];
    if (!commit) {
      event(DH_EST_ST_COMMIT_TIMEOUT, CNT_TIMEOUTS);
    }
    m.window_active = 0;
    x->released = 1;
    ctx_try_free(m.window_ctx);
  }
}

int dh_est_model_chan_pending(void) { return (int)m.chan.count; }

int dh_est_model_chan_peek(dh_est_chan_beat_t *beat) {
  dh_est_chan_beat_t *front = queue_front(&m.chan);
  if (!front) {
    return 0;
  }
  *beat = *front;
  return 1;
}

static int ctx_of_packet(int packet) {
  int c;
  for (c = 0; c < DH_EST_N_CTX; c++) {
    if (m.ctx[c].busy && m.ctx[c].set_queued && m.ctx[c].packet == packet) {
      return c;
    }
  }
  return -1;
}

int dh_est_model_chan_pop(dh_est_chan_beat_t *beat) {
  if (!dh_est_model_chan_peek(beat)) {
    return 0;
  }
  queue_pop(&m.chan);
  if (beat->last) {
    int c = ctx_of_packet(beat->packet);
    event(DH_EST_ST_SET_SENT, CNT_SETS);
    if (c >= 0) {
      m.window_active = 1;
      m.window_ctx = c;
      m.window_count = 0;
      m.window_limit = m.commit_timeout;
    }
  }
  return 1;
}

int dh_est_model_chan_tlast_allowed(void) {
  dh_est_chan_beat_t *front = queue_front(&m.chan);
  int own;
  int c;
  if (!front || !front->last) {
    return 1;
  }
  own = ctx_of_packet(front->packet);
  for (c = 0; c < DH_EST_N_CTX; c++) {
    if (c != own && m.ctx[c].busy && (own < 0 || m.ctx[c].order < m.ctx[own].order)) {
      return 0;
    }
  }
  return 1;
}

int dh_est_model_y_pending(void) { return (int)m.y.count; }

int dh_est_model_y_peek(dh_est_y_beat_t *beat) {
  dh_est_y_beat_t *front = queue_front(&m.y);
  if (!front) {
    return 0;
  }
  *beat = *front;
  return 1;
}

int dh_est_model_y_released(void) {
  dh_est_y_beat_t *front = queue_front(&m.y);
  int c;
  if (!front) {
    return 0;
  }
  c = ctx_of_packet(front->packet);
  return c >= 0 && m.ctx[c].released;
}

int dh_est_model_y_pop(dh_est_y_beat_t *beat) {
  int c;
  if (!dh_est_model_y_peek(beat)) {
    return 0;
  }
  queue_pop(&m.y);
  c = ctx_of_packet(beat->packet);
  if (beat->last) {
    m.counter[CNT_SYMBOLS]++;
  }
  if (c >= 0) {
    m.ctx[c].pending_y--;
    ctx_try_free(c);
  }
  return 1;
}

int dh_est_model_busy(void) {
  int c;
  for (c = 0; c < DH_EST_N_CTX; c++) {
    if (m.ctx[c].busy) {
      return 1;
    }
  }
  return m.in_symbol;
}

int dh_est_model_in_symbol(void) { return m.in_symbol; }

int dh_est_model_next_ctx_busy(void) { return m.ctx[m.next_ctx].busy; }

int dh_est_model_packets(void) { return m.n_packets; }

const dh_est_packet_info_t *dh_est_model_packet_info(int index) {
  return index >= 0 && index < m.n_packets ? &m.packets[index] : NULL;
}

int dh_est_model_symbols(void) { return m.n_symbols; }

const dh_est_symbol_info_t *dh_est_model_symbol_info(int index) {
  return index >= 0 && index < m.n_symbols ? &m.symbols[index] : NULL;
}

/* Registers */
static uint32_t read_register(uint32_t addr, int *error) {
  *error = 0;
  switch (addr) {
    case DH_EST_REG_ID:
      return 0x44484531u;
    case DH_EST_REG_VERSION:
      return 1;
    case DH_EST_REG_BUILD:
      return (uint32_t)N_ANT | ((uint32_t)DH_EST_N_SLOTS << 8) | ((uint32_t)N_TONES << 16);
    case DH_EST_REG_CTRL:
      return m.ctrl;
    case DH_EST_REG_CMD:
      return 0;
    case DH_EST_REG_TAPS:
      return m.taps;
    case DH_EST_REG_NOISE_VAR:
      return m.noise_var;
    case DH_EST_REG_PILOT_SIGNS:
      return m.pilot_signs;
    case DH_EST_REG_PILOT_CFG:
      return m.polarity_offset | (m.stream_signs << 16);
    case DH_EST_REG_LOOP_GAIN:
      return m.loop_gain;
    case DH_EST_REG_COMMIT_TIMEOUT:
      return m.commit_timeout;
    case DH_EST_REG_TMAP_INDEX:
      return m.tmap_index;
    case DH_EST_REG_TMAP_DATA:
      return m.tmap[m.tmap_index];
    case DH_EST_REG_TMAP_COUNT:
      return (uint32_t)count_kind(DH_EST_KIND_DATA) | ((uint32_t)count_kind(DH_EST_KIND_PILOT) << 16);
    case DH_EST_REG_STATUS:
      return m.status;
    case DH_EST_REG_IRQ_ENABLE:
      return m.irq_enable;
    case DH_EST_REG_SETS:
      return m.counter[CNT_SETS];
    case DH_EST_REG_SYMBOLS:
      return m.counter[CNT_SYMBOLS];
    case DH_EST_REG_DROPPED:
      return m.counter[CNT_DROPPED];
    case DH_EST_REG_BAD_PACKETS:
      return m.counter[CNT_BAD];
    case DH_EST_REG_TIMEOUTS:
      return m.counter[CNT_TIMEOUTS];
    case DH_EST_REG_NO_TRAINED:
      return m.counter[CNT_NO_TRAINED];
    case DH_EST_REG_SATURATION:
      return m.counter[CNT_SATURATION];
    case DH_EST_REG_NO_PILOT:
      return m.counter[CNT_NO_PILOT];
    case DH_EST_REG_LAST_NOISE:
      return m.last_noise;
    case DH_EST_REG_LAST_PHASE:
      return m.last_phase;
    case DH_EST_REG_LAST_SLOPE:
      return m.last_slope;
    default:
      *error = 1;
      return 0;
  }
}

static int write_register(uint32_t addr, uint32_t data) {
  switch (addr) {
    case DH_EST_REG_CTRL:
      m.ctrl = data & 0x1F;
      return 0;
    case DH_EST_REG_CMD:
      if (data & 1) {
        if (m.in_symbol) {
          m.close_pending = 1;
        } else {
          end_packet();
        }
      }
      return 0;
    case DH_EST_REG_TAPS:
      if (data == 0) {
        return 1;
      }
      m.taps = data;
      return 0;
    case DH_EST_REG_NOISE_VAR:
      m.noise_var = data & 0xFFFF;
      return 0;
    case DH_EST_REG_PILOT_SIGNS:
      m.pilot_signs = data & 0xFFFF;
      return 0;
    case DH_EST_REG_PILOT_CFG:
      if ((data & 0x7F) == 127) {
        return 1;
      }
      m.polarity_offset = data & 0x7F;
      m.stream_signs = (data >> 16) & ((1u << N_ANT) - 1);
      return 0;
    case DH_EST_REG_LOOP_GAIN:
      if ((data & 0x1F) > DH_EST_GAIN_SHIFT_MAX || ((data >> 8) & 0x1F) > DH_EST_GAIN_SHIFT_MAX) {
        return 1;
      }
      m.loop_gain = data & 0x1F1F;
      return 0;
    case DH_EST_REG_COMMIT_TIMEOUT:
      if ((data & 0xFFFF) == 0) {
        return 1;
      }
      m.commit_timeout = data & 0xFFFF;
      return 0;
    case DH_EST_REG_TMAP_INDEX:
      if (data >= N_TONES) {
        return 1;
      }
      m.tmap_index = data;
      return 0;
    case DH_EST_REG_TMAP_DATA: {
      int kind = (int)(data & 3);
      int train = (int)((data >> 2) & 3);
      int pilots = count_kind(DH_EST_KIND_PILOT) - (tmap_kind((int)m.tmap_index) == DH_EST_KIND_PILOT) +
                   (kind == DH_EST_KIND_PILOT);
      if (kind == 3 || train == 3 || dh_est_model_busy() || pilots > DH_EST_MAX_PILOTS) {
        return 1;
      }
      m.tmap[m.tmap_index] = (uint8_t)(data & 0x1F);
      m.tmap_index = (m.tmap_index + 1) % N_TONES;
      return 0;
    }
    case DH_EST_REG_STATUS:
      m.status &= ~(data & DH_EST_STATUS_MASK & ~m.status_now);
      return 0;
    case DH_EST_REG_IRQ_ENABLE:
      m.irq_enable = data & DH_EST_STATUS_MASK;
      return 0;
    default:
      return 1;
  }
}

int dh_est_model_apb(int write, uint32_t addr, uint32_t wdata, uint32_t *rdata) {
  int error = 0;
  addr &= 0xFFF;
  *rdata = 0;
  if (write) {
    return write_register(addr, wdata);
  }
  *rdata = read_register(addr, &error);
  return error;
}

/* Self-test */
static int st_failures;

static void st_check(int verbose, const char *name, int64_t got, int64_t expected) {
  if (got != expected) {
    st_failures++;
    printf("ERROR: self-test %s: got %lld, expected %lld\n", name, (long long)got, (long long)expected);
  } else if (verbose > 1) {
    printf("self-test %s: %lld\n", name, (long long)got);
  }
}

static void st_check_within(const char *name, double got, double expected, double tolerance) {
  if (fabs(got - expected) > tolerance) {
    st_failures++;
    printf("ERROR: self-test %s: got %.3f, expected %.3f within %.3f\n", name, got, expected, tolerance);
  }
}

static double angle_error(double got, double expected) {
  double d = fmod(got - expected, (double)ANGLE_MOD);
  if (d > ANGLE_MOD / 2) {
    d -= ANGLE_MOD;
  }
  if (d < -ANGLE_MOD / 2) {
    d += ANGLE_MOD;
  }
  return d;
}

static void st_cordic(int verbose) {
  const double pi = 3.14159265358979323846;
  const double gain = 1.6467602581;
  int i;
  unsigned seed = 12345;
  (void)verbose;
  for (i = 0; i < 2000; i++) {
    int64_t x;
    int64_t y;
    uint32_t angle;
    int64_t xo;
    int64_t yo;
    double want;
    double a;
    char name[64];
    seed = seed * 1103515245u + 12345u;
    x = (int64_t)((seed >> 8) % 200001) - 100000;
    seed = seed * 1103515245u + 12345u;
    y = (int64_t)((seed >> 8) % 200001) - 100000;
    seed = seed * 1103515245u + 12345u;
    angle = (seed >> 4) & ANGLE_MASK;
    if (llabs(x) + llabs(y) < 5000) {
      continue;
    }
    want = atan2((double)y, (double)x) / (2 * pi) * ANGLE_MOD;
    /* Vectoring against atan2: 18 iterations leave about 20 units, and the flooring of the shifts adds
       a few sample LSBs of error across the vector */
    snprintf(name, sizeof(name), "vec %d", i);
    st_check_within(name, angle_error(dh_est_cordic_vec(x, y), want), 0.0,
                    32.0 + 6.0 * ANGLE_MOD / (2 * pi) / sqrt((double)x * x + (double)y * y));

    /* Rotation against the exact turn scaled by the CORDIC gain */
    a = angle * 2 * pi / ANGLE_MOD;
    dh_est_cordic_rot(x, y, angle, &xo, &yo);
    snprintf(name, sizeof(name), "rot.x %d", i);
    st_check_within(name, (double)xo, gain * (x * cos(a) - y * sin(a)), 16.0 + 4e-4 * (llabs(x) + llabs(y)));
    snprintf(name, sizeof(name), "rot.y %d", i);
    st_check_within(name, (double)yo, gain * (x * sin(a) + y * cos(a)), 16.0 + 4e-4 * (llabs(x) + llabs(y)));
  }

  /* Quadrant corners by hand */
  st_check_within("vec +x", angle_error(dh_est_cordic_vec(1000000, 0), 0), 0.0, 24.0);
  st_check_within("vec +y", angle_error(dh_est_cordic_vec(0, 1000000), 1 << 22), 0.0, 24.0);
  st_check_within("vec -x", angle_error(dh_est_cordic_vec(-1000000, 0), 1 << 23), 0.0, 24.0);
  st_check_within("vec -y", angle_error(dh_est_cordic_vec(0, -1000000), 3 << 22), 0.0, 24.0);
  {
    int64_t c;
    int64_t s;
    dh_est_cordic_rot(DH_EST_CORDIC_X0, 0, 0, &c, &s);
    st_check_within("unit cosine", (double)c, 32768.0, 8.0);
    st_check_within("unit sine", (double)s, 0.0, 8.0);
  }
}

static void st_polarity(int verbose) {
  static const int first[8] = {1, 1, 1, 1, -1, -1, -1, 1};
  /* POLARITY_TABLE of the package, bit i set for -1 */
  static const uint64_t table_hi = 0x7f1d8a5f542de72bull;
  static const uint64_t table_lo = 0x306d746440934f70ull;
  int i;
  for (i = 0; i < 8; i++) {
    char name[32];
    snprintf(name, sizeof(name), "polarity %d", i);
    st_check(verbose, name, dh_est_polarity_sign(i), first[i]);
  }
  for (i = 0; i < DH_EST_POLARITY_LEN; i++) {
    int bit = i < 64 ? (int)((table_lo >> i) & 1) : (int)((table_hi >> (i - 64)) & 1);
    char name[48];
    snprintf(name, sizeof(name), "polarity table bit %d", i);
    st_check(verbose, name, dh_est_polarity_sign(i), bit ? -1 : 1);
  }
}

static void st_p_matrix(int verbose) {
  int a;
  int b;
  int n;
  for (a = 0; a < N_ANT; a++) {
    for (b = 0; b < N_ANT; b++) {
      int dot = 0;
      char name[48];
      for (n = 0; n < N_LTF; n++) {
        dot += dh_est_p_sign(a, n) * dh_est_p_sign(b, n);
      }
      snprintf(name, sizeof(name), "P rows %d.%d", a, b);
      st_check(verbose, name, dot, a == b ? N_LTF : 0);
    }
  }
}

static void st_recip(int verbose) {
  int64_t d;
  for (d = 1; d <= 1785; d++) {
    int64_t r;
    int e;
    dh_est_recip(d, &r, &e);
    if (!((d << e) >= 1024 && (d << e) <= 2047 && r >= 65568 && r <= 131072 && r * (d << e) <= (1 << 27) &&
          (r + 1) * (d << e) > (1 << 27))) {
      st_check(verbose, "reciprocal range", d, -1);
    }
  }
}

/* Smoothing of a constant channel returns it, on every tap setting, edges and gaps included */
static void st_smoothing(int verbose) {
  static const uint32_t taps[3] = {0x01020304, 0x00000001, 0x05000309};
  int setting;
  for (setting = 0; setting < 3; setting++) {
    dh_est_cplx_t h[N_ANT][N_ANT];
    uint32_t rdata;
    int k;
    int n;
    int r;
    int s;
    int beats = 0;
    int wrong = 0;
    dh_est_model_reset();
    dh_est_model_apb(1, DH_EST_REG_TAPS, taps[setting], &rdata);
    for (r = 0; r < N_ANT; r++) {
      for (s = 0; s < N_ANT; s++) {
        h[r][s].re = (r * 37 + s * 11) * 97 - 3000;
        h[r][s].im = 2500 - (r * 13 + s * 29) * 71;
      }
    }
    /* Data everywhere but DC and the edges; training on all data tones but every fifth */
    dh_est_model_apb(1, DH_EST_REG_TMAP_INDEX, 0, &rdata);
    for (k = 0; k < N_TONES; k++) {
      int kind = (k < 2 || k > N_TONES - 3 || k == N_TONES / 2) ? DH_EST_KIND_NULL : DH_EST_KIND_DATA;
      int train = (kind == DH_EST_KIND_DATA && k % 5 != 0) ? (k % 3 ? DH_EST_TRAIN_PLUS : DH_EST_TRAIN_MINUS)
                                                          : DH_EST_TRAIN_NONE;
      if (k == 8 || k == N_TONES - 8) {
        kind = DH_EST_KIND_PILOT;
      }
      dh_est_model_apb(1, DH_EST_REG_TMAP_DATA, (uint32_t)DH_EST_TMAP_ENTRY(kind, train, 0), &rdata);
    }
    for (n = 0; n < N_LTF; n++) {
      for (k = 0; k < N_TONES; k++) {
        dh_est_cplx_t y[N_ANT];
        uint32_t tuser = (uint32_t)k | DH_EST_FFT_TRAIN | (n == 0 && k == 0 ? DH_EST_FFT_FIRST : 0);
        int l = tmap_train(k);
        for (r = 0; r < N_ANT; r++) {
          y[r].re = 0;
          y[r].im = 0;
          for (s = 0; s < N_ANT; s++) {
            y[r].re += l * dh_est_p_sign(s, n) * h[r][s].re;
            y[r].im += l * dh_est_p_sign(s, n) * h[r][s].im;
          }
        }
        dh_est_model_fft_beat(y, tuser, k == N_TONES - 1);
      }
    }
    while (dh_est_model_chan_pending()) {
      dh_est_chan_beat_t beat;
      dh_est_model_chan_pop(&beat);
      beats++;
      /* With c0 alone an untrained tone has no trained tone in its window */
      int covered = taps[setting] != 1 || tmap_train(beat.tone) != 0;
      for (r = 0; r < N_ANT; r++) {
        int64_t want_re = covered ? h[r][beat.col].re : 0;
        int64_t want_im = covered ? h[r][beat.col].im : 0;
        if (beat.h[r].re != want_re || beat.h[r].im != want_im) {
          if (!wrong && verbose) {
            printf("smoothing tone %d row %d column %d: got %lld %lld, expected %lld %lld\n", beat.tone, r,
                   beat.col, (long long)beat.h[r].re, (long long)beat.h[r].im, (long long)want_re, (long long)want_im);
          }
          wrong++;
        }
      }
    }
    st_check(verbose, "smoothing beats", beats, (N_TONES - 5 - 2) * N_ANT);
    st_check(verbose, "smoothing constant channel", wrong, 0);
  }
  dh_est_model_reset();
}

/* The loop follows a carrier ramp and a growing slope on a noise-free flat channel: the phase and slope
   of every symbol match the applied ones within a fraction of a degree */
static void st_phase_loop(int verbose) {
  const double pi = 3.14159265358979323846;
  const int pilots = 8;
  const int symbols = 60;
  const uint32_t signs = 0x0096;
  double units = ANGLE_MOD / 360.0;
  int pilot_tone[8];
  int kbar = 0;
  uint32_t rdata;
  int k;
  int n;
  int r;
  int p;
  int worst_phase = 0;
  int worst_slope = 0;
  dh_est_model_reset();
  for (p = 0; p < pilots; p++) {
    pilot_tone[p] = 4 + (int)((p + 0.5) * (N_TONES - 8) / pilots);
    if (pilot_tone[p] == N_TONES / 2) {
      pilot_tone[p]++;
    }
    kbar += pilot_tone[p];
  }
  kbar = (kbar + pilots / 2) / pilots;
  dh_est_model_apb(1, DH_EST_REG_PILOT_SIGNS, signs, &rdata);
  dh_est_model_apb(1, DH_EST_REG_TMAP_INDEX, 0, &rdata);
  for (k = 0; k < N_TONES; k++) {
    int kind = (k < 2 || k > N_TONES - 3 || k == N_TONES / 2) ? DH_EST_KIND_NULL : DH_EST_KIND_DATA;
    for (p = 0; p < pilots; p++) {
      if (k == pilot_tone[p]) {
        kind = DH_EST_KIND_PILOT;
      }
    }
    dh_est_model_apb(1, DH_EST_REG_TMAP_DATA,
                     (uint32_t)DH_EST_TMAP_ENTRY(kind, kind ? DH_EST_TRAIN_PLUS : DH_EST_TRAIN_NONE, 0), &rdata);
  }

  /* Training over H = 0.5 I */
  for (n = 0; n < N_LTF; n++) {
    for (k = 0; k < N_TONES; k++) {
      dh_est_cplx_t y[N_ANT];
      for (r = 0; r < N_ANT; r++) {
        y[r].re = tmap_train(k) * dh_est_p_sign(r, n) * 2048;
        y[r].im = 0;
      }
      dh_est_model_fft_beat(y, (uint32_t)k | DH_EST_FFT_TRAIN | (n == 0 && k == 0 ? DH_EST_FFT_FIRST : 0),
                            k == N_TONES - 1);
    }
  }

  /* Data symbols: pilots only, turned by theta_n + slope_n (k - kbar) */
  for (n = 0; n < symbols; n++) {
    double theta = (n + 1) * 10.0 * pi / 180.0;
    double slope = (n + 1) * 0.02 * pi / 180.0 * 1024.0 / N_TONES;
    int index = 0;
    for (k = 0; k < N_TONES; k++) {
      dh_est_cplx_t y[N_ANT];
      double value = 0.0;
      if (tmap_kind(k) == DH_EST_KIND_PILOT) {
        int c = dh_est_polarity_sign(n + 4);
        int psi = ((signs >> ((index + n) % pilots)) & 1) ? -1 : 1;
        value = c * psi * 2048.0;
        index++;
      }
      /* Stream r sends the pilot times w_r, and H = 0.5 I takes it to antenna r */
      for (r = 0; r < N_ANT; r++) {
        double a = theta + slope * (k - kbar);
        double w = ((m.stream_signs >> r) & 1) ? -1.0 : 1.0;
        y[r].re = (int64_t)lround(value * 0.5 * w * cos(a));
        y[r].im = (int64_t)lround(value * 0.5 * w * sin(a));
      }
      dh_est_model_fft_beat(y, (uint32_t)k, k == N_TONES - 1);
    }
  }

  for (n = 0; n < symbols && n < m.n_symbols; n++) {
    double theta = (n + 1) * 10.0 * units;
    double slope = (n + 1) * 0.02 * units * 1024.0 / N_TONES;
    int phase_error = (int)fabs(angle_error(m.symbols[n].phase, theta));
    int slope_error = (int)fabs(angle_error(m.symbols[n].slope, slope));
    if (phase_error > worst_phase) {
      worst_phase = phase_error;
    }
    if (slope_error > worst_slope) {
      worst_slope = slope_error;
    }
  }
  st_check(verbose, "loop symbols", m.n_symbols, symbols);
  st_check_within("loop phase error", worst_phase, 0.0, 0.5 * units);
  st_check_within("loop slope error", worst_slope, 0.0, 0.01 * units);
  if (verbose > 1) {
    printf("self-test loop: worst phase error %.4f degrees, worst slope error %.5f degrees a tone\n",
           worst_phase / units, worst_slope / units);
  }
  dh_est_model_reset();
}

/* Noise variance of a flat noise floor, and the pilot constants of the 802.11ax 996-tone pilots, by hand */
static void st_noise_and_pilots(int verbose) {
  static const int ax[8] = {24, 92, 158, 226, 266, 334, 400, 468};
  uint32_t rdata;
  int k;
  int n;
  int r;
  int p;
  const dh_est_packet_info_t *info;
  dh_est_model_reset();
  dh_est_model_apb(1, DH_EST_REG_TMAP_INDEX, 0, &rdata);
  for (k = 0; k < N_TONES; k++) {
    int kind = k % 4 == 0 ? DH_EST_KIND_NULL : DH_EST_KIND_DATA;
    if (N_TONES == 1024) {
      for (p = 0; p < 8; p++) {
        if (k == 512 - ax[p] || k == 512 + ax[p]) {
          kind = DH_EST_KIND_PILOT;
        }
      }
    }
    dh_est_model_apb(1, DH_EST_REG_TMAP_DATA,
                     (uint32_t)DH_EST_TMAP_ENTRY(kind, kind ? DH_EST_TRAIN_PLUS : DH_EST_TRAIN_NONE, kind == 0),
                     &rdata);
  }

  /* Noise tones carry (100, -30) on every antenna: |Y|^2 = 10900 at 2^-24, so 10.64 at 2^-14 rounds to 11 */
  for (n = 0; n < N_LTF; n++) {
    for (k = 0; k < N_TONES; k++) {
      dh_est_cplx_t y[N_ANT];
      for (r = 0; r < N_ANT; r++) {
        y[r].re = tmap_noise(k) ? 100 : 1000;
        y[r].im = tmap_noise(k) ? -30 : 0;
      }
      dh_est_model_fft_beat(y, (uint32_t)k | DH_EST_FFT_TRAIN | (n == 0 && k == 0 ? DH_EST_FFT_FIRST : 0),
                            k == N_TONES - 1);
    }
  }
  info = dh_est_model_packet_info(0);
  st_check(verbose, "noise set", info != NULL, 1);
  if (!info) {
    return;
  }
  {
    int64_t noise_tones = 0;
    for (k = 0; k < N_TONES; k++) {
      noise_tones += tmap_noise(k);
    }
    st_check(verbose, "noise count", info->noise_count, N_LTF * noise_tones);
  }
  st_check(verbose, "noise variance", info->nvar, 11);
  if (N_TONES == 1024) {
    /* Sum of the tones 16 x 512, Q = 2 (24^2 + 92^2 + ... + 468^2) = 1292832, b = 21, floor(2^38 / Q) */
    st_check(verbose, "pilots", info->n_pilots, 16);
    st_check(verbose, "kbar", info->kbar, 512);
    st_check(verbose, "Q", info->q, 1292832);
    st_check(verbose, "b", info->q_bits, 21);
    st_check(verbose, "invQ", info->inv_q, 212616);
  }
  dh_est_model_reset();
}

int dh_est_model_self_test(int verbose) {
  st_failures = 0;
  st_cordic(verbose);
  st_polarity(verbose);
  st_p_matrix(verbose);
  st_recip(verbose);
  st_smoothing(verbose);
  st_phase_loop(verbose);
  st_noise_and_pilots(verbose);
  return st_failures;
}
