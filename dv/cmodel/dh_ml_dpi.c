/* DPI-C wrapper of the exact ML search for the top-level testbench */
#include "dh_ml_search.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ML bit of every used lane, and a mask of the lanes whose ML decision wins by DH_ML_MARGIN of the largest column energy.
   h_re and h_im hold h[column][row] at column N_ANT + row. */
void dh_dpi_ml_bits(const int *h_re, const int *h_im, const int *y_re, const int *y_im, const int *modulation,
                    svBitVecVal *bits, svBitVecVal *mask) {
  dh_cplx_t h[DH_N_ANT][DH_N_ANT];
  dh_cplx_t y[DH_N_ANT];
  int mods[DH_N_ANT];
  dh_ml_result_t ml;
  double margin;
  int c, r, lane;

  for (c = 0; c < DH_N_ANT; c++) {
    for (r = 0; r < DH_N_ANT; r++) {
      h[c][r].re = h_re[c * DH_N_ANT + r];
      h[c][r].im = h_im[c * DH_N_ANT + r];
    }
    y[c].re = y_re[c];
    y[c].im = y_im[c];
    mods[c] = modulation[c] & 3;
  }
  dh_ml_search((const dh_cplx_t(*)[DH_N_ANT])h, y, mods, &ml);
  margin = dh_ml_margin((const dh_cplx_t(*)[DH_N_ANT])h);
  for (lane = 0; lane < (DH_N_LANES + 31) / 32; lane++) {
    bits[lane] = 0;
    mask[lane] = 0;
  }
  for (lane = 0; lane < DH_N_LANES; lane++) {
    if (ml.used[lane] && ml.margin[lane] >= margin) {
      mask[lane >> 5] |= 1u << (lane & 31);
      if (ml.bit[lane]) {
        bits[lane >> 5] |= 1u << (lane & 31);
      }
    }
  }
}

#ifdef __cplusplus
}
#endif
