# Dunhuang-MIMO

Release 1.0. The VERSION register reads 0x00010000 (major 1, minor 0), as `sw/dh_regs.h` states.

Dunhuang-MIMO is a soft-output 4x4 MIMO-OFDM detector for the receive chain of an access-point SoC. It
sits between the FFT and channel estimator and the LDPC decoder. Each tone's channel is sorted and
QR-decomposed once and kept in one of two SRAM banks. Every received tone vector is then searched by a
four-layer K-best tree over adaptive overlapped clusters, after "A Cost-Effective Adaptive Overlapped
Cluster-Based MIMO Detector in a Frequency Domain Reconfigurable Modem" (IEEE Access, 2019), and leaves as
6-bit max-log LLRs. The block is hand-written SystemVerilog on one clock, targeting 600 MHz in ASAP7.

```
 s_chan AXIS --> chan_ingress --> chan_preproc ------> chan_store (bank 0 | bank 1, SRAM)
 (H columns,     column/tone      sorted MMSE QR,        ^ one record read per vector
  noise var)     checks           1 tone / 16 cycles     |
 s_y AXIS ----> vec_ingress ----------------------> rotate_preest --> tree_layer 3 (root)
 (y, tone, tag)  pacing, credits,                   z = Q^H y,        --> tree_layer 2 --> tree_layer 1
                 bank tag, config snapshot          layer parameters  --> tree_layer 0 --> soft_out
                                                                                            |
 m_llr AXIS <------------------------------------------------------------------ out_fifo <--+
 APB4 ---------> regs (modulation, K, thresholds, clip, status, counters) --> irq_o
```

## Features

- 4 streams on 4 receive antennas, QPSK, 16-, 64- or 256-QAM per stream, mixed freely.
- Sorted MMSE QR of [H; sigma I] by Cholesky of the augmented Gram matrix with a diagonal floor, so rank
  deficient channels and zero noise give a finite R. Exact digit-recurrence square root and division.
- Per-survivor interference-cancelled estimates, overlapped clusters with edge-ratio removal (threshold
  register, default 1/35), dynamic sizing by layer gain (T1 = 0.8, T2 = 1.2), at most 16 children.
- K-best search with K up to 12 (a register), a partial sorter of 16 interleaved insertion subgroups and a
  folded rank-merge tree, ties broken by the lower index.
- Max-log LLRs with the MMSE bias removed, scaled by the noise variance, 6 bits with a programmable clip,
  IEEE 802.11 Gray labels, positive meaning bit 0.
- Two channel banks of 1,024 tones. A new set loads while vectors keep using the active one, so the input
  never stalls for a set, and every output beat reports the bank it used.
- One vector every 8 cycles sustained, credit-based backpressure end to end, order kept by construction.
- APB4 registers with legality checks, sticky status, counters and an interrupt. C header in `sw/dh_regs.h`.
- Builds for 2x2, 4x4 and 8x8 antennas, K_MAX 4 to 16 and caps 9 to 16 through macros.

The ports, registers and every error outcome are specified in `doc/interface.rst`, and the arithmetic bit
for bit in `doc/algorithm.rst`. `doc/design_review.rst` keeps the review findings and their tests.

## Using it

```
make ci        # lint, tests, synthesis lint, coverage, proofs and mutants; the CI command
make lint      # Verilator -Wall and slang on the 2x2, 4x4 and 8x8 builds
make test      # all simulations, one line per test and a closing count
make coverage  # line and branch coverage of rtl/ and the test plan's cover points
make elab      # synthesis lint (no latches, loops, undriven or multiply driven nets)
make synth     # synthesis of the default build at the slow corner, reports in build/synth/
make formal    # SymbiYosys proofs (output order, the whole sorter) and their assertions in the simulator
make mutants   # the mutant table against its tests
make pnr       # layout of every unit under the OpenROAD flow, judged by syn/check_layout.py
make equiv     # equivalence of the routed units and of the synthesized top with the RTL
make gatesim   # the synthesized top from an unknown state through reset, then one top-level test
make accuracy-ser accuracy-ml   # accuracy measurements on the RTL
```

`make synth`, `make pnr`, `make equiv`, `make gatesim` and the accuracy runs stay outside CI.

`.ci/run` installs what is missing and runs `make ci`. The tool-specific commands and versions are in
`tools/`, constraints and layout settings in `syn/`. A test listed in `dv/scripts/known_failures.txt` still
runs on every pass and is reported as KNOWN FAIL, with its reason, without failing the run. Each such test
is also a line of the known issues below.

## Measured results

Every figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Vectors accepted, output never stalled (4x4, 2x2) | 1 per 8 cycles | 1 per 8.000 cycles with QPSK and with 256-QAM on every stream, sets loading meanwhile | `make test` (`throughput_qpsk`, `throughput_256qam`) |
| Vectors accepted, output never stalled (8x8) | 1 per 16 cycles | 1 per 16.000 cycles | `make test` (`throughput_qpsk_8x8`, simulator only) |
| Latency, vector in to LLRs out (4x4 / 2x2 / 8x8) | 160 / 160 / 320 cycles | 141 / 79 / 265 cycles (fixed) | `make test` (`throughput_qpsk`) |
| Set commit after TLAST (4x4 / 2x2 / 8x8) | 160 / 160 / 320 cycles | 130 / 68 / 265 cycles | `make test` |
| R^H R against H^H H + sigma^2 I, of its largest element | 2^-10 (9.8e-4) | at most 4.8e-4 (2^-11.0) in 4x4 and 8x8, over channels whose largest component runs from 3 LSBs to full scale, with zero columns, equal and rank-one columns, zero noise and the zero channel | `make test` (`chan_preproc`, `preproc_scale` and the corner tests) |
| RTL SER against the floating-point model at its SER 1e-2 point (QPSK, 16-, 64-, 256-QAM) | within 10% | +0.64%, -0.26%, +0.00%, +0.38%, every paired 95% interval within -3.5% and +5.8%; 19 sets of 2,048 vectors per modulation, seed 20261220, no mismatch against the C model | `make accuracy-ser` |
| 16-QAM SNR gap to exhaustive ML at SER 1e-2 | at most 0.5 dB | missed: 0.55 dB (95% interval 0.47 to 0.65 dB) on the bit-exact C model over 114 sets of 2,048 vectors, seed 20261222; the floating-point model also has 0.55 dB; the RTL, run on 6 of the sets only, equals the C model error for error | `make accuracy-ml-cmodel` |
| Clock, ASAP7 slow corner | 600 MHz (1,667 ps) | missed by 49 ps by the layout estimate, worst slack -576 ps by ideal clocks and fan-out wires, at a 124-pin net of the sorter's output that synthesis leaves unbuffered for the layout (a run before the preprocessor's last change gave -52 and -169 ps); 867,959 cells, 137,974 flops, 234,125 um^2 with 54 SRAM macros | `make synth` |
| Output order, nothing lost or duplicated | proved | unbounded (k-induction) at an output buffer of 4 entries | `make formal` |
| Sorter keeps exactly the K smallest keys in key order | proved | whole sorter at K_MAX = 4 with 3-bit metrics: root and folded merge tree with its output unbounded (k-induction), the subgroup lists by BMC to depth 7 | `make formal` |
| Mutants killed | 30 rows, at most 2 waived | 30 of 30 live rows killed, none waived, every row in the simulator after a passing control run of its test | `make mutants` (in `make ci`) |
| Line and branch coverage of rtl/ | 90% each | 99.2% of lines (2,436 of 2,455) and 96.7% of branches (520 of 538) over the whole design from 126 runs, 26 of them top-level; the top level alone reaches 99.2% and 96.4%; per-unit table in the CI log | `make coverage` (in `make ci`) |
| Test plan's cover points | every bin hit | 82 of 82 bins hit, every one at the top level; the RTL's 10 cover properties hit | `make coverage` (in `make ci`) |
| Layout, unit by unit at full size, 600 MHz at WC and BC | every net routed, no DRC, no negative setup or hold slack | 10 of 10 units pass. All ten: every net routed, 0 router DRC violations, worst setup slack 4.7 ps at WC (tree layer 0) and 103.0 ps at BC, worst hold slack 55.7 ps at WC and 12.6 ps at BC (channel store); 1,162,035 cells and 257,747 um^2 in all (table below) | `make pnr` |
| Routed units equal to their RTL | proved (exit 0) | 10 of 10 routed units of the layout table proved (exit 0), with the glue: the four tree layers (58,168 to 226,608 cells, up to 145 s and 4.1 GB each), soft output, rotation, the channel store with its 40 macros at their pins, the output buffer, the small units, and the channel preprocessor (194,689 cells, 132 s, peak 3.7 GB) | `make equiv` |
| Synthesized top equal to the RTL | proved (exit 0) | not proved: the check of the whole 868,349-cell netlist of the RTL before the preprocessor's last change ended undecided (exit 2) after 42 minutes, short of memory at a 6 GB budget, and again after 2,991 s at a 12 GB budget (peak 9.4 GB, the same job run by hand); the top's glue between the units, with every unit a black box, is proved (3,677 cells, exit 0) | `make equiv` |
| Synthesized top from X: control outputs known after reset | all seven known | all seven known for 64 cycles after release on the 867,959-cell netlist (s_y_tready_o, s_chan_tready_o and pready_o 1, the others 0), 8 s | `make gatesim` |
| Synthesized top in a top-level test | passes | `smoke_qpsk_k4` passes on the 867,959-cell netlist, every beat checked against the model, 11 s | `make gatesim` |
| CI time (`.ci/run` on a clean clone, empty HOME) | about 30 minutes, at most 120 | 1,221 s on this 8-core machine (8,343 CPU seconds), 183 checks passed; 3,526 s (59 minutes, 6,995 CPU seconds) with the run held to 2 cores of it, 170 checks passed, before the last 13 top-level tests joined; the build folder ends at about 0.5 GB and peaked at 1.0 GB | `.ci/run` |

The accuracy runs use fixed-seed 15-tap Rayleigh channels (100 ns RMS delay), and the harness checks
every output beat against the bit-exact model. Their SNR points, intervals and run times are in
`dv/accuracy/results.rst`. They take tens of minutes to hours and run outside CI. The accuracy figures
were measured on the RTL before the child generator's two carry-save reductions became one shared function,
a change that the equivalence checker proved to keep the child generator's logic equal, and before the
channel preprocessor's reads past an array's end were removed, which changes no value the preprocessor
uses on any state its reset reaches (its unit tests and every top-level test pass, and were not compared
with the earlier netlist by the equivalence checker).

CI runs `make ci`: lint, every unit and top-level test, synthesis lint, the coverage report, the proofs and
every mutant row. Lint, synthesis lint and the proofs start first and run beside the simulations. Every
Verilator build carries coverage counters, so the coverage report needs no builds of its own, and one build
serves all tests of a configuration. Verilator builds are split into many C++ files compiled in parallel,
mostly without optimization, through a compiler cache that shares Verilator's runtime between builds. The
team simulator runs the tree layer's tests, the sorter benches other than K_MAX 16, every top-level test
of the builds other than 4x4, a four-state subset of the 4x4 top-level tests, and every mutant row, each
row after a control run of its test on the unchanged RTL.

Cells, flops, SRAM macros and area of each unit, from `make synth` of the default build (build/synth/summary.txt):

| Unit | Cells | Flops | Macros | Area (um^2) |
|---|---|---|---|---|
| Tree layer 3 (root) | 41,549 | 8,311 | 0 | 6,161 |
| Tree layer 2 | 173,595 | 23,257 | 0 | 23,839 |
| Tree layer 1 | 184,136 | 25,993 | 0 | 25,494 |
| Tree layer 0 | 175,862 | 22,887 | 7 | 24,788 |
| Channel preprocessor | 142,474 | 30,400 | 0 | 21,158 |
| Soft output | 70,567 | 13,021 | 0 | 10,473 |
| Rotation and pre-estimate | 48,744 | 8,194 | 0 | 7,069 |
| Channel store | 17,932 | 3,171 | 40 | 112,956 |
| Output buffer | 5,570 | 1,690 | 7 | 1,422 |
| Channel ingress, vector ingress, registers, reset, top-level glue | 7,530 | 1,050 | 0 | 765 |
| Whole design | 867,959 | 137,974 | 54 | 234,125 |

## Layout

`make pnr` lays the design out unit by unit at full size, because the whole block, about 868,000 cells, is
far past what the router takes in one piece. Each unit of `syn/units.txt` is synthesized alone and handed
to the OpenROAD flow scripts, with the team's router as the flow's OpenROAD, from the one `syn/config.mk`
and the one `syn/constraints.sdc`. Every distinct unit of the default build is laid out: the four tree
layers (they differ by layer), the channel preprocessor and store (with its 40 SRAM macros), rotation, soft
output, the output buffer (7 macros) and, as one group, the four small units (reset synchronizer,
registers and both ingresses, `syn/dh_small_units.sv`). `syn/check_layout.py` reads the flow's reports and
judges each unit at the slow (WC) and fast (BC) corners at 600 MHz; it fails on a missing report or section
or a line it cannot parse.

The SDC gives each unit the budget at its ports that the top gives it, as its comment states: an input
driven straight from a flop of another unit arrives at 15% of the period and one that passes logic at 50%,
an output leaves its receiver the rest of the period, the credit and allocation between output buffer and
vector ingress get 25% and 45%, and chip pins keep 30%. Minimum delays are 1% between units and 5% at chip
pins. Port delays count from the clock's arrival at a flop of the unit, at each corner. Before the clock
tree the reset is not timed, since it is unbuffered until then. The clock has 50 ps of uncertainty for
setup and 20 ps for hold, because hold compares launch and capture on the same edge, where jitter cancels.

The timing repairs keep a margin beyond zero slack, 40 ps for hold and 10 ps for setup
(`HOLD_SLACK_MARGIN` and `SETUP_SLACK_MARGIN` in `syn/config.mk`), and the second hold pass after the clock
tree (`syn/repair_hold.tcl`) keeps the same setup margin. Without the setup margin, hold padding at flop
outputs went on until their setup slack was about 0 ps, and detailed routing then took 1 to 4 ps more. In
that layout rotation missed setup at WC by 3.7 ps and the small units by 1.9 ps, and three tree layers kept
only 0.3 to 1.3 ps. Routing still takes much of the margin. Tree layer 0 has 11.9 ps at WC after the clock
tree, 4.9 ps after global routing and 4.7 ps routed. The price is less hold padding. The worst BC hold
slack fell from 33.6 to 12.6 ps in the channel store and from 28.4 to 15.6 ps in the channel
preprocessor (20.4 ps in its layout after its last RTL change), and stays positive in every unit.

| Unit | Cells | Area (um^2) | Setup WNS WC / BC (ps) | Hold worst WC / BC (ps) | DRC | Unrouted | Result |
|---|---|---|---|---|---|---|---|
| Output buffer | 10,372 | 1,911 | 14.3 / 112.8 | 70.0 / 35.0 | 0 | 0 | PASS |
| Small units (reset, registers, both ingresses) | 6,212 | 766 | 9.3 / 109.0 | 67.3 / 28.7 | 0 | 0 | PASS |
| Channel store | 51,894 | 116,149 | 6.9 / 103.0 | 55.7 / 12.6 | 0 | 0 | PASS |
| Rotation and pre-estimate | 66,787 | 8,463 | 10.3 / 108.8 | 77.3 / 21.4 | 0 | 0 | PASS |
| Soft output | 93,681 | 12,305 | 15.6 / 114.0 | 73.6 / 19.9 | 0 | 0 | PASS |
| Tree layer 3 (root) | 60,319 | 7,857 | 18.8 / 113.8 | 85.2 / 19.3 | 0 | 0 | PASS |
| Channel preprocessor | 200,314 | 25,826 | 31.0 / 117.0 | 79.2 / 20.4 | 0 | 0 | PASS |
| Tree layer 2 | 218,616 | 27,430 | 11.8 / 110.9 | 88.2 / 22.5 | 0 | 0 | PASS |
| Tree layer 1 | 233,135 | 28,935 | 9.7 / 106.0 | 80.9 / 27.7 | 0 | 0 | PASS |
| Tree layer 0 | 220,705 | 28,105 | 4.7 / 113.4 | 64.6 / 21.1 | 0 | 0 | PASS |
| All ten | 1,162,035 | 257,747 | | | 0 | 0 | 10 of 10 pass |
Cells count standard cells and macros without fill. Every unit was laid out on the RTL, constraints and
`syn/config.mk` of this release (`make pnr`, judged by `syn/check_layout.py`), two units at a time with two
cores each on the shared 8-core machine. The channel preprocessor was laid out again after its last RTL
change, which touched no other unit. A unit took 5 minutes (output buffer) to 51 minutes (tree layer 1)
including its synthesis. Area is the units' cell and macro area. The channel store's cells include the hold
buffers at its macros' data pins.

## Known issues

Each line is a missed target, a weakness or a step not yet run, with its reason.

- Timing of the whole top in synthesis: 600 MHz is missed at the slow corner by 49 ps by the synthesis
  tool's layout estimate and by 576 ps by ideal clocks with fan-out wires (`make synth`), while every unit
  meets it in its own layout at both corners. The worst ideal-clock paths now start at the sorter's
  `slot_q[30]` in tree layers 0 and 2, whose 124-pin net synthesis leaves unbuffered for the layout. The
  run before the preprocessor's last change, with the tree layers' RTL unchanged, gave 52 and 169 ps, so
  the synthesis tool structures that net differently from run to run. A register copy per group of the
  list's loads would remove the net; it was not tried. The figures below come from that earlier run,
  after two rounds of pipelining in every unit (the
  child generator's estimate and cluster products, the PED, the sorter's insertion stage, the channel
  store's look-up, rotation, soft output, the output buffer and the preprocessor). The worst remaining
  groups are the soft output's magnitude and bias multiplies (-169 and -153 ps), the preprocessor's scaler,
  update-lane and Gram multipliers and gain divider (-131 to -111 ps), rotation's correction, weight and
  rho products (-120 to -97 ps), the cluster selector's edge-ratio sum (-77 ps) and the sorter's merge
  nodes (-47 ps). All failing endpoints are listed in build/synth/violations.txt. The synthesis tool spends
  the slack it finds on area, so a stage with one 16x16 product reports close to zero slack even alone.
- The record grew by the 4-bit block exponent to 1,027 bits in the 4x4 build, so each bank of the channel
  store takes five macro columns, 20 macros instead of 16 (40 in all, about 22,000 um^2 more). The diagonal
  of R never needs more than 17 of its 18 bits in that build, which would free the 4 bits.
- Accuracy: the 16-QAM gap to exhaustive ML is 0.55 dB (95% interval 0.47 to 0.65 dB over 114 sets) on
  the bit-exact C model, above the 0.5 dB target. The floating-point model of the same algorithm has the
  same gap, so the loss is in the search (K = 12, the cluster rule), not in the arithmetic. The gap has
  been measured on the RTL over 6 sets only (equal to the C model error for error), as 114 sets would
  take 3 to 6 CPU-hours of the harness.
- Weak tones: metrics keep an absolute LSB, so on a very weak tone the PED weights round to a few LSBs and
  the search loses resolution, although R and the pre-estimate are accurate (design review R-15).
- Far estimates over strong layers: the clamp of the PED estimate keeps the children in order only while
  r_ii^2 / a^2 stays below 8 / N_ANT. QPSK over a diagonal channel of gain 2.0 saturates every path's
  metric over four layers, and the sorter then orders by index. The top-level test `far_estimate_strong`
  fails for this reason (10 of 64 LLR signs differ from ML) and is listed in
  `dv/scripts/known_failures.txt`. `far_estimate` (gains 0.5 and 1.0, every modulation) passes.
- R^H R on nearly rank-deficient tones with zero noise: `inv_r` keeps 11 to 13 significant bits when the
  block exponent brings r_diag near the top of its range, so a small pivot can be lost to rounding. The
  bench's cases meet 2^-10, but a random probe of the bit-exact model over 66,667 nearly equal column
  pairs (0 to 3 LSBs apart, zero noise) found 448 tones above 2^-10 in 4x4 (worst 4.6) and 590 in 8x8
  (worst 305). A wider reciprocal would be needed.
- The 8x8, 2x2 and parameter-build top-level tests run in the team simulator only, because Verilator
  needs far more than the CI budget to convert those top levels (their units still run in Verilator). Of
  the 4x4 top-level tests the team simulator runs five (`smoke_qpsk_k4`, `default_k12_mixed`,
  `reset_mid_traffic`, `corner_channels`, `bank_swap_in_flight`) in four states, and Verilator runs all.
- The tree layer's unit tests (every build) and the sorter benches at K_MAX 4, 7 and 12 (and the sorter's
  assertion bench) run in the team simulator only, in two states from a random start, because their
  Verilator builds took 300 to 1,900 CPU seconds each. The top level's Verilator build reaches every line
  and branch of the tree layer and the sorter, so coverage loses nothing.
- Coverage: rotation's branches stand at 78.8% (41 of 52). Ten of its eleven missed branches are
  saturation branches of functions that end in `return`, which Verilator never counts even when they run.
  The unit test `rotate_limits` reaches eight of them (z, zt, rho and rhog on both sides, z's low side in
  the 8x8 build only) and checks the saturated values against the C model. The other two, of ztg, and the
  eleventh, the saturation of `corr_q`, cannot be reached, because |zt| <= 2^23 with ka < 2^16 and
  nvar ia2 / 2^16 <= 524,280. The `start_lo` clamp of the cluster selector cannot be reached
  (k0 is clamped to M-1 before it) and is left in the figure rather than excluded.
- Mutants: twelve rows have retired since the first draw because their lines are gone (M03, M07, M16, M19,
  M23, M25, M27 to M31) or they do not build (M36); M32 to M42 were drawn to keep 30 live rows. M03, waived
  earlier as equivalent, left the table with its line and its waiver, so no test ever killed it.
- The sorter's subgroups break equal metrics by arrival order, which relies on survivors arriving in rank
  order with lane 0 first, as the tree layer issues them. The proof assumes this input rule, and the
  subgroup's insertion assertion checks it in simulation.
- CI time: the last `.ci/run` took 1,221 s on this 8-core machine, about 20 minutes, within the 30-minute
  aim, and 3,526 s when held to 2 cores (before 13 top-level tests joined, about 500 CPU seconds). Lint is
  now the longest step: Verilator -Wall of the 8x8 top took the whole run beside the simulations, and the
  whole-sorter proof 1,020 s. Of the 8,343 CPU seconds, the Verilator builds take about 1,800.
- The latency grew from 131 to 141 cycles: two cycles per tree layer for the child generator, one each in
  rotation and soft output. The root layer now takes 22 cycles against the 20 of the original budget, and
  the sum stays within 160.
- Layout (`make pnr`): every unit passes, and the 10 ps setup margin of the repairs is what keeps the slow
  corner met. Routing took 7.2 ps of it in tree layer 0, which ends at 4.7 ps. Without it, rotation missed setup by 3.7 ps and
  the small units by 1.9 ps, at wide output buses driven straight from flops (rotation's `layer_param_o`,
  the vector ingress's `vec_y_o` and `ctx_o`) that must settle within the 15% share of the period that the
  SDC gives a flop output. Register copies closer to those ports were not tried.
- Layout of the root tree layer leaves its list inputs free, although the top drives a constant root list,
  so that unit carries logic the top's synthesis removes.
- The channel store's synthesis self-check simulated 2 of its 2,058 words rather than proving them; the
  routed store was proved equal to its RTL by the equivalence checker (below).
- Equivalence: the RAM wrapper of a one-row tile (`rtl/dh_ram_1r1w.sv`) selects its row through a
  one-bit index that can pass the end of its one-row array, so the RTL gives x there. The whole top's
  check takes that x as don't care. The channel preprocessor's ten such reads were removed, and its
  routed netlist is proved with x free.
- Equivalence: the whole synthesized top was not proved. It ended undecided (exit 2) after 42 minutes at
  a 6 GB memory budget, and after 2,991 s at 12 GB (peak 9.4 GB) with the x as don't care, the checker
  running short of time or memory while reading the synthesis stages both times. The synthesis keeps unit
  borders but optimizes across them, so its unit modules have other ports than the RTL and the top's
  own netlist cannot be checked unit by unit; the routed units and the glue are checked instead, which
  covers the design by composition and not by one proof. A planted fault in the child generator ended
  undecided (exit 2) after 855 s rather than failing (exit 1), so a real fault costs the whole time
  budget. Checks that hold the reset synchronizer (the glue, the top and the small units) run without
  the checker's rule against pulses on clocks and clears, because the kit's flops hold the complement of
  their data and that rule left them undecided.
- Gate level: the reset check tries one idle input pattern only, and the LLR data, TKEEP, TUSER and TLAST
  outputs stay unknown after reset until the first beat, while `m_llr_tvalid_o` is 0.
- Testbench: the scoreboard sets a STATUS bit at the port edge of its cause, where the RTL sets it one to
  three edges later as `doc/interface.rst` states, and it takes a write of one that completes at a commit
  edge as clearing SET_COMMIT, where the bit stays set. The tests keep clears out of those windows, and
  `status_races` judges them on its own against the interface specification.
- Testbench: `bank_swap_in_flight` under seed 39626 meets no commit cycle with a vector in its first 48
  sets and fails its own reach check, because the acceptance phase drifts slowly under its random gaps.
  It passes under its listed seed, and `commit_readers` places a vector on every edge around a commit.
