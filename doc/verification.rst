Verification plan
=================

The detector is checked against one transaction-level reference model, the bit-exact C model in
``dv/cmodel/``, which was written from the interface and algorithm specifications without reading the RTL.
Every testbench that compares values gets its expected values from that model, from an independent
reference written in the testbench, or from the specification directly. A floating-point model and an
exhaustive maximum-likelihood search in ``dv/py/`` are the references for detection accuracy.

Top level
---------

``dv/tb/`` drives both input streams with random valid gaps, applies random backpressure on ``m_llr_*``,
programs the registers over APB and feeds every port event to the C model in clock order (a commit before a
vector accepted in the same cycle). The scoreboard compares every output beat bit for bit (data, TKEEP,
TUSER, TLAST), checks order, the bank of every beat, zero unused lanes and the LLR sign invariant, and a
cycle watchdog ends a hung run. Concurrent assertions check every port handshake, including that no
TREADY or PREADY is high in reset.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``smoke_qpsk_k4``
     - one set, a few QPSK vectors at K = 4 (also 2x2 and 8x8)
   * - ``qpsk_k4_backpressure``
     - random gaps on both inputs and random output stalls
   * - ``throughput_qpsk``
     - inputs always valid, output always ready: cycles per vector and latency, with sets loading
       (also 2x2 and 8x8)
   * - ``default_k12_mixed``
     - K = 12 with mixed modulations across streams
   * - ``bank_swap_in_flight``
     - back-to-back sets while vectors stream, vectors in commit cycles, the bank of every beat
   * - ``errors_vector``
     - a vector before any set, a tone index out of range, an unwritten tone of a partial set
   * - ``errors_channel``
     - out-of-order columns, a tone index change, a tone out of range, TLAST mid-tone, beats before column 0
   * - ``reset_mid_traffic``
     - reset during vectors, during a set and with the output stalled, an access on every port in the
       first cycle after reset, then a partial set with vectors inside and outside it
   * - ``registers``
     - reset values, PSLVERR cases, write one to clear, the interrupt, and configuration writes in
       mid-traffic against the snapshot rule
   * - ``corner_channels``
     - a zero column, two equal columns, zero noise, saturated inputs, an estimate far outside the
       constellation
   * - ``cluster_sizing``
     - the gain thresholds and the edge-ratio threshold stepped through five settings (default, grow
       everywhere, shrink everywhere, no removal, all four clusters removed), every modulation and mixed at
       K = 12 and 4, then K = 1, where every used lane is clipped
   * - ``far_estimate``
     - y far outside the constellation over a scaled identity channel, one vector per quadrant, hard
       decisions against exhaustive ML (``far_estimate_strong`` repeats it at gain 2.0)
   * - ``strongest_channel``
     - full-scale y over the strongest channels the formats carry, every diagonal element at its largest
       magnitude and every element at its largest magnitude (Hadamard signs), with zero and the largest
       noise variance, every modulation and a mix; LLR signs against exact ML (also 8x8, without ML)
   * - ``throughput_256qam``
     - ``throughput_qpsk`` with 256-QAM on every stream
   * - ``credit_limit``
     - the output blocked until exactly 32 vectors are outstanding, two sets loading at full rate and
       committing behind them, then single output beats 0, 7, 8 and 9 cycles apart, after each of which the
       buffer must refill to exactly 32
   * - ``tone_range``
     - tones over the whole bank (both ends, every power-of-two boundary, tones 256 apart), a second bank,
       then the first bank again with other tones, whose old written bits must be gone; BANK_STATE while a
       set loads
   * - ``throughput_chan_storm``
     - ``throughput_qpsk`` with sets of one to four tones back to back on s_chan, mixed with beats before
       column 0, dropped tones, sets that end on a dropped tone and sets with no tone
   * - ``commit_last_record``
     - sets whose last written tone gets a channel that neither bank held for it, ending on that tone, on
       that tone written twice or on a dropped tone behind it, with a vector on that tone taken on each
       edge from one before the commit to three after it; the commit latency from TLAST and from the last
       written beat

The list goes on with these tests, which were also run by hand over many seeds (below).

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``commit_after_drop``
     - sets ending on a tone out of range, a skipped column, a tone index change, TLAST mid-tone or TLAST on a
       discarded beat, and sets with no tone, while vectors stream through each commit
   * - ``commit_readers``
     - a vector taken on each edge from ten before a commit to one after it, while the next set waits at
       s_chan; that set's first beat must come within 9 edges of the commit edge; BANK_STATE while a commit
       is pending
   * - ``status_races``
     - writes of one to STATUS that complete 3 edges before to 8 edges after a VEC_NO_SET, SET_COMMIT or
       CHAN_ALIGN event
   * - ``reset_random``
     - 14 resets at random points of random traffic (sets loading or waiting to commit, vectors in flight,
       the output stalled, register writes in progress), each followed by a vector, a channel beat and an
       APB read in the first cycle after it
   * - ``config_at_acceptance``
     - every configuration register, GAIN_HIGH included, written at the edge of a vector acceptance between
       values far enough apart that the vectors on either side differ
   * - ``qam256_edges``
     - 256-QAM alone and mixed, symbols on the outermost levels, over channels scaled up to saturate y and a
       strong diagonal channel
   * - ``register_decode``
     - every unaligned address of a mapped word, and bits outside the fields of each writable register
   * - ``chan_fields``
     - a noise variance on columns 1 to 3 that differs from column 0's, column indices of N_ANT and 7, two
       column-0 beats in a row, TLAST on a column-0 beat, and a tone written and then dropped in one set
   * - ``apb_back_to_back``
     - APB transfers with each setup phase straight after the previous access phase: legal and illegal
       writes, read-only and unmapped addresses, reads and STATUS clears, while vectors stream
   * - ``datapath_extremes``
     - tones scaled down by up to 2^-12, one column up to 2^8 weaker or stronger than the rest, noise variance
       from 0 to 65535, y from the channel, from noise alone and saturated, every modulation mix and K

Besides the list's fixed seeds, we ran the top-level tests under other seeds in the team simulator, 304
runs in all. ``default_k12_mixed``, ``qpsk_k4_backpressure``, ``registers`` and ``bank_swap_in_flight``
ran under 25 seeds each in the default build, the other listed random tests under 3 to 6, every test above
under 4 to 7 seeds, and ``datapath_extremes`` under 32. Ten of the listed tests and ten of the new ones
also ran once in the 8x8 build, as many in 2x2, and a few in the K_MAX 4 and 16, cap 9 and 64-tone
builds. No run
found a fault in the RTL. Two runs failed in the testbench. ``errors_vector`` in the 8x8 build waited
200 cycles for two vectors whose latency there is 265, and now waits twice the build's latency target
where that exceeds 160. ``bank_swap_in_flight`` under seed 39626 met no commit cycle with a vector in
its first 48 sets and fails its reach check, because the acceptance phase drifts slowly under its random
gaps. It passes under its listed seed, and ``commit_readers`` places a vector on every edge around a
commit instead of waiting for one.

The scoreboard applies each STATUS event at the port edge that causes it, and a write of one after the
events of the same edge. Two cases fall outside what it can judge, so the other tests keep out of them and
``status_races`` checks them against the interface specification on its own, for every offset it tries. First, a clear that completes at the
edge of a commit must leave SET_COMMIT set (the specification's rule for an event and a clear that meet),
where the scoreboard expects it clear. Second, the interface specification sets a vector error's bit three
edges after the vector's acceptance and a channel bit one edge after the beat's, where the scoreboard sets
both at the port edge, so a clear that completes in between leaves the bit set in the RTL and clear in the
scoreboard.

Units
-----

Only the hardest units have their own testbench against the model: the preprocessor, the child generator
(cluster rule) and the sorter. The others have small unit tests that were written while they were built.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Reference
     - What it covers
   * - ``chan_preproc``
     - C model
     - random, near-singular, zero and equal columns, zero noise, saturated and all-zero H, back-to-back
       tones, reset; the R^H R accuracy figure
   * - ``chan_store``
     - C model and the interface specification
     - set start and end, commit timing (the cycle after the RAM write of the last record, which the store
       makes a cycle after the preprocessor gives the record), bank flips with lookups in flight, every
       vector and beat error
   * - ``child_gen``
     - C model
     - every modulation, points, boundaries, the all-removed fallback at (4.4, +/-1.9), far estimates, gain
       classes, caps 9 and 16, QPSK with a weak layer
   * - ``kbest_sorter`` (K_MAX 4, 7, 12, 16)
     - a reference sort in the testbench
     - random keys, ties, equal metrics, invalid masks, short lists, the K register; the list invariant
   * - ``tree_layer``
     - C model
     - whole layers chained, root and non-root, K, cap and 2x2 builds
   * - ``rotate_preest``
     - C model, and for the limit cases also the rotation arithmetic written again in the testbench
     - every modulation, error vectors, reset, and directed limit cases: z, zt, rho, rhog and the weight
       saturated on every side that the arithmetic can reach, the largest ztg and corr, halves at every
       rounding step, saturated y over records of the model's preprocessing
   * - ``soft_out``
     - C model
     - every modulation, error vectors, few paths and ties, reset
   * - ``regs``, ``vec_ingress``, ``out_fifo``, ``ram``
     - the interface specification
     - register map, pacing and snapshot, credits and order, RAM wrappers
   * - ``order_sva``
     - properties
     - the output order properties of the formal proof as concurrent assertions
   * - ``accuracy_smoke``
     - floating-point model
     - the floating-point model agrees with the bit-exact model on a few hundred vectors
   * - ``cmodel``
     - hand-worked values, an exact ML search and R^H R in integers
     - the DPI packing of every type; ``model_self_test``, the cases of ``dv/cmodel/test_dh_model.c`` worked
       from the specification; ``preproc_probe``, R^H R over nearly equal column pairs; ``worst_case``, the
       search on the inputs of ``strongest_channel``

Coverage
--------

Every Verilator build of ``make test`` carries line, branch and user coverage counters, and every test
writes its counts to ``build/coverage/data/``. ``make coverage`` merges them with ``verilator_coverage``
and reports the lines and branches of ``rtl/`` per unit and for the whole design. Branches are
Verilator's branch points, merged by file, line, column and kind over every instance and build, so a
branch counts once however many benches build its unit. The RTL's own cover properties are listed apart
and are not part of the figure. The target is 90% of
the lines and 90% of the branches of the whole design. Testbenches, models and the C model are not
counted. The counts come from every unit bench and from the top level in the default 4x4 build. The
top-level builds that run only in the team simulator add nothing.

Code that is left out is listed in ``dv/coverage/exclusions.txt``, one line per file and source pattern
with its reason. We exclude only code that is not logic at run time: constant functions that are
evaluated at elaboration, index arithmetic and conditions on loop indices and parameters, and checker
functions that only assertions call. A pattern that no longer matches any line fails the report, so an
exclusion cannot drift onto other code after an edit.

Note that Verilator never counts a block that ends in ``return``, even when the return is taken. The
saturating branches of a few functions (the column step's operand clamp, the scaler's saturation, the
preprocessor's negation, the PED's distance clamp, the estimate's rounding and rotation's saturation of
z, zt, ztg, rho and rhog) therefore show as missed whether or not a test reaches them. We leave them in
the figure rather than exclude real logic. For rotation, ``rotate_limits`` drives each of these
saturations that the arithmetic can reach and compares the saturated values with the C model. The low
side of z is reached only in the 8x8 build (``rotate_limits_8x8``), because four products of 16-bit
values stay inside 20 bits after the shift on that side.

Two of rotation's saturations cannot be reached at all. ztg stays inside 24 bits because \|zt\| is at most
2^23 and ``ka`` is below 2^16, and ``corr`` stays inside 20 bits because nvar ``ia2`` / 2^16 is at most
65,535 x 8 = 524,280. The saturation of ``corr`` is the one missed branch of rotation that Verilator
counts. We leave both in the figure, as we do the cluster selector's ``start_lo`` clamp, and
``rotate_limits`` checks the largest value of each.

The plan's cover points are covergroups in ``dv/tb/dh_tb_cover.sv``. The file binds one watcher module
into each unit that sees a case, so the same points are counted in the unit benches that build that unit
(``child_gen``, ``tree_layer``, ``soft_out``) and at the top level. The bind statements at the end of the
file are the only place that names signals inside the design. The report lists every bin with its count
in ``build/coverage/cover_points.txt`` and fails when a bin is never hit, or when a covergroup of the file
was built into no Verilator run.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Sampled
   * - ``modulation_cg``
     - QPSK, 16-, 64- and 256-QAM on each stream (a cross of stream and modulation)
     - every output beat, from the lanes that ``m_llr_tkeep_o`` marks per stream
   * - ``beat_cg``
     - mixed modulations in one vector, vector error codes 1, 2 and 3
     - every output beat, from ``m_llr_tkeep_o`` and ``m_llr_tuser_o[30:29]``
   * - ``k_cg``
     - K = 4, 12 and K_MAX
     - every accepted vector, from its configuration snapshot
   * - ``layer_k_cg``
     - K = 4, 12 and K_MAX
     - every vector's layer parameters in each tree layer
   * - ``event_cg``
     - each channel beat error (CHAN_ALIGN, CHAN_ORDER, CHAN_TONE, CHAN_TLAST), a commit while vectors are
       in flight, ``s_y_tvalid_i`` held off because no output buffer entry is free
     - every cycle at the top level, from the status events, ``chan_commit_o`` and the credit signal
   * - ``reset_cg``
     - reset with vectors in flight, with a set loading or waiting to commit, with the output stalled
     - the falling edge of ``rst_ni``
   * - ``box_cg``
     - box widths of 2, 3 and 4 levels per axis, growth up and down, growth at the low and high edge of
       the constellation, growth blocked by a box that spans the axis, shrinking from either side
     - the cluster selector's removal stage, with the sizing inputs delayed to line up with it; a run
       fails when a box that was neither grown nor shrunk differs from the kept box, which catches a bind
       that is out of step
   * - ``removal_cg``
     - each of the four clusters removed, and all four removed (the fallback)
     - the cluster selector's removal stage
   * - ``metric_cg``
     - a child metric saturated at MET_MAX
     - the child generator's output
   * - ``clip_cg``
     - an LLR of a used lane that takes the clip value because no path has the other bit value
     - the soft output's lane stage

In the default build K_MAX is 12, so the K = 12 and K_MAX bins are hit by the same vectors.

Formal proofs
-------------

``make formal`` runs SymbiYosys. The output order proof (``dv/formal/order/``) covers the vector ingress
and the output buffer with the datapath replaced by a fixed 20-cycle in-order delay, at an output buffer
depth of 4. It proves by k-induction (depth 4, unbounded) that beats leave in acceptance order with none
lost or duplicated, and that a vector reaches the output within 24 cycles of the abstraction. The sorter
proofs (``dv/formal/sorter/``) cover a merge node at K = 4 (BMC depth 3, which covers every input of a node
whose only state is its output register), the root's first two merge sizes, and an insertion subgroup at
K_MAX = 4 with arbitrary start contents (BMC depth 8).

The whole sorter is proved at K_MAX = 4 with 3-bit metrics (``dv/formal/sorter/kbest.sby``, harness
``dh_sorter_harness.sv``). Every list that leaves holds exactly min(k, K_MAX, valid keys) valid keys in
strictly ascending key order followed by invalid ones, a free watched key of rank r below that length sits
at position r, and the list leaves a fixed number of cycles after the vector's last pair. The root sorter
and the folded merge tree with its output are proved unbounded by k-induction, the tree with the subgroup
lists cut and assumed through per-stage list invariants. The subgroup lists are proved by BMC from reset to
depth 7, which covers a two-pair vector, one with a gap, and the next vector starting while the lists load,
but not long gaps or vectors far from reset. The harness assumes the sorter's input rule: within a vector
survivors arrive in rank order, lane 0 first. The same properties run as concurrent assertions in the
simulator bench ``dv/unit/sorter_sva`` on random keys, listed in ``FORMAL_SVA_BENCHES``.

Mutants
-------

Each block has its own table of one-line faults: ``dv/mutants/mutants.tsv`` for the detector and
``dv/mutants/est_mutants.tsv`` for the estimator, whose rows are listed in the estimator's verification
plan. ``dv/mutants/draw.sh`` drew 30 rows for each, 15 in control logic and 15 in data paths. These are
deliberate test bugs. ``dv/mutants/run.sh`` applies each one only to a copy of the committed repository
under ``build/mutants/``, never to the product, and runs the row's test there. A row counts as killed when
its test fails by a check, an assertion or the bench's cycle watchdog. A build error or a wall-clock
time-out is not a kill. A row whose line has moved is followed by its text, and the table then takes the
new line number. ``make mutants`` runs every row of the detector's table and ``make mutants-est`` every
row of the estimator's, and both run in ``make ci``. A row of a unit missing from ``dv/mutants/units.txt``
(or ``est_units.txt``) fails.

A survivor needs a new test or an equivalence proof. A table may waive at most two rows, each listed with
its reason in ``dv/mutants/waivers.tsv``, and no row is waived. A proof in ``dv/mutants/equivalence/``
runs on the mutant's copy against the unchanged RTL whenever its row survives, and the row counts as
proved only if the tool reports a pass. ``ID.equiv`` runs in the equivalence checker, which compares the
named module of the mutant with the unchanged one from a reset (``tools/README.rst`` says how). ``ID.eqy``
runs in eqy where the checker was seen to fail. Its partitions are proved by SymbiYosys with ABC's PDR, an
unbounded proof, because eqy's sat strategy passed a fault in a register's next state here and is refused.
The registers whose values differ, with those that the argument needs, are left unmatched, so that the
partitions that read them hold their logic. The comment at the top of each proof says why its fault is
equivalent. The earlier proof of M03, on its old line, used the sat strategy, so it proved less than it
claimed, and M03 is now proved again on its present line.

Rows that came back
~~~~~~~~~~~~~~~~~~~

Rows used to leave a table when their line was gone or the fault did not build, and later draws added
rows (M31 to M42, E31 and E32) to keep 30. Every row that ever left has come back with its fault, so the
tables now hold every row ever drawn: 42 in the detector's (17 control, 25 data) and 32 in the
estimator's. A row keeps its ID. Where its line was gone, the same fault sits on the line that now does
the job.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault as drawn
     - Fault now
     - Why it moved
   * - M03
     - ``next_t_bank_o = 1'b0`` to ``1'b1`` in ``dh_chan_column_step``, the T bank when no T write is due
     - ``t_bank_d = 1'b0`` to ``1'b1``
     - the write enables and bank are now decoded a cycle early and registered
   * - M07
     - ``+`` to ``-`` on the low half in ``zt_full_re`` of ``dh_rotate_preest``
     - the same in ``zt_sum_re_q``
     - the sum is registered, with a rounding term that follows the exponent
   * - M16
     - ``OFF_OUT + N_TRAIL`` to ``OFF_OUT - N_TRAIL`` in the token that fires a T write
     - the same in ``b_done``, the token of lane B's finished item
     - the column step was restructured into lanes
   * - M19
     - ``z_ad_q[r]`` given ``'0``
     - the same
     - ``y`` became the register copy ``hold_y_a_q``
   * - M23
     - ``-`` to ``+`` in ``trial1`` of ``dh_divider``
     - the same in the digit step function
     - the first and running steps share one function
   * - M25
     - ``next_root`` given ``'0`` on digit 3 in ``dh_isqrt``
     - the same
     - the start cycle has its own first digit
   * - M27
     - ``hold_y_q`` given ``'0`` in ``dh_rotate_preest``
     - ``hold_y_a_q`` given ``'0``
     - the register was split into two copies; the fault is on the first
   * - M28
     - ``carry_im_q`` given ``'0`` in ``dh_chan_update``
     - ``low_carry_im_q`` given ``'0``
     - the adder has three chunks, and this is the low chunk's carry
   * - M29
     - the first bias term added instead of subtracted in ``dh_soft_out``
     - the bias term added instead of subtracted
     - the two bias terms of an antenna became one
   * - M30
     - ``step_low`` given ``'0`` on the running steps of ``dh_divider``
     - ``low_q``'s bits given as ``'0`` to the running digit step
     - the running step reads ``low_q`` directly
   * - M31
     - ``best_sym_q[5] <= '0`` to ``'1`` in ``dh_soft_out``
     - ``best_sym_q[6] <= '0`` to ``'1``
     - one more stage ahead of it
   * - M36
     - ``mod_q1`` given ``'0`` in ``dh_cluster_select``
     - ``mod_q1`` given ``dh_mod_e'(0)``
     - the bare ``'0`` did not build for an enum
   * - E01, E02
     - ``state_q`` given ``'0`` for ``PILOTS_IDLE`` and ``PASS_IDLE``
     - ``state_q`` given zero cast to its enum
     - the bare ``'0`` did not build; both states encode as 0, so the fault changes nothing

No other fault text has ever changed, apart from M18's blanks, which the formatter realigned, and no row
was ever redrawn. The test column changed for M34 (to the square root's own bench once the preprocessor no
longer reached its line) and for five estimator rows (estimator verification plan).

Running
~~~~~~~

Every row runs in the team simulator, unit benches in two states from a random start as Verilator runs
them, and the top level in four states. The simulator compiles and runs a unit bench in seconds, where a
Verilator build of each mutant took minutes (the tree layer's about twenty). Before the rows, each test
named in the table runs once on the unchanged RTL, and a row counts as killed only if that control run
passed. A unit bench is elaborated before its run, so a mutant that does not compile is a build error and
not a kill, and a run ends at its twentieth error, so that a broken design does not fill the disk with
failed assertions. A proof gets twice a test's time limit. In the first ``.ci/run`` with both tables, on
the 8-core machine, ``make mutants`` took 414 s with every control run passed and all 42 rows killed or
proved, and ``make mutants-est`` took 149 s with 31 of 32 rows killed or proved. E31 survived there and
was then given the test that times the commit window. In the next run both tables had every row killed or
proved (408 s and 130 s).

The table below names the check that caught each row of the detector. For the rows that never left, it
comes from the earlier runs (Verilator for the unit rows other than the tree layer's), and for the rows
that came back from their first run in the simulator.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Test
     - Caught by
   * - M01
     - ``kbest_sorter``
     - ``sorter_random_keys``
     - the root sorter's output order assertion
   * - M02
     - ``tree_layer``
     - ``layer_chain``
     - model comparison of the survivor lists (team simulator)
   * - M03
     - ``chan_preproc``
     - ``preproc_random``
     - survives; proved equivalent (eqy, every partition by PDR)
   * - M04
     - ``top``
     - ``default_k12_mixed``
     - the scoreboard's progress check: no set commits
   * - M05
     - ``vec_ingress``
     - ``vec_ingress_random``
     - the bench's cycle-by-cycle check of ``vec_valid``
   * - M06
     - ``top``
     - ``default_k12_mixed``
     - the scoreboard's progress check and a beat mismatch
   * - M07
     - ``rotate_preest``
     - ``rotate_random``
     - model comparison of the layer parameters
   * - M08
     - ``out_fifo``
     - ``out_fifo_random_backpressure``
     - the skid buffer assertion
   * - M09
     - ``rotate_preest``
     - ``rotate_random``
     - the record-has-vector assertion
   * - M10
     - ``top``
     - ``default_k12_mixed``
     - the channel store's lookup latency assertion
   * - M11
     - ``out_fifo``
     - ``out_fifo_random_backpressure``
     - the latency bound assertion
   * - M12
     - ``soft_out``
     - ``soft_random``
     - the list-has-parameters assertion
   * - M13
     - ``chan_preproc``
     - ``preproc_random``
     - model comparison of ``r_diag``
   * - M14
     - ``rotate_preest``
     - ``rotate_random``
     - the fixed latency assertion
   * - M15
     - ``top``
     - ``default_k12_mixed``
     - the channel store's known-response assertion
   * - M16
     - ``chan_preproc``
     - ``preproc_random``
     - model comparison of the tone records
   * - M17
     - ``tree_layer``
     - ``layer_chain``
     - model comparison of the survivor lists (team simulator)
   * - M18
     - ``chan_preproc``
     - ``preproc_random``
     - model comparison of ``r_diag``
   * - M19
     - ``rotate_preest``
     - ``rotate_random``
     - model comparison of the layer parameters
   * - M20
     - ``child_gen``
     - ``random``
     - model comparison of the children
   * - M21
     - ``rotate_preest``
     - ``rotate_random``
     - model comparison of the layer parameters
   * - M22
     - ``vec_ingress``
     - ``vec_ingress_random``
     - the bench's cycle-by-cycle check of ``s_y_tready``
   * - M23
     - ``chan_preproc``
     - ``preproc_random``
     - model comparison of the gains and ``r_diag``
   * - M24
     - ``chan_preproc``
     - ``preproc_random``
     - the permutation assertion of the Gram stage
   * - M25
     - ``chan_preproc``
     - ``preproc_random``
     - the square root's root-tripled and rounded-up assertions
   * - M26
     - ``rotate_preest``
     - ``rotate_random``
     - model comparison of the layer parameters
   * - M27
     - ``rotate_preest``
     - ``rotate_random``
     - model comparison of the layer parameters
   * - M28
     - ``chan_preproc``
     - ``preproc_random``
     - the real-pivot assertion of the column step
   * - M29
     - ``soft_out``
     - ``soft_random``
     - model comparison of the LLRs
   * - M30
     - ``chan_preproc``
     - ``preproc_random``
     - model comparison of the gains
   * - M31
     - ``soft_out``
     - ``soft_random``
     - survives every soft output test; proved equivalent (eqy, every partition by PDR, with the check block kept)
   * - M32
     - ``child_gen``
     - ``random``
     - model comparison of the children
   * - M33
     - ``chan_preproc``
     - ``preproc_random``
     - the radicand range assertion of the column step
   * - M34
     - ``isqrt``
     - ``isqrt_random``
     - the bench's check of the aux bits
   * - M35
     - ``tree_layer``
     - ``layer_chain``
     - model comparison of the survivor lists (team simulator)
   * - M36
     - ``child_gen``
     - ``random``
     - the box-inside assertion of the cluster rule
   * - M37
     - ``chan_preproc``
     - ``preproc_random``
     - model comparison of the column gains
   * - M38
     - ``child_gen``
     - ``random``
     - model comparison of the children
   * - M39
     - ``kbest_sorter``
     - ``sorter_random_keys``
     - the bench's check of the folded lists
   * - M40
     - ``chan_preproc``
     - ``preproc_random``
     - model comparison of ``r_off``
   * - M41
     - ``child_gen``
     - ``random``
     - the window maximum assertion of the cluster rule
   * - M42
     - ``chan_preproc``
     - ``preproc_random``
     - the divisor range assertion of the reciprocal

Model checks
------------

Two checks of the C model run in the ``cmodel`` bench, because they test the arithmetic that the
specification fixes rather than the RTL, and the RTL follows the model bit for bit.

``preproc_probe`` draws channels whose components span 2 to 2^16 LSBs (so the block exponent takes every
value), copies one column onto another with each component moved by 0 to 3 LSBs, and sets the noise to
zero. For each tone it measures the largest magnitude of R^H R - (H P)^H (H P) - sigma^2 I, with R the
tone's own R (2^-bexp times the stored one), over the largest magnitude of (H P)^H (H P) + sigma^2 I, in
exact integers. Every tone must stay within 2^-10. The bench runs the first 2,000 pairs of the seed
``near_equal_columns`` in the 4x4 and 8x8 builds, and ``make preproc-probe`` runs 66,667 pairs of the same
seed in each, outside CI.

.. list-table::
   :header-rows: 1

   * - Model
     - Build
     - Tones above 2^-10
     - Largest deviation
   * - before the diagonal load and the rounded-up root
     - 4x4 / 8x8
     - 286 / 308 of 66,667
     - 14.5 / 41.2 times the largest element
   * - with them
     - 4x4 / 8x8
     - 0 / 0 of 66,667
     - 2.75e-4 (2^-11.8) / 2.44e-4 (2^-12.0)

The earlier probe behind the known issue (448 and 590 tones, worst 4.6 and 305) drew its channels in
another way that is not in the repository. Drawing the amplitude from 2^8 to 2^16 LSBs only gives 444 and
472 tones on the old model (worst 9.9 and 147) and none on the new one.

``worst_case`` runs the model on the inputs of ``strongest_channel`` (whose 16 all-saturated sign patterns
and 16 half-saturated neighbours per case are the first 32 of the 256 here) in the 2x2, 4x4 and 8x8
builds. A hook of the model sees every layer's relative input list, children and output list. Every output
list must equal the K smallest keys of the unbounded metrics (parent metric plus PED, without the
saturation), and no kept entry may reach MET_MAX. At the root and the last layer, for every parent, two
children that share one axis's level must keep the order of their distance from the unclamped estimate on
the other axis. The order across axes is not required, because the clamp shortens one axis's distances
and can reorder children that differ on both axes; the test counts such pairs, and finds none on these
inputs. The LLR signs are compared with the ML decision of an exact search (a depth-first search over
every symbol vector on a double-precision QR of H, pruned only by the best metric found), every bit that
ML decides by at least 2^-8 of the largest column energy, including 256-QAM. Closer bits are within what
one LSB of the estimate can move, and are counted but not compared. The 8x8 build leaves ML out, because
its 256-QAM search takes too long. In 4x4 the test compares 93,014 signs and leaves out 9,386, with no
difference, and the largest kept metric is 36,240,933, below the 2^27 - 8 of the specification's bound.
The same check on this model with the metrics of release 1.0 (20 bits, not relative) finds 11,304 of the
20,480 lists out of key order, 94,611 kept entries at MET_MAX, 140,089 child pairs out of order (tied at
MET_MAX) and 5,830 LLR signs against ML.

Accuracy
--------

``make accuracy-ser`` finds the SNR where the floating-point model reaches a symbol error rate of 10^-2 on
fixed-seed 15-tap Rayleigh channels and measures the RTL there, with every vector checked against the C
model. ``make accuracy-ml`` measures the SNR gap of the RTL to exhaustive ML for 4x4 16-QAM. Both run
outside CI, because they take tens of minutes.
