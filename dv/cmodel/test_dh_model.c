/* Self-tests of the reference model on cases worked by hand from the specification */
#include <stdio.h>
#include <string.h>

#include "dh_model.h"

static int checks;
static int failures;

static void check(const char *name, long long got, long long expected) {
  checks++;
  if (got != expected) {
    failures++;
    printf("FAIL %s: got %lld, expected %lld\n", name, got, expected);
  }
}

static dh_cplx_t cplx(int64_t re, int64_t im) {
  dh_cplx_t c;
  c.re = re;
  c.im = im;
  return c;
}

static void check_cplx(const char *name, dh_cplx_t got, int64_t re, int64_t im) {
  char label[128];
  snprintf(label, sizeof(label), "%s.re", name);
  check(label, got.re, re);
  snprintf(label, sizeof(label), "%s.im", name);
  check(label, got.im, im);
}

static dh_layer_param_t plain_param(int modulation, int64_t gain, int64_t ztg_re, int64_t ztg_im) {
  dh_layer_param_t p;
  memset(&p, 0, sizeof(p));
  p.k = DH_K_MAX;
  p.t1 = 3277;
  p.t2 = 4915;
  p.tb = 1872;
  p.modulation = modulation;
  p.gain = gain;
  p.weight = 65536;
  p.ztg = cplx(ztg_re, ztg_im);
  return p;
}

static void check_box(const char *name, int modulation, int64_t gain, int tb, int64_t e_re, int64_t e_im,
                      int lo_i, int hi_i, int lo_q, int hi_q) {
  dh_layer_param_t p = plain_param(modulation, gain, 0, 0);
  dh_box_t box;
  char label[128];
  p.tb = tb;
  dh_box(&p, cplx(e_re, e_im), &box);
  snprintf(label, sizeof(label), "%s lo I", name);
  check(label, box.lo[0], lo_i);
  snprintf(label, sizeof(label), "%s hi I", name);
  check(label, box.hi[0], hi_i);
  snprintf(label, sizeof(label), "%s lo Q", name);
  check(label, box.lo[1], lo_q);
  snprintf(label, sizeof(label), "%s hi Q", name);
  check(label, box.hi[1], hi_q);
}

/* Corner a shrunk box drops, as offsets from its low bounds */
static void check_drop(const char *name, int modulation, int64_t gain, int64_t e_re, int64_t e_im, int dropped,
                       int drop_i, int drop_q) {
  dh_layer_param_t p = plain_param(modulation, gain, 0, 0);
  dh_box_t box;
  char label[128];
  dh_box(&p, cplx(e_re, e_im), &box);
  snprintf(label, sizeof(label), "%s dropped", name);
  check(label, box.dropped, dropped);
  if (dropped) {
    snprintf(label, sizeof(label), "%s drop I", name);
    check(label, box.drop[0], drop_i);
    snprintf(label, sizeof(label), "%s drop Q", name);
    check(label, box.drop[1], drop_q);
  }
}

/* Valid mask of a root's children at e = ztg, and every valid child's symbol from the box's low bounds */
static void check_children(const char *name, int modulation, int64_t gain, int tb, int64_t e_re, int64_t e_im,
                           int lo_i, int lo_q, int mask) {
  dh_layer_param_t p = plain_param(modulation, gain, e_re, e_im);
  int levels = dh_levels(modulation);
  dh_children_t ch;
  dh_surv_t root;
  char label[96];
  int slot, seen = 0;
  p.tb = tb;
  memset(&root, 0, sizeof(root));
  root.valid = 1;
  dh_child_gen(&p, DH_N_ANT - 1, 0, &root, &ch);
  for (slot = 0; slot < DH_N_CHILD; slot++) {
    seen |= ch.valid[slot] << slot;
    if (ch.valid[slot]) {
      snprintf(label, sizeof(label), "%s slot %d sym", name, slot);
      check_cplx(label, ch.sym[slot], 2 * (lo_i + (slot & 3)) - (levels - 1), 2 * (lo_q + (slot >> 2)) - (levels - 1));
    }
  }
  snprintf(label, sizeof(label), "%s valid mask", name);
  check(label, seen, mask);
}

static void test_primitives(void) {
  static const int gray[16] = {0, 1, 3, 2, 6, 7, 5, 4, 12, 13, 15, 14, 10, 11, 9, 8};
  int k;

  /* halves round towards plus infinity */
  check("rnd(5,1)", dh_rnd(5, 1), 3);
  check("rnd(-5,1)", dh_rnd(-5, 1), -2);
  check("rnd(-6,2)", dh_rnd(-6, 2), -1);
  check("rnd(-7,2)", dh_rnd(-7, 2), -2);
  check("rnd(7,2)", dh_rnd(7, 2), 2);
  check("rnd(-1,4)", dh_rnd(-1, 4), 0);
  check("rnd(-8,4)", dh_rnd(-8, 4), 0);
  check("rnd(-9,4)", dh_rnd(-9, 4), -1);
  check("sat(40000,16)", dh_sat(40000, 16), 32767);
  check("sat(-40000,16)", dh_sat(-40000, 16), -32768);
  check("sat(-32768,16)", dh_sat(-32768, 16), -32768);
  check("usat(-3,5)", dh_usat(-3, 5), 0);
  check("usat(40,5)", dh_usat(40, 5), 31);

  /* isqrt and division are exact */
  check("isqrt(0)", dh_isqrt(0), 0);
  check("isqrt(1)", dh_isqrt(1), 1);
  check("isqrt(3)", dh_isqrt(3), 1);
  check("isqrt(4)", dh_isqrt(4), 2);
  check("isqrt(16383)", dh_isqrt(16383), 127);
  check("isqrt(16384)", dh_isqrt(16384), 128);
  check("isqrt(2^31-1)", dh_isqrt(2147483647LL), 46340);
  check("isqrt(2^34-1)", dh_isqrt((1LL << 34) - 1), 131071);
  check("isqrt(2^34)", dh_isqrt(1LL << 34), 131072);
  check("isqrt(18454528)", dh_isqrt(18454528), 4295);
  check("isqrt(4295^2)", dh_isqrt(4295LL * 4295), 4295);
  check("isqrt(4295^2-1)", dh_isqrt(4295LL * 4295 - 1), 4294);
  check("div(2^28,128)", dh_div(1LL << 28, 128), 2097152);
  check("div(2^28,4097)", dh_div(1LL << 28, 4097), 65520);
  check("div(2^28,4295)", dh_div(1LL << 28, 4295), 62499);
  check("div(2^22,1638)", dh_div(1LL << 22, 1638), 2560);

  /* Gray labels, and the 16-QAM example of the specification */
  for (k = 0; k < 16; k++) {
    char label[32];
    snprintf(label, sizeof(label), "gray(%d)", k);
    check(label, dh_gray(k), gray[k]);
  }
  check("16-QAM I=+1 label", dh_gray(2), 3);
  check("16-QAM I=-1 label", dh_gray(1), 1);

  /* constellation constants against the table */
  check("ka 256", dh_ka[3], 53405);
  check("ia2 16", dh_ia2[1], 104858);
  check("kr 64/16", dh_kr[2][1], 33577);
  check("levels 64", dh_levels(DH_MOD_64QAM), 8);
  check("bits 256", dh_bits_per_axis(DH_MOD_256QAM), 4);
}

static void test_slicing(void) {
  dh_layer_param_t p = plain_param(DH_MOD_16QAM, 4096, 0, 0);
  dh_box_t box;
  static const struct {
    int modulation;
    int64_t e;
    int k0;
  } cases[] = {
      {DH_MOD_16QAM, 0, 2},      /* boundary goes to the higher level */
      {DH_MOD_16QAM, -1, 1},
      {DH_MOD_16QAM, 512, 3},    /* boundary at +2.0 */
      {DH_MOD_16QAM, 511, 2},
      {DH_MOD_16QAM, -512, 1},
      {DH_MOD_16QAM, -513, 0},
      {DH_MOD_16QAM, 10000, 3},  /* clamped */
      {DH_MOD_16QAM, -10000, 0},
      {DH_MOD_QPSK, 0, 1},
      {DH_MOD_QPSK, -1, 0},
      {DH_MOD_64QAM, 256, 4},
      {DH_MOD_64QAM, -1536, 1},  /* -6.0, boundary between levels 0 and 1 */
      {DH_MOD_256QAM, 3583, 14}, /* just under +14.0 */
      {DH_MOD_256QAM, 3584, 15},
  };
  unsigned n;
  for (n = 0; n < sizeof(cases) / sizeof(cases[0]); n++) {
    char label[64];
    p.modulation = cases[n].modulation;
    dh_box(&p, cplx(cases[n].e, cases[n].e), &box);
    snprintf(label, sizeof(label), "slice mod %d e %lld I", cases[n].modulation, (long long)cases[n].e);
    check(label, box.k0[0], cases[n].k0);
    snprintf(label, sizeof(label), "slice mod %d e %lld Q", cases[n].modulation, (long long)cases[n].e);
    check(label, box.k0[1], cases[n].k0);
  }
}

static void test_clusters(void) {
  dh_layer_param_t p = plain_param(DH_MOD_16QAM, 4096, 0, 0);
  dh_box_t box;
  int grow_i = DH_N_CAND >= 12;
  int grow_q = DH_N_CAND >= 16;

  /* e = (4.4, 1.9): every cluster removed, each axis keeps its own better window */
  dh_box(&p, cplx(1126, 486), &box);
  check("e(4.4,1.9) fallback", box.fallback, 1);
  check("e(4.4,1.9) k0 I", box.k0[0], 3);
  check("e(4.4,1.9) k0 Q", box.k0[1], 2);
  check("e(4.4,1.9) box lo I", box.box_lo[0], 2);
  check("e(4.4,1.9) box hi I", box.box_hi[0], 3);
  check("e(4.4,1.9) box lo Q", box.box_lo[1], 2);
  check("e(4.4,1.9) box hi Q", box.box_hi[1], 3);
  check("e(4.4,1.9) near high I", box.near_high[0], 1);
  check("e(4.4,1.9) near high Q", box.near_high[1], 0);
  check_box("e(4.4,-1.9)", DH_MOD_16QAM, 4096, 1872, 1126, -486, 2, 3, 0, 1);
  check_box("e(-4.4,1.9)", DH_MOD_16QAM, 4096, 1872, -1126, 486, 0, 1, 2, 3);
  /* weak layer: both axes grow at the low side, 3 x 3 fits every cap */
  check_box("e(4.4,1.9) grow", DH_MOD_16QAM, 3276, 1872, 1126, 486, 1, 3, 1, 3);
  check_box("e(4.4,1.9) shrink", DH_MOD_16QAM, 4916, 1872, 1126, 486, 2, 3, 2, 3);
  /* 64-QAM e = (4.4, 1.9): I k0 = 5, windows 4 and 5 */
  check_box("64 e(4.4,1.9)", DH_MOD_64QAM, 4096, 1872, 1126, 486, 5, 7, 4, 5);

  /* on a point, 3 levels a side; exactly at the box centre counts as near high */
  check_box("16 e(1,1)", DH_MOD_16QAM, 4096, 1872, 256, 256, 1, 3, 1, 3);
  /* a strong layer keeps the box and drops the corner farthest from the estimate */
  check_box("16 e(1,1) shrink", DH_MOD_16QAM, 4916, 1872, 256, 256, 1, 3, 1, 3);
  check_drop("16 e(1,1) shrink", DH_MOD_16QAM, 4916, 256, 256, 1, 0, 0);
  check_box("16 e(1,1) grow", DH_MOD_16QAM, 3276, 1872, 256, 256, grow_i ? 0 : 1, 3, grow_q ? 0 : 1, 3);
  check_box("16 e(-1,-1) grow", DH_MOD_16QAM, 3276, 1872, -256, -256, 0, grow_i ? 3 : 2, 0, grow_q ? 3 : 2);
  check_box("16 e(-1,-1) shrink", DH_MOD_16QAM, 4916, 1872, -256, -256, 0, 2, 0, 2);
  check_drop("16 e(-1,-1) shrink", DH_MOD_16QAM, 4916, -256, -256, 1, 0, 0);
  check_drop("e(4.4,1.9) shrink", DH_MOD_16QAM, 4916, 1126, 486, 0, 0, 0);
  check_box("16 gain at t1 no sizing", DH_MOD_16QAM, 3277, 1872, 256, 256, 1, 3, 1, 3);
  check_box("16 gain at t2 no sizing", DH_MOD_16QAM, 4915, 1872, 256, 256, 1, 3, 1, 3);
  check_box("64 e(1,1) grow high", DH_MOD_64QAM, 0, 1872, 256, 256, 3, grow_i ? 6 : 5, 3, grow_q ? 6 : 5);
  check_box("64 e(0.98) grow low", DH_MOD_64QAM, 0, 1872, 250, 250, grow_i ? 2 : 3, 5, grow_q ? 2 : 3, 5);
  check_box("64 e(1,1) shrink low", DH_MOD_64QAM, 65535, 1872, 256, 256, 3, 5, 3, 5);
  check_drop("64 e(1,1) shrink low", DH_MOD_64QAM, 65535, 256, 256, 1, 0, 0);
  check_box("64 e(0.98) shrink high", DH_MOD_64QAM, 65535, 1872, 250, 250, 3, 5, 3, 5);
  check_drop("64 e(0.98) shrink high", DH_MOD_64QAM, 65535, 250, 250, 1, 2, 2);
  /* grow uses the new I width for the Q test */
  check_box("64 e(1,0.98) grow", DH_MOD_64QAM, 0, 1872, 256, 250, 3, grow_i ? 6 : 5, grow_q ? 2 : 3, 5);

  /* removal threshold around a product of ratios of 1/9 */
  check_box("tb 7281 keeps", DH_MOD_16QAM, 4096, 7281, 256, 256, 1, 3, 1, 3);
  check_box("tb 7282 removes all", DH_MOD_16QAM, 4096, 7282, 256, 256, 1, 2, 1, 2);
  /* a zero ratio is kept with tb = 0 only */
  check_box("tb 0 keeps zero ratio", DH_MOD_16QAM, 4096, 0, 0, 0, 1, 3, 1, 3);
  check_box("tb 1 drops zero ratio", DH_MOD_16QAM, 4096, 1, 0, 0, 1, 2, 1, 2);
  /* part removal: I windows 1 and 2 kept with Q window 1 only */
  check_box("e(1.78,0)", DH_MOD_16QAM, 4096, 1872, 456, 0, 1, 3, 1, 2);
  check_box("e(1.95,0)", DH_MOD_16QAM, 4096, 1872, 500, 0, 2, 3, 1, 2);

  /* QPSK never grows and never shrinks */
  check_box("QPSK grow", DH_MOD_QPSK, 0, 1872, 0, 0, 0, 1, 0, 1);
  check_box("QPSK shrink", DH_MOD_QPSK, 65535, 1872, 100, -100, 0, 1, 0, 1);
  /* far outside the constellation */
  check_box("256 far out", DH_MOD_256QAM, 4096, 1872, 100000, -100000, 14, 15, 0, 1);
  {
    dh_layer_param_t p = plain_param(DH_MOD_256QAM, 4096, 0, 0);
    dh_box_t box;
    dh_box(&p, cplx(100000, -100000), &box);
    check_cplx("256 far out es", box.es, 4352, -4352);
    dh_box(&p, cplx(-300, 4351), &box);
    check_cplx("256 inside es", box.es, -300, 4351);
  }
}

static void test_shrink(void) {
  /* 16-QAM with every cluster kept (tb = 0): k0 of 1 or 2 gives a 3-level axis, 0 or 3 a 2-level one */
  check_box("3x3 above", DH_MOD_16QAM, 65535, 0, 400, 300, 1, 3, 1, 3);
  check_drop("3x3 above", DH_MOD_16QAM, 65535, 400, 300, 1, 0, 0);
  check_children("3x3 above", DH_MOD_16QAM, 65535, 0, 400, 300, 1, 1, 0x0776);
  check_drop("3x3 below", DH_MOD_16QAM, 65535, 100, 200, 1, 2, 2);
  check_children("3x3 below", DH_MOD_16QAM, 65535, 0, 100, 200, 1, 1, 0x0377);
  /* I exactly at the box centre (+1.0) counts as near high, Q one LSB below it does not */
  check_drop("3x3 centre", DH_MOD_16QAM, 65535, 256, 255, 1, 0, 2);
  check_children("3x3 centre", DH_MOD_16QAM, 65535, 0, 256, 255, 1, 1, 0x0677);
  check_drop("3x3 centre both", DH_MOD_16QAM, 65535, -256, -256, 1, 0, 0);
  check_children("3x3 centre both", DH_MOD_16QAM, 65535, 0, -256, -256, 0, 0, 0x0776);

  /* 3 x 2: I box 0..2 with e below its centre, Q box 2..3 with e above its centre */
  check_box("3x2", DH_MOD_16QAM, 65535, 0, -300, 700, 0, 2, 2, 3);
  check_drop("3x2", DH_MOD_16QAM, 65535, -300, 700, 1, 2, 0);
  check_children("3x2", DH_MOD_16QAM, 65535, 0, -300, 700, 0, 2, 0x0073);
  /* 2 x 3: I box 0..1 below its centre, Q box 0..2 exactly at its centre */
  check_box("2x3", DH_MOD_16QAM, 65535, 0, -700, -256, 0, 1, 0, 2);
  check_drop("2x3", DH_MOD_16QAM, 65535, -700, -256, 1, 1, 0);
  check_children("2x3", DH_MOD_16QAM, 65535, 0, -700, -256, 0, 0, 0x0331);

  /* 4 points never shrink */
  check_drop("16 2x2 strong", DH_MOD_16QAM, 65535, 700, 700, 0, 0, 0);
  check_children("16 2x2 strong", DH_MOD_16QAM, 65535, 0, 700, 700, 2, 2, 0x0033);
  check_drop("QPSK strong", DH_MOD_QPSK, 65535, 100, -100, 0, 0, 0);
  check_children("QPSK strong", DH_MOD_QPSK, 65535, 0, 100, -100, 0, 0, 0x0033);
  check_children("QPSK strong centre", DH_MOD_QPSK, 65535, 0, 0, 0, 0, 0, 0x0033);

  /* the gain must exceed t2, and a weak or middle layer never drops a point */
  check_drop("3x3 gain at t2", DH_MOD_16QAM, 4915, 400, 300, 0, 0, 0);
  check_children("3x3 gain at t2", DH_MOD_16QAM, 4915, 0, 400, 300, 1, 1, 0x0777);
  check_drop("3x3 gain t2 + 1", DH_MOD_16QAM, 4916, 400, 300, 1, 0, 0);
  check_drop("3x3 gain below t1", DH_MOD_16QAM, 3276, 400, 300, 0, 0, 0);

  /* 256-QAM 3 x 3 inside the constellation: box 7..9 on both axes, centre +1.0 */
  check_box("256 3x3", DH_MOD_256QAM, 65535, 0, 300, 200, 7, 9, 7, 9);
  check_drop("256 3x3", DH_MOD_256QAM, 65535, 300, 200, 1, 0, 2);
  check_children("256 3x3", DH_MOD_256QAM, 65535, 0, 300, 200, 7, 7, 0x0677);
}

static void test_ped(void) {
  dh_layer_param_t p;
  dh_children_t ch;
  dh_surv_t root;

  /* dI = 100 gives rnd(10000, 10) = 10, dQ = -256 gives 64 */
  check("ped basic", dh_ped(65536, cplx(356, 0), cplx(1, 1)), 2560 + 16384);
  /* per axis rnd(3136, 10) = 3, then rnd(384 3, 8) = 5 (4.5 up); the joint sum would give 9 */
  check("ped per axis halves", dh_ped(384, cplx(312, -312), cplx(1, -1)), 10);
  /* largest square: dI = 2 M 256 at 256-QAM, rnd(2^26, 10) = 2^16 */
  check("ped largest dI", dh_ped(1, cplx(4352, 0), cplx(-15, 1)), 256);
  check("ped largest weight", dh_ped((1 << 24) - 1, cplx(4352, -4352), cplx(-15, 15)),
        2 * (((int64_t)1 << 32) - 256));
  check("ped zero", dh_ped(12345, cplx(768, -256), cplx(3, -1)), 0);

  /* children of the root: QPSK at e = (1.414, -1.414) in grid units, weight 0.5 */
  p = plain_param(DH_MOD_QPSK, 4096, 362, -362);
  p.weight = 32768;
  memset(&root, 0, sizeof(root));
  root.valid = 1;
  dh_child_gen(&p, DH_N_ANT - 1, 0, &root, &ch);
  check("child slot 0 valid", ch.valid[0], 1);
  check("child slot 1 valid", ch.valid[1], 1);
  check("child slot 2 valid", ch.valid[2], 0);
  check("child slot 4 valid", ch.valid[4], 1);
  check("child slot 5 valid", ch.valid[5], 1);
  check("child slot 15 valid", ch.valid[15], 0);
  check_cplx("child slot 0 sym", ch.sym[0], -1, -1);
  check_cplx("child slot 1 sym", ch.sym[1], 1, -1);
  check_cplx("child slot 4 sym", ch.sym[4], -1, 1);
  check_cplx("child slot 5 sym", ch.sym[5], 1, 1);
  check("child slot 0 metric", ch.metric[0], 49152);
  check("child slot 1 metric", ch.metric[1], 2816);
  check("child slot 4 metric", ch.metric[4], 95488);
  check("child slot 5 metric", ch.metric[5], 49152);

  /* 16-QAM far outside: es = (1280, 1280), so the corner is nearest and no metric saturates */
  p = plain_param(DH_MOD_16QAM, 4096, 100000, 100000);
  dh_child_gen(&p, DH_N_ANT - 1, 0, &root, &ch);
  check_cplx("far slot 5 sym", ch.sym[5], 3, 3);
  check("far slot 0 metric", ch.metric[0], 2 * 262144);
  check("far slot 1 metric", ch.metric[1], 65536 + 262144);
  check("far slot 4 metric", ch.metric[4], 262144 + 65536);
  check("far slot 5 metric", ch.metric[5], 2 * 65536);
  p = plain_param(DH_MOD_QPSK, 4096, 362, -362);
  p.weight = 32768;

  /* parent metric saturates at MET_MAX */
  root.metric = DH_MET_MAX - 5;
  dh_child_gen(&p, DH_N_ANT - 1, 3, &root, &ch);
  check("child metric saturates", ch.metric[4], DH_MET_MAX);
  check("child rank", ch.rank, 3);

  /* an invalid survivor has no children */
  root.valid = 0;
  dh_child_gen(&p, DH_N_ANT - 1, 0, &root, &ch);
  check("invalid survivor slot 0", ch.valid[0], 0);
  check("invalid survivor slot 5", ch.valid[5], 0);
}

static void test_estimate(void) {
  dh_layer_param_t p = plain_param(DH_MOD_16QAM, 4096, 300, -200);
  dh_surv_t s;
  dh_cplx_t e;
  memset(&s, 0, sizeof(s));
  /* acc = (ztg << 4) - rhog s, rhog = (0.5 + 0.25j) at 2^-12, s = (3 - 1j) */
  p.rhog[0] = cplx(2048, 1024);
  s.sym[1] = cplx(3, -1);
  e = dh_estimate(&p, 0, &s);
  /* rhog s = (6144 + 1024) + j(-2048 + 3072) = 7168 + 1024j; acc = (4800 - 7168, -3200 - 1024) */
  check_cplx("estimate", e, dh_rnd(4800 - 7168, 4), dh_rnd(-3200 - 1024, 4));
  check_cplx("estimate values", e, -148, -264);
  /* exact halves: acc = -8 rounds to 0 */
  p.ztg = cplx(0, 0);
  p.rhog[0] = cplx(8, 0);
  s.sym[1] = cplx(1, 1);
  e = dh_estimate(&p, 0, &s);
  check_cplx("estimate half", e, 0, 0);
  /* the root takes ztg as it is */
  p.ztg = cplx(-12345, 777);
  e = dh_estimate(&p, DH_N_ANT - 1, &s);
  check_cplx("estimate root", e, -12345, 777);
}

static void test_selection(void) {
  dh_layer_param_t p = plain_param(DH_MOD_16QAM, 4096, 256, 256);
  dh_list_t in, out;
  static const int slots[9] = {0, 1, 2, 4, 5, 6, 8, 9, 10};
  int limit, n;

  /* weight 0: every child has its parent's metric less that of position 0, so the index decides */
  p.weight = 0;
  p.k = DH_K_MAX;
  memset(&in, 0, sizeof(in));
  in.entry[0].valid = 1;
  in.entry[0].metric = 3;
  in.entry[0].sym[1] = cplx(-3, -3);
  in.entry[1].valid = 1;
  in.entry[1].metric = 5;
  in.entry[1].sym[1] = cplx(3, 3);
  dh_layer(&p, 0, &in, &out);
  limit = DH_K_MAX < 18 ? DH_K_MAX : 18;
  for (n = 0; n < DH_K_MAX; n++) {
    char label[64];
    int from_first = n < 9;
    int slot = slots[n % 9];
    snprintf(label, sizeof(label), "select %d valid", n);
    check(label, out.entry[n].valid, n < limit);
    if (n < limit) {
      snprintf(label, sizeof(label), "select %d metric", n);
      check(label, out.entry[n].metric, from_first ? 0 : 2);
      snprintf(label, sizeof(label), "select %d parent sym", n);
      check(label, out.entry[n].sym[1].re, from_first ? -3 : 3);
      snprintf(label, sizeof(label), "select %d sym", n);
      check_cplx(label, out.entry[n].sym[0], 2 * (1 + (slot & 3)) - 3, 2 * (1 + (slot >> 2)) - 3);
    } else {
      snprintf(label, sizeof(label), "select %d zero metric", n);
      check(label, out.entry[n].metric, 0);
    }
  }

  /* K register below K_MAX, and an invalid parent in between */
  p.k = 2;
  in.entry[0].valid = 0;
  in.entry[1].sym[1] = cplx(-3, -3);
  in.entry[2] = in.entry[1];
  dh_layer(&p, 0, &in, &out);
  check("K=2 entry 0 valid", out.entry[0].valid, 1);
  check("K=2 entry 0 relative metric", out.entry[0].metric, 2);
  check("K=2 entry 1 valid", out.entry[1].valid, 1);
  check("K=2 entry 2 valid", out.entry[2].valid, 0);
  check_cplx("K=2 entry 1 sym", out.entry[1].sym[0], 1, -1);
  /* K register above K_MAX is limited to K_MAX */
  p.k = 31;
  dh_layer(&p, 0, &in, &out);
  check("K=31 last valid", out.entry[DH_K_MAX - 1].valid, 1);

  /* ordering by metric, ties by index: root QPSK children of the PED test */
  p = plain_param(DH_MOD_QPSK, 4096, 362, -362);
  p.weight = 32768;
  p.k = 4;
  dh_root_list(&in);
  dh_layer(&p, DH_N_ANT - 1, &in, &out);
  check("root order 0 metric", out.entry[0].metric, 2816);
  check_cplx("root order 0 sym", out.entry[0].sym[DH_N_ANT - 1], 1, -1);
  check("root order 1 metric", out.entry[1].metric, 49152);
  check_cplx("root order 1 sym", out.entry[1].sym[DH_N_ANT - 1], -1, -1);
  check("root order 2 metric", out.entry[2].metric, 49152);
  check_cplx("root order 2 sym", out.entry[2].sym[DH_N_ANT - 1], 1, 1);
  check("root order 3 metric", out.entry[3].metric, 95488);
  if (DH_K_MAX > 4) {
    check("root order 4 invalid", out.entry[4].valid, 0);
  }
}

static void set_path(dh_list_t *list, int p, int64_t metric, int layer, dh_cplx_t sym) {
  int i;
  list->entry[p].valid = 1;
  list->entry[p].metric = metric;
  for (i = 0; i < DH_N_ANT; i++) {
    list->entry[p].sym[i] = cplx(1, 1);
  }
  list->entry[p].sym[layer] = sym;
}

static void test_soft_output(void) {
  dh_so_param_t so;
  dh_list_t list;
  dh_llr_t llr;
  int i, s;
  int top = DH_N_ANT - 1;

  /* worked example: 16-QAM stream, best I level 2, nearest b0 = 0 path 0.05 above, inv_nvar 40.0 */
  memset(&so, 0, sizeof(so));
  memset(&list, 0, sizeof(list));
  so.clip = 20;
  so.inv_nvar = 40 * 256;
  for (i = 0; i < DH_N_ANT; i++) {
    so.perm[i] = DH_N_ANT - 1 - i;
  }
  so.modulation[top] = DH_MOD_16QAM; /* stream N_ANT-1 sits in layer 0 */
  set_path(&list, 0, 1000, 0, cplx(1, 1));
  set_path(&list, 1, 1000 + 819, 0, cplx(-1, 1));
  dh_soft_out(&so, &list, &llr);
  check("worked example lane 0", llr.llr[8 * top + 0], -4);
  check("worked example lane 1", llr.llr[8 * top + 1], -20);
  check("worked example lane 2", llr.llr[8 * top + 2], -20);
  check("worked example lane 3", llr.llr[8 * top + 3], -20);
  check("worked example lane 4", llr.llr[8 * top + 4], 0);
  check("worked example keep 3", llr.keep[8 * top + 3], 1);
  check("worked example keep 4", llr.keep[8 * top + 4], 0);
  for (s = 0; s < top; s++) {
    char label[64];
    snprintf(label, sizeof(label), "QPSK stream %d lane 0", s);
    check(label, llr.llr[8 * s + 0], -20);
    snprintf(label, sizeof(label), "QPSK stream %d lane 1", s);
    check(label, llr.llr[8 * s + 1], -20);
    snprintf(label, sizeof(label), "QPSK stream %d keep", s);
    check(label, llr.keep[8 * s + 1] + 2 * llr.keep[8 * s + 2], 1);
  }

  /* the correction favours the outer point: best is position 1 */
  memset(&list, 0, sizeof(list));
  for (i = 0; i < DH_N_ANT; i++) {
    so.corr[i] = 100;
  }
  so.inv_nvar = 65536;
  set_path(&list, 0, 1000, 0, cplx(1, 1));
  set_path(&list, 1, 1050, 0, cplx(3, 3));
  dh_soft_out(&so, &list, &llr);
  /* cm 0 = 1000 - rnd(100 (2 + 2 (N-1)), 4), cm 1 = 1050 - rnd(100 (18 + 2 (N-1)), 4) */
  check("corrected lane 0", llr.llr[8 * top + 0], -20);
  check("corrected lane 1", llr.llr[8 * top + 1], 2);
  check("corrected lane 2", llr.llr[8 * top + 2], -20);
  check("corrected lane 3", llr.llr[8 * top + 3], 2);

  /* equal corrected metrics give magnitude 1; a large gap gives 31; ties go to position 0 */
  for (i = 0; i < DH_N_ANT; i++) {
    so.corr[i] = 0;
  }
  memset(&list, 0, sizeof(list));
  set_path(&list, 0, 500, 0, cplx(-3, 1));
  set_path(&list, 1, 500, 0, cplx(-1, 1));
  set_path(&list, 2, 900000, 0, cplx(-3, -3));
  dh_soft_out(&so, &list, &llr);
  check("tie lane 1", llr.llr[8 * top + 1], 1);
  check("tie lane 0", llr.llr[8 * top + 0], 20);
  check("large gap lane 2", llr.llr[8 * top + 2], -31);
  check("large gap lane 3", llr.llr[8 * top + 3], -31);

  /* 256-QAM labels: I level 5 (0111), Q level 12 (1010), single path gives the clip */
  memset(&so, 0, sizeof(so));
  memset(&list, 0, sizeof(list));
  so.clip = 9;
  for (i = 0; i < DH_N_ANT; i++) {
    so.perm[i] = i;
    so.modulation[i] = DH_MOD_QPSK;
  }
  so.modulation[0] = DH_MOD_256QAM;
  so.modulation[1] = DH_MOD_64QAM;
  set_path(&list, 0, 7, 0, cplx(-5, 9));
  list.entry[0].sym[1] = cplx(5, -7); /* 64-QAM level 6 (101), level 0 (000) */
  dh_soft_out(&so, &list, &llr);
  {
    static const int expect256[8] = {9, -9, -9, -9, -9, 9, -9, 9};
    static const int expect64[6] = {-9, 9, -9, 9, 9, 9};
    for (i = 0; i < 8; i++) {
      char label[64];
      snprintf(label, sizeof(label), "256-QAM lane %d", i);
      check(label, llr.llr[i], expect256[i]);
      snprintf(label, sizeof(label), "256-QAM keep %d", i);
      check(label, llr.keep[i], 1);
    }
    for (i = 0; i < 8; i++) {
      char label[64];
      snprintf(label, sizeof(label), "64-QAM lane %d", i);
      check(label, llr.llr[8 + i], i < 6 ? expect64[i] : 0);
      snprintf(label, sizeof(label), "64-QAM keep %d", i);
      check(label, llr.keep[8 + i], i < 6);
    }
  }

  /* an error vector gives zero LLRs with TKEEP by modulation */
  so.err = DH_ERR_UNWRITTEN;
  dh_soft_out(&so, &list, &llr);
  check("error lane 0", llr.llr[0], 0);
  check("error lane 9", llr.llr[9], 0);
  check("error keep 7", llr.keep[7], 1);
  check("error keep 14", llr.keep[14], 0);
}

/* H with a coupled block on streams 0 and 1 (rows 0 and 1) and 1.0 on the diagonal elsewhere */
static void coupled_channel(dh_cplx_t h[DH_N_ANT][DH_N_ANT]) {
  int c;
  memset(h, 0, sizeof(dh_cplx_t) * DH_N_ANT * DH_N_ANT);
  h[0][0] = cplx(2048, 1024);
  h[0][1] = cplx(-1024, 512);
  h[1][0] = cplx(1024, -2048);
  h[1][1] = cplx(3072, 3072);
  for (c = 2; c < DH_N_ANT; c++) {
    h[c][c] = cplx(4096, 0);
  }
}

static void test_preproc(void) {
  dh_cplx_t h[DH_N_ANT][DH_N_ANT];
  dh_rec_t rec;
  int i, r, top = DH_N_ANT - 1;

  /* identity, zero noise: 4096 has 13 bits, so bexp = 2 and R is stored at 4.0. The load makes the
     radicand 2^28 + 2^16, whose root 16385.99 rounds up to 16386, and inv_r = floor(2^28 / 16386) */
  memset(h, 0, sizeof(h));
  for (i = 0; i < DH_N_ANT; i++) {
    h[i][i] = cplx(4096, 0);
  }
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
  check("identity bexp", rec.bexp, 2);
  for (i = 0; i < DH_N_ANT; i++) {
    check("identity perm", rec.perm[i], i);
    check("identity r_diag", rec.r_diag[i], 16386);
    check("identity inv_r", rec.inv_r[i], 16382);
    check("identity gain", rec.gain[i], 4096);
    for (r = 0; r < DH_N_ANT; r++) {
      check_cplx("identity qh", rec.qh[i][r], r == i ? 16382 : 0, 0);
    }
  }
  check("zero noise inv_nvar", rec.inv_nvar, (1 << 23) - 1);
  check("zero noise nvar", rec.nvar, 0);

  /* zero column on stream 1, and stream 0 at 0.5: the zero column takes layer 0 with the load alone
     (r_diag 256), and with two streams the largest component is 2048, so bexp is 3 instead of 2 */
  h[1][1] = cplx(0, 0);
  h[0][0] = cplx(0, 2048);
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
  check("zero column perm 0", rec.perm[0], 1);
  check("zero column perm 1", rec.perm[1], 0);
  check("zero column gain", rec.gain[0], 0);
  check("half column gain", rec.gain[1], DH_N_ANT == 2 ? 4096 : 1024);
  check("zero column r_diag", rec.r_diag[0], 256);
  check("zero column inv_r", rec.inv_r[0], 1048576);
  check_cplx("zero column q", rec.qh[0][1], 0, 0);
  check("zero column bexp", rec.bexp, DH_N_ANT == 2 ? 3 : 2);
  check("half column r_diag", rec.r_diag[1], DH_N_ANT == 2 ? 16386 : 8196);
  check("half column inv_r", rec.inv_r[1], DH_N_ANT == 2 ? 16382 : 32752);
  check_cplx("half column qh", rec.qh[1][0], 0, DH_N_ANT == 2 ? -16382 : -16376);

  /* all-zero channel: every diagonal is the root of the load and every gain zero */
  memset(h, 0, sizeof(h));
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
  for (i = 0; i < DH_N_ANT; i++) {
    check("zero H r_diag", rec.r_diag[i], 256);
    check("zero H gain", rec.gain[i], 0);
    check("zero H perm", rec.perm[i], i);
  }
  check("zero H bexp", rec.bexp, DH_EXP_MAX);

  /* two equal columns: the second keeps the load and the residue of the rounding (2^16 + 2^30 - 16381 r
     in 2x2 with bexp 3), values from a separate integer computation */
  memset(h, 0, sizeof(h));
  for (i = 0; i < DH_N_ANT; i++) {
    h[i][i] = cplx(4096, 0);
  }
  h[0][0] = cplx(2048, 0);
  h[0][1] = cplx(2048, 0);
  h[1][0] = cplx(2048, 0);
  h[1][1] = cplx(2048, 0);
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
  check("equal columns perm 0", rec.perm[0], 0);
  check("equal columns perm 1", rec.perm[1], 1);
  check("equal columns r_diag 0", rec.r_diag[0], DH_N_ANT == 2 ? 23172 : 11589);
  check("equal columns r_diag 1", rec.r_diag[1], DH_N_ANT == 2 ? 425 : 405);
  check_cplx("equal columns q1", rec.qh[1][0], DH_N_ANT == 2 ? 135 : 242, 0);
  check_cplx("equal columns q1 row 1", rec.qh[1][1], DH_N_ANT == 2 ? 135 : 242, 0);

  /* rank one without noise, every column (2048, 8) on rows 0 and 1. bexp is 3, so the Gram entries are
     all g = 16384^2 + 64^2, and the diagonal ones carry the load as well. Row 0 gives r_diag = 16387 (the
     root of g + 2^16 rounded up), inv_r = 16381 and r_off = rnd(g 16381, 28) = 16381, and row 1 keeps the
     load and the rounding residue, 167,927, so it is not floored (r_diag 410) */
  memset(h, 0, sizeof(h));
  for (i = 0; i < DH_N_ANT; i++) {
    h[i][0] = cplx(2048, 0);
    h[i][1] = cplx(8, 0);
  }
  {
    int64_t scaled0 = 2048 << 3, scaled1 = 8 << 3;
    int64_t g = scaled0 * scaled0 + scaled1 * scaled1;
    int64_t root = 0, inv, roff0, residue, root1 = 0;
    int j;
    while (root * root < g + DH_DIAG_LOAD) {
      root++;
    }
    inv = ((int64_t)1 << 28) / root;
    roff0 = (g * inv + ((int64_t)1 << 27)) >> 28;
    residue = g + DH_DIAG_LOAD - roff0 * roff0;
    while (root1 * root1 < residue) {
      root1++;
    }
    check("rank one root", root, 16387);
    check("rank one residue", residue, 167927);
    dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
    check("rank one bexp", rec.bexp, 3);
    check("rank one r_diag 0", rec.r_diag[0], root);
    check("rank one inv_r 0", rec.inv_r[0], inv);
    for (i = 0; i < DH_N_ANT; i++) {
      check("rank one perm", rec.perm[i], i);
    }
    for (j = 1; j < DH_N_ANT; j++) {
      check_cplx("rank one r_off(0,j)", rec.r_off[j * (j - 1) / 2], roff0, 0);
    }
    check("rank one r_diag 1", rec.r_diag[1], root1);
    check("rank one r_diag 1 value", root1, 410);
    check("rank one row 1 kept", rec.qh[1][0].re != 0, 1);
    check("rank one inv_r 1", rec.inv_r[1], 654720);
    if (DH_N_ANT > 2) {
      check_cplx("rank one r_off(1,2)", rec.r_off[2], 250, 0);
    }
  }

  /* coupled block with noise 0.1 (1638), values from a separate integer computation. nvar has 11 bits,
     so bexp = 2 for every size */
  coupled_channel(h);
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 1638, &rec);
  check("coupled perm 0", rec.perm[0], 0);
  check("coupled perm root", rec.perm[top], 1);
  for (i = 1; i < top; i++) {
    check("coupled perm middle", rec.perm[i], i + 1);
    check("coupled middle r_diag", rec.r_diag[i], 17184);
    check("coupled middle inv_r", rec.inv_r[i], 15621);
    check("coupled middle gain", rec.gain[i], 3640);
    check_cplx("coupled middle qh", rec.qh[i][i + 1], 15621, 0);
  }
  check("coupled gain 0", rec.gain[0], 1422);
  check("coupled gain root", rec.gain[top], 5233);
  check("coupled bexp", rec.bexp, 2);
  check("coupled r_diag 0", rec.r_diag[0], 11476);
  check("coupled inv_r 0", rec.inv_r[0], 23391);
  check("coupled r_diag root", rec.r_diag[top], 14664);
  check("coupled inv_r root", rec.inv_r[top], 18305);
  check_cplx("coupled r_off(0,root)", rec.r_off[top * (top - 1) / 2], -2193, -13888);
  check_cplx("coupled qh[0][0]", rec.qh[0][0], 11696, -5848);
  check_cplx("coupled qh[0][1]", rec.qh[0][1], -5848, -2924);
  check_cplx("coupled qh[root][0]", rec.qh[top][0], 787, -2799);
  check_cplx("coupled qh[root][1]", rec.qh[top][1], 10085, -8628);
  check("coupled inv_nvar", rec.inv_nvar, 2560);
  check("coupled nvar", rec.nvar, 1638);
  for (i = 1; i < top; i++) {
    check_cplx("coupled r_off(0,middle)", rec.r_off[i * (i - 1) / 2], 0, 0);
  }
}

static void check_bexp(const char *name, int64_t amax_re, int64_t amax_im, int64_t nvar, int expected) {
  dh_cplx_t h[DH_N_ANT][DH_N_ANT];
  memset(h, 0, sizeof(h));
  h[0][0] = cplx(1, -1);
  h[DH_N_ANT - 1][1] = cplx(amax_re, amax_im);
  check(name, dh_block_exponent((const dh_cplx_t(*)[DH_N_ANT])h, nvar), expected);
}

static void test_block_exponent(void) {
  dh_cplx_t h[DH_N_ANT][DH_N_ANT];
  dh_rec_t rec;
  /* the worked example: 5 has 3 bits and 40 has 6, min(12, 5) */
  check_bexp("bexp example", 5, 0, 40, 5);
  check_bexp("bexp imaginary part", 3, -5, 40, 5);
  check_bexp("bexp -32768", -32768, 0, 0, 0);
  check_bexp("bexp 16384", 0, 16384, 0, 0);
  check_bexp("bexp 16383", -16383, 0, 0, 1);
  check_bexp("bexp 32767", 32767, 32767, 65535, 0);
  check_bexp("bexp one LSB", 1, 0, 0, 14);
  check_bexp("bexp nvar 1", 0, 0, 1, 7);
  check_bexp("bexp nvar 3", 0, 0, 3, 7);
  check_bexp("bexp nvar 4", 0, 0, 4, 6);
  check_bexp("bexp nvar 65535", 1, 0, 65535, 0);
  check_bexp("bexp nvar 255", 1, 0, 255, 4);
  memset(h, 0, sizeof(h));
  check("bexp zero", dh_block_exponent((const dh_cplx_t(*)[DH_N_ANT])h, 0), DH_EXP_MAX);
  /* the record keeps the unscaled noise */
  h[0][0] = cplx(5, 0);
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 40, &rec);
  check("example record bexp", rec.bexp, 5);
  check("example record nvar", rec.nvar, 40);
  check("example record inv_nvar", rec.inv_nvar, 104857);
}

static void test_rotate(void) {
  dh_cplx_t h[DH_N_ANT][DH_N_ANT];
  dh_cplx_t y[DH_N_ANT];
  dh_rec_t rec;
  dh_cfg_t cfg;
  dh_layer_param_t param[DH_N_ANT];
  dh_so_param_t so;
  int i, top = DH_N_ANT - 1;

  /* identity channel, y = (1, -1) on every row */
  memset(h, 0, sizeof(h));
  for (i = 0; i < DH_N_ANT; i++) {
    h[i][i] = cplx(4096, 0);
    y[i] = cplx(4096, -4096);
  }
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 1638, &rec);
  dh_cfg_default(&cfg);
  cfg.modulation[0] = DH_MOD_16QAM;
  cfg.k = 7;
  cfg.clip = 11;
  /* bexp = 2, so the diagonal is 17184 (the root of 2^28 + 26208 2^10 rounded up) and q 15621 */
  dh_rotate(&rec, y, &cfg, DH_ERR_NONE, param, &so);
  check("rotate k", param[0].k, 7);
  check("rotate t1", param[0].t1, 3277);
  check("rotate modulation 0", param[0].modulation, DH_MOD_16QAM);
  check("rotate modulation 1", param[1].modulation, DH_MOD_QPSK);
  check("rotate gain", param[1].gain, 4096);
  /* ztg = rnd(zt 12953, 16) = 736 and rnd(zt 5793, 16) = 329 */
  check_cplx("rotate ztg 16-QAM", param[0].ztg, 736, -736);
  check_cplx("rotate ztg QPSK", param[1].ztg, 329, -329);
  /* weight = rnd(17184^2 ia2, 32) */
  check("rotate weight 16-QAM", param[0].weight, 7209);
  check("rotate weight QPSK", param[1].weight, 36046);
  check("rotate corr 16-QAM", so.corr[0], 2621);
  check("rotate corr QPSK", so.corr[1], 13104);
  check("rotate so inv_nvar", so.inv_nvar, 2560);
  check("rotate so clip", so.clip, 11);
  check("rotate so modulation", so.modulation[0], DH_MOD_16QAM);
  check("rotate so perm", so.perm[top], top);
  check_cplx("rotate rhog zero", param[0].rhog[0], 0, 0);

  /* coupled block: layer 0 16-QAM (stream 0), root 64-QAM (stream 1) */
  coupled_channel(h);
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 1638, &rec);
  for (i = 0; i < DH_N_ANT; i++) {
    y[i] = cplx(0, 0);
  }
  y[0] = cplx(1000, -2000);
  y[1] = cplx(-3000, 500);
  cfg.modulation[0] = DH_MOD_16QAM;
  cfg.modulation[1] = DH_MOD_64QAM;
  dh_rotate(&rec, y, &cfg, DH_ERR_NONE, param, &so);
  check_cplx("coupled ztg 0", param[0].ztg, 327, -403);
  check_cplx("coupled ztg root", param[top].ztg, -849, 734);
  check("coupled weight 0", param[0].weight, 3215);
  check("coupled weight root", param[top].weight, 1250);
  check("coupled corr 0", so.corr[0], 2621);
  check("coupled corr root", so.corr[top], 624);
  check_cplx("coupled rhog(0,root)", param[0].rhog[top - 1], -382, -2419);
  check("coupled root modulation", param[top].modulation, DH_MOD_64QAM);

  /* weak identity at 0.25 (bexp 4): zt and weight are those of the unscaled channel */
  memset(h, 0, sizeof(h));
  for (i = 0; i < DH_N_ANT; i++) {
    h[i][i] = cplx(1024, 0);
    y[i] = cplx(1024, -1024);
    cfg.modulation[i] = DH_MOD_QPSK;
  }
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
  check("weak bexp", rec.bexp, 4);
  check("weak r_diag", rec.r_diag[0], 16386);
  dh_rotate(&rec, y, &cfg, DH_ERR_NONE, param, &so);
  /* z = 1024, zt = rnd(1024 16384, 12) = 4096, ztg = rnd(4096 5793, 16) = 362 */
  check_cplx("weak ztg", param[0].ztg, 362, -362);
  /* weight = rnd(16386^2 2^19, 36) = 2049, that is 0.25^2 / 2 and the load */
  check("weak weight", param[top].weight, 2049);

  /* smallest input (bexp 14, shift 2): zt = rnd(z inv_r, 2) */
  memset(h, 0, sizeof(h));
  for (i = 0; i < DH_N_ANT; i++) {
    h[i][i] = cplx(0, 1);
    y[i] = cplx(0, 0);
  }
  y[0] = cplx(3, 0);
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
  check("smallest bexp", rec.bexp, 14);
  check("smallest r_diag", rec.r_diag[0], 16386);
  check_cplx("smallest qh", rec.qh[0][0], 0, -16382);
  dh_rotate(&rec, y, &cfg, DH_ERR_NONE, param, &so);
  /* x = 3 / j: z = -3j, zt = rnd(-3j 16384, 2) = -12288j, ztg = rnd(-12288j 5793, 16) = -1086j */
  check_cplx("smallest ztg", param[0].ztg, 0, -1086);
  check("smallest weight", param[0].weight, 0);

  /* an error code uses the all-zero record */
  dh_rotate(&rec, y, &cfg, DH_ERR_TONE, param, &so);
  check_cplx("error ztg", param[top].ztg, 0, 0);
  check("error weight", param[0].weight, 0);
  check("error so err", so.err, DH_ERR_TONE);
  check("error so perm", so.perm[top], 0);
  check("error inv_nvar", so.inv_nvar, 0);
}

static void test_detect(void) {
  dh_cplx_t h[DH_N_ANT][DH_N_ANT];
  dh_cplx_t y[DH_N_ANT];
  dh_rec_t rec;
  dh_cfg_t cfg;
  dh_llr_t llr;
  int i, s;

  memset(h, 0, sizeof(h));
  for (i = 0; i < DH_N_ANT; i++) {
    h[i][i] = cplx(4096, 0);
    y[i] = cplx(0, 0);
  }

  /* y = 0, QPSK, K = 4: all children tie, so the index keeps the root's first child */
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 1638, &rec);
  dh_cfg_default(&cfg);
  cfg.k = 4;
  cfg.clip = 9;
  dh_detect(&rec, y, &cfg, DH_ERR_NONE, &llr);
  for (s = 0; s < DH_N_ANT; s++) {
    char label[64];
    snprintf(label, sizeof(label), "y=0 stream %d lane 0", s);
    check(label, llr.llr[8 * s], s == 0 ? 1 : 9);
    snprintf(label, sizeof(label), "y=0 stream %d lane 1", s);
    check(label, llr.llr[8 * s + 1], s == 0 ? 1 : 9);
    snprintf(label, sizeof(label), "y=0 stream %d keep", s);
    check(label, llr.keep[8 * s] + llr.keep[8 * s + 1] + llr.keep[8 * s + 2], 2);
  }

  /* saturated y far outside 16-QAM: es is clamped to (1280, 1280), so the corner (3, 3) costs 6557 per
     layer, (3, 1) and (1, 3) cost 32785 and (1, 1) 52456. The final list holds the all-corner path, the
     Q and I alternatives of layer 0 and the Q alternative of layer 1, 2460 LSB above, so those lanes
     carry 31 and every other lane the clip value with the corner's sign */
  for (i = 0; i < DH_N_ANT; i++) {
    y[i] = cplx(32767, 32767);
    cfg.modulation[i] = DH_MOD_16QAM;
  }
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 16, &rec);
  cfg.clip = 7;
  dh_detect(&rec, y, &cfg, DH_ERR_NONE, &llr);
  for (s = 0; s < DH_N_ANT; s++) {
    char label[64];
    snprintf(label, sizeof(label), "far stream %d lane 0", s);
    check(label, llr.llr[8 * s], -7);
    snprintf(label, sizeof(label), "far stream %d lane 1", s);
    check(label, llr.llr[8 * s + 1], s == 0 ? 31 : 7);
    snprintf(label, sizeof(label), "far stream %d lane 2", s);
    check(label, llr.llr[8 * s + 2], -7);
    snprintf(label, sizeof(label), "far stream %d lane 3", s);
    check(label, llr.llr[8 * s + 3], s <= 1 ? 31 : 7);
  }

  /* noiseless transmission of known 16-QAM points, every magnitude saturates at 31 */
  for (i = 0; i < DH_N_ANT; i++) {
    int level_i = (i + 1) & 3, level_q = (3 * i) & 3;
    y[i] = cplx((2 * level_i - 3) * 1295, (2 * level_q - 3) * 1295); /* 4096 / sqrt(10) */
  }
  dh_preproc((const dh_cplx_t(*)[DH_N_ANT])h, 0, &rec);
  cfg.k = DH_K_MAX;
  cfg.clip = 31;
  dh_detect(&rec, y, &cfg, DH_ERR_NONE, &llr);
  for (s = 0; s < DH_N_ANT; s++) {
    int gi = dh_gray((s + 1) & 3), gq = dh_gray((3 * s) & 3);
    int bits[4];
    int b;
    bits[0] = gi >> 1;
    bits[1] = gi & 1;
    bits[2] = gq >> 1;
    bits[3] = gq & 1;
    for (b = 0; b < 4; b++) {
      char label[64];
      snprintf(label, sizeof(label), "noiseless stream %d lane %d", s, b);
      check(label, llr.llr[8 * s + b], bits[b] ? -31 : 31);
    }
  }

  /* an error vector: zero LLRs */
  dh_detect(&rec, y, &cfg, DH_ERR_NO_SET, &llr);
  check("detect error lane 0", llr.llr[0], 0);
  check("detect error keep 3", llr.keep[3], 1);
}

static void send_tone(const dh_cplx_t h[DH_N_ANT][DH_N_ANT], int tone, int nvar, int last) {
  int c;
  for (c = 0; c < DH_N_ANT; c++) {
    uint32_t tuser = (uint32_t)tone | ((uint32_t)c << 12) | ((uint32_t)(c == 0 ? nvar : 7) << 15);
    dh_tlm_chan_beat(h[c], tuser, last && c == DH_N_ANT - 1);
  }
}

static void test_transactions(void) {
  dh_cplx_t h[DH_N_ANT][DH_N_ANT];
  dh_cplx_t y[DH_N_ANT];
  dh_cfg_t cfg;
  dh_beat_t beat;
  int i, s;
  uint32_t tag = 0xBEEF;

  memset(h, 0, sizeof(h));
  for (i = 0; i < DH_N_ANT; i++) {
    h[i][i] = cplx(4096, 0);
    y[i] = cplx(0, 0);
  }
  dh_cfg_default(&cfg);
  cfg.k = 4;
  cfg.clip = 9;
  cfg.modulation[0] = DH_MOD_16QAM;

  dh_tlm_reset();
  check("reset pending", dh_tlm_pending(), 0);
  check("reset bank state", dh_tlm_bank_state(), 1);
  check("reset expect", dh_tlm_expect(&beat), 0);

  /* vector before any set: code 1, active bank 1 after reset */
  dh_tlm_vector(y, (tag << 12) | 5, 1, &cfg);
  check("no set expect", dh_tlm_expect(&beat), 1);
  check("no set tuser", beat.tuser, (1 << 29) | (1 << 28) | (int)(tag << 12) | 5);
  check("no set tlast", beat.tlast, 1);
  check("no set lane 0", beat.llr.llr[0], 0);
  check("no set keep 3", beat.llr.keep[3], 1);
  check("no set keep 4", beat.llr.keep[4], 0);
  check("no set keep 9", beat.llr.keep[9], 1);
  check("no set keep 10", beat.llr.keep[10], 0);
  check("no set event", dh_tlm_status_events(), DH_ST_VEC_NO_SET);
  check("events clear on read", dh_tlm_status_events(), 0);

  /* first set into bank 0: tones 5 and 3, tone 3 twice with the last one winning */
  send_tone((const dh_cplx_t(*)[DH_N_ANT])h, 5, 1638, 0);
  send_tone((const dh_cplx_t(*)[DH_N_ANT])h, 3, 100, 0);
  send_tone((const dh_cplx_t(*)[DH_N_ANT])h, 3, 200, 1);
  check("set events before commit", dh_tlm_status_events(), 0);
  check("bank state commit pending", dh_tlm_bank_state(), 0x9);
  dh_tlm_vector(y, (tag << 12) | 5, 0, &cfg);
  dh_tlm_expect(&beat);
  check("vector before commit", beat.tuser >> 29, DH_ERR_NO_SET);
  dh_tlm_commit();
  check("commit event", dh_tlm_status_events(), DH_ST_VEC_NO_SET | DH_ST_SET_COMMIT);
  check("sets", dh_tlm_sets(), 1);
  check("bank state after commit", dh_tlm_bank_state(), 0x2);
  check("written tone 3 nvar", dh_tlm_record(0, 3) ? dh_tlm_record(0, 3)->nvar : -1, 200);
  check("written tone 5 nvar", dh_tlm_record(0, 5) ? dh_tlm_record(0, 5)->nvar : -1, 1638);
  check("unwritten tone 4", dh_tlm_record(0, 4) == 0, 1);

  /* detected vector: y = 0 with K = 4 as in the detect test */
  dh_tlm_vector(y, (tag << 12) | 5, 0, &cfg);
  check("detect expect", dh_tlm_expect(&beat), 1);
  check("detect tuser", beat.tuser, (int)(tag << 12) | 5);
  check("detect tlast", beat.tlast, 0);
  check("detect stream 0 lane 0", beat.llr.llr[0], 1);
  check("detect stream 0 keep 3", beat.llr.keep[3], 1);
  for (s = 1; s < DH_N_ANT; s++) {
    check("detect stream lane 1", beat.llr.llr[8 * s + 1], 9);
  }

  /* vector errors */
  dh_tlm_vector(y, 4, 0, &cfg);
  dh_tlm_vector(y, 4095, 0, &cfg);
  dh_tlm_vector(y, DH_N_TONES, 1, &cfg);
  dh_tlm_expect(&beat);
  check("unwritten code", beat.tuser >> 28, (DH_ERR_UNWRITTEN << 1) | 0);
  dh_tlm_expect(&beat);
  check("tone code 4095", beat.tuser >> 28, (DH_ERR_TONE << 1) | 0);
  dh_tlm_expect(&beat);
  check("tone code N_TONES", beat.tuser, (DH_ERR_TONE << 29) | DH_N_TONES);
  check("tone tlast", beat.tlast, 1);
  check("vector error events", dh_tlm_status_events(), DH_ST_VEC_UNWRITTEN | DH_ST_VEC_TONE);
  check("vec_err", dh_tlm_vec_err(), 5);
  check("vec_in", dh_tlm_vec_in(), 6);

  /* second set into bank 1 with channel errors; bank 1 starts with no written bits */
  {
    dh_cplx_t col[DH_N_ANT];
    memset(col, 0, sizeof(col));
    /* misaligned beat */
    dh_tlm_chan_beat(col, (1u << 12) | 5, 0);
    check("align event", dh_tlm_status_events(), DH_ST_CHAN_ALIGN);
    check("align drops no tone", dh_tlm_tones_dropped(), 0);
    check("bank state loading", dh_tlm_bank_state(), 0x6);
    /* column order: 0 then 2 drops the tone, and the column-2 beat is discarded */
    dh_tlm_chan_beat(col, 6, 0);
    dh_tlm_chan_beat(col, (2u << 12) | 6, 0);
    check("order event", dh_tlm_status_events(), DH_ST_CHAN_ORDER | DH_ST_CHAN_ALIGN);
    check("order drop", dh_tlm_tones_dropped(), 1);
    /* tone index change at column 1: dropped */
    dh_tlm_chan_beat(col, 7, 0);
    dh_tlm_chan_beat(col, (1u << 12) | 8, 0);
    check("tone change event", dh_tlm_status_events(), DH_ST_CHAN_ORDER | DH_ST_CHAN_ALIGN);
    check("tone change drop", dh_tlm_tones_dropped(), 2);
    /* an order error on a column-0 beat starts a new tone with it */
    dh_tlm_chan_beat(col, 9, 0);
    dh_tlm_chan_beat(col, 10, 0);
    check("restart event", dh_tlm_status_events(), DH_ST_CHAN_ORDER);
    for (i = 1; i < DH_N_ANT; i++) {
      dh_tlm_chan_beat(h[i], ((uint32_t)i << 12) | 10, 0);
    }
    check("restart written", dh_tlm_record(1, 10) != 0, 1);
    check("restart drop", dh_tlm_tones_dropped(), 3);
    /* tone index out of range */
    send_tone((const dh_cplx_t(*)[DH_N_ANT])h, DH_N_TONES, 10, 0);
    check("tone range event", dh_tlm_status_events(), DH_ST_CHAN_TONE);
    check("tone range drop", dh_tlm_tones_dropped(), 4);
    /* a good tone 0 */
    send_tone((const dh_cplx_t(*)[DH_N_ANT])h, 0, 1638, 0);
    /* TLAST at column 0 of tone 11: dropped and the set ends */
    dh_tlm_chan_beat(h[0], 11, 1);
    check("tlast event", dh_tlm_status_events(), DH_ST_CHAN_TLAST);
    check("tlast drop", dh_tlm_tones_dropped(), 5);
    check("tlast not written", dh_tlm_record(1, 11) == 0, 1);
  }
  /* before the commit vectors still use bank 0 */
  dh_tlm_vector(y, 5, 0, &cfg);
  dh_tlm_expect(&beat);
  check("old bank before commit", beat.tuser >> 28, 0);
  dh_tlm_commit();
  dh_tlm_vector(y, 5, 0, &cfg);
  dh_tlm_vector(y, 0, 0, &cfg);
  dh_tlm_expect(&beat);
  check("new bank unwritten", beat.tuser >> 28, (DH_ERR_UNWRITTEN << 1) | 1);
  dh_tlm_expect(&beat);
  check("new bank written", beat.tuser >> 28, 1);
  check("sets after second", dh_tlm_sets(), 2);
  check("bank state second", dh_tlm_bank_state(), 0x3);

  /* third set into bank 0 clears its written bits at the first beat */
  {
    dh_cplx_t col[DH_N_ANT];
    memset(col, 0, sizeof(col));
    dh_tlm_chan_beat(col, (3u << 12) | 1, 1);
    check("discarded tlast events", dh_tlm_status_events(),
          DH_ST_VEC_UNWRITTEN | DH_ST_SET_COMMIT | DH_ST_CHAN_ALIGN | DH_ST_CHAN_TLAST);
    check("bank 0 cleared", dh_tlm_record(0, 5) == 0, 1);
    check("commit with no tone", dh_tlm_protocol_errors(), 0);
    dh_tlm_commit();
    dh_tlm_vector(y, 5, 0, &cfg);
    dh_tlm_expect(&beat);
    check("empty set vector", beat.tuser >> 28, (DH_ERR_UNWRITTEN << 1) | 0);
  }

  /* reset clears expected beats, counters and the banks */
  dh_tlm_vector(y, 0, 0, &cfg);
  dh_tlm_reset();
  check("reset clears queue", dh_tlm_pending(), 0);
  check("reset clears drops", dh_tlm_tones_dropped(), 0);
  dh_tlm_vector(y, 0, 0, &cfg);
  dh_tlm_expect(&beat);
  check("reset no set", beat.tuser >> 28, (DH_ERR_NO_SET << 1) | 1);
  check("no protocol errors", dh_tlm_protocol_errors(), 0);

  /* out of protocol order: a commit with no set, a beat while a commit is pending */
  dh_tlm_quiet(1);
  dh_tlm_commit();
  check("commit with no set", dh_tlm_protocol_errors(), 1);
  send_tone((const dh_cplx_t(*)[DH_N_ANT])h, 1, 1638, 1);
  dh_tlm_chan_beat(h[0], 2, 0);
  check("beat while pending", dh_tlm_protocol_errors(), 2);
  check("beat while pending dropped nothing", dh_tlm_tones_dropped(), 0);
}

int main(void) {
  test_primitives();
  test_slicing();
  test_clusters();
  test_shrink();
  test_ped();
  test_estimate();
  test_selection();
  test_soft_output();
  test_block_exponent();
  test_preproc();
  test_rotate();
  test_detect();
  test_transactions();
  if (failures == 0 && checks > 0) {
    printf("TEST PASSED (%d checks)\n", checks);
    return 0;
  }
  printf("TEST FAILED (%d of %d checks failed)\n", failures, checks);
  return 1;
}
