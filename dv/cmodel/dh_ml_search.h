/* Exact max-log ML search in double precision, independent of the bit-exact model */
#ifndef DH_ML_SEARCH_H
#define DH_ML_SEARCH_H

#include "dh_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Bits of the ML symbol vector by lane (8 stream + bit, I bits first, Gray labels), and for each lane
   the metric of the best vector with the other bit value less the ML metric, in units of |y|^2 */
typedef struct {
  double metric;
  int bit[DH_N_LANES];
  double margin[DH_N_LANES];
  int used[DH_N_LANES];
} dh_ml_result_t;

/* LLR signs are compared with ML where the ML decision of the bit wins by at least this share of the
   largest column energy. An estimate error of one LSB (2^-8 grid units) moves the metric difference of two
   neighbouring points by about 2^-6 r_ii^2 / a^2, so closer decisions are left to the rounding. */
#define DH_ML_MARGIN (1.0 / 256.0)

/* Smallest ML margin (|y|^2) at which an LLR sign is compared, for channel h */
double dh_ml_margin(const dh_cplx_t h[DH_N_ANT][DH_N_ANT]);

/* h[column][row] and y with LSB 2^-12, modulation by stream */
void dh_ml_search(const dh_cplx_t h[DH_N_ANT][DH_N_ANT], const dh_cplx_t y[DH_N_ANT],
                  const int modulation[DH_N_ANT], dh_ml_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
