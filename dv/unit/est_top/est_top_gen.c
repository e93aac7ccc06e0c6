/* Packet generator of the estimator's top-level bench: tone maps, HE-LTF training, QAM data with pilots, a
   random channel, noise and a phase ramp, and raw symbols for corner and error cases */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dh_est_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define N_ANT DH_N_ANT
#define N_TONES DH_N_TONES
#define N_LTF DH_EST_N_LTF
#define TWO_PI 6.28318530717958647692

/* Tone map styles */
#define MAP_STANDARD 0 /* 802.11ax 80 MHz style, or 802.11n 20 MHz style at 64 tones */
#define MAP_EDGES 1    /* data up to both band edges and beside DC */
#define MAP_RANDOM 2   /* random kinds */
#define MAP_EMPTY 3    /* all null */
#define MAP_SPREAD 4   /* MAP_STANDARD with its 1,024-tone pilots spread evenly, DC nulls not noise tones */

/* Training styles */
#define TRAIN_ALL 0    /* every used tone */
#define TRAIN_SECOND 1 /* every second tone, as with a 2x HE-LTF */
#define TRAIN_SPARSE 2 /* random third of the used tones */

/* Symbol faults */
#define FAULT_NONE 0
#define FAULT_TONE_ORDER 1 /* a tone index skips at the fault position */
#define FAULT_TLAST_EARLY 2
#define FAULT_TLAST_MISSING 3 /* no TLAST on the last tone, TLAST a few beats later */
#define FAULT_FIRST_TONE 4    /* the first beat's tone is not 0 */

/* Sample sources of raw symbols */
#define RAW_RANDOM 0
#define RAW_ZERO 1
#define RAW_EXTREME 2 /* full-scale values */

typedef struct {
  int16_t re[N_ANT];
  int16_t im[N_ANT];
  uint32_t tuser;
  int last;
} beat_t;

static struct {
  uint64_t rng;
  uint8_t tmap[N_TONES];
  int n_data;
  int n_pilots;
  int kind_count[4];
  /* Pilot settings the packets follow */
  uint32_t pilot_signs;
  int polarity_offset;
  uint32_t stream_signs;
  uint32_t ctrl;
  /* Beats to drive */
  beat_t *beats;
  size_t head;
  size_t count;
  size_t capacity;
} g;

static uint64_t next_random(void) {
  g.rng ^= g.rng << 13;
  g.rng ^= g.rng >> 7;
  g.rng ^= g.rng << 17;
  return g.rng;
}

static int random_below(int n) { return n > 0 ? (int)(next_random() % (uint64_t)n) : 0; }

static double uniform(void) { return ((next_random() >> 11) + 0.5) / 9007199254740992.0; }

static double gaussian(void) { return sqrt(-2.0 * log(uniform())) * cos(TWO_PI * uniform()); }

static int16_t clamp16(double v) {
  long r = lround(v);
  if (r > 32767) {
    return 32767;
  }
  if (r < -32768) {
    return -32768;
  }
  return (int16_t)r;
}

static void push(const beat_t *b) {
  if (g.head + g.count == g.capacity) {
    if (g.head) {
      memmove(g.beats, g.beats + g.head, g.count * sizeof(beat_t));
      g.head = 0;
    }
    if (g.count == g.capacity) {
      g.capacity = g.capacity ? 2 * g.capacity : 4096;
      g.beats = realloc(g.beats, g.capacity * sizeof(beat_t));
      if (!g.beats) {
        fprintf(stderr, "ERROR: generator out of memory\n");
        exit(1);
      }
    }
  }
  g.beats[g.head + g.count++] = *b;
}

void est_gen_seed(int seed) {
  g.rng = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(uint32_t)seed * 0xD1B54A32D192ED03ull);
  if (!g.rng) {
    g.rng = 1;
  }
  next_random();
  g.count = 0;
  g.head = 0;
}

void est_gen_pilot_config(int ctrl, int pilot_signs, int polarity_offset, int stream_signs) {
  g.ctrl = (uint32_t)ctrl;
  g.pilot_signs = (uint32_t)pilot_signs & 0xFFFF;
  g.polarity_offset = polarity_offset & 0x7F;
  g.stream_signs = (uint32_t)stream_signs;
}

static void set_tone(int k, int kind, int train, int noise) {
  g.tmap[k] = (uint8_t)DH_EST_TMAP_ENTRY(kind, train, noise);
}

/* Builds the tone map; returns the number of data tones. pilots < 0 takes the style's own count. */
int est_gen_tmap(int style, int training, int noise, int pilots) {
  int k;
  int half = N_TONES / 2;
  int edge;
  int dc;
  int want_pilots;
  memset(g.tmap, 0, sizeof(g.tmap));
  if (N_TONES >= 1024) {
    edge = 500; /* used subcarriers -500 .. -3 and 3 .. 500 */
    dc = 2;
  } else {
    edge = N_TONES * 28 / 64; /* 802.11n 20 MHz: -28 .. -1 and 1 .. 28 */
    dc = 0;
  }
  for (k = 0; k < N_TONES; k++) {
    int sc = k - half;
    int used = 0;
    switch (style) {
      case MAP_STANDARD:
      case MAP_SPREAD:
        used = sc >= -edge && sc <= edge && (sc < -dc || sc > dc);
        break;
      case MAP_EDGES:
        used = k != half;
        break;
      case MAP_RANDOM:
        used = random_below(4) != 0;
        break;
      default:
        used = 0;
        break;
    }
    set_tone(k, used ? DH_EST_KIND_DATA : DH_EST_KIND_NULL, 0, 0);
  }

  /* Pilots: 802.11ax 996-tone positions, or 802.11n 20 MHz positions, or spread evenly */
  want_pilots = pilots;
  if (style == MAP_EMPTY) {
    want_pilots = 0;
  } else if (pilots < 0 && (style == MAP_STANDARD || style == MAP_SPREAD)) {
    static const int ax[8] = {24, 92, 158, 226, 266, 334, 400, 468};
    static const int spread[8] = {34, 96, 158, 220, 283, 345, 407, 469};
    static const int ht[2] = {7, 21};
    const int *offsets = style == MAP_SPREAD ? spread : ax;
    int i;
    if (N_TONES >= 1024) {
      for (i = 0; i < 8; i++) {
        set_tone(half - offsets[i], DH_EST_KIND_PILOT, 0, 0);
        set_tone(half + offsets[i], DH_EST_KIND_PILOT, 0, 0);
      }
    } else {
      for (i = 0; i < 2; i++) {
        set_tone(half - ht[i] * N_TONES / 64, DH_EST_KIND_PILOT, 0, 0);
        set_tone(half + ht[i] * N_TONES / 64, DH_EST_KIND_PILOT, 0, 0);
      }
    }
    want_pilots = 0;
  } else if (pilots < 0) {
    want_pilots = N_TONES >= 1024 ? 16 : 4;
  }
  if (want_pilots > DH_EST_MAX_PILOTS) {
    want_pilots = DH_EST_MAX_PILOTS;
  }
  if (want_pilots > 0) {
    int placed = 0;
    int p;
    for (p = 0; p < want_pilots; p++) {
      int target = (int)((p + 0.5) * N_TONES / want_pilots);
      int t;
      for (t = target; t < N_TONES; t++) {
        if ((g.tmap[t] & 3) == DH_EST_KIND_DATA) {
          set_tone(t, DH_EST_KIND_PILOT, 0, 0);
          placed++;
          break;
        }
      }
    }
    (void)placed;
  }

  /* Training values and noise tones */
  for (k = 0; k < N_TONES; k++) {
    int kind = g.tmap[k] & 3;
    int train = 0;
    int is_noise = 0;
    if (kind != DH_EST_KIND_NULL) {
      int on = 1;
      if (training == TRAIN_SECOND) {
        on = (k % 2) == 0 || kind == DH_EST_KIND_PILOT;
      } else if (training == TRAIN_SPARSE) {
        on = random_below(3) == 0;
      }
      if (on) {
        train = (next_random() & 1) ? DH_EST_TRAIN_PLUS : DH_EST_TRAIN_MINUS;
      }
    } else if (noise) {
      is_noise = style != MAP_SPREAD || k < half - dc || k > half + dc;
    }
    set_tone(k, kind, train, is_noise);
  }

  memset(g.kind_count, 0, sizeof(g.kind_count));
  for (k = 0; k < N_TONES; k++) {
    g.kind_count[g.tmap[k] & 3]++;
  }
  g.n_data = g.kind_count[DH_EST_KIND_DATA];
  g.n_pilots = g.kind_count[DH_EST_KIND_PILOT];
  return g.n_data;
}

int est_gen_tmap_entry(int k) { return k >= 0 && k < N_TONES ? g.tmap[k] : 0; }

int est_gen_set_tmap_entry(int k, int entry) {
  if (k < 0 || k >= N_TONES) {
    return 0;
  }
  g.tmap[k] = (uint8_t)(entry & 0x1F);
  return 1;
}

int est_gen_data_tones(void) { return g.n_data; }

int est_gen_pilot_tones(void) { return g.n_pilots; }

/* QAM point, unit average power; modulation 0 BPSK, 1 QPSK, 2 16-QAM, 3 64-QAM, 4 256-QAM, 5 1024-QAM */
static void qam(int modulation, double *re, double *im) {
  static const int side[6] = {2, 2, 4, 8, 16, 32};
  int m = side[modulation < 0 ? 0 : (modulation > 5 ? 5 : modulation)];
  double scale;
  if (modulation <= 0) {
    *re = (next_random() & 1) ? 1.0 : -1.0;
    *im = 0.0;
    return;
  }
  scale = sqrt(2.0 * (m * m - 1) / 3.0);
  *re = (2 * random_below(m) - (m - 1)) / scale;
  *im = (2 * random_below(m) - (m - 1)) / scale;
}

/* Channel of one packet: flat, a few taps, or independent per tone */
static double chan_re[N_TONES][N_ANT][N_ANT];
static double chan_im[N_TONES][N_ANT][N_ANT];

static void make_channel(int kind, double amplitude) {
  int taps = kind == 1 ? 3 : 1;
  double tap_re[3][N_ANT][N_ANT];
  double tap_im[3][N_ANT][N_ANT];
  int delay[3] = {0, 1, 3};
  int r;
  int s;
  int l;
  int k;
  double element = amplitude / sqrt((double)N_ANT * taps * 2.0);
  for (l = 0; l < taps; l++) {
    for (r = 0; r < N_ANT; r++) {
      for (s = 0; s < N_ANT; s++) {
        tap_re[l][r][s] = element * gaussian();
        tap_im[l][r][s] = element * gaussian();
      }
    }
  }
  for (k = 0; k < N_TONES; k++) {
    for (r = 0; r < N_ANT; r++) {
      for (s = 0; s < N_ANT; s++) {
        if (kind == 2) {
          chan_re[k][r][s] = element * gaussian();
          chan_im[k][r][s] = element * gaussian();
        } else {
          double re = 0;
          double im = 0;
          for (l = 0; l < taps; l++) {
            double a = -TWO_PI * k * delay[l] / N_TONES;
            re += tap_re[l][r][s] * cos(a) - tap_im[l][r][s] * sin(a);
            im += tap_re[l][r][s] * sin(a) + tap_im[l][r][s] * cos(a);
          }
          chan_re[k][r][s] = re;
          chan_im[k][r][s] = im;
        }
      }
    }
  }
}

/* Flags and tag of a beat other than a symbol's first, which the estimator ignores: random */
static uint32_t other_beat_flags(void) {
  return (uint32_t)(next_random() & 0xFFFFF000u) & ~(uint32_t)(0xFFFFFFFFu << (DH_EST_FFT_TAG_SHIFT + 16));
}

/* One symbol: x[k][s] is sent on stream s, y = H x e^(j phase(k)) + noise */
static void emit_symbol(double x_re[N_TONES][N_ANT], double x_im[N_TONES][N_ANT], double noise_rms, double phase,
                        double slope, uint32_t flags) {
  int k;
  for (k = 0; k < N_TONES; k++) {
    beat_t b;
    int r;
    double a = phase + slope * (k - N_TONES / 2);
    double c = cos(a);
    double sn = sin(a);
    memset(&b, 0, sizeof(b));
    for (r = 0; r < N_ANT; r++) {
      double re = 0;
      double im = 0;
      int s;
      for (s = 0; s < N_ANT; s++) {
        re += chan_re[k][r][s] * x_re[k][s] - chan_im[k][r][s] * x_im[k][s];
        im += chan_re[k][r][s] * x_im[k][s] + chan_im[k][r][s] * x_re[k][s];
      }
      b.re[r] = clamp16((re * c - im * sn + noise_rms * gaussian()) * 4096.0);
      b.im[r] = clamp16((re * sn + im * c + noise_rms * gaussian()) * 4096.0);
    }
    b.tuser = (uint32_t)k | (k == 0 ? flags : other_beat_flags());
    b.last = k == N_TONES - 1;
    push(&b);
  }
}

/* A whole packet: N_LTF training symbols, then n_data data symbols. Phase steps are in degrees a symbol
   (common) and degrees a symbol per tone (slope), with a random walk of walk degrees rms. amplitude is
   the channel's rms gain in full scale (about 0.5 is typical). */
void est_gen_packet(int tag, int n_data, int modulation, int channel, double snr_db, double amplitude,
                    double phase_step, double slope_step, double walk) {
  static double x_re[N_TONES][N_ANT];
  static double x_im[N_TONES][N_ANT];
  double signal_rms = amplitude;
  double noise_rms = signal_rms * pow(10.0, -snr_db / 20.0) / sqrt(2.0);
  double phase = 0;
  int n;
  int k;
  int s;
  uint32_t tag_bits = ((uint32_t)tag & 0xFFFF) << DH_EST_FFT_TAG_SHIFT;
  make_channel(channel, amplitude);

  /* HE-LTF: tone k of training symbol n sends L_k P[s][n] on stream s */
  for (n = 0; n < N_LTF; n++) {
    for (k = 0; k < N_TONES; k++) {
      int t = (g.tmap[k] >> 2) & 3;
      int l = t == DH_EST_TRAIN_PLUS ? 1 : (t == DH_EST_TRAIN_MINUS ? -1 : 0);
      for (s = 0; s < N_ANT; s++) {
        x_re[k][s] = l * dh_est_p_sign(s, n);
        x_im[k][s] = 0;
      }
    }
    emit_symbol(x_re, x_im, noise_rms, 0.0, 0.0,
                tag_bits | DH_EST_FFT_TRAIN | (n == 0 ? DH_EST_FFT_FIRST : 0));
  }

  /* Data symbols with pilots p_m w_s on stream s */
  for (n = 0; n < n_data; n++) {
    int m = 0;
    phase += phase_step * TWO_PI / 360.0 + walk * TWO_PI / 360.0 * gaussian();
    for (k = 0; k < N_TONES; k++) {
      int kind = g.tmap[k] & 3;
      for (s = 0; s < N_ANT; s++) {
        x_re[k][s] = 0;
        x_im[k][s] = 0;
      }
      if (kind == DH_EST_KIND_DATA) {
        for (s = 0; s < N_ANT; s++) {
          qam(modulation, &x_re[k][s], &x_im[k][s]);
        }
      } else if (kind == DH_EST_KIND_PILOT) {
        int c = (g.ctrl & DH_EST_CTRL_POLARITY) ? dh_est_polarity_sign(n + g.polarity_offset) : 1;
        int i = (g.ctrl & DH_EST_CTRL_PILOT_ROTATE) && g.n_pilots ? (m + n) % g.n_pilots : m;
        int psi = ((g.pilot_signs >> i) & 1) ? -1 : 1;
        for (s = 0; s < N_ANT; s++) {
          int w = ((g.stream_signs >> s) & 1) ? -1 : 1;
          x_re[k][s] = (double)(c * psi * w) / sqrt((double)N_ANT);
        }
        m++;
      }
    }
    emit_symbol(x_re, x_im, noise_rms, phase, (n + 1) * slope_step * TWO_PI / 360.0, tag_bits);
  }
}

/* One raw symbol with the given TUSER flags (training, first) and a fault */
void est_gen_symbol(int flags, int tag, int source, int fault, int position) {
  int k;
  int beats = N_TONES;
  uint32_t tag_bits = ((uint32_t)tag & 0xFFFF) << DH_EST_FFT_TAG_SHIFT;
  if (fault == FAULT_TLAST_EARLY) {
    beats = position + 1;
  } else if (fault == FAULT_TLAST_MISSING) {
    beats = N_TONES + 1 + position;
  }
  for (k = 0; k < beats; k++) {
    beat_t b;
    int r;
    int tone = k;
    memset(&b, 0, sizeof(b));
    for (r = 0; r < N_ANT; r++) {
      if (source == RAW_RANDOM) {
        b.re[r] = (int16_t)(next_random() & 0xFFFF);
        b.im[r] = (int16_t)(next_random() & 0xFFFF);
      } else if (source == RAW_EXTREME) {
        b.re[r] = (next_random() & 1) ? 32767 : -32768;
        b.im[r] = (next_random() & 1) ? 32767 : -32768;
      }
    }
    if (fault == FAULT_TONE_ORDER && k >= position) {
      tone = k + 1;
    }
    if (fault == FAULT_FIRST_TONE) {
      tone = k + 1;
    }
    b.tuser = ((uint32_t)tone & DH_EST_FFT_TONE_MASK) | (k == 0 ? tag_bits | (uint32_t)flags : other_beat_flags());
    b.last = k == beats - 1;
    if (fault == FAULT_TONE_ORDER || fault == FAULT_FIRST_TONE) {
      b.last = k == N_TONES - 1;
    }
    push(&b);
  }
}

/* Training symbol n whose LS sum of stream 0 is the largest that the input format allows on every trained
   tone */
void est_gen_full_scale_training(int symbol, int tag) {
  int k;
  uint32_t flags = DH_EST_FFT_TRAIN | (symbol == 0 ? DH_EST_FFT_FIRST : 0) |
                   (((uint32_t)tag & 0xFFFF) << DH_EST_FFT_TAG_SHIFT);
  for (k = 0; k < N_TONES; k++) {
    beat_t b;
    int r;
    int t = (g.tmap[k] >> 2) & 3;
    int l = t == DH_EST_TRAIN_PLUS ? 1 : (t == DH_EST_TRAIN_MINUS ? -1 : 0);
    memset(&b, 0, sizeof(b));
    for (r = 0; r < N_ANT; r++) {
      b.re[r] = (l * dh_est_p_sign(0, symbol) >= 0) ? 32767 : -32768;
      b.im[r] = (l * dh_est_p_sign(0, symbol) >= 0) ? 32767 : -32768;
    }
    b.tuser = (uint32_t)k | (k == 0 ? flags : other_beat_flags());
    b.last = k == N_TONES - 1;
    push(&b);
  }
}

int est_gen_pending(void) { return (int)g.count; }

void est_gen_clear(void) {
  g.head = 0;
  g.count = 0;
}

int est_gen_next(svBitVecVal *tdata, int *tuser, int *tlast) {
  beat_t *b;
  int r;
  if (!g.count) {
    return 0;
  }
  b = &g.beats[g.head];
  for (r = 0; r < N_ANT; r++) {
    tdata[r] = ((uint32_t)(uint16_t)b->re[r]) | ((uint32_t)(uint16_t)b->im[r] << 16);
  }
  *tuser = (int)b->tuser;
  *tlast = b->last;
  g.head++;
  g.count--;
  if (!g.count) {
    g.head = 0;
  }
  return 1;
}

int est_gen_random(int n) { return random_below(n); }

/* Rotation edges */

#define EDGE_FREE 0x7FFFFFFF
#define EDGE_WINDOW 8

/* Rotated parts that one antenna of a data tone lands on before saturation, EDGE_FREE for a part left near
   zero */
static const int edge_cases[][2] = {
    {-32768, EDGE_FREE}, {EDGE_FREE, -32768}, {-32767, EDGE_FREE}, {EDGE_FREE, -32767},
    {-32768, -32768},    {32767, EDGE_FREE},  {EDGE_FREE, 32767},  {-32768, 32767},
    {-32769, EDGE_FREE}, {EDGE_FREE, -32769}, {-32769, -32768},    {32768, EDGE_FREE},
    {-34000, EDGE_FREE}};
#define EDGE_CASES ((int)(sizeof(edge_cases) / sizeof(edge_cases[0])))

static int64_t floor_shift(int64_t x, int s) { return x >= 0 ? (x >> s) : ~((~x) >> s); }

static int out_of_range(int64_t v) { return v < -32768 || v > 32767; }

/* Y (C + jS) rounded by 15 bits, before saturation */
static void rotate_unsaturated(int64_t re, int64_t im, int64_t c, int64_t s, int64_t *re_out, int64_t *im_out) {
  *re_out = floor_shift(re * c - im * s + (1 << 14), 15);
  *im_out = floor_shift(re * s + im * c + (1 << 14), 15);
}

/* Input sample nearest the ideal inverse whose rotation hits every set target exactly, with free parts in
   range and as small as can be; returns 0 when no 16-bit sample does */
static int edge_sample(const int target[2], int64_t c, int64_t s, int16_t *re, int16_t *im) {
  double power = (double)c * c + (double)s * s;
  double want_re = target[0] == EDGE_FREE ? 0.0 : target[0];
  double want_im = target[1] == EDGE_FREE ? 0.0 : target[1];
  long centre_re = lround((want_re * c + want_im * s) * 32768.0 / power);
  long centre_im = lround((want_im * c - want_re * s) * 32768.0 / power);
  int64_t best = -1;
  long i;
  long q;
  for (i = centre_re - EDGE_WINDOW; i <= centre_re + EDGE_WINDOW; i++) {
    for (q = centre_im - EDGE_WINDOW; q <= centre_im + EDGE_WINDOW; q++) {
      int64_t out[2];
      int64_t spill = 0;
      int fits = 1;
      int o;
      if (i < -32768 || i > 32767 || q < -32768 || q > 32767) {
        continue;
      }
      rotate_unsaturated(i, q, c, s, &out[0], &out[1]);
      for (o = 0; o < 2; o++) {
        if (target[o] == EDGE_FREE) {
          spill += llabs(out[o]);
          fits = fits && llabs(out[o]) <= 64;
        } else {
          fits = fits && out[o] == target[o];
        }
      }
      if (fits && (best < 0 || spill < best)) {
        best = spill;
        *re = (int16_t)i;
        *im = (int16_t)q;
      }
    }
  }
  return best >= 0;
}

/* One packet: training in which stream 0 alone sends amplitude on every antenna, so that with smoothing off
   H[k][r][0] is amplitude and the rest of H zero, then one data symbol. Its pilots carry (pilot_re, pilot_im)
   on every antenna, which sets the symbol's phase (zero without trained pilots). Each data tone holds one
   edge case on one antenna and zero elsewhere, and with_saturation clear leaves out the saturating cases.
   Returns the number of m_y beats with a saturated part, with the phase of the symbol and the number of parts
   landing exactly on -32768, or -1 where the phase is not worked out here (smoothing on, or the slope with
   more than one pilot). */
int est_gen_rotation_edges(int tag, int amplitude, int pilot_re, int pilot_im, int with_saturation, int *phase,
                           int *exact_minimum) {
  uint32_t tag_bits = ((uint32_t)tag & 0xFFFF) << DH_EST_FFT_TAG_SHIFT;
  int w0 = (g.stream_signs & 1) ? -1 : 1;
  int polarity = (g.ctrl & DH_EST_CTRL_POLARITY) ? dh_est_polarity_sign(g.polarity_offset) : 1;
  int64_t sum_re = 0;
  int64_t sum_im = 0;
  int64_t corr_re;
  int64_t corr_im;
  int64_t largest;
  int64_t c;
  int64_t s;
  int bits = 0;
  int shift;
  int saturated = 0;
  int data_index = 0;
  int n;
  int k;
  int m;
  if ((g.ctrl & DH_EST_CTRL_SMOOTH) || ((g.ctrl & DH_EST_CTRL_SLOPE) && g.n_pilots > 1)) {
    return -1;
  }

  /* Training */
  for (n = 0; n < N_LTF; n++) {
    for (k = 0; k < N_TONES; k++) {
      beat_t b;
      int r;
      int t = (g.tmap[k] >> 2) & 3;
      int l = t == DH_EST_TRAIN_PLUS ? 1 : (t == DH_EST_TRAIN_MINUS ? -1 : 0);
      memset(&b, 0, sizeof(b));
      for (r = 0; r < N_ANT; r++) {
        b.re[r] = (int16_t)(l * dh_est_p_sign(0, n) * amplitude);
      }
      b.tuser = (uint32_t)k | (k == 0 ? tag_bits | DH_EST_FFT_TRAIN | (n == 0 ? DH_EST_FFT_FIRST : 0)
                                      : other_beat_flags());
      b.last = k == N_TONES - 1;
      push(&b);
    }
  }

  /* Phase of the first data symbol: g_m[r] = w0 amplitude, so c_m = w0 amplitude N_ANT y, and with every
     pilot alike, phi = vec of the sum of rot(p_m a0, 0) */
  corr_re = (int64_t)w0 * amplitude * N_ANT * pilot_re;
  corr_im = (int64_t)w0 * amplitude * N_ANT * pilot_im;
  largest = llabs(corr_re) > llabs(corr_im) ? llabs(corr_re) : llabs(corr_im);
  while (largest >> bits) {
    bits++;
  }
  shift = bits > 22 ? bits - 22 : 0;
  m = 0;
  for (k = 0; k < N_TONES; k++) {
    int p = polarity * (((g.pilot_signs >> m) & 1) ? -1 : 1);
    int64_t x;
    int64_t y;
    if ((g.tmap[k] & 3) != DH_EST_KIND_PILOT) {
      continue;
    }
    if ((g.tmap[k] >> 2) & 3) {
      dh_est_cordic_rot(p * floor_shift(corr_re, shift), p * floor_shift(corr_im, shift), 0, &x, &y);
      sum_re += x;
      sum_im += y;
    }
    m++;
  }
  *phase = (g.n_pilots == 0 || (sum_re == 0 && sum_im == 0)) ? 0 : (int)dh_est_cordic_vec(sum_re, sum_im);
  dh_est_cordic_rot(DH_EST_CORDIC_X0, 0, (uint32_t)(-(int64_t)*phase) & ((1u << DH_EST_ANGLE_BITS) - 1), &c, &s);

  /* Data symbol */
  *exact_minimum = 0;
  for (k = 0; k < N_TONES; k++) {
    beat_t b;
    int kind = g.tmap[k] & 3;
    memset(&b, 0, sizeof(b));
    if (kind == DH_EST_KIND_PILOT) {
      int r;
      for (r = 0; r < N_ANT; r++) {
        b.re[r] = (int16_t)pilot_re;
        b.im[r] = (int16_t)pilot_im;
      }
    } else if (kind == DH_EST_KIND_DATA) {
      const int *target = edge_cases[data_index % EDGE_CASES];
      int r = (data_index / EDGE_CASES) % N_ANT;
      int saturating = (target[0] != EDGE_FREE && out_of_range(target[0])) ||
                       (target[1] != EDGE_FREE && out_of_range(target[1]));
      int16_t re;
      int16_t im;
      int64_t out[2];
      int o;
      if ((with_saturation || !saturating) && edge_sample(target, c, s, &re, &im)) {
        b.re[r] = re;
        b.im[r] = im;
        rotate_unsaturated(re, im, c, s, &out[0], &out[1]);
        for (o = 0; o < 2; o++) {
          *exact_minimum += out[o] == -32768;
        }
        saturated += out_of_range(out[0]) || out_of_range(out[1]);
      }
      data_index++;
    }
    b.tuser = (uint32_t)k | (k == 0 ? tag_bits : other_beat_flags());
    b.last = k == N_TONES - 1;
    push(&b);
  }
  return saturated;
}

#ifdef __cplusplus
}
#endif
