/* Packet-level calls into the bit-exact estimator and detector models for the estimator accuracy run */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "dh_est_model.h"
#include "dh_model.h"

#define N_ANT DH_N_ANT
#define N_TONES DH_N_TONES

enum {
  CONFIG_CTRL,
  CONFIG_TAPS,
  CONFIG_NOISE_VAR,
  CONFIG_PILOT_SIGNS,
  CONFIG_PILOT_CFG,
  CONFIG_LOOP_GAIN,
  CONFIG_WORDS
};

enum { COUNT_NO_TRAINED, COUNT_SATURATION, COUNT_NO_PILOT, COUNT_STATUS, COUNT_WORDS };

int dh_est_acc_n_ant(void) { return N_ANT; }

int dh_est_acc_n_tones(void) { return N_TONES; }

int dh_est_acc_polarity(int index) { return dh_est_polarity_sign(index); }

static int write_register(uint32_t addr, uint32_t data) {
  uint32_t unused = 0;
  return dh_est_model_apb(1, addr, data, &unused);
}

static uint32_t read_register(uint32_t addr) {
  uint32_t data = 0;
  dh_est_model_apb(0, addr, 0, &data);
  return data;
}

/* One packet through the estimator model: N_LTF training symbols, then data symbols. samples holds
   [symbol][tone][antenna][I, Q]; h_out gets [data tone][row][column][I, Q], y_out [data symbol][data tone]
   [antenna][I, Q]. Returns 0, or a negative code when the model refused or lost something. */
int dh_est_acc_estimate(const uint32_t config[CONFIG_WORDS], const uint8_t tone_map[N_TONES], int n_data,
                        const int16_t *samples, int n_data_tones, int16_t *h_out, int *nvar_out,
                        int16_t *y_out, uint32_t *phase_out, uint32_t *slope_out,
                        uint32_t counters[COUNT_WORDS]) {
  static const uint32_t config_addr[CONFIG_WORDS] = {
      DH_EST_REG_CTRL,        DH_EST_REG_TAPS,      DH_EST_REG_NOISE_VAR,
      DH_EST_REG_PILOT_SIGNS, DH_EST_REG_PILOT_CFG, DH_EST_REG_LOOP_GAIN,
  };
  int data_index[N_TONES];
  int count = 0;
  int chan_beats = 0;
  long y_beats = 0;
  int symbols = DH_EST_N_LTF + n_data;
  int symbol;
  int k;

  dh_est_model_reset();
  for (int word = 0; word < CONFIG_WORDS; word++) {
    if (write_register(config_addr[word], config[word])) {
      return -1;
    }
  }
  if (write_register(DH_EST_REG_TMAP_INDEX, 0)) {
    return -1;
  }
  for (k = 0; k < N_TONES; k++) {
    if (write_register(DH_EST_REG_TMAP_DATA, tone_map[k])) {
      return -1;
    }
    data_index[k] = (tone_map[k] & 3) == DH_EST_KIND_DATA ? count++ : -1;
  }
  if (count != n_data_tones) {
    return -2;
  }

  for (symbol = 0; symbol < symbols; symbol++) {
    int training = symbol < DH_EST_N_LTF;
    for (k = 0; k < N_TONES; k++) {
      dh_est_cplx_t beat[N_ANT];
      const int16_t *sample = samples + ((size_t)symbol * N_TONES + k) * N_ANT * 2;
      uint32_t tuser = (uint32_t)k;
      for (int r = 0; r < N_ANT; r++) {
        beat[r].re = sample[2 * r];
        beat[r].im = sample[2 * r + 1];
      }
      if (training) {
        tuser |= DH_EST_FFT_TRAIN;
      }
      if (symbol == 0) {
        tuser |= DH_EST_FFT_FIRST;
      }
      if (dh_est_model_fft_beat(beat, tuser, k == N_TONES - 1) & DH_EST_BEAT_DROPPED) {
        return -3;
      }
    }

    /* The set leaves after the last training symbol, and the consumer commits at the next edge */
    if (symbol == DH_EST_N_LTF - 1) {
      dh_est_chan_beat_t beat;
      int sent = 0;
      while (dh_est_model_chan_pending()) {
        if (!dh_est_model_chan_tlast_allowed()) {
          return -4;
        }
        dh_est_model_chan_pop(&beat);
        if (beat.tone < 0 || beat.tone >= N_TONES || data_index[beat.tone] < 0) {
          return -5;
        }
        for (int r = 0; r < N_ANT; r++) {
          int16_t *out = h_out + (((size_t)data_index[beat.tone] * N_ANT + r) * N_ANT + beat.col) * 2;
          out[0] = (int16_t)beat.h[r].re;
          out[1] = (int16_t)beat.h[r].im;
        }
        *nvar_out = beat.nvar;
        chan_beats++;
        sent = beat.last;
      }
      if (!sent) {
        return -6;
      }
      dh_est_model_clock(1);
    }

    /* Data tones of the symbol just completed */
    if (!training) {
      int number = symbol - DH_EST_N_LTF;
      dh_est_y_beat_t beat;
      int tones = 0;
      while (dh_est_model_y_pending()) {
        if (!dh_est_model_y_released()) {
          return -7;
        }
        dh_est_model_y_pop(&beat);
        if (beat.tone < 0 || beat.tone >= N_TONES || data_index[beat.tone] != tones) {
          return -8;
        }
        for (int r = 0; r < N_ANT; r++) {
          int16_t *out = y_out + (((size_t)number * n_data_tones + tones) * N_ANT + r) * 2;
          out[0] = (int16_t)beat.y[r].re;
          out[1] = (int16_t)beat.y[r].im;
        }
        tones++;
        y_beats++;
      }
      if (tones != n_data_tones || dh_est_model_symbols() != number + 1) {
        return -9;
      }
      phase_out[number] = dh_est_model_symbol_info(number)->phase;
      slope_out[number] = dh_est_model_symbol_info(number)->slope;
    }
  }
  if (chan_beats != n_data_tones * N_ANT || y_beats != (long)n_data * n_data_tones) {
    return -10;
  }
  counters[COUNT_NO_TRAINED] = read_register(DH_EST_REG_NO_TRAINED);
  counters[COUNT_SATURATION] = read_register(DH_EST_REG_SATURATION);
  counters[COUNT_NO_PILOT] = read_register(DH_EST_REG_NO_PILOT);
  counters[COUNT_STATUS] = read_register(DH_EST_REG_STATUS);
  return 0;
}

/* Vectors through the detector model on one channel set. h holds [set tone][row][column][I, Q], tone
   [vector] the set tone of each vector, y [vector][antenna][I, Q]; llr_out gets [vector][lane]. */
int dh_est_acc_detect(int n_set_tones, const int16_t *h, int nvar, int modulation, int n_vectors,
                      const int32_t *tone, const int16_t *y, int8_t *llr_out) {
  static dh_rec_t rec[N_TONES];
  dh_cfg_t cfg;

  if (n_set_tones > N_TONES) {
    return -1;
  }
  dh_cfg_default(&cfg);
  for (int s = 0; s < N_ANT; s++) {
    cfg.modulation[s] = modulation;
  }
  for (int t = 0; t < n_set_tones; t++) {
    dh_cplx_t column_major[N_ANT][N_ANT];
    for (int r = 0; r < N_ANT; r++) {
      for (int c = 0; c < N_ANT; c++) {
        const int16_t *value = h + (((size_t)t * N_ANT + r) * N_ANT + c) * 2;
        column_major[c][r].re = value[0];
        column_major[c][r].im = value[1];
      }
    }
    dh_preproc(column_major, nvar, &rec[t]);
  }
  for (int v = 0; v < n_vectors; v++) {
    dh_cplx_t vector[N_ANT];
    dh_llr_t llr;
    if (tone[v] < 0 || tone[v] >= n_set_tones) {
      return -2;
    }
    for (int r = 0; r < N_ANT; r++) {
      vector[r].re = y[((size_t)v * N_ANT + r) * 2];
      vector[r].im = y[((size_t)v * N_ANT + r) * 2 + 1];
    }
    dh_detect(&rec[tone[v]], vector, &cfg, DH_ERR_NONE, &llr);
    for (int lane = 0; lane < DH_N_LANES; lane++) {
      llr_out[(size_t)v * DH_N_LANES + lane] = (int8_t)llr.llr[lane];
    }
  }
  return 0;
}
