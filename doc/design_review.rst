Design review
=============

The plan was reviewed before design by reviewers who had no part in it and who were given only the
requirements and the plan. They worked concrete cases through it and reported the faults they could show.
A second review of the plan later added four cases (R-11 to R-14). The per-tone block exponent and the
clamped PED estimate were reviewed the same way before they were built, by a reviewer given only the
requirements, the specification and the change, who worked weak and strong tones in one set, zero noise, a
zero channel and a saturated y over weak and ordinary channels through the integer arithmetic (R-15 to
R-18). The table keeps each finding, the fix
that the specification now carries, and the test or run that covers it. The channel estimator's plan was
reviewed the same way before its design, by a reviewer given the requirements, the plan and the detector's
interface specification (ER-1 to ER-5). A later change to when the estimator frees a per-packet context was
reviewed the same way against the RTL (ER-11 and ER-12). Release 1.1's three changes to the detector's arithmetic (R-19 to
R-21) answer faults that its own tests and runs had shown, and each is listed with the test that now covers
it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R-1
     - Set stamps kept in SRAM alias. A full set A, then reset, then set B writing tones 0 to 255 into the
       same bank with the same stamp lets a vector for tone 700 read A's stale record. At power-on a stamp
       is X.
     - high
     - A written bit per tone and bank in resettable flops, cleared when a set starts loading into the bank.
       Error vectors use an all-zero record.
     - top test ``reset_mid_traffic`` (partial set after reset, vectors inside and outside it) and
       ``errors_vector`` (vector before any set)
   * - R-2
     - After a reset of the block alone the upstream resumes at column 2 of tone 500, the beat counter
       restarts, and tones are built from two real tones with their columns out of order.
     - high
     - Column index in ``s_chan_tuser_i``. Beats are discarded until column 0, and a tone whose columns
       come out of order or whose tone index changes is dropped with a sticky bit.
     - top tests ``errors_channel`` and ``reset_mid_traffic``
   * - R-3
     - Mixed modulations. Interference formed in grid units without the ratio of the two layers' scales is
       off by sqrt(85) for QPSK over 256-QAM, and a saturated pre-estimate biases every lower layer.
     - high
     - Interference is cancelled with rho scaled by the ratio of the two grid factors, and only the
       slicer's copy of the estimate is clamped (see also R-13).
     - child generator unit test (every modulation pair), top test ``default_k12_mixed``, and the
       ``accuracy_smoke`` comparison of the bit-exact and floating-point models on mixed modulations
   * - R-4
     - An LLR of zero (y = 0, a zero column, ties, low SNR, clip written as 0) breaks the rule that each
       LLR's sign gives the best path's bit.
     - medium
     - Magnitude limited to 1 to 31 with the best path's sign. CLIP accepts 1 to 31 only, PSLVERR
       otherwise.
     - sign assertion in the soft output and the sign check on every top-level beat; ``registers`` (clip 0)
   * - R-5
     - The root has one parent and 4 to 9 children, so a check for K paths per list fires on every QPSK
       vector with K = 12.
     - medium
     - The invariant reads min(K, valid candidates) distinct valid paths in key order, then only invalid
       entries.
     - sorter unit test list checks; ``smoke_qpsk_k4`` and ``default_k12_mixed`` at the top
   * - R-6
     - QPSK with a weak layer: growth clamps at the edge and repeats points, so one path appears four times
       and every LLR takes the clip.
     - high
     - An axis grows only while it is narrower than M levels.
     - child generator unit test (QPSK, gain below T1, distinct children check)
   * - R-7
     - 16-QAM with e = (4.4, 1.9): both I ratios are zero, all four edge ratios are zero, and a fixed tie
       order keeps a point at distance^2 10.4 and drops one at 3.2.
     - medium
     - In the all-removed fallback each axis keeps its own window with the larger ratio.
     - child generator unit test at e = (4.4, +/-1.9) in every modulation
   * - R-8
     - Holding ``s_y_tready_o`` low from a set's TLAST until its last record is written, for the whole
       preprocessor latency, was not bounded.
     - medium
     - Superseded by R-11: the input is no longer held for a set. The preprocessor latency is still bounded
       so that a commit follows TLAST within 160 cycles.
     - top tests ``bank_swap_in_flight`` and ``throughput_qpsk``
   * - R-9
     - The sorter is the largest logic, about 1,500 comparators per layer unfolded.
     - medium
     - Merge tree folded to 4, 2, 1 and 1 nodes, keys of 28 bits so a compare and a select fit a cycle.
     - ``make synth`` reports the sorter's cells and its worst path
   * - R-10
     - Carrying every vector's full context through every stage costs about 83,000 flops, 7 in 8 of them
       holding a bubble.
     - medium
     - Stages carry a valid bit and a slot number, and bulky fields sit in slot-indexed arrays.
     - ``make synth`` reports flops per unit
   * - R-11
     - Every set commit stopped the vector input for about 144 cycles. With 1,024-tone sets back to back
       the backlog grows by 18 vectors per set, because the input can never catch up at one vector per 8
       cycles.
     - high
     - Vectors keep using the active bank while a set loads. The set becomes active in the cycle after its
       last record is written, ``chan_commit_o`` marks that point, and every output beat carries its bank.
     - top tests ``bank_swap_in_flight`` and ``throughput_qpsk`` (sets loading while vectors stream)
   * - R-12
     - The MMSE-augmented metric equals ||y - Hs||^2 + sigma^2 ||s||^2 plus a constant. With H = I,
       sigma^2 = 0.1, 16-QAM and y = 2.1 grid units, ML picks level 3 but the augmented metric picks
       level 1 and the LLR sign flips. A model of the same algorithm shares the error.
     - high
     - The soft output subtracts sigma^2 sum \|s_i\|^2 from each final path's metric before choosing the best
       path and the counter-hypotheses. The tree keeps the augmented metric for pruning.
     - soft output unit test against the model; ``make accuracy-ml`` (0.42 dB from exhaustive ML)
   * - R-13
     - An unsaturated pre-estimate x_hat needs about 40 integer bits with a floored diagonal, because every
       back-substitution step multiplies by 1/r_ii again, and cancelling it needs far wider multipliers.
     - high
     - The per-survivor estimate is formed directly as (z_i - sum r_ij s_j) / r_ii with rho = r_ij / r_ii,
       never from x_hat. Only the root's pre-estimate is formed.
     - top test ``corner_channels`` (zero column, equal columns, zero noise); child generator unit test
   * - R-14
     - The LLR polarity was not defined. An LDPC decoder expecting ln(P(0)/P(1)) would receive every LLR
       inverted while all block tests pass.
     - high
     - A positive LLR means bit 0 (ln P(0)/P(1)), with a worked example in the interface specification.
     - soft output unit test and the top-level scoreboard, both from the model written to that rule
   * - R-15
     - 16-QAM, nvar = 0, H with 64 LSBs on the diagonal and 48 - 24j off it. The exponent gives an accurate
       R and zt, but the weights round to 5, 1, 0 and 0, every path's metric is 0, and the lowest index
       wins, so 4 of 4 symbols are wrong. Rayleigh H at 1/64 scale gives a symbol error rate of 36%
       against 1.2% at full scale.
     - medium
     - None in this change, which is no regression (without the exponent the same tone is floored to
       z = 0). Keeping the search in scaled units would fix it but needs about ten more metric bits through
       every sorter key. The limit is stated in the algorithm specification and listed in the README's
       known issues.
     - preprocessor unit test (R^H R on weak tones); the limit is not tested
   * - R-16
     - QPSK, a root column of 8192 on every antenna and y saturated at 32767 + 32767j. The clamp bounds the
       distance, but the root weight is 2^19, so even the nearest child's metric saturates and the four
       root children are ordered by index.
     - medium
     - The clamp keeps the order for layers of ordinary gain (r_ii below about 2.8 for QPSK), which is
       the case of a saturated y over an ordinary channel. The limit for strong layers is stated in the
       specification and listed in the README's known issues.
     - top test ``far_estimate`` (scaled identity of gain 1.0, every modulation, hard decisions against ML)
   * - R-17
     - 16-QAM, nvar = 400: a wrong parent's cancelled estimate lands at -1630 and is clamped to -1280, so
       its PED falls from 2658 to 940 and the wrong path wins with 3 symbol errors, where ML and the
       unclamped PED decide correctly.
     - low
     - None. The reviewer's 1,500 Rayleigh vectors gave 11.92% against 11.85% without the clamp, and the
       accuracy runs on the final RTL measure the effect against the floating-point model, which has the
       same clamp.
     - ``make accuracy-ser`` and ``make accuracy-ml``
   * - R-18
     - Ambiguities: whether R_FLOOR applies to the stored or the tone's own R, whether the Q step uses the
       scaled column, what the weight becomes at the largest exponent, and the R^H R bound for H = 0 with
       nvar = 0, whose largest element is zero.
     - low
     - The specification now says that the floor applies to the stored (scaled) R, that Q uses the scaled
       column, that the weight is zero at bexp = 15, and that the zero tone with zero noise is the one case
       the relative bound cannot apply to.
     - preprocessor unit test (zero channel, zero column, equal columns, zero noise)
   * - R-19
     - ``far_estimate_strong``: QPSK over a diagonal channel of gain 2.0 with a far pre-estimate. Every
       path's 20-bit metric saturated over four layers, the sorter ordered by index, and 10 of 64 LLR signs
       differed from ML. The largest increment of one layer that the formats allow is 134,217,720, 128 times
       the old ``MET_MAX``.
     - high
     - Each layer subtracts its input list's first metric from every parent metric, and metrics are 28 bits
       wide, so a kept entry stays at or below 268,435,440, under ``MET_MAX``, for every input the formats
       allow, and the lists equal those of unbounded metrics.
     - top tests ``far_estimate_strong`` and ``strongest_channel`` (4x4, and 8x8 in the simulator),
       ``cmodel/worst_case``, ``tree_layer/layer_strong`` (also K = 16 and 2x2), ``soft_out/soft_offset``
   * - R-20
     - Two columns of H equal but for 0 to 3 LSBs per component, zero noise, block exponent 3 to 10.
       Rounding of the stored r_off lowers the small pivot, a later column lands on the floor, and R^H R
       misses 2^-10 by up to 4.6 times (4x4) and 305 times (8x8) the largest element.
     - high
     - The noise term of the Gram diagonal is held at 2^-8 or more (at most 2^-12 of the largest element),
       the diagonal's square root is rounded up, and r_diag is stored in 17 bits up to 4x4, so the 4x4
       record is 1,023 bits and each store bank takes 16 macros again.
     - ``chan_preproc/preproc_pairs`` (4x4 and 8x8), ``cmodel/preproc_probe`` (2,000 pairs a build),
       ``make preproc-probe`` (66,667 pairs a build)
   * - R-21
     - 16-QAM gap to exhaustive ML of 0.55 dB against 0.5 dB, the same in the floating-point model. The
       ablation showed the whole loss in the narrowing above gain 1.2: the root's gain exceeds 1.2 on 98% of
       tones, and dropping a level on both axes left 4 root paths for a list of 12.
     - medium (missed target)
     - A strong layer's box keeps its bounds and drops only its corner farthest from the estimate. The gap
       is 0.130 dB on the C model.
     - ``cmodel`` model tests of the shrunk box, ``child_gen/gain``, ``make accuracy-ml-cmodel``,
       ``make accuracy-ablation``
   * - ER-1
     - The estimator waits for the consumer's commit after a set's TLAST. The detector accepts packet P's
       TLAST, is reset alone 50 cycles later and never commits P. P's vectors wait for the commit, P + 1's
       TLAST waits for P's last vector, the slots fill and ``s_fft`` stalls until the estimator is reset.
     - high
     - The wait is bounded by COMMIT_TIMEOUT (256 cycles after reset, above the detector's 160). On time-out
       the vectors are released, STATUS.COMMIT_TIMEOUT is set and TIMEOUTS counts up.
     - end-to-end test ``est_e2e/e2e_detector_reset`` (the detector reset alone 8 cycles after TLAST), and
       ``est_top/commit_timeout`` (the window's edges)
   * - ER-2
     - With the commit wait turned off, vectors leave one cycle after the set's TLAST, while the detector
       commits up to 160 cycles later, so the first 16 to 20 vectors of every packet use the previous packet's
       channel.
     - high
     - No such option. Vectors always wait for a commit after the set's TLAST, and a consumer that switches at
       TLAST ties ``commit_i`` high.
     - ``est_e2e/e2e_new_set`` (8 packets, each with its own channel, every vector's bank bit and LLRs
       against the chained models); with ``commit_i`` tied high it fails on the first vectors
   * - ER-3
     - A slope measured against the training channel wraps: at 40 ppm the outer pilots turn by about
       0.12 rad a symbol, so the pilot sum flips sign near symbol 24 and inverts whole symbols, and a
       first-order filter lags the growing slope.
     - high
     - A second-order loop per packet predicts phase and slope from the previous symbol and their rates,
       turns the pilots back by the prediction, and updates phase, slope and both rates from the residual.
     - ``est_e2e/e2e_long`` (300 data symbols, carrier ramp, growing slope, phase noise) and
       ``est_e2e/e2e_long_slope_off`` (the same with the slope off fails), ``est_top/long_ramp``,
       ``make accuracy-est``
   * - ER-4
     - In the 8x8 build the set leaves at the detector's 128 cycles a tone, so the data symbols that arrive
       meanwhile need more than the N_LTF + 4 slots of the plan, and ``s_fft`` stalls for about 45,000 cycles.
     - medium
     - N_SLOTS per build is N_LTF + ceil((996 CHAN_II + 256) / T_sym) + 2: 6, 8 and 18 for 2, 4 and 8
       antennas.
     - ``est_top/detector_pace_full``, ``detector_pace_2x2_full`` and ``detector_pace_8x8_full`` (back-to-back
       packets at 1,024 tones with both outputs at the detector's pace, no ``s_fft`` stall)
   * - ER-5
     - Two contexts, but a new packet is taken whenever a slot is free: with the output held, P still has a
       vector waiting, P + 1 holds its set and data, and P + 2's first beat overwrites a context in use.
     - medium
     - A context is taken at a packet's first beat and freed after its last vector, and a first-symbol beat
       waits while the next context is held.
     - ``est_top/three_in_flight`` and ``est_e2e/e2e_backpressure`` (3,447 cycles of a first-symbol beat
       waiting for a context, every beat checked)
   * - ER-11
     - 4x4 at 1,024 tones with 16 pilots, ``commit_i`` tied high and both outputs ready. Packets A and B of four
       training symbols and no data symbol arrive back to back, then C with one data symbol. A's set is released
       two cycles after its TLAST, so the data pass frees context 0 while A's channel pass still forms its pilot
       constants. C takes context 0, A's constants arrive five cycles later and mark C's pilot references
       valid, and C's data symbol is corrected from A's constants and a half-written pilot table, so every
       ``m_y`` beat of C is turned by a few degrees. With data tones that end early in the band, A's last pilot
       references land in C's context too. Packets of 2, 0, one discarded after a training symbol and 2 data
       symbols fail the same way, as does a packet whose data symbols are all dropped as malformed.
     - high
     - A context stays taken until its packet's channel pass has ended. The pilot pass lets an end marker
       through to the data pass only once its context's constants have arrived, so a first-symbol beat that
       needs the context waits on ``s_fft`` (11 cycles in the case above). Assertions check that a channel
       pass's context is held from the queueing of its training group to the end of the pass, and that a
       context gets its constants once per take.
     - ``est_top/context_reuse_no_data`` and ``est_top/context_reuse_discarded`` (every beat against the
       model), the packets without data symbols and with only malformed data symbols in ``random_mix``, and
       ``est_top/no_data_packet``, in which the pass assertion fires without the fix
   * - ER-12
     - The fix of ER-11 holds a packet without data symbols for longer than the 50 + N_P cycles after its set's
       TLAST that it was costed at. With data tones ending at tone 400 (the 16 pilots kept), ``m_chan`` at the
       detector's pace and ``commit_i`` tied high, the channel pass still scans tones 401 to 1023 after the
       TLAST, so the context is freed and a waiting first-symbol beat taken about 800 cycles later than without
       the fix. The 2x2 and 8x8 builds have slots to spare, so there it shows without a discarded packet.
     - low
     - None in the RTL, because only the input waits and the wait is bounded by one channel pass. The interface
       specification states that such a packet holds its context until its channel pass has scanned the tones
       above its last data tone and formed its constants.
     - not covered by a test, because the bench checks only that no first-symbol beat is taken while the model
       holds its context, and the model frees a context when its set is released
