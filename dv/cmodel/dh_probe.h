/* Random probe of the preprocessing accuracy on nearly dependent columns */
#ifndef DH_PROBE_H
#define DH_PROBE_H

#include <stdint.h>

#include "dh_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Tones above this share of the largest element fail the probe */
#define DH_PROBE_LIMIT (1.0 / 1024.0)

typedef struct {
  int tones;
  int above;        /* tones whose deviation exceeds DH_PROBE_LIMIT */
  int floored;      /* tones with a zero row of Q (a floored row or a zero column) */
  double worst;     /* largest deviation over the largest element */
  int worst_tone;
} dh_probe_result_t;

uint64_t dh_probe_seed(const char *name);
double dh_probe_rhr_ratio(const dh_cplx_t h[DH_N_ANT][DH_N_ANT], int64_t nvar, const dh_rec_t *rec);
void dh_probe_near_pair(uint64_t *state, dh_cplx_t h[DH_N_ANT][DH_N_ANT]);
void dh_probe_run(const char *seed_name, int pairs, int verbose, dh_probe_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
