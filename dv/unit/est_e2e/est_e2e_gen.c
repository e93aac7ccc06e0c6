/* The estimator bench's packet generator, with a record of the QAM levels it sends */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>

static double recorded_sqrt(double value);
static uint64_t next_random_(void);

/* The generator draws each QAM point as sqrt of its scale followed by two random_below(side) calls, I then
   Q. We hook those two functions by macro, so that its source is compiled unchanged: the generator's own
   next_random(void) becomes next_random_void(), and every call next_random() lands in next_random_(). */
#define sqrt(value) recorded_sqrt(value)
#define next_random(...) next_random_##__VA_ARGS__()
#include "../est_top/est_top_gen.c"
#undef sqrt
#undef next_random

#ifdef __cplusplus
extern "C" {
#endif

static struct {
  int capture;
  int side;
  int pending;
  int16_t *levels; /* side << 8 | level index, per stream I then Q, vector after vector */
  size_t count;
  size_t capacity;
} record;

/* Side of the square constellation whose scale sqrt(2 (side^2 - 1) / 3) is being taken, or 0. QPSK is
   left out, because its scale sqrt(2) is also taken for the noise. */
static int scale_side(double value) {
  static const int sides[4] = {4, 8, 16, 32};
  int i;
  for (i = 0; i < 4; i++) {
    int m = sides[i];
    if (value == 2.0 * (m * m - 1) / 3.0) {
      return m;
    }
  }
  return 0;
}

static double recorded_sqrt(double value) {
  if (record.capture) {
    int side = scale_side(value);
    if (side) {
      record.side = side;
      record.pending = 2;
    }
  }
  return (sqrt)(value);
}

static uint64_t next_random_(void) {
  uint64_t value = next_random_void();
  if (record.pending) {
    if (record.count == record.capacity) {
      record.capacity = record.capacity ? 2 * record.capacity : 65536;
      record.levels = (int16_t *)realloc(record.levels, record.capacity * sizeof(int16_t));
      if (!record.levels) {
        fprintf(stderr, "ERROR: level record out of memory\n");
        exit(1);
      }
    }
    record.levels[record.count++] = (int16_t)((record.side << 8) | (int)(value % (uint64_t)record.side));
    record.pending--;
  }
  return value;
}

/* est_gen_packet, with the levels of its data symbols recorded when record_levels is set */
void e2e_gen_packet(int tag, int n_data, int modulation, int channel, double snr_db, double amplitude,
                    double phase_step, double slope_step, double walk, int record_levels) {
  record.capture = record_levels;
  record.pending = 0;
  est_gen_packet(tag, n_data, modulation, channel, snr_db, amplitude, phase_step, slope_step, walk);
  record.capture = 0;
  record.pending = 0;
}

void e2e_gen_record_clear(void) { record.count = 0; }

/* Data vectors recorded so far */
int e2e_gen_recorded(void) { return (int)(record.count / (2 * N_ANT)); }

/* Level index (0 the most negative) of axis (0 I, 1 Q) of stream in recorded vector, or -1 */
int e2e_gen_level(int vector, int stream, int axis) {
  size_t index = ((size_t)vector * N_ANT + (size_t)stream) * 2 + (size_t)axis;
  if (vector < 0 || stream < 0 || stream >= N_ANT || index >= record.count) {
    return -1;
  }
  return record.levels[index] & 0xFF;
}

/* Constellation side of that value, or 0 */
int e2e_gen_side(int vector, int stream, int axis) {
  size_t index = ((size_t)vector * N_ANT + (size_t)stream) * 2 + (size_t)axis;
  if (vector < 0 || stream < 0 || stream >= N_ANT || index >= record.count) {
    return 0;
  }
  return record.levels[index] >> 8;
}

#ifdef __cplusplus
}
#endif
