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
make eqcheck   # equivalence of the routed units and of the synthesized top with the RTL
make gatesim   # the synthesized top from an unknown state through reset, then one top-level test
make accuracy-ser accuracy-ml   # accuracy measurements on the RTL
```

`make synth`, `make pnr`, `make eqcheck`, `make gatesim` and the accuracy runs stay outside CI.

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
| Clock, ASAP7 slow corner | 600 MHz (1,667 ps) | missed by 52 ps by the layout estimate, worst slack -169 ps by ideal clocks (was -216 ps and -283 ps); 868,349 cells, 137,974 flops, 234,160 um^2 with 54 SRAM macros | `make synth` |
| Output order, nothing lost or duplicated | proved | unbounded (k-induction) at an output buffer of 4 entries | `make formal` |
| Sorter keeps exactly the K smallest keys in key order | proved | whole sorter at K_MAX = 4 with 3-bit metrics: root and folded merge tree with its output unbounded (k-induction), the subgroup lists by BMC to depth 7 | `make formal` |
| Mutants killed | 30 rows, at most 2 waived | 29 live rows; see the known issues for the run on this RTL | `make mutants` |
| Line and branch coverage of rtl/ | 90% each | 99.3% of lines and 98.4% of branches from the unit benches, on the RTL before this round of timing work; top level not counted | `make coverage` |

The accuracy runs use fixed-seed 15-tap Rayleigh channels (100 ns RMS delay), and the harness checks
every output beat against the bit-exact model. Their SNR points, intervals and run times are in
`dv/accuracy/results.rst`. They take tens of minutes to hours and run outside CI, as do `make synth` and
`make coverage`. CI runs `make ci`: lint, every unit
and top-level test, synthesis lint, the proofs and every mutant row. Lint, synthesis lint and the proofs
run beside the simulations. Most unit benches are compiled without C++ optimization, because compiling
took most of each build while their tests run for seconds. The sorter benches from K_MAX 7 and the tree
layer are compiled with -O1.

Cells, flops, SRAM macros and area of each unit, from `make synth` of the default build (build/synth/summary.txt):

| Unit | Cells | Flops | Macros | Area (um^2) |
|---|---|---|---|---|
| Tree layer 3 (root) | 41,520 | 8,311 | 0 | 6,162 |
| Tree layer 2 | 173,361 | 23,257 | 0 | 23,838 |
| Tree layer 1 | 183,987 | 25,993 | 0 | 25,496 |
| Tree layer 0 | 175,266 | 22,887 | 7 | 24,779 |
| Channel preprocessor | 142,554 | 30,400 | 0 | 21,191 |
| Soft output | 71,618 | 13,021 | 0 | 10,474 |
| Rotation and pre-estimate | 48,889 | 8,194 | 0 | 7,067 |
| Channel store | 17,646 | 3,171 | 40 | 112,954 |
| Output buffer | 5,567 | 1,690 | 7 | 1,422 |
| Channel ingress, vector ingress, registers, reset, top-level glue | 7,941 | 1,050 | 0 | 780 |
| Whole design | 868,349 | 137,974 | 54 | 234,160 |

## Known issues

Each line is a missed target, a weakness or a step not yet run, with its reason.

- Timing: 600 MHz is missed at the slow corner by 52 ps by the synthesis tool's layout estimate and by
  169 ps by ideal clocks (`make synth`), after two rounds of pipelining in every unit this round (the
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
  needs far more than the CI budget to convert those top levels (their units still run in Verilator).
- Coverage is not yet part of CI. `make coverage` has only been measured on the unit benches (above). The
  top-level Verilator build with coverage did not finish on the loaded machine, so the top-level cover
  points (modulation per stream, K, vector and channel errors, bank swap in flight, credits, reset under
  traffic) have not been counted, and `make coverage` fails until they are. Verilator does not count a
  function block that ends in `return`, so some saturation branches show as missed either way.
- Mutants: ten rows left the table this round because their lines are gone after the restructuring (M03,
  M07, M19, M23, M25, M27 to M31), M36 left because it does not build, and ten rows (M32 to M41) were
  drawn. The table holds 29 live rows; the draw that brings it back to 30 has not been made. M34 survived
  `preproc_random`, which never floors a pivot, and `preproc_floor`, whose floored columns are exactly
  zero, and now names `preproc_scale`, which kills it. The run on this
  RTL was made on a loaded machine: the three top-level rows timed out there, and the rows of the tree
  layer were run against the bench before its root budget was raised. CI's `make mutants` is the first
  complete run.
- The sorter's subgroups break equal metrics by arrival order, which relies on survivors arriving in rank
  order with lane 0 first, as the tree layer issues them. The proof assumes this input rule, and the
  subgroup's insertion assertion checks it in simulation.
- CI time: on this 8-core machine `.ci/run` spent 2,659 s on the simulations, with lint (2,014 s) and the
  proofs (1,688 s) beside them, before the mutants, so a run takes well over the half-hour aim, and the
  mutant phase (each tree-layer row rebuilds the 4x4 tree-layer bench, 1,418 s alone) was not timed to its
  end. The longest builds are the tree layer at K_MAX 16 (1,845 s), the 4x4 and cap-9 tree layers (about
  1,420 s each) and the 4x4 top level (1,046 s). A 2-core machine would take well over the 120-minute limit.
- The latency grew from 131 to 141 cycles: two cycles per tree layer for the child generator, one each in
  rotation and soft output. The root layer now takes 22 cycles against the 20 of the original budget, and
  the sum stays within 160.
- Not run yet: layout (`make pnr` under the OpenROAD flow; only syn/config.mk exists), equivalence of the
  netlist with the equivalence checker, and the gate-level top-level test from X.
