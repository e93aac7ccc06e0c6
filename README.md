# Dunhuang-MIMO

The repository holds a family of receive-chain blocks, each usable alone: the detector described first, and
the channel estimator that feeds it (see Channel estimator below). The detector's release is 1.0, and the
VERSION register reads 0x00010000 (major 1, minor 0), as `sw/dh_regs.h` states. The detector's RTL here
carries the changes of release 1.1 (relative 28-bit metrics, a loaded Gram diagonal with the
diagonal's root rounded up, a 1,023-bit channel record, the corner-dropping shrink and the sorter's fan-out
copies). Its sign-off runs are not all done yet, so VERSION is unchanged (Known issues).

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
- Sorted MMSE QR of [H; sigma I] by Cholesky of the augmented Gram matrix. The noise term of the Gram
  diagonal is held at 2^-8 of the scaled unit or more, and the diagonal's square root is rounded up, so rank
  deficient and nearly dependent channels and zero noise give a finite, accurate R. A diagonal floor stays as
  a guard. Exact digit-recurrence square root and division.
- Per-survivor interference-cancelled estimates, overlapped clusters with edge-ratio removal (threshold
  register, default 1/35), dynamic sizing by layer gain (T1 = 0.8, T2 = 1.2: a weak layer's box grows by a
  level, a strong layer's box drops its corner farthest from the estimate), at most 16 children.
- Metrics relative to each layer's best parent, 28 bits wide, so that no kept path saturates for any input
  the port formats allow.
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
make ci        # lint, tests, synthesis lint, coverage, proofs and both mutant tables; the CI command
make lint      # Verilator -Wall and slang on the 2x2, 4x4 and 8x8 builds of the detector and the estimator
make test      # all simulations, one line per test and a closing count
make coverage  # line and branch coverage of rtl/ and the test plan's cover points
make elab      # synthesis lint of both blocks (no latches, loops, undriven or multiply driven nets)
make synth     # synthesis of both blocks' default builds at the slow corner, reports in build/synth/ and build/synth_est/
make formal    # SymbiYosys proofs (output order, the whole sorter) and their assertions in the simulator
make mutants   # the detector's mutant table against its tests
make mutants-est   # the estimator's mutant table against its tests
make pnr       # layout of every unit of both blocks under the OpenROAD flow, judged by syn/check_layout.py
make equiv     # equivalence of the routed units and of the synthesized top with the RTL
make gatesim   # the synthesized top from an unknown state through reset, then one top-level test
make accuracy-ser accuracy-ml   # accuracy measurements on the RTL
make accuracy-ser-cmodel accuracy-ml-cmodel accuracy-ablation   # the same on the C model, and the search ablation
make preproc-probe   # R^H R over 66,667 nearly equal column pairs in 4x4 and 8x8
make accuracy-est    # the channel estimator's channel MSE and 16-QAM SER through the detector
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
| Set commit after TLAST (4x4 / 2x2 / 8x8) | 160 / 160 / 320 cycles | 131 / 69 / 266 cycles | `make test` |
| R^H R against H^H H + sigma^2 I, of its largest element | 2^-10 (9.8e-4) | at most 4.6e-4 (2^-11.1) in 4x4 and 4.5e-4 in 8x8 over channels whose largest component runs from 3 LSBs to full scale, with zero columns, equal and rank-one columns, zero noise and the zero channel; 2^-12.3 and 2^-12.5 on 400 nearly equal column pairs with zero noise, bit for bit against the model | `make test` (`chan_preproc`: `preproc_scale`, `preproc_pairs` and the corner tests) |
| R^H R on nearly equal column pairs (0 to 3 LSBs apart, zero noise), bit-exact model | 2^-10 | 0 of 66,667 tones above, worst 2.75e-4 (4x4) and 2.44e-4 (8x8); 0 of 2,000 in CI | `make preproc-probe`, `make test` (`cmodel/preproc_probe`) |
| SER of the bit-exact model against the floating-point model at its SER 1e-2 point (QPSK, 16-, 64-, 256-QAM) | within 10% | +0.32%, -0.58%, -1.30%, +2.39% at 11.83, 20.55, 28.58 and 35.85 dB, every paired 95% interval within -3.72% and +7.07%; 19 sets of 2,048 vectors per modulation, seed 20261220. The RTL harness gave the C model's errors exactly for QPSK, 16- and 64-QAM (38,912 beats each, no mismatch); its 256-QAM run was not finished | `make accuracy-ser-cmodel`, `make accuracy-ser` |
| 16-QAM SNR gap to exhaustive ML at SER 1e-2 | at most 0.5 dB | 0.130 dB (95% interval 0.104 to 0.159 dB) on the bit-exact C model over 114 sets of 2,048 vectors, seed 20261222, with the corner-dropping shrink (0.55 dB with the earlier level-dropping rule); the floating-point model has 0.127 dB. The RTL harness (`make accuracy-ml`) was not rerun | `make accuracy-ml-cmodel`, `make accuracy-ablation` |
| Clock, ASAP7 slow corner, whole detector | 600 MHz (1,667 ps) | missed by 27 ps by the layout estimate, worst slack -249 ps by ideal clocks and fan-out wires, in rotation's ztg sum, the channel ingress's checks from `s_chan_tuser_i`, the preprocessor's scaler and gain divider and the soft output's sums; every unit meets the clock in its own layout (below); 1,041,851 cells, 155,066 flops, 233,407 um^2 with 46 SRAM macros (release 1.0: -49 and -576 ps, 867,959 cells, 54 macros) | `make synth` |
| Output order, nothing lost or duplicated | proved | unbounded (k-induction) at an output buffer of 4 entries | `make formal` |
| Sorter keeps exactly the K smallest keys in key order | proved | whole sorter at K_MAX = 4 with 3-bit metrics: root and folded merge tree with its output unbounded (k-induction), the subgroup lists by BMC to depth 7 | `make formal` |
| Mutants killed or proved equivalent (detector) | 30 rows, at most 2 waived | 42 rows (the 30 drawn and the 12 that had left and came back): 40 killed, M03 and M31 proved equivalent, none waived, every row in the simulator after a passing control run of its test | `make mutants` (in `make ci`) |
| Line and branch coverage of rtl/ (detector) | 90% each | 99.2% of lines (2,490 of 2,509) and 96.7% of branches (526 of 544) over the whole design; the top level alone reaches 99.2% and 96.5%; per-unit table in the CI log | `make coverage` (in `make ci`) |
| Test plan's cover points | every bin hit | 82 of 82 bins hit, 81 at the top level; a saturated child metric (`metric_cg`) is reached only by the child generator's unit tests since metrics became relative and 28 bits wide; the RTL's 10 cover properties hit | `make coverage` (in `make ci`) |
| Layout of both blocks, unit by unit at full size, 600 MHz at WC and BC | every net routed, no DRC, no negative setup or hold slack | 16 of 16 units pass on the present RTL, the detector's ten and the estimator's six: every net routed, no wiring fault, 0 router DRC violations, worst setup slack 3.6 ps at WC (the estimator's symbol slots) and 103.5 ps at BC, worst hold slack 47.0 ps at WC (channel store) and 2.5 ps at BC (the estimator's small units); 1,680,722 cells and 390,673 um^2 in all (Layout below) | `make pnr` |
| Routed units equal to their RTL | proved (exit 0) | On the present RTL: the channel store and the estimator's six units, routed in the last layout run, proved (3,237 to 131,726 cells of netlist, up to 43 s and 2.3 GB); the output buffer, the small units, rotation, soft output, tree layer 3 and the channel preprocessor proved on earlier layouts of the same RTL and constraints; tree layer 2's proof stopped unfinished and tree layers 1 and 0 not checked on this RTL. On the release 1.0 RTL all 10 units and the glue were proved | `make equiv` (the estimator's units with its unit and file lists, Layout below) |
| Synthesized top equal to the RTL | proved (exit 0) | not proved (release 1.0 RTL): the check of the whole 868,349-cell netlist of the RTL before the preprocessor's last change ended undecided (exit 2) after 42 minutes, short of memory at a 6 GB budget, and again after 2,991 s at a 12 GB budget (peak 9.4 GB, the same job run by hand); the top's glue between the units, with every unit a black box, is proved (3,677 cells, exit 0) | `make equiv` |
| Synthesized top from X: control outputs known after reset | all seven known | on the release 1.0 netlist: all seven known for 64 cycles after release on the 867,959-cell netlist (s_y_tready_o, s_chan_tready_o and pready_o 1, the others 0), 8 s | `make gatesim` |
| Synthesized top in a top-level test | passes | on the release 1.0 netlist: `smoke_qpsk_k4` passes on the 867,959-cell netlist, every beat checked against the model, 11 s | `make gatesim` |
| CI time (`.ci/run` on a clean clone, empty HOME) | about 30 minutes, at most 120 | missed: 2,207 s (37 minutes) on this 8-core machine, 16,495 CPU seconds as `make ci` counts them (aim 10,000), 287 checks passed, 0 failed, the 4 estimator `back_to_back` tests as listed known failures; both mutant tables every row killed or proved (445 s and 136 s); the build folder ended at 2.4 GB | `.ci/run` |

The accuracy runs use fixed-seed 15-tap Rayleigh channels (100 ns RMS delay), and the harness checks
every output beat against the bit-exact model. Their SNR points, intervals and run times are in
`dv/accuracy/results.rst`. They take tens of minutes to hours and run outside CI. The accuracy figures
were measured on the RTL before the child generator's two carry-save reductions became one shared function,
a change that the equivalence checker proved to keep the child generator's logic equal, and before the
channel preprocessor's reads past an array's end were removed, which changes no value the preprocessor
uses on any state its reset reaches (its unit tests and every top-level test pass, and were not compared
with the earlier netlist by the equivalence checker).

CI runs `make ci`: lint, every unit and top-level test, synthesis lint, the coverage report, the proofs and
every mutant row of both blocks, and the estimator's lint, synthesis lint and tests (`est_cmodel`,
`est_cordic`, `est_channel`, `est_top`, `est_e2e`, in Verilator). The estimator's coverage is not measured
yet. Lint, synthesis lint and the proofs start first and run beside the simulations. Every
Verilator build carries coverage counters, so the coverage report needs no builds of its own, and one build
serves all tests of a configuration. Verilator builds are split into many C++ files compiled in parallel,
mostly without optimization, through a compiler cache that shares Verilator's runtime between builds. The
team simulator runs the tree layer's tests, the sorter benches other than K_MAX 16, every top-level test
of the builds other than 4x4, a four-state subset of the 4x4 top-level tests, and every mutant row of both
tables, each row after a control run of its test on the unchanged RTL. A surviving row's equivalence proof
runs in the equivalence checker or in eqy (`doc/verification.rst`, Mutants).

Cells, flops, SRAM macros and area of each unit, from `make synth` of the default build (build/synth/summary.txt),
on the present RTL:

| Unit | Cells | Flops | Macros | Area (um^2) |
|---|---|---|---|---|
| Tree layer 3 (root) | 48,163 | 9,564 | 0 | 7,167 |
| Tree layer 2 | 227,988 | 28,053 | 0 | 30,445 |
| Tree layer 1 | 239,171 | 30,789 | 0 | 32,129 |
| Tree layer 0 | 229,551 | 27,683 | 7 | 31,406 |
| Channel preprocessor | 142,596 | 30,514 | 0 | 21,197 |
| Soft output | 72,343 | 13,345 | 0 | 10,606 |
| Rotation and pre-estimate | 48,545 | 8,172 | 0 | 7,026 |
| Channel store | 20,124 | 4,206 | 32 | 91,236 |
| Output buffer | 5,582 | 1,690 | 7 | 1,421 |
| Channel ingress, vector ingress, registers, reset, top-level glue | 7,788 | 1,050 | 0 | 773 |
| Whole design | 1,041,851 | 155,066 | 46 | 233,407 |

## Layout

`make pnr` lays out both blocks unit by unit at full size, because each is past the 40,000 cells that the
requirements allow in one piece (the detector about 1,040,000 cells, the estimator about 224,000). Each
unit of the detector's `syn/units.txt` and of the estimator's `syn/est_units.txt` is synthesized alone from
its block's default build and handed to the OpenROAD flow scripts, with the team's router as the flow's
OpenROAD, from the one `syn/config.mk` and the one `syn/constraints.sdc`. Every distinct unit is laid out.
In the detector these are the four tree layers (they differ by layer), the channel preprocessor, the
channel store (32 SRAM macros), rotation, soft output, the output buffer (7 macros) and, as one group, the
four small units (reset synchronizer, registers and both ingresses, `syn/dh_small_units.sv`). In the
estimator they are the ingress, the symbol slots (32 macros), the channel pass, the pilot pass, the
rotation (with their macros) and, as one group, the reset synchronizer and the registers
(`syn/dh_est_small_units.sv`). Beyond these units the detector's top holds only the registers that hand
the root list's valid bit and slot to the root layer, and the estimator's top only wiring, so those few
registers are not laid out on their own.

`syn/check_layout.py` reads the flow's reports and judges each unit at the slow (WC) and fast (BC) corners.
A unit passes with every net routed, no wiring fault, no router DRC violation, and no negative setup or
hold slack at either corner. It fails a unit whose clock period is not 1,667 ps, that has an input (other
than the clock) or an output without both a minimum and a maximum delay, or that has an unconstrained
timing endpoint, and prints the reason under the unit's row. A missing report or section, or a line it
cannot parse, fails the unit too. `make pnr` fails if any unit fails.

The SDC gives each unit the budget at its ports that the top gives it, as its comment states: an input
driven straight from a flop of another unit arrives at 15% of the period and one that passes logic at 50%,
an output leaves its receiver the rest of the period, the credit and allocation between the detector's
output buffer and vector ingress get 25% and 45%, and chip pins keep 30%. Minimum delays are 1% between
units and 5% at chip pins, and a chip output must hold 83.4 ps after the edge. Port delays count from the
clock's arrival at a flop of the unit, at each corner. Before the clock tree the reset is not timed, since
it is unbuffered until then. The clock has 50 ps of uncertainty for setup and 20 ps for hold, because hold
compares launch and capture on the same edge, where jitter cancels. Since the budgets split one period
between the two sides of every connection, a path that runs from a logic input through more logic to a
logic output of the same unit would have no share at all. The estimator had three such chains (the slots'
in-use flag, the data queue's handshake with the pilot pass, and the tone map write against the packet
hold), and its RTL now registers or gates them so that each leg starts or ends at a flop.

The timing repairs keep a margin beyond zero slack, 40 ps for hold and 10 ps for setup
(`HOLD_SLACK_MARGIN` and `SETUP_SLACK_MARGIN` in `syn/config.mk`), and the second hold pass after the clock
tree (`syn/repair_hold.tcl`) keeps the same setup margin. Without the setup margin, hold padding at flop
outputs went on until their setup slack was about 0 ps, and detailed routing then took 1 to 4 ps more.
Routing still takes much of the margin, so the slow corner's worst slacks sit at a few picoseconds.

Every unit is placed for 40% core utilization, but for the estimator's symbol slots. That unit is 32
macros (89,000 um^2) beside 3,000 um^2 of cells, with about 1,000 pins, and its read data leave flops and
must reach the pins by 15% of the period. At 40% its macros spread over a 478 um die and stood between the
pins and those flops (-42.5 ps at WC). It gets a die that fits the macros (327 x 432 um), with the macros in
columns above and below a band of cells (`syn/macro_band.tcl`), its pins at the band's two ends, and the
flops that drive the read data pins kept within 10 um of those ends (`syn/est_slots_ports.tcl`).

The table is the last `make pnr` on the present RTL, constraints and `syn/config.mk`, from a clean
checkout after `make synth`. It ran as three `make pnr PNR_UNITS=...` calls at once, with the default three
cores each, beside a CI run, so that the sixteen layouts took 57 minutes rather than about two hours one
after another. Every unit passes at both corners with every net routed, no wiring fault and no router DRC
violation. A unit took 3 minutes (the estimator's small units) to 30 minutes (tree layer 1), including its
synthesis. Cells count standard cells and macros without fill, and area is the cells' and macros' area.
The last column is `make equiv`'s check of the routed netlist against the unit's RTL (`routed/<unit>`). Where
it says "earlier layout", the proof was of a layout of the same RTL and constraints made before this run,
whose figures were the same as this run's.

| Unit | Cells | Area (um^2) | Setup WNS WC / BC (ps) | Hold worst WC / BC (ps) | DRC | Unrouted | Result | Proved equal to RTL |
|---|---|---|---|---|---|---|---|---|
| Output buffer (7 macros) | 12,672 | 2,090 | 16.1 / 113.3 | 69.1 / 34.9 | 0 | 0 | PASS | yes, earlier layout (2 s) |
| Small units (reset, registers, both ingresses) | 6,648 | 799 | 11.0 / 111.2 | 67.6 / 11.9 | 0 | 0 | PASS | yes, earlier layout (1 s) |
| Channel store (32 macros) | 55,297 | 94,544 | 8.6 / 114.6 | 47.0 / 26.8 | 0 | 0 | PASS | yes (11 s) |
| Rotation and pre-estimate | 66,354 | 8,445 | 7.8 / 108.7 | 79.3 / 19.9 | 0 | 0 | PASS | yes, earlier layout (46 s) |
| Soft output | 95,880 | 12,566 | 5.8 / 107.8 | 71.1 / 27.5 | 0 | 0 | PASS | yes, earlier layout (90 s) |
| Tree layer 3 (root) | 69,565 | 9,081 | 16.6 / 112.1 | 86.5 / 22.6 | 0 | 0 | PASS | yes, earlier layout (70 s) |
| Channel preprocessor | 199,548 | 25,846 | 34.4 / 122.5 | 84.3 / 21.9 | 0 | 0 | PASS | yes, earlier layout (278 s, 3.2 GB) |
| Tree layer 2 | 275,401 | 34,046 | 6.2 / 104.0 | 73.5 / 19.1 | 0 | 0 | PASS | not finished (stopped after 7 minutes) |
| Tree layer 1 | 284,784 | 35,666 | 5.6 / 107.9 | 79.0 / 21.0 | 0 | 0 | PASS | not run on this RTL |
| Tree layer 0 | 277,024 | 34,914 | 15.8 / 113.6 | 79.4 / 21.9 | 0 | 0 | PASS | not run on this RTL |
| Estimator small units (reset, registers) | 3,503 | 444 | 7.7 / 110.4 | 82.7 / 2.5 | 0 | 0 | PASS | yes (2 s, control rule off) |
| Estimator ingress | 34,703 | 4,625 | 10.4 / 110.0 | 68.4 / 19.4 | 0 | 0 | PASS | yes (19 s) |
| Estimator symbol slots (32 macros) | 39,302 | 92,036 | 3.6 / 103.5 | 66.8 / 17.9 | 0 | 0 | PASS | yes (8 s) |
| Estimator rotation (8 macros) | 55,548 | 7,794 | 17.6 / 114.5 | 91.8 / 25.4 | 0 | 0 | PASS | yes (28 s) |
| Estimator pilot pass (4 macros) | 68,718 | 9,348 | 11.3 / 110.2 | 66.3 / 23.0 | 0 | 0 | PASS | yes (30 s) |
| Estimator channel pass | 135,775 | 18,429 | 7.0 / 111.5 | 73.8 / 13.8 | 0 | 0 | PASS | yes (43 s, 2.3 GB) |
| All sixteen | 1,680,722 | 390,673 | | | 0 | 0 | 16 of 16 pass | |

`make equiv` lists the detector's units alone. The estimator's routed units were checked by the same
script with the estimator's unit and file lists (`make equiv EQCHECK_UNITS=syn/est_units.txt
SYNTH_FILELIST=rtl/est_build_4x4.f TOP=dh_est_top EQCHECK_CONTROL_RULE_OFF=routed/est_small_units`).

## Channel estimator

The channel estimator (`dh_est_top`) is the detector's companion on the FFT side, a block of its own with
plain AXI4-Stream and APB4 ports. It takes each packet's frequency-domain symbols, forms the LS channel from
the N_LTF training symbols over the 802.11 P matrix, smooths it across tones, measures the noise variance on
the null tones, and sends the set in the detector's `s_chan` format. It then tracks the common phase and the
phase slope of every data symbol from its pilots with a second-order loop, and sends the corrected data tones
in the detector's `s_y` format. It is being built: every feature below is in the RTL and tested, and it has no
release number yet (VERSION reads 0x00000001, `sw/dh_est_regs.h`).

```
 s_fft AXIS --> est_ingress ---------> est_slots (N_SLOTS single-port RAMs, one symbol each)
 (one tone,     tone/TLAST/packet        |              |                 |
  N_ANT rx)     checks, noise power,     v              v                 v
                slots, two contexts   est_channel    est_phase  ----->  est_rotate --> m_y AXIS (s_y format)
                                      LS, smoothing  pilots, CPE and    CORDIC rotation,
                                      noise, pilot   slope loop         commit wait
                                      references ----^
                                          |
                                          +--> m_chan AXIS (s_chan format)
 APB4 --------> est_regs (control, taps, tone map, pilots, loop gains, status, counters) --> irq_o
 commit_i ----> (the detector's chan_commit_o)
```

### Features

- LS estimate over the P matrix for 2, 4 and 8 streams, with the training values of a programmable tone map
  (null, data or pilot, training value, noise tone, per tone), so other bandwidths and resource units work.
- Smoothing over up to 7 tones with programmable taps, normalized over the trained tones in the window by an
  exact pipelined reciprocal, which handles band edges, DC and untrained tones between trained ones. A data
  tone with no trained tone in its window is sent as H = 0 and counted.
- Noise variance from the noise tones of the training symbols by one division per packet, or a register value.
- Pilot values with the 802.11 polarity sequence and offset, a 16-sign pattern with per-symbol rotation and
  per-stream signs. A second-order loop per packet tracks phase and slope, with power-of-two gains, the slope
  part switchable. CORDIC vectoring and rotation, 18 iterations.
- Symbols in single-port slot RAMs behind the RAM wrapper, 6, 8 or 18 of them for 2, 4 or 8 antennas, and two
  per-packet contexts, so one packet's set goes out while the previous packet's data still leaves.
- The two ordering rules the detector needs: no vector of a packet before its set's TLAST and a commit after
  it, bounded by COMMIT_TIMEOUT, and no set TLAST before the previous packet's last vector.
- Every error has an outcome, a sticky STATUS bit and a counter, and none stalls the block or leaks a slot.
- Builds for 2, 4 and 8 antennas at 1,024 tones, and 64-tone builds for fast tests.

The ports, registers, packet rules and error outcomes are in `doc/est_interface.rst`, the arithmetic bit for
bit in `doc/est_algorithm.rst`, the units and their signals in `doc/est_design.rst`, and the tests in
`doc/est_verification.rst`. The review findings ER-1 to ER-5 and their tests are in `doc/design_review.rst`.

### Measured results of the estimator

Every figure names the make target that measured it. Targets are the plan's figures.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Every `m_chan` and `m_y` beat equal to the bit-exact C model's | every beat of every test | every beat of the 55 top-level tests of `est_top` (2x2, 4x4 and 8x8, 64 and 1,024 tones) and of the 7 end-to-end tests, in Verilator, apart from the 4 listed `back_to_back` failures, which fail on idle cycles, not on values; the simulator ran them by hand outside the runner before the last timing round (46 of 50 then, the same 4 failing) and 29 of them after it, and on the present RTL the 8 runs of `random_mix`, `no_data_packet` and the two `context_reuse` tests, all passing | `make test` (`est_top`, `est_e2e`) |
| `s_fft` beats while a slot is free | 1 per cycle | 1 per cycle; no `s_fft` stall with back-to-back packets at the detector's symbol rate and both outputs at its pace, 1,024 tones, in the 2x2, 4x4 and 8x8 builds | `make test` (`detector_pace_full`, `detector_pace_2x2_full`, `detector_pace_8x8_full`) |
| `m_chan` beats while ready | 1 per cycle | missed: 3,920 beats in 3,990 cycles per set (4x4, 1,024 tones), idle at pilot and null tones (known issues below) | `make test` (`back_to_back_full`, a listed known failure) |
| `m_y` vectors while ready | 1 per cycle, at most 16 idle cycles between symbols | 1 per cycle within a symbol; 1 idle cycle between symbols at 1,024 tones, 20 in the 64-tone test build | `make test` (`back_to_back_full`, `back_to_back`) |
| Last training beat to first `m_chan` beat | at most 128 cycles | 47 cycles (1,024 tones), 37 (64 tones) | `make test` (`back_to_back_full`, `back_to_back`) |
| Last beat of a data symbol to its first `m_y` vector, set out | at most 256 cycles | 195 cycles (1,024 tones), 155 (64 tones) | `make test` (`back_to_back_full`, `back_to_back`) |
| Channel MSE of the bit-exact model against the float model, 10 / 20 / 30 dB | within 0.2 dB | -17.652 / -27.618 / -37.302 dB against -17.652 / -27.618 / -37.303 dB, at most 0.0003 dB apart; 24 packets | `make accuracy-est-mse` |
| 16-QAM SNR for SER 1e-2 through the estimator and the detector, against the detector with the true channel and no phase error, 10 degrees a symbol, 40 ppm, 1 degree rms phase noise | at most 1.5 dB | 0.77 dB (paired 95% interval 0.73 to 0.81 dB), 21.75 against 20.97 dB, 12 packets of 300 data symbols on 980 tones, impairments on the data symbols; with the impairments through the training symbols too, the estimator never reaches 1e-2 (known issues) | `make accuracy-est-ser` |
| The same with slope tracking off | misses | SER 0.85 at 23 and 30 dB | `make accuracy-est-ser` |
| Clock, ASAP7 slow corner, whole estimator (4x4, 1,024 tones) | 600 MHz (1,667 ps) | missed: worst slack -258 ps by ideal clocks and fan-out wires, at the ingress's tone-map prefetch from `pwdata_i`; the layout estimate meets the clock by 58 ps, and every unit meets it in its own layout (Layout above); 223,560 cells, 51,055 flops, 122,560 um^2 with the slot and output macros | `make synth` (build/synth_est) |
| Mutants killed or proved equivalent (the estimator's own table) | 30 rows, at most 2 waived | 32 rows (the 30 drawn and E01 and E02, which came back): 28 killed, E01, E02, E09 and E23 proved equivalent, none waived, every row in the simulator | `make mutants-est` (in `make ci`) |

### Known issues of the estimator

- `m_chan` gives one beat per cycle except at pilot tones (`N_ANT` idle cycles each) and at each null tone
  between the first and last data tone (1 idle cycle, 2 at every fourth null tone in a row), 3,920 beats in
  3,990 cycles per set in 4x4. The pilots share the channel pass's one-column datapath. A second smoothing and
  scaling path for the pilots would remove the gaps at about 9,000 um^2 (57% of the channel pass), and holding
  `m_chan` back by a buffer would break the 128-cycle latency in 8x8, so neither was built. The detector takes
  one tone every 16 cycles, so the gaps never slow a set into the detector. `back_to_back` in every build
  fails on them and is listed in `dv/scripts/known_failures.txt`.
- In the 64-tone test builds a symbol's 52 data tones take less time than the next symbol's pilot pass, so
  consecutive symbols are up to 20 idle cycles apart there (target 16). At 1,024 tones the gap is 1 cycle.
- Timing of the whole estimator in synthesis: `make synth` (build/synth_est) misses 600 MHz by 258 ps by
  ideal clocks with fan-out wires (the layout estimate meets it by 58 ps), with 163 failing endpoints. The
  worst is the ingress's tone-map prefetch from the APB write data (`pwdata_i`, -258 ps), which now passes
  the registers' offer of the write and the ingress's gate with the packet hold; then the pilot pass's
  CORDIC input (-62 ps), slope gain and angle products (-41 and -31 ps), the CORDIC's direction registers
  (-29 ps), the data pass's rotation sums and products (-28 to -5 ps), the pilot correlation products (-21
  ps) and the channel pass's scaler (-17 ps). Each of these paths lies in one unit, or crosses units within
  the port budgets of the layout, and every unit meets 600 MHz in its own layout (Layout above), so these
  misses are the synthesis tool's ideal-clock figure, not a layout's. Synthesis builds every adder as a
  ripple chain, so adds past about 22 bits need splitting.
- The estimator takes each tone's phase as constant over the training symbols (algorithm specification, LS
  estimate). With the plan's carrier offset, sampling offset and phase noise running through the training
  symbols as well, H carries the mean phase of the training, the pilot references the phase of training
  symbol 0, and the P decoding mixes the streams: the channel MSE floors at -13.1 dB and 16-QAM never reaches
  SER 1e-2 (`dv/accuracy/est_results.rst`). The accuracy figures above keep the training symbols clean.
- Mutant E03 (the pilot column's valid set at reset) is killed only from the simulator's random start, where
  the column taken as the reset ends holds values that make a pilot reference outside its pass. In
  Verilator's start `chan_random_full` passes on it. No test watches the cycle after reset for that column.
- The plan's proofs of the slot and context allocator and of the two ordering rules (SymbiYosys at small
  N_SLOTS) are not written yet. The allocator, the contexts and both ordering rules are checked by
  assertions in the RTL and by the benches' own checks in every test.
- A packet without data symbols, or whose data symbols were all dropped, holds its context after its set has
  been released until its channel pass has scanned the tones above its last data tone and formed its pilot
  constants (interface specification, Data vectors), so a first-symbol beat that needs that context waits on
  `s_fft`. In `context_reuse_no_data` (80 MHz map, `commit_i` high, both outputs ready) the third packet's
  first beat waits 11 cycles (`make test`). With data tones ending early in the band the wait grows by the
  scan of the remaining tones (design review ER-12). Packets with data symbols are not affected, and the
  full-size tests at the detector's pace still show no `s_fft` stall.
- The top-level bench fails a first-symbol beat only while the model holds its context, and the model frees
  a context as soon as its set is released, so no test checks how long the design holds a context after
  that. For the same reason tests write the tone map only after a drain that outlasts that hold.
- The benches' tone-map tasks do not check PSLVERR on their TMAP_DATA writes, so a refused write would go
  unseen, and the model, which follows the registers, would agree with the design on the map it really got. A
  monitor that only reads found no refused write in any `est_top` or `est_e2e` test, and every test ran with
  the map it intends. A test that replaced one 16-pilot map by another in ascending tone order would meet the
  pilot limit and shift the rest of the map down by one tone. `pilot_counts` asks for sixteen pilots in the
  64-tone map and gets fifteen, because the generator's last target tone is a guard null and it does not
  report the shortfall, so only `registers` writes 16 pilots at 64 tones.
- The estimator's benches run in Verilator in `make test`. The simulator ran the top-level and end-to-end
  tests by hand, outside the runner. The end-to-end tests run in the 64-tone 4x4 build only, because every
  other build carries a detector build of its own.
- The estimator's coverage is not measured yet. `make coverage` leaves its benches and RTL out of the
  detector's figure.

## Known issues

Each line is a missed target, a weakness or a step not yet run, with its reason.

- Release 1.1 sign-off is not complete, so VERSION still reads 1.0. `make pnr` passes on the present RTL
  for every unit of both blocks (Layout). Tree layer 2's equivalence proof was stopped unfinished and tree
  layers 1 and 0 were not checked on this RTL. The whole top, the glue and the gate-level runs
  (`make gatesim`) were not repeated on this RTL, and their figures above are release 1.0's.
- `make equiv` lists the detector's units alone. The estimator's routed units pass the same script when it
  is given the estimator's unit and file lists (Layout), but no make target runs them that way.
- Timing of the whole detector in synthesis: 600 MHz is missed at the slow corner by 27 ps by the synthesis
  tool's layout estimate and by 249 ps by ideal clocks with fan-out wires (`make synth`), where every unit
  meets it in its own layout. The sorter's 124-pin `slot_q` net of release 1.0 (-49 and -576 ps) is gone:
  each survivor rank of a tree layer reads its own register copy of the sorter's output slot, and each
  subgroup presents its own copy of its valid bits. The worst remaining paths are rotation's ztg sum (-249
  ps), the channel ingress's tone and column checks from the chip pin `s_chan_tuser_i` (-205 ps), the
  preprocessor's scaler products and gain divider (-182 and -177 ps), the soft output's bias and scaled sums
  (-165 and -162 ps) and the Gram products (-146 ps); all failing endpoints are in build/synth/violations.txt.
  The figure moves between runs with units whose RTL did not change: the run before gave -215 ps, with
  rotation's zt sum at -167 ps. Tree layer 0 synthesized alone misses by 20 ps in the sorter's merge nodes,
  whose keys grew from 29 to 37 bits with the wider metrics.
- Accuracy on the RTL: with the corner-dropping shrink the 16-QAM gap to ML is 0.130 dB and the SER of
  every modulation is within 2.4% of the floating-point model, both measured on the bit-exact C model. The
  RTL harness gave the C model's errors exactly for QPSK, 16- and 64-QAM, but its 256-QAM SER run and the
  RTL form of the gap to ML (`make accuracy-ml`) were not finished on this RTL.
- Weak tones: metrics keep an absolute LSB, so on a very weak tone the PED weights round to a few LSBs and
  the search loses resolution, although R and the pre-estimate are accurate (design review R-15).
- Metric range: metrics are relative to each layer's best parent and 28 bits wide, so no kept path saturates
  for any input the formats allow (algorithm specification, Metric range). A candidate can still saturate,
  above every kept entry. The PED weight saturates at 2^24 - 1 for a QPSK layer whose r_ii^2 / a^2 reaches
  256, which keeps the order within that layer but weighs it up to 0.8% low against the others in 4x4 (and
  up to 2 times low in 8x8 with full-scale columns). The wider metrics added about 170,000 cells.
- The preprocessor's diagonal floor is no longer reached by any test input, because the loaded Gram
  diagonal keeps every pivot above it, and the saturation of Q^H's negated imaginary part is not reached
  either. The floor stays as a guard. Mutant M34, on the square root's aux bit that carries the floor, is
  now caught by the square root's own unit test (`isqrt`).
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
- Mutants: the twelve detector rows that had left (M03, M07, M16, M19, M23, M25, M27 to M31 with their lines,
  M36 for not building) came back with their faults on the lines that now do the same job, so the table
  holds 42 rows, not the 30 of the requirement, and 17 in control logic rather than half. M31's fault lies in
  simulation-only check code and is proved equivalent with that code kept. The earlier proof of M03 used
  eqy's sat strategy, which passes any partition holding a register here, so it did not prove what it
  claimed.
- The sorter's subgroups break equal metrics by arrival order, which relies on survivors arriving in rank
  order with lane 0 first, as the tree layer issues them. The proof assumes this input rule, and the
  subgroup's insertion assertion checks it in simulation.
- CI time: the last `.ci/run` took 2,207 s on this 8-core machine and 16,495 CPU seconds by `make ci`'s
  count, past the aims of 30 minutes and 10,000 CPU seconds. The run before the mutant proofs and the
  estimator's mutant table took 1,625 s and 12,178 CPU seconds. The mutant proofs (M03 about
  11 minutes, M31 and E09 a few) run eqy with as many jobs as the machine has cores. The estimator's
  benches added about 5,600 CPU seconds, most of it in the end-to-end bench, which builds the detector's top
  level as well and compiles at -O1 (1,404 CPU seconds, against 422 without optimization, where its long test
  took 223 of its 300 seconds). On a 2-core machine the run would come near the 120-minute limit; it was not
  measured there. Lint (1,154 s) and the proofs (825 s) run beside the simulations.
- The latency grew from 131 to 141 cycles: two cycles per tree layer for the child generator, one each in
  rotation and soft output. The root layer now takes 22 cycles against the 20 of the original budget, and
  the sum stays within 160.
- Layout (`make pnr`): every unit passes, and the 10 ps setup margin of the repairs is what keeps the slow
  corner met. Routing takes part of it, so seven units end below 8 ps at WC, the least the estimator's symbol
  slots at 3.6 ps, on read data outputs whose paths are a flop, an inverter and hold buffers. Without the
  margin, rotation missed setup by 3.7 ps and the small units by 1.9 ps, at wide output buses driven
  straight from flops (rotation's `layer_param_o`, the vector ingress's `vec_y_o` and `ctx_o`) that must
  settle within the 15% share of the period that the SDC gives a flop output. Register copies closer to
  those ports were not tried. At BC the estimator's small units keep only 2.5 ps of hold slack.
- The estimator's symbol slots have a floorplan of their own in `syn/config.mk` (die, macro columns, pin
  sides and regions for the read data flops), and every other unit keeps the common 40% utilization. The
  channel store, with the same 32 macros, meets timing without it.
- Layout of the root tree layer leaves its list inputs free, although the top drives a constant root list,
  so that unit carries logic the top's synthesis removes.
- Assertions: the RAM wrappers and the estimator's top enable their checks by a flag that rises at the first
  edge, so that a random start state is not judged. The simulator evaluates the disable condition after that
  edge's update, so it judges the first edge, where Verilator does not. Run from a random start in an 8x8
  build made for the purpose, the end-to-end bench fails `NoReadOfWrittenAddress` in a tree layer's parameter
  store at the first edge. The unit benches that the project runs in the simulator from a random start pass.
  Raising the flag one edge later would close this; not done.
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
