/* DPI-C wrappers of the channel estimator's reference model */
#include <stdio.h>
#include <string.h>

#include "dh_est_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define WORDS_SAMPLES DH_N_ANT

/* Antenna r in word r: I in the low half, Q in the high half */
static void unpack_samples(const svBitVecVal *v, dh_est_cplx_t y[DH_N_ANT]) {
  int r;
  for (r = 0; r < DH_N_ANT; r++) {
    y[r].re = (int16_t)(v[r] & 0xFFFFu);
    y[r].im = (int16_t)((v[r] >> 16) & 0xFFFFu);
  }
}

static void pack_samples(svBitVecVal *v, const dh_est_cplx_t y[DH_N_ANT]) {
  int r;
  for (r = 0; r < DH_N_ANT; r++) {
    v[r] = ((uint32_t)y[r].re & 0xFFFFu) | (((uint32_t)y[r].im & 0xFFFFu) << 16);
  }
}

void dh_est_dpi_cordic_rot(long long x, long long y, int angle, long long *x_out, long long *y_out) {
  int64_t xo;
  int64_t yo;
  dh_est_cordic_rot(x, y, (uint32_t)angle, &xo, &yo);
  *x_out = xo;
  *y_out = yo;
}

int dh_est_dpi_cordic_vec(long long x, long long y) { return (int)dh_est_cordic_vec(x, y); }

int dh_est_dpi_polarity(int index) { return dh_est_polarity_sign(index); }

int dh_est_dpi_recip(int d, int *e) {
  int64_t r;
  dh_est_recip(d, &r, e);
  return (int)r;
}

int dh_est_dpi_rotate(const svBitVecVal *y, int tone, int phase, int slope, int kbar, svBitVecVal *y_out) {
  dh_est_cplx_t in[DH_N_ANT];
  dh_est_cplx_t out[DH_N_ANT];
  int saturated;
  unpack_samples(y, in);
  saturated = dh_est_rotate_tone(in, tone, (uint32_t)phase, (uint32_t)slope, kbar, out);
  pack_samples(y_out, out);
  return saturated;
}

void dh_est_dpi_reset(void) { dh_est_model_reset(); }

int dh_est_dpi_apb(int write, int addr, int wdata, int *rdata) {
  uint32_t data = 0;
  int error = dh_est_model_apb(write, (uint32_t)addr, (uint32_t)wdata, &data);
  *rdata = (int)data;
  return error;
}

int dh_est_dpi_fft_beat(const svBitVecVal *tdata, int tuser, int tlast) {
  dh_est_cplx_t y[DH_N_ANT];
  unpack_samples(tdata, y);
  return dh_est_model_fft_beat(y, (uint32_t)tuser, tlast);
}

void dh_est_dpi_clock(int commit) { dh_est_model_clock(commit); }

int dh_est_dpi_chan_pending(void) { return dh_est_model_chan_pending(); }

int dh_est_dpi_chan_pop(svBitVecVal *tdata, int *tuser, int *tlast, int *packet) {
  dh_est_chan_beat_t beat;
  if (!dh_est_model_chan_pop(&beat)) {
    memset(tdata, 0, sizeof(svBitVecVal) * WORDS_SAMPLES);
    *tuser = 0;
    *tlast = 0;
    *packet = -1;
    return 0;
  }
  pack_samples(tdata, beat.h);
  *tuser = (int)((uint32_t)beat.tone | ((uint32_t)beat.col << 12) | ((uint32_t)beat.nvar << 15));
  *tlast = beat.last;
  *packet = beat.packet;
  return 1;
}

int dh_est_dpi_chan_peek(int *tuser, int *tlast, int *packet) {
  dh_est_chan_beat_t beat;
  if (!dh_est_model_chan_peek(&beat)) {
    *tuser = 0;
    *tlast = 0;
    *packet = -1;
    return 0;
  }
  *tuser = (int)((uint32_t)beat.tone | ((uint32_t)beat.col << 12) | ((uint32_t)beat.nvar << 15));
  *tlast = beat.last;
  *packet = beat.packet;
  return 1;
}

int dh_est_dpi_chan_tlast_allowed(void) { return dh_est_model_chan_tlast_allowed(); }

int dh_est_dpi_y_pending(void) { return dh_est_model_y_pending(); }

int dh_est_dpi_y_pop(svBitVecVal *tdata, int *tuser, int *tlast, int *packet, int *symbol) {
  dh_est_y_beat_t beat;
  if (!dh_est_model_y_pop(&beat)) {
    memset(tdata, 0, sizeof(svBitVecVal) * WORDS_SAMPLES);
    *tuser = 0;
    *tlast = 0;
    *packet = -1;
    *symbol = -1;
    return 0;
  }
  pack_samples(tdata, beat.y);
  *tuser = (int)((uint32_t)beat.tone | ((uint32_t)beat.tag << 12));
  *tlast = beat.last;
  *packet = beat.packet;
  *symbol = beat.symbol;
  return 1;
}

int dh_est_dpi_y_peek(int *tuser, int *tlast, int *packet, int *symbol) {
  dh_est_y_beat_t beat;
  if (!dh_est_model_y_peek(&beat)) {
    *tuser = 0;
    *tlast = 0;
    *packet = -1;
    *symbol = -1;
    return 0;
  }
  *tuser = (int)((uint32_t)beat.tone | ((uint32_t)beat.tag << 12));
  *tlast = beat.last;
  *packet = beat.packet;
  *symbol = beat.symbol;
  return 1;
}

int dh_est_dpi_y_released(void) { return dh_est_model_y_released(); }

int dh_est_dpi_busy(void) { return dh_est_model_busy(); }

int dh_est_dpi_in_symbol(void) { return dh_est_model_in_symbol(); }

int dh_est_dpi_next_ctx_busy(void) { return dh_est_model_next_ctx_busy(); }

int dh_est_dpi_packets(void) { return dh_est_model_packets(); }

int dh_est_dpi_packet_info(int index, int *ctx, int *tag, int *n_pilots, int *kbar, int *q_zero, int *inv_q,
                           int *q_bits, int *nvar, long long *noise_sum, int *noise_count) {
  const dh_est_packet_info_t *info = dh_est_model_packet_info(index);
  if (!info) {
    return 0;
  }
  *ctx = info->ctx;
  *tag = info->tag;
  *n_pilots = info->n_pilots;
  *kbar = info->kbar;
  *q_zero = info->q_zero;
  *inv_q = (int)info->inv_q;
  *q_bits = info->q_bits;
  *nvar = info->nvar;
  *noise_sum = info->noise_sum;
  *noise_count = (int)info->noise_count;
  return 1;
}

/* g_m[r] as 32-bit fields, re at word 2r and im at word 2r + 1 */
int dh_est_dpi_pilot_ref(int index, int m, int *tone, svBitVecVal *gref) {
  const dh_est_packet_info_t *info = dh_est_model_packet_info(index);
  int r;
  memset(gref, 0, sizeof(svBitVecVal) * 2 * DH_N_ANT);
  if (!info || m < 0 || m >= info->n_pilots) {
    *tone = -1;
    return 0;
  }
  *tone = info->pilot_tone[m];
  for (r = 0; r < DH_N_ANT; r++) {
    gref[2 * r] = (uint32_t)info->gref[m][r].re;
    gref[2 * r + 1] = (uint32_t)info->gref[m][r].im;
  }
  return 1;
}

int dh_est_dpi_symbols(void) { return dh_est_model_symbols(); }

int dh_est_dpi_symbol_info(int index, int *packet, int *number, int *phase, int *slope, int *no_pilot) {
  const dh_est_symbol_info_t *info = dh_est_model_symbol_info(index);
  if (!info) {
    return 0;
  }
  *packet = info->packet;
  *number = info->number;
  *phase = (int)info->phase;
  *slope = (int)info->slope;
  *no_pilot = info->no_pilot;
  return 1;
}

int dh_est_dpi_self_test(int verbose) { return dh_est_model_self_test(verbose); }

#ifdef __cplusplus
}
#endif
