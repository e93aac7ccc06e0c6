/* Full-scale y over the strongest channels the formats carry, checked inside the model */
#ifndef DH_WORST_CASE_H
#define DH_WORST_CASE_H

#include "dh_model.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  int vectors;
  int layers;           /* layers whose output list was checked */
  int order_pairs;      /* child pairs of one parent on one axis compared at the root and the last layer */
  int order_errors;     /* a child nearer to the unclamped estimate on its axis with a higher metric */
  int cross_inversions; /* pairs whose metric order differs from the 2-D distance of the unclamped estimate */
  int list_errors;      /* output lists that differ from the K smallest unbounded keys */
  int kept_saturated;   /* kept entries at MET_MAX */
  int largest_kept;     /* largest metric any kept entry had */
  int bits;             /* LLR signs compared with ML */
  int bits_masked;      /* used lanes left out because the ML decision wins by less than the margin */
  int bit_errors;
} dh_worst_result_t;

/* Channel of the worst case: 0 the strongest diagonal, 1 every element at its largest magnitude */
void dh_worst_channel(int kind, dh_cplx_t h[DH_N_ANT][DH_N_ANT]);
/* Full-scale y number n: sign pattern p = (n / 2) 40503 mod 2^(2 N_ANT) sets the sign of component 2s + c
   (c 0 for I, 1 for Q) of antenna s; every component is saturated for even n, and for odd n the Q
   component takes (7919 n + 104729 s) mod 65536 - 32768 instead */
void dh_worst_y(int n, dh_cplx_t y[DH_N_ANT]);
/* vectors_per_case y of dh_worst_y for each channel, noise variance (0 and 65535) and modulation (QPSK to
   256-QAM on every stream, then stream s at modulation s mod 4); with_ml 0 leaves out the comparison with
   ML */
void dh_worst_case_run(int vectors_per_case, int with_ml, int verbose, dh_worst_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
