Channel estimator algorithm and fixed-point specification
=========================================================

This document defines every value that the channel estimator sends, bit for bit, so that the C reference
model and the RTL, written apart, agree exactly. Widths and constants are named as in ``rtl/dh_est_pkg.sv``.
The notation ``rnd``, ``sat``, ``usat`` and ``floor(a / b)`` is that of the detector's algorithm
specification (Conventions): ``rnd(x, s)`` = (x + 2^(s-1)) >> s with an arithmetic shift, ``sat(x, w)`` clamps
to a signed w-bit range, ``usat(x, w)`` to [0, 2^w - 1]. ``asr(x, s)`` is x >> s with an arithmetic (flooring)
shift, and ``asr(x, 0)`` = x. All sums and products are exact, in integers wide enough to hold them.
``wrap(x)`` is x modulo 2^24, read as an unsigned 24-bit angle, and ``swrap(x)`` the same value read as signed,
in [-2^23, 2^23).

Angles are in turns times 2^24 (a full turn is 2^24). Y_n[k][r] is the sample of antenna r at tone k in
training symbol n (or in the data symbol at hand), a complex integer with the LSB worth 2^-12.

Tone map
--------

Each tone k has KIND (null, data or pilot), TRAIN (L_k = 0, +1 or -1) and NOISE. Pilot tones are numbered
m = 0 .. N_P - 1 in ascending tone order, at tones k_m. N_D is the number of data tones.

LS estimate
-----------

For every tone with L_k != 0 the LS sum is, for receive antenna r and stream s,

    S[k][r][s] = L_k sum over n = 0 .. N_LTF - 1 of P[s][n] Y_n[k][r]

with P the 802.11 P matrix: for 4 streams the rows (1, -1, 1, 1), (1, 1, -1, 1), (1, 1, 1, -1), (-1, 1, 1, 1);
for 2 streams its upper left 2 x 2 block; for 8 streams [[P4, P4], [P4, -P4]]. S is exact (``LS_W`` bits) and
worth 2^-12 / N_LTF. Untrained tones have no S.

The estimator takes each tone's phase as constant over the N_LTF training symbols and does not track phase in
them. A drift of d a symbol during the training leaves about (N_LTF - 1) d / 2 on every data symbol, because the
pilot references carry the phase of training symbol 0 (P^T w = N_LTF e_0 for w the first column of P) while H
carries the mean over the training, and the P decoding mixes the streams. The accuracy run measures both cases
(``make accuracy-est``, ``dv/accuracy/est_results.rst``).

Smoothing
---------

The taps are c = (c0, c1, c2, c3) from the packet's TAPS snapshot, or (1, 0, 0, 0) when CTRL.SMOOTH is clear.
For tone k and offset j = -3 .. 3 the weight is u_j = c_|j| when tone k + j lies in 0 .. N_TONES - 1 and has
L != 0, otherwise 0. D = sum of u_j (at most 1,785). For every data and pilot tone:

- D = 0: H[k] = 0 for every element. A data tone counts once in NO_TRAINED.
- D > 0: e = 10 - floor(log2 D), so D 2^e lies in [1024, 2047]. R = floor(2^27 / (D 2^e)), an 18-bit value
  in [65568, 131072]. For every r and s, with N[r][s] = sum over j of u_j S[k + j][r][s],

      H[k][r][s] = sat(rnd(N[r][s] R, 27 + LTF_SHIFT - e), 16)

  on each of the I and Q parts, with LTF_SHIFT = log2 N_LTF. A tone with any saturated part counts once in
  SATURATION.

Noise variance
--------------

While the training symbols of a packet arrive, the ingress sums A = sum of (I^2 + Q^2) over every antenna of
every tone marked NOISE, in every training symbol, and counts C, the number of such tone beats. The set's noise
variance is

- NOISE_VAR (the snapshot) when CTRL.NOISE_REG is set or C = 0;
- otherwise with h = C N_ANT 2^9 and s = 10 + log2 N_ANT: q = floor(floor((A + h) / 2^s) / C); sigma^2 = q if
  q < 2^16, else 65535, counted once in SATURATION.

This equals round(A / (C N_ANT) / 2^10), the mean \|Y\|^2 per antenna moved from 2^-24 to 2^-14 units.

Pilot references and constants
------------------------------

For pilot m at tone k_m, g_m[r] = sum over s of w_s H[k_m][r][s], with w_s = -1 when bit s of the stream signs
is set, else +1 (``GREF_W`` bits, exact). Pilots with D = 0 have g_m = 0.

With N_P >= 1, the pilot centre is kbar = floor((sum of k_m + floor(N_P / 2)) / N_P), and
Q = sum over m of (k_m - kbar)^2. With N_P = 0, kbar = 0 and Q = 0. When Q > 0, b is the bit length of Q
(2^(b-1) <= Q < 2^b) and invQ = floor(2^(b + 17) / Q), a 19-bit value in (2^17, 2^18].

Pilot values
------------

Data symbols of a packet are numbered n = 0, 1, ... in the order in which they arrive, dropped symbols
included, so n counts every data symbol whose first beat was accepted after the packet's training, modulo
2^16. Pilot m of
symbol n carries p_m = c x psi:

- c = -1 when bit ((n + z) mod 127) of ``POLARITY_TABLE`` is set, else +1, with z the polarity offset. The
  table is the 802.11 pilot polarity sequence, the x^7 + x^4 + 1 scrambler from all ones with 1 read as -1.
  With CTRL.POLARITY clear, c = +1.
- psi = -1 when bit i of PILOT_SIGNS is set, else +1, with i = (m + n) mod N_P, or i = m when
  CTRL.PILOT_ROTATE is clear.

CORDIC
------

Both modes run ``CORDIC_ITER`` = 18 iterations with the arc tangents atan_i = round(2^24 atan(2^-i) / (2 pi)),
i = 0 .. 17: 2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215, 2608, 1304, 652, 326,
163, 81, 41, 20. Shifts are arithmetic (flooring) and all sums exact.

Rotation ``rot(x, y, t)`` turns (x, y) by the angle t:

1. q = ((t + 2^21) >> 22) mod 4, and z = swrap(t - q 2^22), so z lies in [-2^21, 2^21).
2. (x, y) becomes (x, y), (-y, x), (-x, -y) or (y, -x) for q = 0, 1, 2, 3.
3. For i = 0 .. 17: d = +1 if z >= 0, else -1; then at once x' = x - d asr(y, i), y' = y + d asr(x, i),
   z' = z - d atan_i.
4. The result is the final (x, y), about 1.6467602581 times the input's magnitude.

Vectoring ``vec(x, y)`` gives the angle of (x, y):

1. If x < 0, (x, y) becomes (-x, -y) and z = 2^23, otherwise z = 0.
2. For i = 0 .. 17: d = +1 if y < 0, else -1; then at once x' = x - d asr(y, i), y' = y + d asr(x, i),
   z' = z - d atan_i.
3. The result is wrap(z).

Phase tracking
--------------

Each packet's loop holds phase phi, slope delta, phase rate rphi and slope rate rdelta, all 24-bit angles,
zero at the first data symbol that the pilot pass processes. G1 and G2 are the phase and slope rate shifts of
the snapshot. For each data symbol, in order:

1. Prediction: phi_p = wrap(phi + rphi). delta_p = wrap(delta + rdelta) when CTRL.SLOPE is set, else 0.
2. For each pilot m, with Y[r] the symbol's samples at tone k_m: c_m = sum over r of conj(g_m[r]) Y[r] (exact
   complex). M = the largest of \|Re c_m\| and \|Im c_m\| over all m, L its bit length (0 for M = 0), and
   sh = max(0, L - 22). a0_m = p_m (asr(Re c_m, sh) + j asr(Im c_m, sh)).
3. beta_m = wrap(phi_p + delta_p (k_m - kbar)), with the product taken modulo 2^24. a_m = rot(a0_m,
   wrap(-beta_m)). A = sum of a_m.
4. If N_P = 0 or A = 0: e0 = 0, e1 = 0, and the symbol counts in NO_PILOT. Otherwise e0 = vec(A), and for each m,
   theta_m = 0 if a_m = 0, else swrap(vec(a_m) - e0). T = sum of (k_m - kbar) theta_m. e1 = 0 when CTRL.SLOPE
   is clear or Q = 0, else e1 = sat(rnd(T invQ, b + 17), 24).
5. Correction: phi = wrap(phi_p + e0), delta = wrap(delta_p + e1) (delta = 0 when CTRL.SLOPE is clear).
6. Rates: rphi = wrap(rphi + asr(swrap(e0), G1)); rdelta = wrap(rdelta + asr(e1, G2)) when CTRL.SLOPE is set,
   else 0.

LAST_PHASE and LAST_SLOPE take phi and delta of step 5.

Rotation of the data tones
--------------------------

Data tone k of the symbol leaves as, with theta = wrap(phi + delta (k - kbar)) (product modulo 2^24) and
(C, S) = rot(``CORDIC_X0``, 0, wrap(-theta)) with ``CORDIC_X0`` = 19898 = round(2^15 / 1.6467602581):

    Y'[r] = sat(rnd(Y[r] (C + jS), 15), 16)

for every antenna r, with the complex product exact. A beat with any saturated part counts once in SATURATION.
