=====================================
Arnhem-TSN Known Issues
=====================================

1 Failing tests
===============

A test listed here fails today. CI records it as a known issue rather than a
failure, and it stays in the suite until it passes. The failing tests are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top-default-drop_storm``
     - The buffer manager's 32-entry FIFO of dropped frames overflows when
       every port drops a 1,518-byte frame at once. The release engine frees
       cells fast enough, but each chain holds one of its eight slots for the
       link RAM round trip of every cell, so long chains block the small
       dropped frames behind them (DR-5 at the top level).
   * - ``top-default-reset_port``
     - After a port reset every frame reaches the pins (TX_FRAMES 76), but
       the scoreboard matches only 53 of them in queue order. Whether the
       scoreboard or the design loses the order after the forgiven losses is
       not yet isolated.
   * - ``top-default-residence_busy``
     - An express frame waits behind a 9,216-byte frame for about 7.3 us,
       against the limit of 120 core cycles plus 143 byte times, because
       frame preemption is not built.
   * - ``top-large-port_scaling``
     - Twelve ports send their learning frames at full rate, and learning
       takes one request in about six cycles, so some stations are not
       learned and their frames are flooded where the model expects unicast.
       The specification does not yet state the learning rate.

2 Features not yet built
========================

The following features of the requirements are not built in this release.

* The MAC merge sublayer (frame preemption, verification handshake,
  fragmentation and reassembly). The preemptable receive channel carries
  nothing, and frames of preemptable classes are sent whole on the
  preemptable transmit channel.
* Stream identification, stream filters, stream gates, meters and per-stream
  counters.
* FRER: sequence generation, recovery and latent-error detection. The editor
  can insert and remove R-tags, but nothing requests it yet, because the queue
  manager always sets ``RTAG_KEEP``. The refund input of admission is not
  built.
* The 802.1Qbv gate control lists, the list swap at the configuration change
  time, the precomputed open time of the fit test, guard-band timing and the
  hold and release signals. The scheduler uses the administrative gate states
  with an unlimited open time.
* Shadowed stream and schedule tables, and per-stream statistics.
* Maximum-SDU discards are counted per port only, because the scheduler's
  discard pulse carries no class.
* SymbiYosys proofs of cell conservation, FRER elimination, gate compliance
  and fragment order. Only the clock-crossing FIFO has a proof
  (``dv/unit/async_fifo/formal``), and it is not run in CI.
* Coverage measurement, synthesis of the full design, and layout.

3 Targets not yet met or not yet measured
=========================================

The targets that are missed or not yet measured are listed below.

* The residence time of an express frame behind a maximum-size frame cannot
  meet 120 core cycles plus 143 byte times without preemption, because the
  express frame waits for the whole preemptable frame.
* The gate transition target (within one core cycle of its scheduled time)
  is not measured, because the gate control list is not built.
* The isolation target (one port flooding, one stream at ten times its
  meter) is not measured, because policing is not built.
* ``unit-mac`` takes about 45 s of CPU time on an idle machine, so it does
  not meet the 40 s budget of a unit test under load.
* Synthesis of the buffer manager at the slow corner misses the 450 MHz
  core clock by 608 ps in the admission counters (free shared space, shift,
  compare and counter update in one cycle) and by 144 ps on the copy-count
  path from the completion record (``make synth``, Arnhem-TSN Synthesis).
  One attempt at pipelining admission made it worse and was not kept. The
  reader's pick and its transmit room input, and the forwarding unit's ready
  path, have been registered since the first run. The other units meet the
  clock.
* The flow will refuse arrays over 4,096 bits outside the RAM wrappers: the
  storage of the port MACs' clock-crossing FIFOs, the editor's carry
  registers, and the management RAMs built with ``arn_ram_1r1w``, for which
  no ASAP7 macro exists.

4 Weaknesses
============

The following weaknesses were found by tests, models or reasoning and are
not fixed.

4.1 Clock crossing and time base
--------------------------------

* The joint reset of ``arn_async_fifo`` needs every reset held for at least
  four edges of both clocks. The proof finds pointer disagreement with
  one-edge resets.
* The write side of ``arn_async_fifo`` can accept words for a few write
  clock edges after the read side's reset falls. The words are discarded.
* The residual timestamp error of about 1.1 ns is worked out on paper, not
  measured. Receive and transmit stamps are quantised to the XGMII word, so a
  lane-4 start differs from a lane-0 start by 3.2 ns.

4.2 Port MAC
------------

* The transmit check for a whole frame in the FIFO crosses its frame count
  with three synchronizer stages against the FIFO pointer's two, and relies
  on the FIFO's internals. An assertion guards it.
* A receive gap under 5 bytes across a change of start lane loses the
  earlier frame's terminate, so that frame ends as a coding error. Such gaps
  are below the receive minimum of IEEE 802.3.
* Frames with a bad preamble or SFD are ignored without being counted, and a
  transmit underrun has an assertion but no counter.
* At a port reset the receive FIFO drops ``mac_fwd_valid`` without a
  transfer before the abort word follows. The checker allows this.

4.3 Forwarding
--------------

* Learning takes at most about one request in six cycles through an
  eight-entry FIFO, so a burst of new stations at full frame rate loses
  requests. They are counted, and the station is learned from its next frame.
* Under sustained table work the start-word hold of the arbiter lowers the
  frame rate. The figure is not measured.
* The frame length saturates at 16,383 bytes, which is not tested.
* Lookups racing a management write to the same key are not checked record
  by record, and the aging test checks removal within a wider window than the
  specification states.

4.4 Buffer manager
------------------

* The 32-entry FIFO of dropped frames waiting for release has no
  backpressure. It is safe while completion records follow their frames'
  writes, which forwarding guarantees, and an assertion checks it.
* Writes are guaranteed a cell only while every channel stays within its
  in-flight allowance, which admission does not check for a channel that
  starts its next frame before its previous record arrives.
* The CPU channel's read share can be delayed further while writes keep
  hitting the bank of its next cell.
* Shared admission is checked against the frame's cells times every
  destination, which refuses shared copies slightly early when the pool is
  nearly full. A reservation lowered under traffic keeps its earlier charges.

4.5 Queue manager and scheduler
-------------------------------

* Changing the priority class mask while frames wait in the frame FIFOs can
  reorder copies of a class that moves to the other FIFO.
* A frame delivered to a full frame FIFO, which admission prevents, would be
  lost with its cells. Only a flag and an assertion catch it.
* The DWRR pointer moves one class a cycle, so quanta far below the maximum
  SDU cost selection time. Small quanta are not tested.
* The selection lead of 192 bytes leaves about 5 cycles of margin at twelve
  ports, which is not measured.
* The credit-based shaper has no hiCredit or loCredit limit, and its charge
  uses the fixed 24-byte overhead rather than the WIRE_OVERHEAD register.
* ``RTAG_STRIP`` on a frame without an R-tag is counted as done, so such a
  frame is charged 6 bytes less than it sends. The editor asserts against it.

4.6 Management and editor
-------------------------

* Mutant M20 is waived, because eqy did not finish on the whole queue
  manager. The four other surviving mutants are proved equivalent.
* An oversize CPU frame is cut and passed to forwarding marked oversize
  rather than dropped inside the adapter, so forwarding also counts it.
* A statistics window read waits for a cycle without events on the banks fed
  by forwarding and the editor. Events every cycle for 256 cycles would time
  the read out with SLVERR.
* The reset values of the build configuration registers in the C header are
  those of the default build.

4.7 Protocol model findings for logic not yet built
---------------------------------------------------

Each case below becomes a test of the RTL when that RTL exists (Arnhem-TSN
Protocol Models, section 5).

* FRER-A to FRER-D: the planned completion order loses or duplicates a
  sequence number, or its history forgets one, when two frames of a stream
  complete in consecutive cycles.
* FRER-E: without the refund forward, a duplicate's provisional charge
  refuses the next frame's copy in the cycle of the refund.
* MM-A and MM-B: four lost continuation fragments, or a port reset while a
  frame is suspended, splice fragments that only the whole-frame CRC catches.
* MM-C: a receive timeout on an idle line discards a frame that was only
  suspended.
* MM-D: a lost final fragment keeps the reassembly open until the next
  SMD-S, holding the preemptable channel's in-flight allowance.
