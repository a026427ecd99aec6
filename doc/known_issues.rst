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
   * - ``top-large-port_scaling``
     - No frame of the learning burst is lost and the 69-byte phase passes.
       In the 1,518-byte phase, ports 0 and 7 to 11 carry 89.2 to 91.5% of
       the line against a floor of 92.4% (99% of the 93.3% offered). The
       loss is on the egress side, and its cause is not located (suspects
       are ``FRAME_PORT_LIMIT`` at twelve ports, ties to the lower channel
       in the reader's ranking, and the scheduler's selection lead).
   * - ``top-large-port_overload``
     - Every missing copy is a counted receive loss, and nothing is refused
       at admission, so the shortfall is on the write side. Ports below 98%
       of the per-size limit of the Buffer Manager document (section 5.1)
       are ports 6, 10 and 11 with 69 bytes (85.7 to 86.7% against 87.2%)
       and ports 0 and 3 to 11 with 1,518 bytes (86.6 to 93.3% against
       94.2%). A turn-pointer ingress arbiter gave equal grants but lost
       more frames at 1,518 bytes and was not kept.

2 Features not yet built
========================

The following features of the requirements are not built in this release.

* The SymbiYosys proof of cell conservation. ``make formal`` runs the
  proofs of the clock-crossing FIFO, the FRER decision (k-induction at depth
  6), the receive fragment order (bounded to 12 cycles, its k-induction task
  is skipped because it does not finish in 10 minutes) and gate compliance
  (Egress Scheduler, section 10.1). ``formal`` is not in CI, because the
  FIFO's PDR proof alone takes about 15 CPU minutes.
* The gate compliance proof passes only its ``bmc`` task, bounded at 42
  cycles from reset, which covers about 20 cycles of line traffic and never
  a whole frame. Its ``bmc_frames`` task (frames of 60 to 128 bytes, depth
  85) fails the byte property in step 53: a preemptable frame granted in
  step 17 starts in step 31 and is still on the line when its gate closes.
  The cause is not found. Suspects are the harness, whose ``MIN_LATENCY``
  and ``LATENCY_SPREAD`` of 16 and 8 ns are below the latency of its own
  path model and whose hold lag may fall by any amount, and the fit of
  section 6.1. The proof replaces the gate engine by a model of its
  contract, so the engine, its list RAMs, commit, search,
  resynchronisation, time steps and flush are not proved, every other class
  is always open and every class is strict. The harness keeps the latency
  values of the earlier register reset. No k-induction was tried. The hold
  cover is reached only with ``HOLD_ADVANCE`` at 20 ns and ``BYTE_TIME`` at
  1/16 ns, written in that cover task alone.
* Coverage measurement and layout. The last full synthesis run (``make
  synth``) came before the latest changes to eight units, which were run
  again on their own, and the small build was not run again after the
  changes to the port MAC and the scheduler (Arnhem-TSN Synthesis and
  Timing, section 3).

3 Targets not yet met or not yet measured
=========================================

The targets and figures that are missed or not yet measured are listed
below.

* The twelve-port learning rate is checked by ``port_scaling`` only as a
  lower bound (at least 0.192 learns a cycle against 0.103, with 1,814
  learn requests lost to a full learn FIFO, ``make
  top-large.port_scaling``). The bound of 0.206 learns a cycle in a
  backlog is derived, not measured.
* ``isolation`` and ``isolation_preempt`` check every reserved frame
  against its bound from the Egress Scheduler document (section 11): two
  credit-based classes with the closed-gate term of section 11.3, a
  scheduled class with its own gate window and a strict class 7 (section
  11.2). The worst slacks are 1,212.0 ns for class 7 and 1,269.9 ns for class
  4 (``make top-default.isolation``). The class 7 stream sends 15 frames and
  only with the gate list stopped, because section 11.3 gives no bound for a
  credit-based class below a strict class. R0 is the 64-byte residence
  limit, and the flood is refused within a phase only with
  ``THRESHOLD_SHIFT`` at -6.
* The macro counts of the RAM wrappers (71 macros for the statistics banks
  in the default build, 216 in the twelve-port build) are computed from the
  wrapper's macro table, not from a layout run.
* The gate transition target is met at the scheduler's gate state (worst
  2.111 ns against one core cycle, ``make unit-sched``, ``make
  top-default.gate_timing`` and ``make top-default.gate_short_entries``). At
  the pins the first and last byte of every frame are checked against the
  schedule with a time line taken from a time base capture, which is checked
  against its read only to within that read's latency of a few cycles.
* The close side of every gate uses ``MIN_LATENCY`` plus
  ``LATENCY_SPREAD`` (251 ns at reset), derived for every port channel
  starting a frame at once (Egress Scheduler, section 6.2), so a window
  loses 228 ns. No run reached the derived arbitration worst case. The
  longest express latency with the line free was 115.4 ns (``make
  top-default.line_rate`` with ``+sch_latency``). The reader's arbitration
  term counts one bank conflict a read and assumes that no channel drains
  during its first four reads, which is reasoned and not traced. A longer
  run of writes into one bank is not bounded, and ``LATENCY_SPREAD`` does
  not cover it.
* The reset value of ``LATENCY_SPREAD`` does not cover the twelve-port
  build, where a frame start can wait behind ``FRAME_PORT_LIMIT`` busy
  ports for up to the longest frame's read time, and the latency probe's
  twelve-port bound leaves that wait out.
* The list hold rises ``MIN_LATENCY`` plus ``HOLD_ADVANCE`` before its
  entry, which is ``MIN_LATENCY`` more than the preemptable bytes need. No
  resumed fragment followed a release directly in any top-level run, so
  that path is derived only. The scheduler latency probe cannot see
  ``TX_ENABLE``, so frames held by a cleared ``TX_ENABLE`` are reported as
  late and fail a run only with ``+sch_latency``.
* CI on eight cores exceeds its ten-minute aim. ``.ci/run`` on a clean
  clone with an empty home took 28.0 minutes, package installs included,
  and its checks ran for 1,676 s (``make -k -j8 checks``, with one
  single-threaded synthesis run beside it). The longest checks were the
  builds of the twelve-port and default models (672 s each) and
  ``top-large.stream_fill`` (413 s). Each top-level build now compiles its
  model in as many files as it has jobs, and the top-level builds, the
  units and the mutant rows run as separate makes that share the job
  slots.
* ``psfp_gate_step`` passed every frame between the earliest restart and
  the restart bound, so a gate still closed within that window was not
  seen, and it steps only gates with running lists (no pending change, no
  ``CLOSED_INVALID_RX``, no frame stamped before a step and queried after
  it). ``frer_split_exhaust`` refuses copies only through the pool test
  with ``THRESHOLD_SHIFT`` at +7, so the dynamic threshold is not exercised
  there.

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
* The timestamp point assumes that lane ``i`` crosses the pins 0.8 ns x
  ``i`` after the edge of its word. A PHY with another convention needs the
  difference added to the delay registers. The lane-0 receive toggle and
  the lane-4 transmit toggle are copied on the falling edge of
  ``xgmii_clk``, which adds half-cycle paths (XGMII register slack 3,056 ps,
  ``syn/synth.sh -b default arn_port_mac``).
* When the port side enters its joint reset, both receive start toggles can
  fall in one cycle and push one stray stamp, which the core joint reset
  that follows clears. No assertion covers the receive toggles.
* ``time_base`` checks receive stamps only, and treats the PTP increment as
  the testbench core period (0.1 ppm apart).

4.2 Port MAC and MAC merge sublayer
-----------------------------------

* The transmit check for a whole frame in the FIFO crosses its frame count
  with three synchronizer stages against the FIFO pointer's two, and relies
  on the FIFO's internals. An assertion guards it.
* A receive gap under 5 bytes across a change of start lane loses the
  earlier frame's terminate, so that frame ends as a coding error. Such gaps
  are below the receive minimum of IEEE 802.3. Gaps under 5 bytes between
  mPackets are not tested on the preemptable path.
* An unknown SMD after a good preamble is counted in
  aMACMergeFrameSmdErrorCount. Other frames with a bad preamble are ignored
  without being counted.
* At a port reset the receive FIFO drops ``mac_fwd_valid`` without a
  transfer before the abort word follows. The checker allows this.
* Cut points fall only on multiples of 8 frame bytes, so an express frame
  can wait up to 7 byte times longer than with byte-granular cuts.
* The cut rule is exact while the core delivers at least one word every
  four core cycles. At one word every eight, cuts came 24 to 256 bytes
  late, never early (``make unit-mac_tx``, case ``cut_starved``).
* Verify and respond mPackets wait while a preemptable frame is suspended,
  so a long hold delays the answer to the partner's verify.
* The verify timer counts 156,250 XGMII cycles per millisecond, so it is
  exact only at the nominal clock.
* ``ADD_FRAG_SIZE``, ``VERIFY_TIME`` and ``VERIFY_LIMIT`` take effect only
  while ``PREEMPT_ENABLE`` is clear in the port domain.
* ``mac_sch_pmac_busy`` rises and falls up to 64 ns late. The largest lag
  of ``mac_sch_pmac_sent`` measured is 43.8 ns (``make unit-mac_tx``).
* The receiver checks the length of the reassembled frame only, never of a
  single fragment, and does not check the 60 data bytes of verify and
  respond mPackets for zeros.
* aMACMergeFrameAssOkCount also counts a frame that reassembled correctly
  and was then cut by a full receive FIFO.
* Two receive channels signalling overflow in one core cycle cannot occur
  and is exercised by no test.
* ``MM_HOLD`` is checked exactly only in ``mm_hold``, where every gate is
  open. Where gates close under preemptable traffic (``gate_hold``), the
  count also includes guard hold edges, which the specification does not
  count, so it is not checked there.
* In ``psfp_meter_rates`` the latency probe of the merge request timed one
  64-byte lane-0 express frame at 182.0 ns, 0.6 ns below the minimum of
  Port MAC section 3.5.4. The probe pairs a request with its ingress frame by
  addresses and first payload bytes, which frames of one meter can share, so
  the pairing or the stated minimum is wrong, and which is not decided. A
  frame outside the bounds therefore fails only a run made with
  ``+mm_latency``, and is printed in every other run.
* The latency probe of the merge request judges only 64-byte express
  frames, and its bounds only on quiet frames (a probe rule: no other
  traffic, gate list, shaper or held ``TX_ENABLE`` within 400 ns). The fixed
  stage lengths of Port MAC section 3.5.4 were taken from the probe's stage
  times and the unit documents, not from a trace of every unit. The lane-4
  row with an unchanged word count is derived only. When a test ends in
  ``$fatal``, the probe's summary is lost.
* ``mm_cut_edge`` passed with both 39 and 40 core cycles in its stage count,
  so it cannot detect a one-cycle error in that count. It keeps every
  crossing at least 0.4 ns from an edge of its receiving clock, and covers
  only ``ADD_FRAG_SIZE`` 0 and a 1,000-byte frame.
* The complete-frame count of the transmit FIFO crosses with three
  synchronizer stages. Two would keep it behind the FIFO pointer and save one
  XGMII cycle on every express request, and are not used because the
  cut-timing figures would need to be measured again.
* The ASAP7 build of ``arn_ram_1r1w`` assumes that a read and a write of
  one address on one edge return the old word, which the macro's Liberty
  file does not state. It adds a hold register as wide as the RAM, and its
  read-valid flag has no reset.

4.3 Forwarding, stream identification and policing
--------------------------------------------------

* Under sustained table work the start-word hold of the arbiter lowers the
  frame rate. Each hold of the FDB engine lasts two cycles and can cost the
  ports one start word. No test combines aging or management holds with a
  learn backlog at line rate.
* The frame length saturates at 16,383 bytes, which is not tested.
* Lookups racing a management write to the same key are not checked record
  by record, and the aging test checks removal within a wider window than the
  specification states.
* Stream gate verdicts are exact for a lag of up to 1,000 ns from the
  timestamp to lookup, and older stamps are judged closed. The bound is
  stated, not asserted, and no top-level test measures the lag. A first
  fragment under 32 bytes or a long wait in a channel FIFO can exceed it.
* After a step of the PTP time, gates with a list or a pending change are
  closed without an internal priority value until their restart, at most
  (N + 2) x 256 + 16 cycles + 1,024 ns + one cycle time for N such gates.
  The bound for 256 gates is reasoned, and the unit test steps four gates.
  A frame dropped by a gate in that time sets ``CLOSED_INVALID_RX`` when
  ``INVALID_RX_ENABLE`` is set, a backward step with a change pending
  closes the gate until the change time, and commits are refused while
  their gate searches.
* When a configuration change cuts the running gate entry, the cut can
  leave an interval below the minimum, and verdicts within the lag of that
  cut are not guaranteed. A commit that reaches the gate engine after an
  old cycle boundary that the extension should suppress lets frames stamped
  within one rotation of that boundary see the old first entry.
* A meter's elapsed time saturates at 2^26 cycles (149 ms) and wraps at
  2^40 cycles.
* The injection of a meter window write has no asserted wait bound.
* The blocked state of the stream filters is 4,096 flops in the twelve-port
  build, read through a 4,096-to-1 multiplexer at policing entry.
* The internal priority value is mapped to a class through the ingress
  port's ``PORT_CLASS`` table, because the class of a frame is chosen once
  at ingress. IEEE 802.1Q maps priority to class per egress port, which
  the design does not do for priorities or internal priority values.
* Forwarding and policing add 7 core cycles to every frame.

4.4 Buffer manager and FRER
---------------------------

* Above ten ports the reader holds a frame start on an idle port while
  ``FRAME_PORT_LIMIT`` ports are busy. The busy count is registered, so
  the cycle after such a start admits no other one in every build, a frame
  held at the pins by a closed gate keeps its port busy, and a limit above
  10 voids the service bound without being refused. The unit case
  ``overload`` runs on the eight-port build with a scaled line, and the
  service bound (``ROOM_MAX``) is derived, not measured.
* Reader and release frees reach the free stacks one cycle after the read,
  so freed cells stay counted as used one cycle longer.
* The closed-segment FIFO of the release engine (32 entries) has no
  backpressure. It overflows only if many channels alternate released and
  kept frames while long segments fill its slots. An assertion catches it,
  and no test has hit it.
* Writes are guaranteed a cell only while every channel stays within its
  in-flight allowance, which admission does not check for a channel that
  starts its next frame before its previous record arrives.
* The CPU channel's read share can be delayed further while writes keep
  hitting the bank of its next cell.
* Shared admission is checked against the frame's cells times every
  destination, which refuses shared copies slightly early when the pool is
  nearly full. A reservation lowered under traffic keeps its earlier charges.
* Admission sees decreases of the pool counts one cycle late, and
  ``THRESHOLD_SHIFT`` and pool-size writes apply one decision later than
  reservation writes.
* The reader's service bound is derived, not measured. A channel waits one
  cycle after the last cell of a frame before its next frame.
* ``arn_frer`` depends on admission presenting each frame exactly two cycles
  after ``psfp_bm_rec``. A checker catches a change of that depth.
* The FRER sweep needs one free slot in every ``2 x NUM_CHANNELS + 2``
  cycles. The bound is reasoned in the specification, not asserted.
  Timeouts and latent tests on functions with no frames apply up to one
  sweep round late.
* The refund path through admission, FRER and back has been timed per unit
  against its port budget, not as one path.
* A frame that arrives with an R-tag keeps its received number and is never
  renumbered by a sequence generator.

4.5 Queue manager and scheduler
-------------------------------

* Changing the priority class mask while frames wait in the frame FIFOs can
  reorder copies of a class that moves to the other FIFO.
* A frame delivered to a full frame FIFO, which admission prevents, would be
  lost with its cells. Only a flag and an assertion catch it.
* An event prepared before a configuration change was planned takes
  ConfigChangeTime as its close while the change is pending, as does a class
  open under ``ADMIN_GATE`` while a first list is pending. The close is early
  when the new list keeps the class open. The clamp takes effect two core
  cycles after ConfigPending rises.
* A cycle shorter than 5 core cycles (12 ns), or than its started entries
  plus 3 core cycles when later entries are skipped, makes transitions late,
  and so can three events in one core cycle (two entries in a row of under
  3 ns). These bounds are reasoned. The unit cases cover one-entry cycles of
  12 and 13 ns, a cycle of 3 and 9 ns and a 20 ns cycle with a skipped entry,
  not the limits themselves.
* A ``CONFIG_CHANGE`` that replaces a pending one is refused from the
  preparation of the cycle that ends at the change (``MIN_LATENCY`` plus
  256 ns before that cycle's start) and while the list resynchronises. The
  unit case checks the limit at 20 ns either side, and ``gate_config_change``
  at 60 ns either side.
* The list hold of an entry acts only once the entry is in the gate event
  queue, which entries reach 256 ns plus ``HOLD_ADVANCE`` (at most 320 ns)
  ahead of their start. With ``HOLD_ADVANCE`` over about 550 ns, or longer
  than the entry before it, or over 256 ns for an entry that starts less
  than ``HOLD_ADVANCE`` less 256 ns after its cycle start, the hold rises
  late. The list hold does not follow addFragSize, so ``HOLD_ADVANCE`` must
  grow by 102.4 ns for each addFragSize step (Egress Scheduler, section
  7.1). The early entry reach was checked in ``make unit-sched`` and
  ``preempt_frag_size``, not in the gate proof.
* A write of ``LATENCY_SPREAD`` acts only on events prepared after it, so the
  event in force and up to three queued events keep the old value.
* After a port or core reset, a preemptable frame picked before the flush
  whose first word reaches the transmit FIFO after the joint reset is sent
  untracked, and the guard hold judges the wrong frame until the preemptable
  channel is empty.
* ``mac_sch_preempt_active`` lags the port domain by up to 3 core cycles, so
  a frame started within that lag of a change is judged in the wrong form
  for up to 8 cycles.
* A guard hold raised for the next preemptable frame can cut the frame on the
  line within its last ``64 x (1 + addFragSize) + 76`` reported bytes. This
  costs one fragment more and never overruns a gate.
* A preemptable frame that has not started while preemption is off waits
  unless its whole frame fits before its gate closes.
* The scheduler unit test crosses one seconds boundary of the PTP time,
  forward and at 3 s only, so no gate time sum borrows from the seconds and
  no carry reaches seconds bits 47 to 32.
* The open time uses a 3 ns bound on the core period. Rate changes of the
  time base are not tested with the gate engine.
* The selection lead leaves about 5 cycles of margin at twelve ports, which
  is not measured.
* The scheduler meets the core clock by only 40 ps on register paths, on
  the gate engine path from ``near_part_q`` to ``gate_sel_open_ns``
  (``syn/synth.sh -b default arn_egress_scheduler``).

4.6 Management, statistics and editor
-------------------------------------

* No mutant is waived. M20 and M63 are proved equivalent with Yosys by
  ``scripts/mutants.py prove``, which takes the matched state of both sides
  as equal at the start and models the asynchronous resets as synchronous.
  These proofs are not run again in CI. The check that kills M70 takes its
  express and preemptable byte counts from the design's own line model. No
  transmit MAC row was drawn for the progress report, because the only data
  line drawn there (M74) is refused by slang.
* An oversize CPU frame is cut and dropped by forwarding, because its
  earlier words are already in the buffer. It is counted once, in
  ``CPU_RX_DROPS``.
* Window reads of each directly fed statistics bank use a second copy of
  its counters, which doubles those banks' RAM (544,448 bits and 8 RAMs more
  in the default build).
* ``make unit-mgmt`` builds with ``NUM_STREAMS`` at 1,000 so that handles past
  the table can be driven, so the power-of-two stream bank of the shipped
  builds is tested only at the top level. All assertions are off for the
  400 cycles of that case, and the checker is judged through its flag.
* Under load, merged-bank counters are checked only against an upper bound,
  and their totals after the load. The bus read latency of 7 cycles is
  measured with no write waiting in the AXI4-Lite slave.
* The synthesis flow times the CPU transmit FIFO banks, kept in flops, as
  macros, so their read multiplexer is not timed.
* The reset values of the build configuration registers in the C header are
  those of the default build.

4.7 Testbench
-------------

* ``gate_timing`` assumes that ``OPER_GATE_STATES`` and ``CURRENT_TIME``
  are sampled in the same cycle of a register read. ``gate_shaper`` keeps
  its wide tolerances (3.1% of the line for DWRR, 1.3% for CBS), and its
  loCredit share measured 0.2040 against a model range of 0.1978 to 0.2000,
  which is inside that tolerance and not explained. ``shaper_shares`` checks
  the order exactly, but with 1,000-byte frames and two best-effort classes
  only, a DWRR pointer at the release taken from the pins (it is not
  specified), and credit reads compared over about 60 cycles.
* The gate pin monitors place the XGMII launch edge 3,200 ps before their
  falling sample edge and ignore the port ppm. Their opening latency check
  covers only openings that a class has alone, with its frame received at
  least 1 us before and the line free. Openings made by clearing
  ``GATE_ENABLED`` are placed up to one write latency early and are not
  latency-checked. ``gate_dwrr`` and ``gate_shaper`` run with the gates
  open, so the pins judge nothing there.
* ``gate_config_change`` closes the traffic classes at every cycle end, so a
  class open across the end of a cycle cut by a late change is not tested,
  and it checks only registers after its final time step.
  ``gate_short_entries`` has no interval of 0 and no cycle under 12 ns.
* The isolation tests take PTP time at the pins from one read of
  ``CURRENT_TIME`` with 10.0 to 13.3 ns of tolerance. Their closed-gate check
  failed with closed times 80 ns longer at each end, but not with 60 ns.
* The preemption tests place their pin times on a ``CURRENT_TIME`` anchor
  with 6.6 ns of tolerance, place express bursts from an estimated 200 ns
  express path, and check cuts against conservative bounds, so a cut one
  8-byte step late can go unseen. ``preempt_frag_size`` never closes the
  preemptable gate, so the guard hold with addFragSize above 0 against a
  close is exercised only in ``make unit-sched``. The floods are bounded bursts,
  and only seed 1 and egress port 5 are run.
* ``psfp_meter_rates`` knows the meter time of a frame only to within 8
  cycles from the pins (16 in its three-port cases), so its frame sizes are
  chosen so that no colour depends on it. Whether frames of one meter from
  three ports met within the meter's bypass window is not seen at the pins.
  The elapsed-time saturation and a meter write under traffic are not
  reached, and colour-aware mode runs only with tagged frames.
* ``psfp_ipv_class`` checks the class through ``TX_CLASS_FRAMES`` and the
  scoreboard, not through scheduling order at the pins.
  ``frer_wrap_timeout`` places frames 300 cycles from each reset deadline,
  because the decision cycle is known only from the pins.
* The CPU share in ``port_scaling`` is checked as the delivery time of six
  frames, not as the interval between words.
* A mutant row is built with Verilator only, so a row that slang refuses
  counts as built (one such row was removed from the table). No mutant row
  names a single case, because no unit testbench selects one, and a row
  runs for up to 20 minutes on a loaded machine against its 3,600 s bound.
