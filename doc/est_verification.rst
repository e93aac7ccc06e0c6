Channel estimator verification
==============================

The estimator is checked against one transaction-level reference model, the bit-exact C model in
``dv/cmodel/dh_est_model.c``, written from the estimator's interface and algorithm specifications without
reading the RTL. The model decides the value and the order of every output beat and every register read, never
the cycle in which it happens. Where the RTL and the model disagree, the specification decides which one is
fixed.

Reference model
---------------

The model takes the events seen at the ports in clock order: an accepted ``s_fft`` beat, an APB access, an
accepted ``m_chan`` or ``m_y`` beat, and one call per clock edge with the level of ``commit_i`` for the commit
window. It keeps two queues of expected output beats and answers the two ordering questions (may the next
``m_y`` beat leave, may the next ``m_chan`` TLAST beat leave). It covers:

- every row of the symbol and packet table, malformed symbols (tone order, early and missing TLAST), drops,
  the two alternating contexts, CMD.CLOSE and the packet numbering of data symbols;
- the register file: reset values, field widths, legality and PSLVERR, read-only and unmapped addresses, the
  TMAP_INDEX/TMAP_DATA window with its refusal while a packet is held and its pilot limit, the configuration
  snapshot, STATUS (W1C), IRQ_ENABLE, the counters and the LAST registers;
- the LS sums with the P matrix, smoothing with the exact reciprocal, the noise variance, the pilot references
  and constants, the pilot values with polarity and rotation, both CORDIC modes, the phase and slope loop and
  the rotation of the data tones, with every saturation counted.

The model frees a context by the interface specification's rule. It has no cycle timing, so a packet's
channel pass ends where the model computes the packet's set, and the model never frees a context later than
the design does. The state that depends on cycles alone (how many cycles the design takes to free a context,
the edge of a STATUS event) is not modelled, so the top-level bench compares STATUS, the counters and
``irq_o`` only after the traffic has drained, fails a first-symbol beat only while the model still holds its
context, and writes the tone map only where the model and the specification agree that the estimator is idle
or holds a packet.

The unit bench ``dv/unit/est_cmodel`` runs the model's self-test in every build. It checks:

- vectoring against ``atan2``, within the precision of 18 iterations at the vector's magnitude, and rotation
  against the exact turn times the CORDIC gain;
- the polarity sequence against the 802.11 values (1, 1, 1, 1, -1, -1, -1, 1, ...) and the package's
  ``POLARITY_TABLE``, and the orthogonality of the P matrix;
- the range of every reciprocal of the smoothing weights;
- smoothing of a constant channel through the whole model, which must return the channel on every data tone
  for three tap settings;
- the noise variance of a flat noise floor, and kbar, Q, b and invQ of the 802.11ax 996-tone pilots, worked
  by hand;
- the phase loop on a noise-free flat channel with a 10 degree carrier ramp and a slope that grows by 0.02
  degrees a tone each symbol (scaled to 1,024 tones), which it must follow within 0.5 degrees and 0.01 degrees
  a tone over 60 symbols.

Top-level bench
---------------

``dv/unit/est_top`` drives ``dh_est_top`` alone. A packet generator (``est_top_gen.c``) builds the tone map
(an 802.11ax 80 MHz style map at 1,024 tones with 996 used tones, 16 pilots at the 996-tone positions, DC and
guard nulls marked as noise tones, the same map with its 16 pilots spread evenly from subcarrier 34 to 469 on
each side and only the guard nulls marked, and an 802.11n 20 MHz style map at 64 tones), HE-LTF training with
L_k = +-1 over the P matrix, QAM data from BPSK to 1024-QAM, pilots with the programmed polarity, pattern,
rotation and stream signs, a flat, three-tap or per-tone random channel, noise at a given SNR and a phase
ramp with a growing slope and a random walk. It also writes raw symbols with random, zero or full-scale
samples and with tone order or TLAST faults. The flags and tag of every beat but a symbol's first are random,
because the estimator ignores them.

The bench has:

- an ``s_fft`` driver with random gaps, or one symbol per fixed period;
- ready on ``m_chan`` and ``m_y`` that is random, held high, in bursts of held high, or at the detector's
  pace (one tone every ``CHAN_II`` cycles, one vector every 8 cycles, or 128 and 16 in the 8x8 build);
- ``commit_i`` as a pulse 20 to 160 cycles after each set's TLAST beat, tied high, never, or in random
  pulses;
- an APB requester that checks PSLVERR of every access and the data of every read against the model;
- a scoreboard that compares every ``m_chan`` and ``m_y`` beat (data, TUSER, TLAST) with the model in order,
  and fails an extra or missing beat;
- the two ordering rules as checks: no ``m_y`` beat of a packet before its set's TLAST beat and a later
  commit or the time-out, and no ``m_chan`` TLAST beat of a packet before the previous packet's last ``m_y``
  beat;
- AXI4-Stream stability on both outputs, ``s_fft_tready_o`` high within a symbol, every output low in
  reset, a first-symbol beat never accepted while its context is held, a watchdog on progress and a cycle
  limit;
- measurements of input stalls, idle output cycles while ready, the channel latency, the ``m_y`` latency and
  the gap between symbols of one packet.

Tests
-----

Most tests run in the 64-tone build (``4x4_t64``) for speed. Seeds are fixed in ``tests.txt``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``smoke``
     - two QPSK packets through the standard map with random gaps and backpressure (also ``2x2_t64`` and
       ``8x8_t64``)
   * - ``registers``
     - reset values of every register, field widths, each illegal value (all taps zero, polarity offset 127,
       a loop gain of 24 in either field, a time-out of zero, TMAP_INDEX of ``N_TONES``, KIND or TRAIN 3, a 17th
       pilot), writes to read-only and unmapped addresses, unmapped reads, TMAP_INDEX increment and wrap,
       TMAP_COUNT, STATUS write one to clear and ``irq_o``
   * - ``modulations``
     - one packet per modulation, BPSK to 1024-QAM
   * - ``smoothing``
     - smoothing off, taps of length one to four, all taps 255, a zero centre tap
   * - ``band_edges``
     - data on tones 0 and ``N_TONES`` - 1 and beside DC, then sparse training with and without smoothing, so
       that some data tones have no trained tone in their window (NO_TRAINED)
   * - ``training_2x``
     - every second tone trained, with smoothing on, off and with two taps
   * - ``noise``
     - NOISE_VAR with no noise tone and with CTRL.NOISE_REG, measured variance at 5, 20 and 40 dB, and a
       saturated variance from full-scale training
   * - ``zero_pilots``
     - a map without pilots, then pilots that have no trained tone in their window (NO_PILOT)
   * - ``long_ramp``
     - 300 data symbols with a 10 degree carrier ramp, a growing slope and a 1 degree random walk, then packets
       with slope tracking, rotation and polarity off and other loop gains
   * - ``back_to_back``
     - packets back to back with both outputs always ready: one ``m_chan`` beat and one ``m_y`` vector per cycle,
       channel latency at most 128 cycles, ``m_y`` latency at most 256 cycles, at most 16 idle cycles between
       symbols of a packet (also at full size and in ``2x2_t64`` and ``8x8_t64``)
   * - ``detector_pace``
     - input at the detector's symbol rate and both outputs at its pace: no input stall (also ``8x8_t64``)
   * - ``three_in_flight``
     - ``m_y`` held back while short packets arrive: a first-symbol beat waits for a context, and nothing is
       lost or reordered
   * - ``no_data_packet``
     - packets without data symbols first, between others and last, closed by CMD.CLOSE
   * - ``err_tone_order``
     - a clean packet, after which TONE_ORDER must still be clear, then tone order faults in data symbols
       (the packet goes on) and in training symbols (the packet is bad), and a first beat that is not tone 0
   * - ``err_tlast``
     - early and missing TLAST in data and training symbols
   * - ``err_training_count``
     - too few training symbols before data, a training symbol after a complete training with data queued
       before it, and one more training symbol than ``N_LTF`` (also ``2x2_t64``)
   * - ``err_flags``
     - data and training symbols with no packet open, a first-symbol flag on a data symbol, symbols of a bad
       packet
   * - ``tmap_held``
     - TMAP_DATA writes in training, in data and with vectors waiting are refused and leave TMAP_INDEX, and are
       taken once the packet is closed and drained
   * - ``reg_snapshot``
     - every snapshotted register written during a packet takes effect from the next packet
   * - ``same_edge``
     - a CTRL, TAPS and PILOT_CFG write at the edge that accepts a packet's first beat (the packet takes the old
       value), and a TMAP_DATA write at that edge (refused)
   * - ``commit_timeout``
     - no commit (time-out at 256 and at 40 cycles), a commit at the last edge of the window, one edge late,
       at the first edge, and random pulses inside and outside the windows
   * - ``commit_tied``
     - ``commit_i`` tied high
   * - ``close``
     - CMD.CLOSE with no symbol in progress, within a data symbol (the symbol belongs to the packet) and with no
       packet open
   * - ``close_in_training``
     - CMD.CLOSE between training symbols and within one that is not the last (the packet is discarded), and
       within the last one (the set is sent and the packet ends)
   * - ``close_same_edge``
     - CMD.CLOSE at the edge that accepts a data symbol's first beat: the symbol belongs to the packet, and the
       next one has no packet open
   * - ``timeout_same_edge``
     - a COMMIT_TIMEOUT write at the edge that accepts a set's TLAST beat: the set keeps the old value (no
       vector leaves after the new, shorter time)
   * - ``reset``
     - reset in training and with vectors waiting, the input resuming mid-symbol, an APB access phase and a
       first-symbol beat in the first cycle after reset, and an APB write cut by reset
   * - ``apb_unaligned``
     - APB addresses that are not a multiple of four read zero and are refused
   * - ``random_corner``
     - random maps, taps and settings, random and full-scale samples, random faults, random commit pulses
   * - ``close_bad_packet``
     - CMD.CLOSE after a first-symbol flag on a data symbol made the packet bad: its later symbols stay dropped
       without NO_PACKET
   * - ``restart_in_training``
     - a new packet while the previous one has fewer than ``N_LTF`` training symbols: the unfinished packet is
       discarded without a set or an event
   * - ``pilot_counts``
     - one pilot (Q of zero, no slope), two, three and fifteen pilots (sixteen asked for, the last falling on
       a guard null), and three adjacent pilots under random samples
   * - ``h_saturation``
     - training at full scale, with and without smoothing: in the 2x2 build the LS mean of the first stream
       reaches 32767.5 and saturates (in the other builds the LS mean of 16-bit samples stays in range)
   * - ``status_race``
     - STATUS writes of one while one-beat symbols with no packet open set NO_PACKET and TLAST, so that writes
       and events meet at one edge (the bit stays set)
   * - ``empty_map``
     - a map without data tones (sets and symbols without beats), then a map with pilots but no data tones
   * - ``random_mix``
     - 40 random rounds of packets, faults, settings, closes, commit styles and output pacing (three seeds,
       also ``2x2_t64`` and ``8x8_t64``). Among the packets are runs of two or three without data symbols
       followed by one with data, and packets whose data symbols are all malformed.
   * - ``full_size``
     - the 802.11ax 80 MHz map at 1,024 tones with 256-QAM and a phase ramp (also ``8x8``)
   * - ``context_reuse_no_data``
     - at 1,024 tones with the spread pilots, one beat a cycle, both outputs ready and ``commit_i`` tied high,
       two packets without data symbols and then one with a data symbol: the third packet takes context 0
       once the first has freed it
   * - ``context_reuse_discarded``
     - the same map and pace with packets of 2 and 0 data symbols, one discarded after its first training
       symbol, and one of 2: the last packet takes the context of the packet without data symbols
   * - ``y_saturation``
     - packets of one data symbol whose rotated parts land exactly on -32768, -32767 and 32767, which count no
       saturation and leave STATUS.SATURATION clear, then also on -32769, 32768 and below, which count once a
       beat. The phase is zero without pilots, then set by one pilot at six angles and checked in LAST_PHASE.
   * - ``close_symbol_end``
     - CMD.CLOSE within a data symbol sent one beat a cycle, completing at its first beat, its middle beat
       and its TLAST beat, so that the symbol and its packet's end are queued in one cycle. Later packets
       need the contexts that these ends free, and a TMAP_DATA write after the traffic must be taken.

STATUS and the eight counters are compared with the model each time a test has let its traffic drain, so a
bit raised without its event shows even where a later event of the test would set it. Every test ends with
STATUS, the counters, the LAST registers, TMAP_COUNT, TMAP_INDEX and ``irq_o`` compared with the model.

Running
-------

The runner picks up both benches (``make test TEST_ARGS="--only est_"`` in Verilator). The team simulator
runs the same files with the model's shared library, built with the build's ``DH_N_ANT`` and ``DH_N_TONES``.

Results
-------

The figures below come from the ``back_to_back`` and ``detector_pace`` tests (``make test`` with
``TEST_ARGS="--only est_top"``) in Verilator, on the RTL after its last timing round. The detector-pace figure
at 1,024 tones comes from ``detector_pace_full``, ``detector_pace_2x2_full`` and ``detector_pace_8x8_full``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - 64 tones (2x2, 4x4, 8x8)
     - 1,024 tones (4x4)
   * - first ``m_chan`` beat after the last training beat
     - at most 128 cycles
     - 37 cycles
     - 47 cycles
   * - first ``m_y`` beat after a data symbol's last beat
     - at most 256 cycles
     - 153 to 155 cycles
     - 195 cycles
   * - idle ``m_y`` cycles between symbols of a packet
     - at most 16
     - 20 (failing: a symbol's 52 data tones take less time than the next pilot pass)
     - 1
   * - idle ``m_y`` cycles within a symbol
     - 0
     - 0
     - 0
   * - idle ``m_chan`` cycles within a set
     - 0
     - ``N_ANT`` at every pilot tone and 1 at the DC tone (failing)
     - 4 at every pilot tone and 6 at the five DC tones (failing)
   * - ``s_fft`` stall cycles at the detector's pace
     - 0
     - 0 (4x4, 8x8)
     - 0 (2x2, 4x4 and 8x8 at 1,024 tones)

Every other test passes in both simulators. The four ``back_to_back`` tests are listed in
``dv/scripts/known_failures.txt`` for the idle ``m_chan`` cycles at pilot and null tones.

Mutants
-------

The estimator's mutant table ``dv/mutants/est_mutants.tsv`` runs as the detector's does (verification
plan, Mutants), with ``make mutants-est`` in ``make ci``. Its 32 rows are the 30 of the first draw and the
two drawn when E01 and E02 left for not building. E01 and E02 came back with their zero cast to the state
type, which builds (verification plan, Mutants, for every row that came back). Every row runs in the team simulator, the unit benches and ``est_top`` in two states
from a random start, each after a passing control run of its test. The table below names the check that
caught each row in the simulator runs of the present RTL.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Test
     - Caught by
   * - E01
     - ``est_channel``
     - ``chan_random_full``
     - survives; proved equivalent (equivalence checker): the IDLE state encodes as 0
   * - E02
     - ``est_channel``
     - ``chan_random_full``
     - survives; proved equivalent (equivalence checker): the IDLE state encodes as 0
   * - E03
     - ``est_channel``
     - ``chan_random_full``
     - the bench's pilot check: a pilot reference outside its pass
   * - E04
     - ``est_channel``
     - ``chan_random_full``
     - the bench's cycle watchdog
   * - E05
     - ``est_top``
     - ``random_mix_a``
     - the bench's progress check
   * - E06
     - ``est_top``
     - ``random_mix_a``
     - the bench's progress check
   * - E07
     - ``est_top``
     - ``random_mix_a``
     - the bench's progress check
   * - E08
     - ``est_top``
     - ``random_mix_a``
     - model comparison of the ``m_y`` beats
   * - E09
     - ``est_top``
     - ``random_mix_a``
     - survives; proved equivalent (eqy, PDR): the counter is cleared at the edge that leaves idle
   * - E10
     - ``est_top``
     - ``random_mix_a``
     - the slot allocator's write-only-taken assertion
   * - E11
     - ``est_top``
     - ``random_mix_a``
     - the bench's progress check
   * - E12
     - ``est_top``
     - ``random_mix_a``
     - model comparison of the ``m_y`` beats
   * - E13
     - ``est_channel``
     - ``chan_random_full``
     - model comparison of the ``m_chan`` beats
   * - E14
     - ``est_top``
     - ``close_symbol_end``
     - the phase unit's symbols-in-order assertion
   * - E15
     - ``est_top``
     - ``random_mix_a``
     - the channel scan's read-tone assertion
   * - E16
     - ``est_top``
     - ``random_mix_a``
     - rotation's set-sent-while-waiting assertion
   * - E17
     - ``est_channel``
     - ``chan_random_full``
     - the pilot unit's inverse-remainder assertion
   * - E18
     - ``est_cordic``
     - ``cordic_random``
     - model comparison of the rotations
   * - E19
     - ``est_cordic``
     - ``cordic_random``
     - model comparison of the rotations
   * - E20
     - ``est_top``
     - ``random_mix_a``
     - model comparison of the ``m_y`` beats
   * - E21
     - ``est_top``
     - ``random_mix_a``
     - model comparison of the ``m_chan`` beats
   * - E22
     - ``est_top``
     - ``random_mix_a``
     - model comparison of the ``m_y`` beats
   * - E23
     - ``est_channel``
     - ``chan_random_full``
     - survives; proved equivalent (eqy, PDR): the empty output buffer holds valid low in the first cycle
   * - E24
     - ``est_top``
     - ``random_mix_a``
     - the pilot unit's pilot-tone assertion
   * - E25
     - ``est_cordic``
     - ``cordic_random``
     - model comparison of the rotations
   * - E26
     - ``est_top``
     - ``registers``
     - model comparison of the TMAP_DATA read-back
   * - E27
     - ``est_top``
     - ``random_mix_a``
     - model comparison of the ``m_y`` beats
   * - E28
     - ``est_top``
     - ``err_tone_order``
     - model comparison of STATUS at the drained point after the clean packet
   * - E29
     - ``est_top``
     - ``y_saturation``
     - model comparison of the SATURATION counter and STATUS
   * - E30
     - ``est_channel``
     - ``chan_random_full``
     - model comparison of the ``m_chan`` beats
   * - E31
     - ``est_top``
     - ``commit_timeout``
     - the bench's progress check: the time-out comes late and the vectors wait
   * - E32
     - ``est_top``
     - ``random_mix_a``
     - the bench's progress check

The test column of five rows names a test written or changed for it. E14's second write of two into the
ingress queue in one cycle needs a symbol and its packet's end queued together, which ``close_symbol_end``
makes with a CMD.CLOSE during a data symbol. E26's TMAP_DATA read-back is read by ``registers``. E28
raises TONE_ORDER on every beat, which no test saw while STATUS was compared only at the end, after a real
tone order fault had set the bit: ``err_tone_order`` now drains after its clean packet, where the model
expects the bit clear. E29 counts a rotated part of exactly -32768 as saturated, and ``y_saturation``
places parts on that value and its neighbours. E31 counts the commit wait down, so a set without a commit times out late. It stalled ``random_mix_a``
until the drained-point checks shifted that test's timing, and ``commit_timeout``, which times the
window, now catches it. E03 survived an earlier hand run in Verilator. E03 sets the
pilot column's valid at reset, so one column of whatever the unreset column registers hold is taken as
the reset ends. From the simulator's random start that column makes a pilot reference outside any pass,
which the bench catches, but in Verilator's start the same test passes, so its kill rests on the start
state.

Not covered
-----------

A TMAP_DATA write at the very edge where the estimator stops holding a packet is not placed, because that edge
depends on how long the RTL takes to release the last context after the last ``m_y`` beat. No test checks the
interface specification's bound on it either (a write taken from the 8th edge after the later of the packet's
end and its last ``m_y`` beat), nor the 7-cycle bound on freeing a context. The accuracy
targets against the float model and the end-to-end tests with the detector attached are outside this bench.

End-to-end bench
----------------

``dv/unit/est_e2e`` connects the estimator to the detector as a receiver would: ``m_chan`` drives ``s_chan``,
``m_y`` drives ``s_y``, and the detector's ``chan_commit_o`` drives ``commit_i``. Both blocks have their own
reset, and each has its own APB requester. The packet generator of the top-level bench is reused unchanged,
through a thin wrapper (``est_e2e_gen.c``) that compiles it and records the QAM level of every data value it
sends. Both blocks read ``DH_N_ANT`` and ``DH_N_TONES``, so the tests run in the 64-tone build ``4x4_t64``.

The two reference models are chained. Every accepted ``m_chan`` and ``m_y`` beat is checked against the
estimator's model as in the top-level bench, and the model's beat, not the design's, is passed on to the
detector's model. The detector's model takes the events of each edge in the order of the detector's
bench: the commit first (a vector accepted in the commit cycle uses the new set), then the channel beat,
then the vector with the configuration in force, then a register write. Every ``m_llr`` beat (LLRs, TKEEP,
tone, tag, bank bit, error code and TLAST) is compared with the detector's model.

The bench also checks the bank rules without the models:

- a commit comes only after a set's TLAST beat and within 161 cycles of it, and no channel beat is accepted
  in between;
- every vector is accepted while the active set is its own packet's set, so the first vectors of a packet
  never meet the previous channel, and it leaves with error code 0 and the bank bit of that set;
- after a reset of the detector alone, vectors leave with error code 1 until a set commits, and the first
  set loads into bank 0;
- the detector's MODULATION, which follows each packet's modulation, is written when the packet's set TLAST
  is accepted and has taken effect by its first vector.

At the end of a test the estimator's STATUS, counters and last values are read and compared with its model,
and the detector's VEC_IN, VEC_OUT, VEC_ERR, SETS, TONES_DROPPED, BANK_STATE and STATUS with the detector's
model. A watchdog fails a test in which traffic is pending and no beat moves on any port for 21,000
cycles, and AXI4-Stream stability is checked on all three streams.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Design review
   * - ``e2e_smoke``
     - four packets (QPSK, 16-QAM, 64-QAM, 256-QAM) with random input gaps and 70 % random ready on ``m_llr``
     -
   * - ``e2e_new_set``
     - eight packets back to back, each with its own channel and alternating modulations: every vector of every
       packet (52 or 104, so the first 20 included) is detected with its packet's set, and the bank bit
       alternates from bank 0
     - ER-2
   * - ``e2e_detector_reset``
     - the detector alone is reset 8 cycles after it accepts the TLAST beat of packet 1's set, before its
       commit. The estimator times out (TIMEOUTS is 1, STATUS.COMMIT_TIMEOUT is set), packet 1's vectors
       leave the detector with error code 1, an APB read in the first cycle after the reset finds no active
       set, and packets 2 and 3 go through on banks 0 and 1
     - ER-1
   * - ``e2e_estimator_reset``
     - the estimator alone is reset in the middle of packet 1's first data symbol, after packet 0's set has
       committed. The input resumes in the middle of that symbol (its next beat, tone 32, carries random
       flags), an APB read in the first cycle after the reset returns ID, the registers and the map are
       written again while the input waits at packet 2, and packets 2 and 3 go through with their own sets
       in the banks that follow packet 0's
     -
   * - ``e2e_backpressure``
     - ``m_llr`` ready in bursts with 3 % ready between them and seven short packets, so that three packets
       are in flight and a first-symbol beat waits for a context
     - ER-5
   * - ``e2e_long``
     - 300 data symbols of 16-QAM at 30 dB with a 10 degree carrier ramp, a 1 degree random walk and a slope
       that grows by 0.35 degrees a tone every symbol (the outer pilots at tone 21 from the centre turn about
       0.13 rad more each symbol, as at 40 ppm in the 1,024-tone map), smoothing off. Every seventh data tone
       and both band edges are kept (9 data tones), so that a symbol costs the detector 72 cycles, close to
       the 64 of the input. Beside the bit-exact checks, at most 1 % of the hard decisions (LLR signs) may
       differ from the bits sent. This bound only shows that the loop keeps lock, because a loop that loses
       it inverts whole symbols. The accuracy figures come from the accuracy run.
     - ER-3
   * - ``e2e_long_slope_off``
     - the first 120 symbols of the same packet with CTRL.SLOPE clear must miss that bound, so the check can
       tell
     - ER-3

Results
~~~~~~~

The bench was run with the runner in Verilator (``make test TEST_ARGS="--only est_e2e"``) and by hand in the
team simulator, on the same commit and on a machine shared with other runs (a load of about 20 on 8 cores),
so the times are wall-clock seconds under that load. The Verilator build of the bench (both blocks in
``4x4_t64``, C++ at -O0) took 445 CPU seconds: 181 to convert and 264 to compile. The team simulator's
times include its compile.

.. list-table::
   :header-rows: 1

   * - Test
     - Verilator
     - Team simulator
     - Measured
   * - ``e2e_smoke``
     - pass, 39 s
     - pass, 90 s
     - commit 130 cycles after TLAST at most (131 once the detector's channel store registered its write
       port, in Verilator)
   * - ``e2e_new_set``
     - pass, 68 s
     - pass, 73 s
     - 624 vectors, all with their own set
   * - ``e2e_detector_reset``
     - pass, 40 s
     - pass, 53 s
     - one time-out, 104 vectors with error code 1, 17 vectors lost in the reset
   * - ``e2e_estimator_reset``
     - pass, 36 s
     - fails on an RTL assertion (below)
     - packets 2 and 3 in banks 1 and 0
   * - ``e2e_backpressure``
     - pass, 77 s
     - pass, 71 s
     - 3,447 input stall cycles on a first-symbol beat waiting for a context
   * - ``e2e_long``
     - pass, 167 s
     - pass, 132 s
     - no hard-decision bit error in 43,200
   * - ``e2e_long_slope_off``
     - pass, 69 s
     - pass, 67 s
     - 7,174 bit errors in 17,280 (42 %)

In the team simulator the ingress assertion ``TakeIsOpeningBeat`` fails in ``e2e_estimator_reset`` at the
edge where the estimator leaves reset, while the beat held on ``s_fft`` through the reset carries the
first-symbol and training flags (tone 32, TUSER 0x31A0F020). Every output beat and register read of that
test matches the models. Verilator does not report it.

A negative control was run by hand: with ``commit_i`` tied high (vectors leave at the set's TLAST),
``e2e_new_set`` fails on the first vectors of three packets.

The back-to-back test at the detector's pace (ER-4) belongs to the top-level bench, whose test list runs it
in the 64-tone builds of 4 and 8 antennas. Its ``detector_pace`` test was also run by hand in the team
simulator at 1,024 tones in the builds of 2, 4 and 8 antennas, with no ``s_fft`` stall in any of them. Those
runs are not in a test list.
