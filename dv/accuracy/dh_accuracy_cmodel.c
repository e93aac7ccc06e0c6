/* Accuracy stimulus through the bit-exact model alone, writing beats in the harness's output format */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dh_model.h"

/* One 32-bit word per antenna, I in the low half, from a hex string of the whole beat */
static int parse_beat(const char *hex, dh_cplx_t out[DH_N_ANT]) {
  size_t length = strlen(hex);
  int r;
  for (r = 0; r < DH_N_ANT; r++) {
    uint32_t word = 0;
    int digit;
    for (digit = 7; digit >= 0; digit--) {
      size_t from_end = (size_t)(8 * r + digit);
      char c;
      int value;
      if (from_end >= length) {
        continue;
      }
      c = hex[length - 1 - from_end];
      if (c >= '0' && c <= '9') {
        value = c - '0';
      } else if (c >= 'a' && c <= 'f') {
        value = c - 'a' + 10;
      } else if (c >= 'A' && c <= 'F') {
        value = c - 'A' + 10;
      } else {
        return 0;
      }
      word |= (uint32_t)value << (4 * digit);
    }
    out[r].re = (int16_t)(word & 0xffff);
    out[r].im = (int16_t)(word >> 16);
  }
  return 1;
}

int main(int argc, char **argv) {
  static dh_cplx_t h[DH_N_TONES][DH_N_ANT][DH_N_ANT];
  static int64_t nvar[DH_N_TONES];
  static int written[DH_N_TONES];
  static dh_rec_t rec;
  FILE *in;
  FILE *out;
  unsigned modulation_reg;
  int k, t1, t2, tb, clip, sets, set;
  dh_cfg_t cfg;
  char hex[256];
  unsigned user;
  int last;
  long vectors = 0;

  if (argc != 3) {
    fprintf(stderr, "usage: %s STIMULUS OUTPUT\n", argv[0]);
    return 2;
  }
  in = fopen(argv[1], "r");
  out = fopen(argv[2], "w");
  if (!in || !out) {
    fprintf(stderr, "ERROR: cannot open %s or %s\n", argv[1], argv[2]);
    return 1;
  }
  if (fscanf(in, "%x %d %d %d %d %d %d", &modulation_reg, &k, &t1, &t2, &tb, &clip, &sets) != 7) {
    fprintf(stderr, "ERROR: bad header in %s\n", argv[1]);
    return 1;
  }
  dh_cfg_default(&cfg);
  for (int s = 0; s < DH_N_ANT; s++) {
    cfg.modulation[s] = (modulation_reg >> (4 * s)) & 3;
  }
  cfg.k = k;
  cfg.t1 = t1;
  cfg.t2 = t2;
  cfg.tb = tb;
  cfg.clip = clip;

  for (set = 0; set < sets; set++) {
    int beats, set_vectors;
    if (fscanf(in, "%d %d", &beats, &set_vectors) != 2) {
      fprintf(stderr, "ERROR: bad set header in %s\n", argv[1]);
      return 1;
    }
    memset(written, 0, sizeof(written));

    /* Channel beats: well-formed tones only, the last write of a tone wins */
    for (int b = 0; b < beats; b++) {
      dh_cplx_t column[DH_N_ANT];
      unsigned tone, index;
      if (fscanf(in, "%255s %x %d", hex, &user, &last) != 3 || !parse_beat(hex, column)) {
        fprintf(stderr, "ERROR: bad channel beat in %s\n", argv[1]);
        return 1;
      }
      tone = user & 0xfff;
      index = (user >> 12) & 7;
      if (tone >= DH_N_TONES || index >= DH_N_ANT) {
        fprintf(stderr, "ERROR: channel beat outside the build in %s\n", argv[1]);
        return 1;
      }
      for (int r = 0; r < DH_N_ANT; r++) {
        h[tone][index][r] = column[r];
      }
      if (index == 0) {
        nvar[tone] = (user >> 15) & 0xffff;
      }
      if (index == DH_N_ANT - 1) {
        written[tone] = 1;
      }
    }

    /* Vectors on the set's bank; the first set after reset loads into bank 0 */
    for (int v = 0; v < set_vectors; v++) {
      dh_cplx_t y[DH_N_ANT];
      dh_llr_t llr;
      unsigned tone;
      uint32_t tuser;
      if (fscanf(in, "%255s %x %d", hex, &user, &last) != 3 || !parse_beat(hex, y)) {
        fprintf(stderr, "ERROR: bad vector in %s\n", argv[1]);
        return 1;
      }
      tone = user & 0xfff;
      if (tone >= DH_N_TONES || !written[tone]) {
        fprintf(stderr, "ERROR: vector on a tone that was not written in %s\n", argv[1]);
        return 1;
      }
      dh_preproc(h[tone], nvar[tone], &rec);
      dh_detect(&rec, y, &cfg, DH_ERR_NONE, &llr);

      for (int lane = DH_N_LANES - 1; lane >= 0; lane--) {
        fprintf(out, "%02x", llr.llr[lane] & 0xff);
      }
      fputc(' ', out);
      {
        uint32_t keep = 0;
        for (int lane = 0; lane < DH_N_LANES; lane++) {
          keep |= (uint32_t)(llr.keep[lane] != 0) << lane;
        }
        fprintf(out, "%0*x", DH_N_LANES / 4, keep);
      }
      tuser = (user & 0x0fffffff) | ((uint32_t)(set & 1) << 28);
      fprintf(out, " %08x %d\n", tuser, last);
      vectors++;
    }
  }
  fclose(in);
  fclose(out);
  printf("C model: %d sets, %ld vectors\n", sets, vectors);
  return 0;
}
