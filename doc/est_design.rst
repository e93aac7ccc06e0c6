Channel estimator design
========================

The estimator is a chain of three passes over symbols held in single-port slot RAMs. The ingress writes each
symbol into a free slot. The channel pass reads a packet's training slots together, tone by tone, and sends the
set. Each data symbol then gets a pilot pass, which reads its pilot tones and runs the phase tracking loop, and a
data pass, which reads its data tones and rotates them out. A slot has one owner at a time (the ingress while it
writes, then the pass that reads it), so the RAMs need no arbitration beyond the owner's port. This document
gives the units and the signals between them, which ``rtl/dh_est_top.sv`` wires and ``rtl/dh_est_pkg.sv``
types.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Registers
     - ``dh_est_regs``
     - APB4, configuration, the TMAP_INDEX/TMAP_DATA window and pilot count, STATUS, counters, ``irq_o``
   * - Ingress
     - ``dh_est_ingress``
     - symbol and packet rules, slot and context allocation, slot writes, noise sums, configuration
       snapshots, the training and data queues, its tone map copy (KIND and NOISE)
   * - Symbol slots
     - ``dh_est_slots``
     - ``N_SLOTS`` single-port RAMs of ``N_TONES`` words behind ``dh_ram_sp``, the free bitmap, three read
       ports
   * - Channel pass
     - ``dh_est_channel``
     - LS, smoothing, normalization, noise variance, pilot references and constants, ``m_chan``, the second
       ordering rule, its tone map copy (TRAIN and KIND)
   * - Pilot pass
     - ``dh_est_phase``
     - pilot tables and loop state per context, phase and slope per data symbol
   * - Data pass
     - ``dh_est_rotate``
     - the first ordering rule with the commit wait, rotation, ``m_y``, slot and context release
   * - CORDIC
     - ``dh_est_cordic``
     - pipelined rotation and vectoring, one operation per cycle, ``CORDIC_LAT`` cycles, used by the pilot and
       data passes

Slot layout
-----------

A training symbol is written at address k for tone k, every tone. A data symbol is written compactly: its j-th
data tone (ascending) at address j, its pilot m at address ``N_TONES`` - 1 - m, and null tones not at all. Every
word carries its tone index beside the samples, so the data pass reads addresses 0 to N_D - 1 in one run and the
pilot pass reads ``N_TONES`` - 1 - m, with no search of the tone map.

Signals between units
---------------------

Slot allocation
  ``free_valid_o`` and ``free_index_o`` show the lowest free slot. The ingress raises ``slot_alloc_o`` in the
  cycle of a symbol's first beat when it takes that slot, which leaves the free set at that edge. A unit frees
  slots by a one-cycle mask (``slot_release_o``); they are free from the next cycle. Freeing a slot that is not
  taken is an assertion failure.

Slot access
  A write is one cycle of ``wr_en``, index, address and word. A read request is one cycle of ``rd_en``, index
  (or ``N_LTF`` indices for the channel pass) and address, and its word is on ``rd_data`` exactly
  ``SLOT_RD_LAT`` cycles later. Only the slot's owner addresses it, and two ports never address one slot in the
  same cycle (assertion).

Queues
  ``train_*``, ``data_*`` and ``rot_*`` are valid/ready pairs with stable payloads, held in the producing unit.
  The training queue holds at most ``N_CTX`` groups and the data queue ``N_SLOTS`` + ``N_CTX`` entries, so
  neither fills before the slots do. A data queue entry with ``last`` set marks the end of its packet and carries
  only ``ctx``. The data queue's head is a register, so ``data_valid_o`` and ``data_desc_o`` come from flops and
  the pilot pass has the cycle for its ready.

Contexts
  ``ctx_take_o`` pulses with ``ctx_take_id_o`` at the edge that accepts a first-symbol beat that opens a packet.
  The pilot pass clears that context's tables and loop, the data pass its set state, and the ingress stores the
  snapshot ``ctx_cfg_o[ctx]``. A packet whose training completed ends with a marker in the data queue. The pilot
  pass lets the marker through only once the context's packet constants have arrived, and the data pass pulses
  ``ctx_release_o`` when it has processed the marker after the packet's last ``m_y`` beat and the release of its
  set. A context is therefore held until its channel pass has ended, so no result of that pass reaches a context
  taken since. The ingress frees by itself a context whose packet was discarded or went bad before its set was
  queued, which has no channel pass. ``ctx_busy_o`` and ``ctx_oldest_o`` (the older of two busy contexts) let
  the channel pass hold a TLAST beat while the other context holds an older packet.

Channel pass results
  During its scan the channel pass writes each pilot's tone and g_m (``pilot_wr_o``). After the scan it forms
  kbar, Q and invQ in about 50 + N_P cycles (fewer when Q = 0) and pulses ``packet_o.valid`` with N_P, kbar, invQ
  and b, after which the pilot pass may process that context's symbols and its end marker. ``gref[r][0]`` is the
  real part of g_m[r] and ``gref[r][1]`` its imaginary part. With Q = 0 the packet carries invQ = 0 and b = 0, and
  with N_P = 0 also kbar = 0. ``set_sent_o`` pulses at the edge that accepts the set's TLAST beat, which may come
  before or after ``packet_o.valid``, or, with ``set_empty_o``, in the cycle after ``packet_o.valid`` for a set
  with no data tone. The pass ends when both its constants and its set's TLAST beat are out. Every result carries
  the context of its pass, which stays held from the queueing of the training group to the end of the pass.

Tone map
  ``tmap_wr`` offers every legal TMAP_DATA write (``we``, index and entry) to the copies, and each copy takes it
  unless ``tmap_busy`` is high, in which case the registers refuse it. The ingress forms ``tmap_busy`` (the hold
  of the interface specification) and gates its own copy with it, and the channel pass gates its copy with it
  too. The hold starts with a context take at the same edge, so it comes late in the cycle from the FFT
  handshake, and each unit applies it at its last gate. The index is always the TMAP_INDEX register, and each
  copy shows its entry at that index (``tmap_kind_o``, ``tmap_noise_o``, ``tmap_train_o``) for read-back and the
  pilot count, one cycle after the index or the entry changes. The APB setup phase covers that cycle.
  ``close_o`` pulses one cycle after the edge of the CMD.CLOSE write.

Events
  One pulse per event and cycle from each unit, gathered by the registers into STATUS and the counters.
