Channel estimator interface specification
=========================================

The channel estimator (``dh_est_top``) takes the frequency-domain symbols of each packet from the FFT on
``s_fft_*``, estimates every tone's channel from the packet's training symbols, and sends the channel set on
``m_chan_*`` in the detector's ``s_chan`` format. It then removes the common phase and the phase slope of every
data symbol, tracked from the symbol's pilots, and sends its data tones on ``m_y_*`` in the detector's ``s_y``
format. ``commit_i`` takes the consumer's set commit (the detector's ``chan_commit_o``). Registers are on APB4,
with one level interrupt. Everything runs on ``clk_i``. This document gives everything observable at these
ports. The arithmetic behind the output values is in the estimator's algorithm specification
(``doc/est_algorithm.rst``).

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Builds tested
     - Meaning
   * - ``N_ANT``
     - 4
     - 2, 4, 8
     - receive antennas and spatial streams, set by ``DH_N_ANT``
   * - ``N_LTF``
     - ``N_ANT``
     - derived
     - training symbols per packet
   * - ``N_TONES``
     - 1024
     - 1024, 64
     - tones per symbol, set by ``DH_N_TONES``
   * - ``N_SLOTS``
     - 6, 8, 18 for 2, 4, 8 antennas
     - derived, or ``DH_EST_SLOTS``
     - symbol slots, ``N_LTF`` + ceil((996 ``CHAN_II`` + 256) / ``T_sym``) + 2, with the detector's ``CHAN_II``
       (16, or 128 for 8 antennas) and ``T_sym`` (8,160 cycles, or 16,320 for 8 antennas)

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 600 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_fft_tvalid_i``, ``s_fft_tready_o``
     - in, out
     - 1
     - FFT beat handshake
   * - ``s_fft_tdata_i``
     - in
     - 32 x ``N_ANT``
     - one tone of one symbol, antenna r in bits [32r+31:32r], I in the low half, Q in the high half
   * - ``s_fft_tuser_i``
     - in
     - 30
     - [11:0] tone index, [12] training symbol, [13] first symbol of a packet, [29:14] packet tag
   * - ``s_fft_tlast_i``
     - in
     - 1
     - last tone of the symbol
   * - ``m_chan_tvalid_o``, ``m_chan_tready_i``
     - out, in
     - 1
     - channel beat handshake
   * - ``m_chan_tdata_o``
     - out
     - 32 x ``N_ANT``
     - one column of H, row r in bits [32r+31:32r], I low, Q high
   * - ``m_chan_tuser_o``
     - out
     - 31
     - [11:0] tone index, [14:12] column index, [30:15] noise variance
   * - ``m_chan_tlast_o``
     - out
     - 1
     - last beat of the set
   * - ``m_y_tvalid_o``, ``m_y_tready_i``
     - out, in
     - 1
     - data tone handshake
   * - ``m_y_tdata_o``
     - out
     - 32 x ``N_ANT``
     - corrected data tone, antenna r in bits [32r+31:32r], I low, Q high
   * - ``m_y_tuser_o``
     - out
     - 28
     - [11:0] tone index, [27:12] packet tag
   * - ``m_y_tlast_o``
     - out
     - 1
     - last data tone of the symbol
   * - ``commit_i``
     - in
     - 1
     - the consumer's commit of a set, one cycle high (tie high for a consumer that switches sets at TLAST)
   * - ``paddr_i``, ``psel_i``, ``penable_i``, ``pwrite_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 requester signals
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 completer signals
   * - ``irq_o``
     - out
     - 1
     - level interrupt, OR of STATUS AND IRQ_ENABLE

Number formats
--------------

Samples on ``s_fft``, ``m_chan`` and ``m_y`` are signed 16-bit integers with the LSB worth 2^-12, the detector's
format. The noise variance on ``m_chan`` is the complex noise power per receive antenna, an unsigned 16-bit
integer with the LSB worth 2^-14.

Tone index k runs from 0 to ``N_TONES`` - 1 in frequency order: tone k is subcarrier k - ``N_TONES``/2, so the
band edges are at both ends and DC is tone ``N_TONES``/2. This is the order in which the FFT delivers a
symbol after the usual shift.

Symbols and packets
-------------------

A symbol is ``N_TONES`` beats on ``s_fft``, tones 0 to ``N_TONES`` - 1 in ascending order, every tone present,
with TLAST on tone ``N_TONES`` - 1. The flags and the tag of a symbol are those of its first beat. The flags
and tag of its other beats are ignored. A packet is ``N_LTF`` training symbols (flag [12] set), the first of them
with the first-symbol flag [13], followed by any number of data symbols (flag [12] clear). The packet's tag is
the tag of its first beat, and every ``m_y`` beat of the packet carries it.

A beat is accepted when ``s_fft_tvalid_i`` and ``s_fft_tready_o`` are high at a rising edge. Within a symbol,
``s_fft_tready_o`` is high in every cycle. At the first beat of a symbol (the first beat after reset or after a
TLAST beat) it is low while the symbol needs a slot and none is free, and for a beat with the first-symbol flag
and the training flag, while the context that the new packet would take is still held. A symbol needs a slot
when it is a training symbol of a packet being opened or still in training, or a data symbol of a good packet.
Symbols that are dropped from their first beat need no slot and never wait.

Outcome of each symbol, decided at its first beat and its last:

.. list-table::
   :header-rows: 1

   * - First beat
     - Packet state
     - Outcome
   * - first and training
     - any
     - The open packet, if any, ends. A new packet opens in the next context (contexts alternate, 0 after reset)
       and takes a configuration snapshot; this is training symbol 0.
   * - first, not training
     - any
     - The open packet, if any, ends. The new packet is bad (BAD_PACKET): this symbol and every symbol up to the
       next first-symbol flag are dropped. No context is taken.
   * - training, not first
     - in training, fewer than ``N_LTF`` training symbols
     - next training symbol
   * - training, not first
     - training complete (its set has been queued)
     - BAD_PACKET: the packet ends, this symbol and every symbol up to the next first-symbol flag are dropped.
       The set already queued is sent, and data symbols accepted before are delivered.
   * - not training
     - training complete
     - data symbol of the packet
   * - not training
     - in training
     - BAD_PACKET: the packet's training symbols are released, its context is freed, no set is sent, and this
       symbol and every symbol up to the next first-symbol flag are dropped.
   * - not first
     - no packet open
     - NO_PACKET: the symbol is dropped.
   * - not first
     - bad packet
     - the symbol is dropped (counted in DROPPED only).

A symbol is malformed when a beat's tone index is not the next one (TONE_ORDER), when TLAST comes on a tone
below ``N_TONES`` - 1, or when tone ``N_TONES`` - 1 arrives without TLAST (TLAST). The tone index of the first
beat must be 0. A symbol reports one fault, at its first faulty beat, so a wrong tone index reports TONE_ORDER
even when TLAST is misplaced too. Once malformed, a symbol is consumed up to its TLAST beat and dropped, whatever
the tone indices of the remaining beats. Tone order and TLAST are checked on every symbol, including symbols
dropped from their first beat. A malformed training symbol makes its packet bad, as a data symbol in training
does. A malformed data symbol is dropped alone, and the packet goes on. Every dropped symbol counts once in
DROPPED.

A packet that ends before its ``N_LTF``-th training symbol is complete, at a first-symbol beat or a CMD.CLOSE, is
discarded: its training slots and its context are freed, no set is sent, and no STATUS bit or counter records
it. A bad packet has already ended, so CMD.CLOSE has no effect on it, and its later symbols count in DROPPED
only.

When the training symbols of a packet are complete, the packet's set is queued for the channel pass. A data
symbol is queued for the pilot and data passes when its TLAST beat is accepted. A packet ends at the next
first-symbol beat, at a BAD_PACKET event after its training, or at a CMD.CLOSE write (below), whichever comes
first.

Channel sets
------------

The channel pass of a packet starts when its set has been queued and the previous packet's channel pass has ended.
A channel pass scans every tone of the band and then forms its packet's pilot constants, in about 50 + N_P cycles
after its last tone. It ends when these are formed and its set's TLAST beat, if the set has one, has been accepted.
It sends, for every data tone of the tone map in ascending tone order, ``N_ANT`` beats: column 0 to ``N_ANT`` - 1
of the tone's smoothed channel estimate H, with the tone index and column index in TUSER and the packet's noise
variance on every beat. TLAST is on the last beat of the last data tone. Only data tones are sent. A tone map
without data tones sends no beat, and the set counts as sent when the channel pass ends.

The TLAST beat of packet P + 1's set is not offered (``m_chan_tvalid_o`` stays low on it) before the last
``m_y`` beat of packet P has been accepted and P's context has been freed (below). The earlier beats of the set
are not held. ``m_chan_tdata_o``, ``m_chan_tuser_o`` and ``m_chan_tlast_o`` are stable while
``m_chan_tvalid_o`` is high and ``m_chan_tready_i`` is low, and ``m_chan_tvalid_o`` does not fall before the
beat is accepted. The channel pass gives one beat per cycle while ``m_chan_tready_i`` is high.

Data vectors
------------

Every data symbol queued produces one ``m_y`` beat for each data tone of the tone map, in ascending tone order,
TLAST on the last one, each carrying the tone index and the packet tag. Symbols leave in the order in which they
were queued.

No ``m_y`` beat of packet P is offered before the TLAST beat of P's set has been accepted on ``m_chan`` and
``commit_i`` has been high at a later rising edge, or, if it has not, until ``COMMIT_TIMEOUT`` rising edges have
passed after the TLAST edge. A commit at any edge from the one after the TLAST edge to the ``COMMIT_TIMEOUT``-th
releases P's vectors from the next cycle. With no commit in that window, P's vectors are released at the
``COMMIT_TIMEOUT``-th edge, STATUS.COMMIT_TIMEOUT is set and TIMEOUTS counts up. A ``commit_i`` pulse outside
that window is ignored. A set that sends no beat (no data tones) releases its packet when the channel pass ends. A data symbol of a
tone map without data tones sends no ``m_y`` beat and does not count in SYMBOLS, although its pilot pass runs.

A context is freed at most 7 cycles after the last of these: the packet has ended, its set has been released,
its channel pass has ended, every data symbol queued for it has left, and the previous packet's context has
been freed. A symbol with data tones leaves when its last ``m_y`` beat is accepted. A symbol without (a tone
map without data tones) leaves when its pilot pass ends. That pass starts once the symbol has been queued, its
packet's channel pass has ended and the previous symbol's pass has derotated its pilots, and takes about 125
cycles with 16 pilot tones. A packet without data symbols, or whose data symbols were all dropped, therefore
holds its context after its set has been released until its channel pass has scanned the tones above its last
data tone and formed its pilot constants. Between symbols of one packet ``m_y`` is idle for at most 16 cycles
when the next symbol is queued, its pilot pass is done and ``m_y_tready_i`` is high. The beats of ``m_y`` are
stable while ``m_y_tvalid_o`` is high and ``m_y_tready_i`` is low.

Latency
-------

From the acceptance of the last training beat of a packet to the first ``m_chan`` beat: at most 128 cycles,
when the channel pass is free and ``m_chan_tready_i`` is high. From the acceptance of the last beat of a data
symbol to its first ``m_y`` beat: at most 256 cycles, when its packet's vectors are released, the previous
symbols have left and ``m_y_tready_i`` is high.

Requests that meet
------------------

- A register write and a first-symbol beat at the same edge: the snapshot takes the old value. Snapshotted
  registers are CTRL, TAPS, NOISE_VAR, PILOT_SIGNS, PILOT_CFG and LOOP_GAIN. COMMIT_TIMEOUT is read at the
  TLAST edge of each set, so a write at that edge applies from the next set. IRQ_ENABLE is read at every edge.
- A TMAP_DATA write is refused (PSLVERR, nothing changes, TMAP_INDEX unchanged) while a packet is held: from the
  edge that accepts a first-symbol beat of a packet that takes a context, until every context is free, every
  slot is free and no symbol is in progress at the input. A write at the edge where the last of these ends is
  refused. A packet's hold ends when its context is freed (Data vectors), so software repeats a refused write
  until it is taken. For a packet whose data symbols send ``m_y`` beats, a write is taken from the 8th edge
  after the later of the packet's end and the acceptance of its last ``m_y`` beat, when no other packet is held
  and no symbol is in progress at the input.
- A CMD.CLOSE write while a symbol is in progress at the input ends the open packet after that symbol's TLAST
  beat (the symbol belongs to the packet). A write at the edge that accepts a symbol's first beat counts as made
  with that symbol in progress. Without a symbol in progress it ends the open packet at once.
  Without an open packet it has no effect.
- Two STATUS events in one cycle set both bits. A STATUS write of 1 and an event on the same bit at the same edge
  leave the bit set. Each counter counts every event, so two events of one counter at one edge add two.
- Slots are taken lowest free index first and freed in any order. A packet's training slots are freed when its
  channel pass has read its last tone, a data symbol's slot when its last tone has been read by the data pass,
  and a dropped symbol's slot within three cycles after its TLAST beat is accepted. A context that the ingress
  frees itself (a packet discarded or bad in training) is likewise free within three cycles.

Reset
-----

``rst_ni`` resets the whole estimator asynchronously. Its release is synchronized to ``clk_i`` through two
flip-flops, so the block leaves reset at the second rising edge after ``rst_ni`` rises. While the internal reset
is active ``s_fft_tready_o``, ``m_chan_tvalid_o``, ``m_y_tvalid_o``, ``pready_o`` and ``irq_o`` are low. Reset
clears every symbol, set and vector in flight (they never appear on the outputs), the slots, the contexts,
every register to its reset value (the tone map to all null), STATUS and the counters. The slot RAM contents
are not reset and are never read before they are written. From the first cycle after reset every port accepts
transfers as described above. An upstream that resumes in the middle of a symbol sees its beats consumed and
dropped as a malformed symbol (the first beat's tone is not 0) or as symbols with no packet open, until the
next first-symbol beat.

An APB transfer in progress when reset is asserted is abandoned.

Registers
---------

The APB4 completer has no wait states (``pready_o`` is high in every access phase outside reset). Addresses are
byte addresses of 32-bit registers. ``pstrb_i`` and ``pprot_i`` are ignored. Bits not listed read as zero and
are ignored on write. A write to an unmapped or read-only address, and a write of an illegal value, completes
with ``pslverr_o`` high and changes nothing. A read of an unmapped address returns zero with ``pslverr_o`` high.
An address that is not a multiple of four is unmapped. A register write takes effect at the edge that completes
its access phase.
A read returns the register's value in the cycle of its access phase.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x44484531
     - identification
   * - 0x004
     - VERSION
     - RO
     - 0x00000001
     - [31:16] major, [15:0] minor release number
   * - 0x008
     - BUILD
     - RO
     - build
     - [3:0] ``N_ANT``, [15:8] ``N_SLOTS``, [31:16] ``N_TONES``
   * - 0x00C
     - CTRL
     - RW
     - 0x1D
     - [0] SMOOTH (1: taps of TAPS, 0: no smoothing), [1] NOISE_REG (1: NOISE_VAR always), [2] SLOPE (slope
       tracking on), [3] PILOT_ROTATE (pilot pattern rotates per symbol), [4] POLARITY (pilot polarity sequence on)
   * - 0x010
     - CMD
     - WO
     - 0
     - [0] CLOSE: end the open packet (see Requests that meet); reads return zero without PSLVERR
   * - 0x014
     - TAPS
     - RW
     - 0x01020304
     - [7:0] c0, [15:8] c1, [23:16] c2, [31:24] c3, unsigned; all four zero is illegal
   * - 0x018
     - NOISE_VAR
     - RW
     - 0x0100
     - [15:0] noise variance used when CTRL.NOISE_REG is set or the tone map has no noise tone
   * - 0x01C
     - PILOT_SIGNS
     - RW
     - 0
     - [15:0] pilot pattern Psi, bit m set for Psi_m = -1
   * - 0x020
     - PILOT_CFG
     - RW
     - 0x00080004 (4x4)
     - [6:0] polarity offset z, 0 to 126 (127 is illegal); [23:16] stream signs w, bit s set for w_s = -1, bits
       from ``N_ANT`` up read zero; reset w is the first column of P (0x00 for 2, 0x08 for 4, 0x88 for 8 antennas)
   * - 0x024
     - LOOP_GAIN
     - RW
     - 0x0202
     - [4:0] phase rate shift, [12:8] slope rate shift, each 0 to 23 (larger is illegal)
   * - 0x028
     - COMMIT_TIMEOUT
     - RW
     - 256
     - [15:0] cycles to wait for ``commit_i`` after a set's TLAST; 0 is illegal. It must be at least the
       consumer's commit latency in edges after the TLAST edge. With the 8x8 detector, write at least 321
       before the first packet.
   * - 0x02C
     - TMAP_INDEX
     - RW
     - 0
     - [TONE_AW-1:0] tone of the next TMAP_DATA access; a written word of ``N_TONES`` or more is illegal
   * - 0x030
     - TMAP_DATA
     - RW
     - 0
     - tone map entry at TMAP_INDEX: [1:0] KIND (0 null, 1 data, 2 pilot, 3 illegal), [3:2] TRAIN (0 untrained,
       1 value +1, 2 value -1, 3 illegal), [4] NOISE. A write that is taken increments TMAP_INDEX, wrapping at
       ``N_TONES``. A read does not. A write is refused while a packet is held, or when it would make more than
       16 pilot tones.
   * - 0x034
     - TMAP_COUNT
     - RO
     - 0
     - [10:0] data tones, [20:16] pilot tones in the tone map
   * - 0x038
     - STATUS
     - W1C
     - 0
     - sticky events: [0] TONE_ORDER, [1] TLAST, [2] BAD_PACKET, [3] NO_PACKET, [4] NO_TRAINED, [5] SATURATION,
       [6] NO_PILOT, [7] COMMIT_TIMEOUT, [8] SET_SENT
   * - 0x03C
     - IRQ_ENABLE
     - RW
     - 0
     - [8:0] one enable per STATUS bit
   * - 0x040
     - SETS
     - RO
     - 0
     - sets whose TLAST beat was accepted (empty sets included)
   * - 0x044
     - SYMBOLS
     - RO
     - 0
     - data symbols whose last ``m_y`` beat was accepted
   * - 0x048
     - DROPPED
     - RO
     - 0
     - symbols dropped
   * - 0x04C
     - BAD_PACKETS
     - RO
     - 0
     - BAD_PACKET events
   * - 0x050
     - TIMEOUTS
     - RO
     - 0
     - commit time-outs
   * - 0x054
     - NO_TRAINED
     - RO
     - 0
     - data tones sent with H = 0 because no trained tone was in their window
   * - 0x058
     - SATURATION
     - RO
     - 0
     - saturated values: a data or pilot tone with any saturated component of H, a saturated noise variance, an
       ``m_y`` beat with any saturated component
   * - 0x05C
     - NO_PILOT
     - RO
     - 0
     - data symbols corrected by the prediction alone
   * - 0x060
     - LAST_NOISE
     - RO
     - 0
     - [15:0] noise variance of the last set whose channel pass started
   * - 0x064
     - LAST_PHASE
     - RO
     - 0
     - [23:0] phase of the last data symbol through the pilot pass, turns times 2^24
   * - 0x068
     - LAST_SLOPE
     - RO
     - 0
     - [23:0] slope of that symbol, turns per tone times 2^24

Counters are 32 bits, wrap, and are cleared only by reset. STATUS events: TONE_ORDER and TLAST at the accepted
beat that shows the fault (for a missing TLAST, tone ``N_TONES`` - 1), BAD_PACKET and NO_PACKET at the first beat
that shows them, NO_TRAINED and SATURATION when the value is computed, NO_PILOT at the symbol's pilot pass,
COMMIT_TIMEOUT at the time-out edge, SET_SENT at the TLAST edge of a set (or the end of an empty set's pass).
The exact edge of an internal event is not specified beyond this, so a verifier compares STATUS and the counters
after traffic has drained.

The tone map is all null after reset. Software writes it with TMAP_INDEX once and then TMAP_DATA for each tone.
