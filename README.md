# Dunhuang-MIMO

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
make ci        # lint, tests, coverage, synthesis lint, proofs and mutants; the CI command
make lint      # Verilator -Wall and slang on the 2x2, 4x4 and 8x8 builds
make test      # all simulations, one line per test and a closing count
make coverage  # line and branch coverage of rtl/ and the test plan's cover points, from the tests' builds
make elab      # synthesis lint (no latches, loops, undriven or multiply driven nets)
make synth     # synthesis of the default build at the slow corner, reports in build/synth/
make formal    # SymbiYosys proofs (output order, sorter parts)
make mutants   # the mutant table against its tests
make accuracy-ser accuracy-ml   # accuracy measurements on the RTL
```

`.ci/run` installs what is missing and runs `make ci`. The tool-specific commands and versions are in
`tools/`, constraints and layout settings in `syn/`.

## Measured results

Every figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Vectors accepted, output never stalled (4x4, 2x2) | 1 per 8 cycles | 1 per 8.000 cycles, sets loading meanwhile | `make test` (`throughput_qpsk`) |
| Vectors accepted, output never stalled (8x8) | 1 per 16 cycles | 1 per 16.000 cycles | `make test` (`throughput_qpsk_8x8`, simulator only) |
| Latency, vector in to LLRs out (4x4 / 2x2 / 8x8) | 160 / 160 / 320 cycles | 131 / 73 / 247 cycles (fixed) | `make test` (`throughput_qpsk`) |
| Set commit after TLAST (4x4 / 8x8) | 160 / 320 cycles | 125 / 256 cycles | `make test` |
| RTL SER against the floating-point model at its SER 1e-2 point (16-, 64-, 256-QAM) | within 10% | -0.5%, +1.7%, -0.5% (16-QAM at 20.9 dB, 64-QAM at 29.9 dB, 256-QAM at 37.6 dB) | `make accuracy-ser` |
| 16-QAM SNR gap to exhaustive ML at SER 1e-2 | at most 0.5 dB | 0.42 dB (95% interval 0.30 to 0.54 dB) | `make accuracy-ml` |
| R^H R against H^H H + sigma^2 I, of its largest element | 2^-10 (9.8e-4) | 4.8e-4 where the largest element is 1.0 or more; up to 6.7e-3 (4x4) and 1.2e-2 (8x8) on weaker channels | `make test` (`chan_preproc`) |
| Clock, ASAP7 slow corner | 600 MHz (1,667 ps) | missed by 216 ps by the layout estimate (about 530 MHz); worst slack -283 ps by ideal clocks; 1,032,345 cells, 134,567 flops, 232,799 um^2 with 46 SRAM macros | `make synth` |
| Output order, nothing lost or duplicated | proved | unbounded (k-induction, depth 4) at an output buffer of 4 entries | `make formal` |
| Sorter keeps the K smallest keys | proved | merge node at K = 4 (BMC depth 3), insertion subgroup at K_MAX = 4 (BMC depth 8) | `make formal` |
| Mutants killed | 30 rows, at most 2 waived | 28 of 29 killed (M16 dropped, line gone), M03 waived as equivalent | `make mutants` |
| Line and branch coverage of rtl/, whole design after exclusions | 90% each | 99.3% of lines, 98.4% of branches, from the unit benches that finished (not yet the top level, the 4x4 tree layers or the K_MAX 12 and 16 sorters) | `make coverage` |
| Test plan's cover points | every bin hit | 39 of 39 bins of the unit-level points hit; the top-level points (modulation, K, errors, banks, credits, reset) not yet counted | `make coverage` |
| CI time, `.ci/run` | about 30 min on 8 cores, well inside 120 min on 2 | not measured end to end after the changes: on this 8-core machine, shared with other builds, `make ci NPROC=4` passed the one-hour build limit on the top-level and 4x4 tree-layer builds (see known issues) | `.ci/run` |

The accuracy runs used 19 channel sets of 2,048 vectors per modulation on fixed-seed 15-tap Rayleigh
channels (100 ns RMS delay), with the bit-exact model checking every output beat. They were run on the RTL
as it stood before the last timing changes, which kept every unit bit-exact to the model, and were not
repeated after them. They take tens of minutes and run outside CI, as do `make synth` and the
accuracy targets. CI runs `make ci`: lint, every unit and top-level test, coverage, synthesis lint, the
proofs and the mutant rows of the units listed in `dv/mutants/units.txt`. Lint, synthesis lint and the
proofs run beside the simulations. Every Verilator build carries coverage counters, so the coverage check
reads the counts of the tests just run and needs no build of its own. Most unit benches are compiled
without C++ optimization, because compiling took most of each build while their tests run for seconds.
The sorter benches from K_MAX 7 and the tree layer are compiled with -O1.

## Known issues

Each line is a missed target, a weakness or a step not yet run, with its reason.

- Timing: the full design does not yet meet 600 MHz at the slow corner in synthesis (missed by 216 ps, about 530 MHz, by the synthesis tool's layout estimate). Failing
  paths were pipelined in two rounds (the sorter's insertion and merge compares, the Gram and column-step
  operands, the PED squares). The worst remaining paths are the child generator's estimate products and
  the cluster selector's ratio products, listed in build/synth/endpoints.txt after `make synth`, with
  cells and flops per module in build/synth/summary.txt.
- R^H R accuracy: the 2^-10 bound holds for channels whose largest Gram element is 1.0 or more (4.8e-4
  measured). Weaker channels reach 6.7e-3 (4x4) and 1.2e-2 (8x8), because R has a fixed LSB of 2^-12 and
  the preprocessor has no block exponent.
- The 16-QAM gap to exhaustive ML is 0.42 dB, inside the 0.5 dB target, but the upper end of its 95%
  interval is 0.54 dB.
- The 8x8 top-level tests run in the team simulator only. Verilator needs far more than the CI budget to
  convert the 8x8 top level (the 8x8 units still run in Verilator).
- The 2x2 top-level tests run in the team simulator only. Their Verilator build took 17 minutes, and the
  2x2 unit builds in Verilator count the same RTL lines for coverage.
- Metric saturation: path metrics saturate at 2^20 - 1 (64 in units of |y|^2). For inputs far outside
  the constellation every PED saturates, the sorter then orders by index alone, and the LLRs carry little
  information. The result is exact to the specification, and the sign invariant holds.
- The fixed-point QR can differ from a floating-point QR on badly conditioned tones (0.46% of 256-QAM
  vectors at 37.6 dB take another path). No effect on the measured symbol error rates was seen.
- Formal: the whole folded sorter was not decided within 15 minutes; its merge node and insertion
  subgroup are proved at K_MAX = 4 and the folded schedule is covered by simulation only.
- Mutants: M03 survives and is waived as equivalent by reasoning (dv/mutants/waivers.tsv), not proved by
  eqy, which did not finish in 6 minutes. M16 left the table because its line is gone after the column
  step was restructured, and the later draw that brings the table back to 30 rows has not been made.
- CI time: the Verilator builds of the tree layer, the sorter and the top level take most of a run. Unit
  benches compile without C++ optimization (the 4x4 channel store took 62 s of CPU against 197 s at -O2),
  and the 38 unit builds that finished took 65 CPU minutes together. With coverage counters the tree
  layer's conversion takes 27% more CPU time (129 s against 101 s at K_MAX 4). On this 8-core machine,
  shared with other builds (load average 30 to 76), `make ci NPROC=4` did not finish: the top-level and
  4x4 tree-layer builds passed the one-hour build limit and lint took 103 minutes beside the tests. The CI
  time after the changes is therefore not yet measured.
- The sorter benches from K_MAX 7 and the tree layer now compile with -O1, after the K_MAX 16 sorter
  tests passed the 300-second limit without optimization on the loaded machine. That setting has not
  been run yet.
- Coverage: the figures above come from the unit benches. The top level and the 4x4 tree-layer builds
  were not counted in the measured run, so the top-level cover points (modulation per stream, K, vector
  and channel errors, bank swap in flight, credits, reset under traffic) have not been hit in any run and
  `make coverage` fails until they are.
- Coverage: Verilator never counts a block that ends in `return`, so the saturating branches of the
  rotation, column step, scaler, PED and estimate functions show as missed whether or not a test reaches
  them. The rotation's correction saturation (`corr_q`) and one slice bound of the cluster selector are
  missed as well.
- Not run yet: layout (`make pnr` under the OpenROAD flow; only syn/config.mk exists), equivalence of
  the netlist with the equivalence checker, and the gate-level top-level test from X.
- The channel store has a path of -260 ps from its lookup port to the RAM enable when synthesized alone
  with the port delays of the constraints; inside the design that port is driven by a register.
