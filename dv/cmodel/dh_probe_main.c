/* Command-line driver of the preprocessing probe: seed name and number of pairs */
#include <stdio.h>
#include <math.h>
#include <stdlib.h>

#include "dh_probe.h"

int main(int argc, char **argv) {
  dh_probe_result_t result;
  const char *seed = argc > 1 ? argv[1] : "near_equal_columns";
  int pairs = argc > 2 ? atoi(argv[2]) : 66667;
  int verbose = argc > 3 ? atoi(argv[3]) : 0;

  if (pairs <= 0) {
    printf("ERROR: no pairs to probe\n");
    return 1;
  }
  dh_probe_run(seed, pairs, verbose, &result);
  printf("probe %dx%d seed %s: %d tones, %d with a zero row of Q, %d above 2^-10, worst %.4g (2^%.2f) at "
         "tone %d\n",
         DH_N_ANT, DH_N_ANT, seed, result.tones, result.floored, result.above, result.worst,
         result.worst > 0.0 ? log2(result.worst) : -99.0, result.worst_tone);
  if (result.above > 0) {
    printf("FAIL probe %dx%d: %d of %d tones above 2^-10\n", DH_N_ANT, DH_N_ANT, result.above, result.tones);
    return 1;
  }
  printf("PASS probe %dx%d\n", DH_N_ANT, DH_N_ANT);
  return 0;
}
