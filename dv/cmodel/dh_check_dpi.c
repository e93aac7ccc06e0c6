/* DPI-C wrappers of the model's own checks: the preprocessing probe and the worst case of the search */
#include "dh_probe.h"
#include "dh_worst_case.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void dh_dpi_probe(const char *seed, int pairs, int verbose, int *tones, int *above, int *floored,
                  double *worst) {
  dh_probe_result_t result;
  dh_probe_run(seed, pairs, verbose, &result);
  *tones = result.tones;
  *above = result.above;
  *floored = result.floored;
  *worst = result.worst;
}

/* Counts in the order of dh_worst_result_t */
void dh_dpi_worst_case(int vectors_per_case, int with_ml, int verbose, int *counts) {
  dh_worst_result_t result;
  dh_worst_case_run(vectors_per_case, with_ml, verbose, &result);
  counts[0] = result.vectors;
  counts[1] = result.layers;
  counts[2] = result.order_pairs;
  counts[3] = result.order_errors;
  counts[4] = result.cross_inversions;
  counts[5] = result.list_errors;
  counts[6] = result.kept_saturated;
  counts[7] = result.largest_kept;
  counts[8] = result.bits;
  counts[9] = result.bits_masked;
  counts[10] = result.bit_errors;
}

#ifdef __cplusplus
}
#endif
