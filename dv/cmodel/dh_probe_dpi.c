/* DPI-C wrapper of the preprocessing probe */
#include "dh_probe.h"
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

#ifdef __cplusplus
}
#endif
