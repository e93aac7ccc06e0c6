Interface specification
=======================

Dunhuang-MIMO is seen through three AXI4-Stream ports, an APB4 register port, one level interrupt and one
commit strobe, all on the single clock ``clk_i``. Channel sets arrive on ``s_chan_*``, received tone vectors
on ``s_y_*``, and one beat of LLRs per vector leaves on ``m_llr_*``. This document gives everything that can be
observed at these ports. The arithmetic behind the LLR values is in the algorithm and fixed-point
specification (``doc/algorithm.rst``).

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
     - receive antennas and spatial streams
   * - ``K_MAX``
     - 12
     - 4 to 16
     - largest survivor list
   * - ``N_CAND``
     - 16
     - 9 to 16
     - most children per survivor (the cluster cap)
   * - ``N_TONES``
     - 1024
     - 1024, 64
     - tones per bank
   * - ``VEC_II``
     - 8 (16 for ``N_ANT`` = 8)
     - derived
     - cycles between vector acceptances
   * - ``CHAN_II``
     - 16 (128 for ``N_ANT`` = 8)
     - derived
     - cycles between tones of a channel set

The parameters are set per build with the macros ``DH_N_ANT``, ``DH_K_MAX``, ``DH_N_CAND`` and
``DH_N_TONES`` (file lists in ``rtl/``).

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
   * - ``s_y_tvalid_i``, ``s_y_tready_o``
     - in, out
     - 1
     - vector handshake
   * - ``s_y_tdata_i``
     - in
     - 32 x ``N_ANT``
     - received vector y, antenna r in bits [32r+31:32r], I in the low half, Q in the high half
   * - ``s_y_tuser_i``
     - in
     - 28
     - [11:0] tone index, [27:12] packet tag
   * - ``s_y_tlast_i``
     - in
     - 1
     - copied to the vector's output beat
   * - ``s_chan_tvalid_i``, ``s_chan_tready_o``
     - in, out
     - 1
     - channel beat handshake
   * - ``s_chan_tdata_i``
     - in
     - 32 x ``N_ANT``
     - one column of H, row r in bits [32r+31:32r], I low, Q high
   * - ``s_chan_tuser_i``
     - in
     - 31
     - [11:0] tone index, [14:12] column index, [30:15] noise variance
   * - ``s_chan_tlast_i``
     - in
     - 1
     - ends the channel set
   * - ``m_llr_tvalid_o``, ``m_llr_tready_i``
     - out, in
     - 1
     - output handshake
   * - ``m_llr_tdata_o``
     - out
     - 64 x ``N_ANT``
     - LLR byte lane 8s+b holds bit b of stream s
   * - ``m_llr_tkeep_o``
     - out
     - 8 x ``N_ANT``
     - byte lanes that carry an LLR
   * - ``m_llr_tuser_o``
     - out
     - 31
     - [11:0] tone, [27:12] tag, [28] bank, [30:29] error code
   * - ``m_llr_tlast_o``
     - out
     - 1
     - ``s_y_tlast_i`` of the vector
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
   * - ``chan_commit_o``
     - out
     - 1
     - high for one cycle, the first cycle in which a new channel set is active

Number formats at the ports
---------------------------

Samples of y and H are signed 16-bit integers with the LSB worth 2^-12 (range -8 to 8). The noise variance
is the complex noise power E\|n\|^2 per receive antenna in the same units as \|y\|^2, an unsigned 16-bit
integer with the LSB worth 2^-14 (range 0 to 4). Symbols have unit average energy.

Each LLR is a 6-bit two's complement value sign-extended to its byte, with the LSB worth 0.5 (natural log
units). A positive LLR means that bit 0 is the more likely value, LLR = ln(P(b = 0) / P(b = 1)) in the
max-log approximation. For example, if the best path has bit 1 and the nearest path with bit 0 is 6.0 above
it after scaling, the lane carries -12 (8'hF4).

Stream s (in the stream order of the input, not the detection order) with 2m bits per symbol fills lanes 0
to 2m-1 of its eight: lanes 0 to m-1 are the I bits b0 to b(m-1), lanes m to 2m-1 the Q bits. The labels
follow IEEE 802.11 (Std 802.11-2020, Section 17.3.5.8): on each axis, level index k (0 is the most negative
level) carries the Gray label k XOR (k >> 1), whose most significant bit is the axis's first bit. TKEEP
marks exactly the used lanes. Unused lanes carry zero.

Vector path
-----------

A vector is accepted on ``s_y_*`` when ``s_y_tvalid_i`` and ``s_y_tready_o`` are both high at a rising edge. The
block raises ``s_y_tready_o`` only when an output buffer entry is free for the vector, at least ``VEC_II``
cycles have passed since the previous acceptance, and reset is not active. With ``m_llr_tready_i`` held high
and ``s_y_tvalid_i`` held high, exactly one vector is accepted every ``VEC_II`` cycles, indefinitely, whatever
happens on ``s_chan_*``.

Every accepted vector produces exactly one ``m_llr_*`` beat, and beats leave in acceptance order. The latency
from the acceptance edge to the first edge with ``m_llr_tvalid_o`` high for that vector is at most 160 cycles
(320 for ``N_ANT`` = 8) when ``m_llr_tready_i`` is high. When ``m_llr_tready_i`` is low the output buffer (32
entries) fills and ``s_y_tready_o`` falls, so nothing is dropped. ``m_llr_tdata_o``, ``m_llr_tkeep_o``,
``m_llr_tuser_o`` and ``m_llr_tlast_o`` are stable while ``m_llr_tvalid_o`` is high and ``m_llr_tready_i`` is low.

Each vector takes a snapshot of the configuration registers (modulation, K, thresholds, clip) when it is
accepted. A register write takes effect at the clock edge that completes its access phase. A vector
accepted at that same edge uses the old value, and a vector accepted at any later edge uses the new one.

Channel sets and banks
----------------------

A channel set is a sequence of tones on ``s_chan_*``. A tone is ``N_ANT`` beats, one column of H per beat, in
column order 0 to ``N_ANT``-1, each carrying the tone index and its column index in TUSER. The noise
variance of a tone is taken from its column-0 beat, and the values on the other beats are ignored. TLAST on
any beat ends the set. Tones may come in any order and may repeat, in which case the last one written wins.

The channel store has two banks. One is active and serves the vectors, and a new set loads into the other.
The ordering point is the commit of a set, signalled by ``chan_commit_o``:

1. The first beat accepted after a set has ended (or after reset) starts a new set. It loads into the bank
   that is not active, and all written bits of that bank are cleared in that cycle.
2. Vectors keep reading the active bank while the new set loads. After the TLAST beat is accepted, the last
   record of the set is written within 160 cycles (320 for ``N_ANT`` = 8). In the cycle after that write (or, when the set's last
   tones were dropped, in the cycle after the preprocessor holds no tone of the set) the loading bank
   becomes active, ``chan_commit_o`` is high for that one cycle, STATUS.SET_COMMIT is set and SETS counts
   up.
3. A vector accepted in a cycle where ``chan_commit_o`` is high, or later, uses the new set. A vector
   accepted before that cycle uses the previous set. Every output beat carries the bank it used in
   ``m_llr_tuser_o[28]``, which is the active bank at acceptance (bank 1 after reset, so the first set
   loads into bank 0).
4. ``s_chan_tready_o`` is low from the cycle after the TLAST beat through the commit cycle, and after the
   commit for as long as any accepted vector tagged with the bank that the next set would overwrite has not
   yet read the store (at most 8 cycles).
5. ``s_chan_tready_o`` paces the input to one tone every ``CHAN_II`` cycles. The next column-0 beat is
   accepted no earlier than ``CHAN_II`` cycles after the previous column-0 beat, that of a dropped tone
   included, and no earlier than ``CHAN_II`` - ``N_ANT`` + 1 cycles after the last beat of the latest written
   tone. From the later of the two, ``s_chan_tready_o`` is high for a column-0 beat unless rule 4 holds it
   low. Beats of the other columns are not paced, so beats within a tone may come on consecutive cycles.

A vector issued during a set load therefore never waits for the set. The s_y input is never held low
because of a channel set.

Channel beat errors
-------------------

Channel assembly checks every beat. A dropped tone is never written, increments TONES_DROPPED, and leaves
the rest of the set unchanged. The set commits as normal.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Status bit
   * - a beat with column index not 0 while no tone is being assembled (after reset, or after a drop)
     - beat discarded
     - CHAN_ALIGN
   * - a beat whose column index is not the previous plus one, or whose tone index differs from the tone's
       column-0 beat
     - tone dropped; the beat is then treated as if no tone were being assembled (a column-0 beat starts a
       new tone)
     - CHAN_ORDER
   * - a complete tone with tone index ``N_TONES`` or more
     - tone dropped
     - CHAN_TONE
   * - TLAST on a beat that does not complete a tone, including a beat discarded while waiting for
       column 0
     - tone (if any) dropped, and the set ends
     - CHAN_TLAST (and CHAN_ALIGN for a discarded beat)

Vector errors
-------------

A vector that cannot be detected is still carried through and produces its output beat in order, with all
LLR bytes zero, TKEEP by modulation as usual, and an error code in ``m_llr_tuser[30:29]``. It never reads
unwritten SRAM contents. The first matching case applies.

.. list-table::
   :header-rows: 1

   * - Code
     - Case
     - Status bit
   * - 1
     - no channel set has committed since reset
     - VEC_NO_SET
   * - 2
     - tone index ``N_TONES`` or more
     - VEC_TONE
   * - 3
     - the tone was not written in the vector's bank (a partial set)
     - VEC_UNWRITTEN

Every error vector also counts in VEC_ERR.

Reset
-----

``rst_ni`` resets the whole block asynchronously. Its release is synchronized to ``clk_i`` through two
flip-flops, so the block leaves reset on the second rising edge after ``rst_ni`` rises. While the internal
reset is active ``s_y_tready_o``, ``s_chan_tready_o``, ``pready_o``, ``m_llr_tvalid_o``, ``irq_o`` and
``chan_commit_o`` are low. Reset clears the output buffer and every vector in flight (they are lost and
never appear at ``m_llr_*``), the bank state (no set is active, so vectors are flagged with code 1 until a set
commits), any set being loaded, all registers to their reset values, and the counters. The SRAM contents
are not reset and are never read before they are written. From the first cycle after reset the ports accept
transfers as described above.

An APB transfer in progress when reset is asserted is abandoned. A channel set in progress is abandoned,
and because the upstream may resume in the middle of a tone, the block discards beats until it sees a
column-0 beat (CHAN_ALIGN).

Registers
---------

The APB4 completer has no wait states (``pready_o`` is high in every access phase outside reset). Addresses
are byte addresses of 32-bit registers. ``pstrb_i`` and ``pprot_i`` are ignored, so every write writes the
whole register, and bits outside a register's fields are ignored. Addresses are decoded in full, so an
unaligned address is unmapped. A write to an unmapped or read-only address, and a write of an illegal value,
completes with ``pslverr_o`` high and changes nothing. A read of an unmapped address returns zero with
``pslverr_o`` high. A read returns the register's value in the cycle of its access phase.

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
     - 0x44484D31
     - identification
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major and [15:0] minor release number, 1.0 for this release
   * - 0x008
     - BUILD
     - RO
     - build
     - [7:0] N_ANT, [15:8] K_MAX, [23:16] N_CAND, [31:24] log2(N_TONES)
   * - 0x010
     - MODULATION
     - RW
     - 0
     - [4s+3:4s] modulation of stream s: 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM, other codes illegal.
       A nonzero field for a stream at or above N_ANT is illegal.
   * - 0x014
     - K
     - RW
     - K_MAX
     - [4:0] survivors per layer, legal 1 to K_MAX
   * - 0x018
     - GAIN_LOW
     - RW
     - 3277
     - [15:0] T1, unsigned, LSB 2^-12 (3277 is 0.8)
   * - 0x01C
     - GAIN_HIGH
     - RW
     - 4915
     - [15:0] T2, unsigned, LSB 2^-12 (4915 is 1.2)
   * - 0x020
     - EDGE
     - RW
     - 1872
     - [15:0] edge-ratio threshold T_B, unsigned, LSB 2^-16 (1872 is about 1/35)
   * - 0x024
     - CLIP
     - RW
     - 31
     - [4:0] LLR magnitude where no counter-hypothesis survives, legal 1 to 31
   * - 0x030
     - STATUS
     - W1C
     - 0
     - sticky event bits, below
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
     - [7:0] one enable per STATUS bit
   * - 0x038
     - BANK_STATE
     - RO
     - 0x1
     - [0] active bank, [1] a set is active, [2] a set is loading, [3] a commit is pending. [2] is set one
       edge after the edge that accepts a set's first beat, unless that beat has TLAST. [2] is cleared and
       [3] set one edge after the edge that accepts its TLAST beat. [0] and [1] take their new values and [3]
       is cleared at the edge that begins the ``chan_commit_o`` cycle.
   * - 0x040
     - VEC_IN
     - RO
     - 0
     - vectors accepted
   * - 0x044
     - VEC_OUT
     - RO
     - 0
     - output beats sent
   * - 0x048
     - VEC_ERR
     - RO
     - 0
     - vectors with a nonzero error code
   * - 0x04C
     - SETS
     - RO
     - 0
     - channel sets committed
   * - 0x050
     - TONES_DROPPED
     - RO
     - 0
     - channel tones dropped

Unused bits read as zero. Counters are 32 bits and wrap.

STATUS bits are set by events and cleared by writing one. When an event and a write of one to the same bit
meet in one cycle, the bit stays set. An event sets its bit at the edge that registers it: SET_COMMIT at the
edge that ends the ``chan_commit_o`` cycle, a channel bit one edge after the edge that accepts the beat that
causes it, and a vector error's bit three edges after the vector's acceptance. A write of one that completes
between the cause and that edge clears only what was set before, and the event then sets the bit.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - VEC_NO_SET
     - a vector gets error code 1
   * - 1
     - VEC_TONE
     - a vector gets error code 2
   * - 2
     - VEC_UNWRITTEN
     - a vector gets error code 3
   * - 3
     - CHAN_ALIGN
     - a channel beat is discarded while waiting for column 0
   * - 4
     - CHAN_ORDER
     - a tone is dropped for column order or a tone index change
   * - 5
     - CHAN_TONE
     - a tone is dropped for its tone index
   * - 6
     - CHAN_TLAST
     - TLAST arrives before the last column
   * - 7
     - SET_COMMIT
     - a channel set commits

``irq_o`` is registered and rises in the cycle after a STATUS bit with its enable set becomes one.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - a register write and a vector acceptance at the same edge
     - the vector uses the old value
   * - a vector accepted in the ``chan_commit_o`` cycle
     - the vector uses the new set
   * - a STATUS event and a write of one to the same bit at the same edge
     - the bit stays set
   * - a set's TLAST and a vector at the same edge
     - the vector uses the previous set (the commit comes later)
   * - a channel beat while a commit is pending, or while the target bank still has readers
     - held off by ``s_chan_tready_o`` low
   * - ``m_llr_tready_i`` low for a long time
     - the output buffer fills and ``s_y_tready_o`` falls; channel sets still load and commit
