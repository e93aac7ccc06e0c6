Algorithm and fixed-point specification
=======================================

This document defines every value the detector computes, bit for bit, so that the C reference model and the
RTL, written apart, agree exactly. The algorithm is the adaptive overlapped cluster detector of "A
Cost-Effective Adaptive Overlapped Cluster-Based MIMO Detector in a Frequency Domain Reconfigurable Modem"
(IEEE Access, 2019), Sections III and IV, turned into a K-best search that produces max-log LLRs and applies
the cluster rule to every survivor instead of once per layer. Widths and constants are named as in
``rtl/dh_pkg.sv``.

Conventions
-----------

All quantities are integers with a stated LSB weight. Complex values are pairs of integers, and a complex
product (a + jb)(c + jd) = (ac - bd) + j(ad + bc) is formed exactly before any rounding. Sums are exact.

.. list-table::
   :header-rows: 1

   * - Notation
     - Meaning
   * - ``rnd(x, s)``
     - (x + 2^(s-1)) >> s with an arithmetic (flooring) shift, so halves round towards plus infinity
   * - ``sat(x, w)``
     - x clamped to [-2^(w-1), 2^(w-1) - 1]
   * - ``usat(x, w)``
     - x clamped to [0, 2^w - 1]
   * - ``isqrt(x)``
     - the largest integer whose square is at most x
   * - ``floor(a / b)``
     - the integer quotient of nonnegative a and positive b
   * - ``conj(x)``
     - complex conjugate

``rnd``, ``sat`` and ``usat`` act on each component of a complex value. There is no divide operator in the
RTL: ``isqrt`` and ``floor(a / b)`` are computed by digit recurrence, which gives these exact results.

Constellations
--------------

Stream modulation is QPSK, 16-, 64- or 256-QAM, with M = 2, 4, 8 or 16 levels per axis. On each axis,
level index k = 0 .. M-1 sits at the grid value v(k) = 2k - (M - 1), an odd integer, so points are 2 grid
units apart. The natural (unit average energy) value is v / a with the grid factor a = sqrt(2(M^2 - 1)/3).

.. list-table::
   :header-rows: 1

   * - Modulation
     - M
     - a^2
     - ``ka`` = round(a 2^12)
     - ``ia2`` = round(2^20 / a^2)
   * - QPSK
     - 2
     - 2
     - 5793
     - 524288
   * - 16-QAM
     - 4
     - 10
     - 12953
     - 104858
   * - 64-QAM
     - 8
     - 42
     - 26545
     - 24966
   * - 256-QAM
     - 16
     - 170
     - 53405
     - 6168

``kr[mi][mj]`` = round(a_i / a_j 2^14), rows mi and columns mj in the order QPSK, 16, 64, 256:

.. code-block:: text

   16384   7327   3575   1777
   36636  16384   7995   3974
   75081  33577  16384   8144
  151053  67553  32962  16384

Bits are labelled per axis with the Gray label gray(k) = k XOR (k >> 1) of m = log2(M) bits, most
significant bit first (IEEE 802.11). For example a 16-QAM point at I = +1 (k = 2) has I label 11 and at
I = -1 (k = 1) has 01.

Channel preprocessing
---------------------

Inputs per tone are H (``h[r][c]``, row r, column c, signed 16 bits, LSB 2^-12) and the noise variance
``nvar`` (unsigned 16 bits, LSB 2^-14). The steps below run in order.

**Block exponent.** A weak tone would leave most of R's fixed LSB unused, so we first scale H and the noise
variance by a power of two per tone. With amax the largest magnitude of any component of any element of H
(\|-32768\| counts as 32768) and bitlen(x) the number of bits of a positive integer (bitlen(1) = 1):

- sh = 15 - bitlen(amax) when amax > 0, otherwise ``EXP_MAX`` (15), and never below 0;
- sn = floor((16 - bitlen(nvar)) / 2) when nvar > 0, otherwise ``EXP_MAX``;
- the exponent is ``bexp`` = min(sh, sn), 0 to 15, kept in a 4-bit field (``BEXP_W``).

Every step below, up to and including the Cholesky, uses h' = h 2^bexp and nvar' = nvar 2^(2 bexp) in place of
h and nvar. Both still fit their 16-bit formats exactly, so the arithmetic is unchanged. Scaling the augmented
matrix [H; sigma I] by 2^bexp leaves Q and the gains unchanged and scales R by 2^bexp, which rotation undoes
(next section). The noise terms of the record (``nvar``, ``inv_nvar``) are those of the unscaled input. For
example a tone whose largest component is 5 LSBs (bitlen 3) with nvar = 40 (bitlen 6) gets bexp = min(12, 5)
= 5.

**Column energies.** e_c = sum over r of (h.re^2 + h.im^2), LSB 2^-24. The largest element energy is
m = max over r, c of (h.re^2 + h.im^2).

**Sort.** Streams are placed in layers by ascending e_c. Equal energies keep stream order, so the lower
stream index takes the lower layer. ``perm[i]`` is the stream in layer i, and layer ``N_ANT``-1, holding the
strongest column, is the root of the search. Sorting by e_c equals sorting by the normalized column gain of
the reference, because all columns share the divisor m.

**Layer gains.** gain[i] = 0 when m = 0, otherwise usat(floor(e_perm[i] 2^12 / m), 16), LSB 2^-12. The
root's gain is therefore at least 1.0 (4096) for any nonzero H.

**Gram matrix.** With a_i the column perm[i] of H, g_ij = sum over r of conj(a_i[r]) a_j[r] for i <= j, LSB
2^-24. The noise term ld = max(nvar 2^10, DIAG_LOAD), with DIAG_LOAD = 2^16 (2^-8), is added to every g_ii.
This is the Gram matrix of the MMSE-augmented channel [H P; sigma I], with the scaled sigma^2 held at 2^-8
or above (see the accuracy notes below).

**Cholesky and Q.** For i = 0 .. N_ANT-1 in order:

1. d_i = g_ii - sum over k < i of (r_ki.re^2 + r_ki.im^2), where r_ki are the stored ``r_off`` values.
2. The floor applies when d_i < FLOOR2 = 2^14 (2^-10, so R_FLOOR = 2^-5). Then dd_i = FLOOR2, otherwise
   dd_i = d_i.
3. ``r_diag[i]`` is the square root of dd_i rounded up, LSB 2^-12: isqrt(dd_i), plus one when
   isqrt(dd_i)^2 < dd_i. It fits ``RD_W`` bits (17 when ``N_ANT`` <= 4, 18 otherwise) without saturation,
   because dd_i <= 2 N_ANT 2^30 + 2^26.
4. ``inv_r[i]`` = usat(floor(2^28 / r_diag[i]), 22), LSB 2^-16.
5. For every j > i: num_ij = g_ij - sum over k < i of conj(r_ki) r_kj, and ``r_off(i,j)`` =
   sat(rnd(num_ij inv_r[i], 28), 20), LSB 2^-12. When the floor applied, r_off(i,j) is zero instead.
6. For every row r, with a_i the scaled column: t = (a_i[r] << 14) - sum over k < i of r_off(k,i) q_k[r], and q_i[r] =
   sat(rnd(t inv_r[i], 28), 16), LSB 2^-14. When the floor applied, q_i is zero instead.

The record stores ``qh[i][r]`` = conj(q_i[r]), with the negated imaginary part saturated to 16 bits
(-(-32768) becomes 32767). ``r_off(i,j)`` is stored at index j(j-1)/2 + i.

**Noise.** ``inv_nvar`` = 2^23 - 1 when nvar = 0, otherwise usat(floor(2^22 / nvar), 23), LSB 2^-8.

The record holds ``perm``, ``qh``, ``r_diag``, ``inv_r``, ``r_off``, ``gain``, ``nvar``, ``inv_nvar`` and
``bexp``, 1,023 bits in the 4x4 build (323 in 2x2, 3,683 in 8x8). ``r_diag``, ``inv_r`` and ``r_off`` belong
to the scaled channel, so the tone's R is 2^-bexp times the stored one, and its R^H R reproduces
H^H H + sigma^2 I relative to its largest element, to within the rounding of the stored R and the load.

**Accuracy notes.** A nearly dependent column is the hard case. When column i differs from an earlier
column k by a few LSBs (before the block exponent), its true d_i is small, while the rounding of each stored
r_off to its LSB moves the computed d_i by up to about r_kk LSBs of 2^-24, which is 2^-14 to 2^-17 of the
largest element. Without the two rules below, the computed d_i can come out far below its true value, the
row then divides by too small an r_ii, and a later column subtracts more than its own energy and lands on
the floor with an error of many times the largest element. The rules are:

- The load keeps every exact pivot at 2^16 or more, above the rounding noise of the earlier rows. It only
  acts when nvar 2^10 < 2^16. The scaled nvar is then below 2^6, so the block exponent was set by H, the
  largest component is at least 2^14 and the largest element at least 2^28, and the load adds at most
  2^-12 of it to the diagonal. A tone whose noise decides the exponent has nvar 2^10 >= 2^24 and is not
  loaded.
- The square root is rounded up, so r_kk^2 >= d_k and the quotient num_kj / r_kk never takes more of a later
  pivot than the exact factor would. The truncated ``inv_r`` works the same way: it only shrinks the r_off
  of its row, and keeps 11 to 13 significant bits when the exponent brings r_diag near the top of its
  range, which costs at most 2^-11 of the largest element in the off-diagonal terms of R^H R.

A zero column, two equal columns or zero noise therefore give a finite R and finite reciprocals. The stored
diagonal is real and at least R_FLOOR = 2^-5, so the floor of the tone's own R is 2^-(5 + bexp), relative to
the tone's largest element like the rest of the arithmetic. With the load, the floor is a guard for the
rounding alone and applies only when that rounding takes more than 2^16 - 2^14 from a pivot. A floored row
keeps no r_off, because its num_ij are the rounding residue of a column that the earlier columns already
span, and 1/R_FLOOR would amplify them. The one tone whose R^H R cannot meet a bound relative to its
largest element is H = 0 with nvar = 0, where that element is zero and R is the load alone (``r_diag`` =
256, 2^-4).

We use the Cholesky factor of the augmented Gram matrix and form Q1 by forward substitution, rather than
Gram-Schmidt on the 2N x N augmented matrix, because R^H R then reproduces H^H H + sigma^2 I up to the
rounding of R alone, and the schedule is fixed. The square root and reciprocal are exact digit
recurrences instead of a table with Newton steps, so no table has to be shared between the model and the
RTL.

Rotation and per-layer parameters
---------------------------------

Per vector, with y[r] (signed 16 bits, LSB 2^-12), the record of its tone and the configuration snapshot.
The modulation of layer i is lmod[i] = modulation of stream perm[i].

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
     - LSB
   * - z_i
     - sat(rnd(sum over r of qh[i][r] y[r], 14), 20)
     - 2^-12
   * - zt_i
     - sat(rnd(z_i inv_r[i], 16 - bexp), 24)
     - 2^-12
   * - ``ztg`` of layer i
     - sat(rnd(zt_i ka[lmod[i]], 16), 24)
     - 2^-8 grid units
   * - rho_ij (j > i)
     - sat(rnd(r_off(i,j) inv_r[i], 16), 22)
     - 2^-12
   * - ``rhog`` of layer i, entry j-i-1
     - sat(rnd(rho_ij kr[lmod[i]][lmod[j]], 14), 24)
     - 2^-12
   * - ``weight`` of layer i
     - usat(rnd(r_diag[i]^2 ia2[lmod[i]], 28 + 2 bexp), 24)
     - 2^-16
   * - ``corr`` of layer i
     - usat(rnd(nvar ia2[lmod[i]], 16), 20)
     - 2^-18

The shifts by bexp undo the block exponent, so zt, ``weight`` and every metric of the search are those of
the unscaled channel, and rho needs no correction because it is a ratio of two scaled values. The weight's
shift reaches 58 at bexp = 15, where the result is zero. Note that metrics keep their absolute LSB of 2^-14
in units of \|y\|^2, so on a very weak tone the weights round to a few LSBs and the search loses resolution
even though R and zt are accurate. Unused
``rhog`` entries are zero. zt is the first step of back-substitution, and ``ztg`` of the root layer
is the linear MMSE pre-estimate of the root symbol in grid units. Below the root we continue the
back-substitution along each survivor's own decisions (next section), which takes the place of the
reference's per-layer pre-estimate. We never form the unsaturated pre-estimate x_hat of the lower layers,
because with the floored diagonal its cancellation would need about 40 integer bits.

A vector with an error code is processed from an all-zero record. Its output LLRs are forced to zero, so
the values inside the search do not matter for it.

Tree search
-----------

Layers are processed from ``N_ANT``-1 (the root) down to 0. Each layer takes a list of ``K_MAX`` survivor
entries and produces one. The root's input list has one valid entry at position 0 with metric 0 and no
symbols. A survivor's rank is its position in its list. Symbols are kept in grid units.

**Relative metrics.** A layer first subtracts the metric of position 0 of its input list, m0, from the
metric of every entry, and the parent metric used below is metric - m0. Input lists are in key order with
position 0 valid, so m0 is the smallest metric of the list and every parent metric of a valid entry is
at least 0. Only differences of metrics within a layer are ever compared, so the subtraction leaves every
selection unchanged, and it keeps every metric within the bound given under Metric range, whatever the
number of layers. At the root the parent metric is 0.

**Per-survivor estimate.** For survivor p with symbols s_j of the layers above (j > i):

  acc = (ztg << 4) - sum over j > i of rhog[j-i-1] s_j, and e = sat(rnd(acc, 4), 24), LSB 2^-8.

This equals (z_i - sum r_ij s_j) / r_ii scaled to layer i's grid, since rhog already carries the ratio of
the two layers' grid factors. At the root, e = ``ztg``.

**Slicing.** On each axis (I uses e.re, Q uses e.im), with M the layer's levels: the slicer's copy is
es = e clamped to [-(M+1) 256, (M+1) 256], and k0 = clamp((es + 256 M) >> 9, 0, M-1) with an arithmetic
shift. An estimate exactly on a decision boundary goes to the higher level. The clamp lies one level spacing
beyond the outer levels, so it keeps the order of every level's distance on each axis, and the PED uses es
too. Without it the distance of an estimate far outside the constellation (a saturated y over a channel of
ordinary gain) would be bounded only by the 24-bit format of e, and so would the metrics.

**Overlapped windows.** On each axis the two 2-level windows containing k0 start at a_lo = min(max(k0-1, 0),
M-2) and a_hi = min(k0, M-2), so they shift inward at the constellation edge (for QPSK both are {0, 1}).
For a window starting at a, its outer boundaries are half a spacing beyond its outer points:
lo = (2a - M) 256 and hi = (2a + 4 - M) 256. With d1 = es - lo and d2 = hi - es, the axis ratio is
mn / mx with mn = max(min(d1, d2), 0) and mx = max(d1, d2).

**Edge-ratio removal.** The four clusters are the products (I window, Q window). A cluster is removed when
mn_I mn_Q 2^16 < tb mx_I mx_Q, where tb is the EDGE register. If all four are removed, each axis keeps
its own window with the larger ratio, comparing mn_hi mx_lo > mn_lo mx_hi, and the lower window on a tie.

**Box.** On each axis the box runs from the lowest start to the highest start plus one among the kept
clusters' windows on that axis, so it is 2 or 3 levels wide: b_lo .. b_hi, width w = b_hi - b_lo + 1.

**Dynamic sizing.** With g the layer gain and t1, t2 the GAIN_LOW and GAIN_HIGH registers, an axis is
"near high" when es >= (b_lo + b_hi - (M - 1)) 256, that is when e is at or above the box centre. Both
axes take this from the box before sizing.

- If g < t1 (grow): first the I axis, if w_I < M and (w_I + 1) w_Q <= ``N_CAND``, grows by one level, at
  the high side if (near high and b_hi < M - 1) or b_lo = 0, otherwise at the low side. Then the Q axis
  likewise, if w_Q < M and w_I (w_Q + 1) <= ``N_CAND`` with the new w_I.
- Otherwise, if g > t2 (shrink) and the box holds more than 4 points (w_I w_Q > 4): the box keeps its
  bounds and drops one point, the corner farthest from the estimate. On each axis the dropped corner sits
  at b_lo if near high, b_hi otherwise, so its offsets are dI = 0 or w_I - 1 and dQ = 0 or w_Q - 1.

An estimate exactly at the box centre counts as near high, so it grows at the high side and drops the low
corner. The box always lies inside the constellation, never repeats a point and holds 4 to 16 points.
Dropping a single point rather than a level on each axis keeps the strong layers' candidates: the root's gain
exceeds t2 on most tones, and a level dropped on both axes there left 4 root paths for a list of 12, which
cost about 0.5 dB against exhaustive ML in 16-QAM (``make accuracy-ablation``).

**Children.** Child slot s = 4 qo + io for io, qo in 0 .. 3 is valid when io < w_I and qo < w_Q, and
(io, qo) is not the dropped corner (dI, dQ) of a shrunk box. Its symbol is (v(b_lo,I + io), v(b_lo,Q + qo)).

**Partial Euclidean distance.** For a valid child c:

  dI = es.re - 256 c.re, dQ = es.im - 256 c.im (LSB 2^-8),
  pI = rnd(weight rnd(dI^2, 10), 8), pQ = rnd(weight rnd(dQ^2, 10), 8) (LSB 2^-14),
  ped = pI + pQ, metric = min(MET_MAX, parent metric + ped).

``MET_MAX`` is 2^28 - 1 (``MET_W`` = 28). Metrics are in the units of \|y\|^2 with LSB 2^-14. The weight is
applied to each axis's square on its own, so a survivor needs one product per level of the box on each axis
(at most 4 + 4) instead of one per child. Because the metric saturates at ``MET_MAX``, an implementation may
saturate pI and pQ at 2^28 or more before the sum without changing the result.

**Selection.** Every valid child of every valid survivor is a candidate with the key (metric, index),
index = 16 rank + slot. Keys are unique. Let K = min(k register, ``K_MAX``) and C the number of
candidates. The output list holds the min(K, C) smallest keys in ascending key order (a lower metric
first, and the lower index on equal metrics), each as its parent's symbols with s_i set to the child's
symbol, followed by invalid entries. The fields of invalid entries are not specified.

Every list therefore holds min(K, C) distinct valid paths in key order, followed only by invalid entries.
The root has at least 4 candidates, so every list holds at least one path.

**Metric range.** The box lies within two levels of k0 and es lies within 512 of k0's grid value, so dI
and dQ are at most 1536 in magnitude (rnd(dI^2, 10) at most 2304), and at most 1024 for QPSK (rnd(dI^2, 10) at most
1024). The weight is r_ii^2 / a^2 in its format, and r_ii^2 is at most the column energy plus the noise term,
with the root rounded up. For full-scale columns and the largest nvar that is 260.008, 516.008 and 1028.004
in the 2x2, 4x4 and 8x8 builds. The largest increment P of one layer (both axes, LSB 2^-14) is therefore:

.. list-table::
   :header-rows: 1

   * - Modulation
     - Largest weight (2x2, 4x4, 8x8)
     - P in 2x2
     - P in 4x4
     - P in 8x8
   * - QPSK
     - 8,519,934, 2^24 - 1, 2^24 - 1 (saturated)
     - 68,159,472
     - 134,217,720
     - 134,217,720
   * - 16-QAM
     - 1,703,993, 3,381,726, 6,737,152
     - 30,671,874
     - 60,871,068
     - 121,268,736
   * - 64-QAM
     - 405,710, 805,167, 1,604,072
     - 7,302,780
     - 14,493,006
     - 28,873,296
   * - 256-QAM
     - 100,233, 198,921, 396,296
     - 1,804,194
     - 3,580,578
     - 7,133,328

So P is at most P_MAX = 2^27 - 8 = 134,217,720 in every build, set by the QPSK weight's own limit. The
best parent has parent metric 0 and at least 4 children, so entries 0 to 3 of every output list are at most
P_MAX, and so are the next layer's parent metrics of ranks 0 to 3. Entry m of a list (m < K <= 16) is at
most the largest child of ranks 0 to 3, because those parents have at least m + 1 children, so every
entry a list keeps is at most 2 P_MAX = 268,435,440, below ``MET_MAX``. A candidate can still saturate
(its unbounded metric reaches 3 P_MAX = 402,653,160), but only one whose true metric lies above every
entry the list keeps, so for every input the port formats allow the lists are exactly those of unbounded
metrics. A later per-layer increment of either sign keeps this property if a constant of the layer is
added to make it nonnegative, because the constant cancels at the next layer's subtraction, and the bound
then follows from the increment's range in the same way.

The sorter feeds child slot s of each survivor to subgroup g(s), with g = 0, 8, 1, 9, 2, 10, 3, 11, 4, 12,
5, 13, 6, 14, 7, 15 for s = 0 .. 15, the interleaved mapping of the reference (Section IV, Algorithm 5).
The mapping does not change the result, which depends only on the keys.

Soft output
-----------

The final list (the output of layer 0) gives the LLRs. For an error vector every LLR is zero.

1. Each valid path p gets a corrected metric cm_p = metric_p - rnd(sum over i of corr_i (s_i.re^2 +
   s_i.im^2), 4), signed, LSB 2^-14. The search metric is ||y - Hs||^2 + sigma^2 ||s||^2 plus a
   constant, because of the MMSE augmentation, and the correction removes the second term, which would
   otherwise bias every decision towards inner points.
2. The best path is the valid path with the smallest cm, the lower list position on a tie.
3. For each layer i (stream perm[i], modulation lmod[i]) and each of its 2m bits, x is the best path's bit.
   If some valid path has the other bit value, with the smallest cm among those being c, then
   mag = clamp(rnd((c - cm_best) inv_nvar, 21), 1, 31). Otherwise mag is the CLIP register value.
4. The LLR is +mag when x = 0 and -mag when x = 1, in units of 0.5.

Because every layer subtracts one value from all its parent metrics, the metrics of the final list are the
paths' full metrics less one constant of the vector. The constant cancels in c - cm_best and in the choice
of the best path, so the LLRs equal those computed from full metrics.

The magnitude is at least 1, so the sign of every LLR always gives the best path's bit. The hard decision
of a stream is the best path's symbol, and it equals the bits read from the LLR signs.

Worked example: a 16-QAM stream where the best path has I level k = 2 (label 11). For lane 0 (bit b0 = 1)
the nearest path with b0 = 0 has cm 0.05 above the best, and inv_nvar is 40.0 (nvar = 0.025). Then
rnd(0.05 40.0 2) = 4, and the lane carries -4, meaning ln(P0/P1) = -2.0.
