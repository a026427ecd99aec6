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
     - No frame is lost and the 69-byte phase passes. In the 1,518-byte
       phase, ports 0 and 7 to 11 carry 90.4 to 91.1% of the line, less
       store and forward, against a floor of 92.4% (99% of the 93.3%
       offered). The shortfall lies in the windows that the test measures.
       Ports 0 to 5 send their frame to the CPU first, so their rounds run
       one frame interval (1.3 us) behind those of ports 6 to 11, and the
       first directed CPU frame reaches port 0 about 1.3 us before its
       first 1,518-byte frame. The windows of ports 7 to 11 therefore begin
       with a frame from ports 6 to 10 and end with one from ports 0 to 4,
       and the window of port 0 begins with the directed frame, so each
       spans one frame interval more than the 41 frames that it holds. The
       recorded ingress frames replayed through a switch of constant
       latency (1,473 ns) give 90.9 to 91.3% on the same ports, so the
       floor cannot be met with this stimulus by any design (``make
       top-large.port_scaling``, with the capture files of the run).
   * - ``top-large-port_overload``
     - The write path shares evenly (``make top-large.port_overload``, with
       a count of the arbiter's grants bound in a build of the same RTL). At
       69 bytes every port delivers 270 or 271 of its 300 frames (limit
       89.0%), and the ingress arbiter grants every port channel between
       812 and 815 words, with 11 cycles in the phase in which a word was
       waiting and none was granted. At 1,518 bytes the grants are 27 to 30
       frames a port, with 26 such cycles. Every missing copy is a frame
       refused whole at its SFD by the receive FIFO, and nothing is refused
       at admission. The reads keep pace, and the median latency of a
       69-byte frame is 532 to 590 ns on every port. The figures of the
       test are taken at the egress ports. With 69 bytes ports 5, 9 and 11
       carry 86.4 to 87.0% against 87.2% (98% of the per-size limit of
       Arnhem-TSN Buffer Manager, section 5.1), and with 1,518 bytes ports
       1 to 4 and 11 carry 87.5 to 92.8% against 94.2%. The losses of each
       port recur every nine rounds at 69 bytes, in step across groups of
       four ports, and the rotating permutation of the test maps them onto
       the egress ports unevenly (261 to 279 frames of 300). The recorded
       frames replayed with a constant latency give 87.0 to 93.0%. At
       1,518 bytes one frame is 3.3% of the 30-frame window of a port,
       while the limit of 96.1% needs about 14 of the 360 frames lost, so a
       port passes only with at most one loss inside its window. A model of
       the egress windows, with the losses of every port evenly spaced at
       random phases, misses the floor on some port in all of 2,000 trials.
   * - ``top-large-reserved_burst_room``
     - Ten ports each send a burst of three 64-byte class 6 broadcasts (204
       bytes, which a stream meter with a committed burst of that size
       passes), 30 frames of 12 copies each within about 200 ns. The
       reserved FIFO peaks at 27 of its 29 entries, and one broadcast is
       refused whole at admission (12 copies) in trials 1 and 6 at seed 1
       and trial 6 at seed 4. Seeds 2 and 3 refuse none (``make
       top-large.reserved_burst_room``). The burst lies outside the sizing of
       the reserved FIFO (Arnhem-TSN Queue Manager, section 2.2), and a
       meter per stream does not keep ten ports' bursts within it, so
       reserved copies within their meters are refused.

2 Features not yet built
========================

The following features of the requirements are not built in this release.

* The cell ownership proof (Arnhem-TSN Buffer Manager, section 9) is
  bounded at 17 cycles, of which the init sequence takes 10. Its cover task
  reaches buffer exhaustion with multicast copies waiting in 22 cycles, a
  discard of one copy while another copy of the frame is read in 26 and a
  fill and drain of all 16 cells in 51, all beyond the proved depth, where
  the assertions hold only along the cover traces. k-induction of the
  smaller ``bm_alloc`` task did not finish one step in five minutes, and
  ``abc pdr`` left 85 of its 130 assertions open after twelve minutes.
  Neither was tried on ``bm_owner``, whose release engine and reader have no
  invariants written (section 4.4).
* The gate compliance proof (Egress Scheduler, section 10.1) is bounded at
  27 cycles from reset (``bmc``, all traffic free) and at 34 cycles
  (``bmc_small``, frames of 60 to 128 bytes), which covers only the first
  cycles of line traffic. The requirement asks for a depth that follows one
  longest frame of the harness and one whole gate cycle, about 85 cycles
  with frames of 128 bytes, or an unbounded proof. Neither is met. Since
  the guard band became part of the byte property every step is slower,
  and ``bmc`` was cut from 29 to 27 cycles to fit the five-minute limit. A
  trial with frames of 60 to 64 bytes, lags fixed for each trace and
  transitions at most 50 cycles apart reached only step 33 in 279 s of
  wall clock time, so small frames and a short gate cycle alone do not get
  there. No k-induction was tried. In the proof every other class is
  always open and every class is strict, and ``bmc_small`` watches class 1
  with only classes 0 to 2 sending. The express half of the byte property
  is proved only by the harness, because express bytes leave no trace at
  the scheduler's ports. The bound checkers check the fit of an express
  frame at its pick instead.
* The gate engine proof (Egress Scheduler, section 10.2) runs one list of
  four entries through its commit and its start, with entries of 3 or 8 ns
  and cycle times of 21, 30, 42 or 63 ns, on a time base that jumps or runs
  at 8 ns a cycle while nothing is due. The soundness of that time model
  rests on an argument from the design and is not proved. A second commit
  while the list runs, and with it the change of a running list, the
  shortened and extended cycle and the replacement of a pending change, is
  not reached within the limit. Nor are a base time that the search moves,
  time steps and resynchronisation, or a cleared GATE_ENABLED. Those cases
  are checked only in simulation, by ``a_change_at_entry`` in the gate
  checker.
* The transmit fragment order proof (Port MAC, section 6.1) is bounded at
  18 cycles. Its cover ``mac_tx.mm_tx.cover_two`` shows that two whole
  fragmented frames take 47 cycles, so the bound does not cover them, and
  no unbounded proof has finished. ``abc pdr`` on the same harness had
  proved none of its assertions when it was stopped after about 5 minutes,
  also with the data registers started at zero, and no k-induction with
  strengthening invariants was written. ``abc bmc3`` with the frames of the
  cover fixed and hold free reached step 28 after 471 s on the shared
  machine, so a bounded run to 47 cycles does not fit the five-minute
  limit. The CRC is replaced by a constant, and resets, verify and respond
  mPackets, a cleared ``TX_ENABLE`` and changes of preemption are left out.
  The transmit stop is driven freely, so its assertions hold within the
  same bound only.
* The covers of the gate proof are left out of ``make formal``, and they
  still do not run within the limit. With the watched class and the senders
  now fixed in the netlist, the hold cover
  (``sched.sched_gate.cover_hold``) again reached its scene in step 63 after
  523 s and was stopped at 10 minutes while writing its trace, and the
  express cover (``sched.sched_gate.cover_express``) had not reached its
  scene by step 47 when it was stopped at 10 minutes. Both ran on a shared
  machine under heavy load. CI therefore shows neither scene reachable.
* The proof of the clock-crossing FIFO runs in ``make formal`` at two words
  only (``async_fifo.async_fifo.prove_depth_2``). At four words
  (``async_fifo.async_fifo.prove_pdr``) it had proved 1 of its 7
  assertions after about 14 CPU minutes, when a 30-minute limit stopped it,
  against the five minutes allowed to a task. An earlier run with the
  shadow counts kept modulo 4 passed in about 15 CPU minutes. The cover
  (``async_fifo.async_fifo.cover``) had not reached its scene by step 62
  after 9 minutes, nor at two words by step 62 after 18 minutes on a
  machine shared with other jobs. Both run only by their own targets with a larger
  ``FORMAL_TIMEOUT`` (Common Wrappers, section 5.5).
* The gate-level tests of the small build are incomplete (Arnhem-TSN
  Synthesis and Timing, section 8.1). No top-level test has run on the
  switch netlist, which is the RTL of ``arn_switch`` over the unit netlists
  of ``make synth-small``. Its Verilator model, over seven of the ten
  units, had used 7.2 GB without finishing, and the reset test of the
  whole switch in Icarus had used 13.7 GB without finishing, so both were
  stopped. The reset test ran on each unit netlist instead, and all ten
  pass. No routed netlist has
  been tested. ``make netlist-test`` therefore fails.

3 Targets not yet met or not yet measured
=========================================

The targets and figures that are missed or not yet measured are listed
below.

* The port MAC aims at 60,000 cells and has 70,096 with the flow's speed
  script (``syn/synth.sh -b default arn_port_mac``; 61,846 with the
  single-pass mapping and ``ARN_ABC_SPEED_LIMIT=0``, on the RTL before its
  configuration reset and sweep flag), with the words of its four clock-crossing
  FIFOs in 24 register file macros (138,556 before).
  The rest is the logic of the 256-bit data path and 9,985 flops, among
  them the two receive timestamp FIFOs (1,560 bits each) and the
  preemptable transmit queue (nine words of 273 bits) (Arnhem-TSN Synthesis
  and Timing, section 3.5). Closing the gap needs a narrower or shared data
  path.
* ``make synth`` and ``make synth-large`` were not run as single runs on the
  present RTL (Arnhem-TSN Synthesis and Timing, sections 3 and 6). Their
  units were run one by one with the same script on a machine at a load of
  about 50. Of these, the large port MAC had not finished when the figures
  were taken. The large buffer manager with the parking reader misses the
  core clock by 96 to 116 ps on 352 to 435 register endpoints and its port
  budget by 1 to 19 ps on 2 or 3 endpoints, in two runs of ``syn/synth.sh
  -b large arn_buffer_manager`` on two revisions of the reader, all in the
  per-queue counter update of admission (``ref_adm_uncharge`` and
  ``class_hot_s1`` to ``count_q`` and ``spare_s2``, and the input
  ``qm_bm_job`` to ``spare_s2`` and ``count_q``). The reader keeps 97 ps
  or more.
  Every other unit that finished meets both clocks. The large forwarding unit meets the
  core clock on register paths (361 ps) but misses its port budget by 251 ps
  on 362 endpoints, from ``mac_fwd_word`` to the combinational
  ``fwd_mac_ready`` (-251 ps) and into the twelve-way ingress arbiter's
  ``arb_word_s1`` and ``arb_ts_s1`` (-127 ps and -108 ps). It was found at
  the end of the runs and has not been worked on. ``make synth-small`` ran
  as its command (``syn/synth.sh -b small``) in one run of 92 minutes, not
  through make.
* The bounds on the paths between ``core_clk`` and ``xgmii_clk`` were timed
  on the default port MAC alone, where all 334 crossing endpoints meet them
  with at least 1,512 ps of slack (``syn/synth.sh -b default arn_port_mac``,
  Arnhem-TSN Synthesis and Timing, section 3.7). The port MAC of the small
  and large builds was not timed with them, and the port MAC has no layout,
  so they have not been checked after placement.
* The flow's speed script is used only up to 80,000 cells before mapping,
  because on the forwarding unit it would take about 1.6 hours on the shared
  machine (Arnhem-TSN Synthesis and Timing, section 4.1). The single-pass
  script used above that limit maps against the clock period with no
  allowance for the clock-to-output of a flop or a RAM model, and turns wide
  adders with slack into ripple chains, so a register path that it takes to
  meet the clock can miss it by about 100 ps, and a path from a RAM by about
  400 ps (same document, section 4.2). The Kogge-Stone adder map that the
  layout flow passes to ``synth`` is not used in synthesis.
* ``make pnr`` has routed no unit, so ``make pnr-report`` fails for want of
  a report and no routed cell count, DRC count or corner slack is given
  (Arnhem-TSN Synthesis and Timing, section 7). The best figures are these.
  The time base had two attempts. The second was resumed from its global
  route (22,055 cells, 484 ps of setup slack and 20 ps of hold slack) and
  had 4,330 router violations after the first iteration of detailed
  routing and 319 after the second. It was still routing when these
  figures were taken. FRER of the default build (16,452 cells in synthesis, 22 of them
  register file macros) had one attempt, which failed in clock tree synthesis. Hold
  repair stopped at -74 ps at the BC corner on paths from the inputs to
  registers, such as ``bm_frer_frame`` to ``frer_qm_frame``, and 26 of its
  hold buffers could not be placed. The clock reaches those registers
  265 ps after the clock port at that corner, while the 111 ps minimum
  input delay is taken from the ideal edge. A second attempt needs the
  clock insertion delay of the sending unit in the input delays (for
  example a virtual clock with that latency) and was not made. The egress
  editor of the small build (26,158 cells in the flow's synthesis) was not
  laid out, and the other units are above 40,000 cells with no reduced size
  or submodule laid out.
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
  ``LATENCY_SPREAD`` (265 ns at reset), derived for every port channel
  starting a frame at once (Egress Scheduler, section 6.2), so a window
  loses 242 ns. No run reached the derived arbitration worst case. The
  longest express latency with the line free was 115.4 ns (``make
  top-default.line_rate`` with ``+sch_latency``). The reader's arbitration
  term counts one bank conflict a read and assumes that no channel drains
  during its first four reads, which is reasoned and not traced. A longer
  run of writes into one bank is not bounded, and ``LATENCY_SPREAD`` does
  not cover it.
* The list hold rises ``MIN_LATENCY`` plus ``HOLD_ADVANCE`` before its
  entry, which is ``MIN_LATENCY`` more than the preemptable bytes need. No
  resumed fragment followed a release directly in any top-level run, so
  that path is derived only. The scheduler latency probe cannot see
  ``TX_ENABLE``, so frames held by a cleared ``TX_ENABLE`` are reported as
  late and fail a run only with ``+sch_latency``.
* The egress scheduler has 115,861 cells against an aim of 60,000
  (``syn/synth.sh -b default arn_egress_scheduler``, broken down in
  Arnhem-TSN Synthesis and Timing, section 3.4), down from 145,910 when
  every prepared event carried the full PTP close time of each class. The
  closes are now 32-bit offsets from their event, and the time since each
  event is formed once as the event is written and then advanced by the step
  of the time base (Egress Scheduler, section 5.7). The gate engine still
  takes 62% of the unit in the breakdown. To reach the aim, the entry
  pipeline (about 21,000 cells, eight closes carried through five stages),
  the open-time stage (about 17,000, a subtract of three terms for each of
  the 32 closes in every cycle), the event queue (about 16,000), the
  selection (about 21,500) and the guard hold (about 8,000) would all have
  to shrink. The eight fit products of the selection and the eight
  credit-based shapers were not changed.
* CI misses its 30-minute aim on two cores. ``.ci/run`` on a clean clone
  with an empty home and no locale set took 47.9 minutes and 5,693 CPU
  seconds on two cores of an idle machine (``taskset -c 0,1 .ci/run``), and
  12.2 minutes and 5,449 CPU seconds on all eight. The earlier two-core run
  (118.8 minutes and 13,679 CPU seconds) was made on an older revision on a
  loaded machine, where the
  first mutant rows of each unit also missed their unit's cache entries,
  because Python set ``LC_CTYPE`` for the rows and the cache hashes it. The
  Makefile now stops Python from doing so. The generated C++ of a top-level
  model is about 104 MB, and a profile of the default model spreads its run
  time over every design file, so no file is cold enough to compile at
  ``-O0`` (at ``-O0`` the design runs about seven times slower).
* A row that adds or removes a variable of the model changes the model's
  header and rebuilds its whole unit whatever the cache holds, as ``make
  mutant-M22`` does (99 CPU seconds), because its index past the end of
  ``raised`` adds a random-value variable to each credit instance. Six rows
  change the header (M01, M04, M20, M22, M26 and M62), found by comparing
  each row's Verilator output with that of its unit, and M08 changes a
  package that every file includes. The other rows recompile only the files
  that their line changes. Four ``bm`` rows started together right after
  ``make unit-build-bm`` (``make -j4 mutant-M14 mutant-M16 mutant-M17
  mutant-M18``, empty cache, ``LANG`` unset) took 12.0 to 12.9 CPU
  seconds each.
* The ``mac`` rows that the testbench kills stop early, because its case
  ``every_length``, which sends every receive length from 64 to 9,216 bytes
  and takes about 139 of the 146 CPU seconds of ``make unit-mac``, now runs
  last (``make mutant-M05`` 12.9 CPU seconds, M07 18.9, M06 11.8). Row M03,
  proved equivalent, still runs the whole unit test, and M04 rebuilds the
  unit because it changes the model's header (91.6). Verilator emits an
  assertion-control query for every assertion whether or not the testbench
  calls ``$assertoff`` (the ``bm`` model, whose testbench never does, holds
  86), so the testbench cannot remove the queries, which take about 10% of
  that run.
* A ``mac_rx`` row takes about 20 CPU seconds (``make mutant-M33``
  20.5, M34 14.2), since its test sequence calls the line sender as class
  methods, which Verilator does not inline. Because the testbench module
  holds a class, Verilator keeps it apart from the model's root, and
  ``make unit-mac_rx`` counts the branch ``bytes > MAX_BYTES`` of
  ``arn_crc32_64`` once at start-up, from the randomized initial value,
  where no frame takes it. Yosys spends about
  half of ``make elab-default`` in its ``check`` pass.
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
* The storage read of ``arn_async_fifo``, from the write of a word on one
  clock to the read register on the other, is timed in no flow. The
  ``arn_ram_2clk`` black box of ``make synth`` and the register file macros
  of layout have no arc from write to read (Arnhem-TSN Synthesis and Timing,
  section 2). The pointer can let a word be read just over one read clock
  period after its write, so a macro must show a written word at its read
  port within that time.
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
  four core cycles. At one word every eight, cuts came up to 64 bytes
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

* ``arn_mm_tx_checker`` judges the transmitted mPackets where the sequencer
  hands them to the line register, not at the XGMII pins, so a fault in
  ``arn_mac_tx_line`` that reorders or damages a delimiter is caught in
  simulation only by the testbenches that decode the pins. The checks of the
  transmit proof on characters and on bytes after the last byte of a frame
  have no simulation counterpart.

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
* A preemptable frame whose first fragment is shorter than 32 bytes, which
  only a link partner that breaks the minimum fragment size sends, can
  reach its gate query later than the lag bound. It is then judged exactly
  or closed, and the lag assertion of the switch fails. No test sends such
  a frame to a stream with a gate.
* The lag bound of the stream gate verdict allows a start word to lose its
  arbiter turn twice. More losses need FDB holds or urgent CPU grants that
  fall on its turns again and again, which the derivation does not exclude.
  The lag assertion of the switch would fail on them. No test drives every
  channel to its arbiter bound. The worst lag measured at the top level is
  106 ns (``make top-default.line_rate``) against a bound of 1,199 ns.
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
* In the twelve-port build, eleven ports receiving frames of 1,500 to
  9,000 bytes at line rate lose some of them at a full receive FIFO
  (``RX_OVERFLOW``), 11 frames on six ports with seed 1 of about 300
  (``make top-large.residence_loaded``). With the reader before the ranked
  one, the losses of seed 1 came in three bursts, each taking frames of two
  to five ports that started within 0.5 us of each other, which points to
  the writes of several ports being held at the same time. The same load
  on the eight-port build, and frames of 64 to 200 bytes on twelve ports
  (``make top-large.residence_starts``), lose none. The cause is not
  located. The test counts these losses and does not fail on them.

4.4 Buffer manager and FRER
---------------------------

* Above ten ports the reader holds a frame start on an idle port while
  ``FRAME_PORT_LIMIT`` ports are counted. The count is registered, so the
  cycle after such a start admits no other one in every build, and a frame
  held at the pins by a closed gate keeps its port counted until another
  port waits and the reader parks it. The unit
  phases ``overload`` and ``start order`` run on the eight-port build with
  a scaled line and a lowered limit.
* At ten busy ports the bound leaves 0.038 of the reader cycles, one in 26,
  for bank conflicts. A run of writes into the bank of the only nearly
  empty frame at the pins is not bounded, so at ten busy ports, which only
  builds of ten ports or more reach, the bound holds only while conflicts
  take fewer cycles than that.
* A frame at the pins that holds fewer than four words has about 21 reader
  cycles before it runs dry. The bound covers the rate of the reads, not
  the case of many lines falling below four words at the same moment.
  ``make top-large.flood_preempt``, ``flood_preempt_off`` and
  ``flood_limit_max`` come near it and pass at seeds 1 to 3, which does not
  show that it cannot underrun.
* A preemptable frame counts as at the pins from the port's progress
  report, which lags the pins by up to 64 ns (Arnhem-TSN Port MAC, section
  3.5.6). In that time the frame ranks as a start or a fill, and its words
  in the MAC merge queue, which the reader does not see, cover the lag.
* In ``make unit-bm-tie_turns`` the least-served port channel reads 576
  words against a floor of 571.8 (95% of the mean), so the phase passes by
  four words.
* A frame start ranks below the frames at the pins that hold fewer than
  four words, and their reads are not in ``LATENCY_SPREAD``. With
  ``TX_THRESHOLD`` above 4 the words of a start beyond the fourth wait
  with the fills, and the start is not bounded.
* Reader and release frees reach the free stacks one cycle after the read,
  so freed cells stay counted as used one cycle longer.
* While the release engine's closed FIFO has one entry left, admission
  refuses every copy of a frame whose channel has a waiting segment, so
  channels that alternate released and kept frames behind long chains lose
  kept frames, counted in QUEUE_DROP.
* A channel that starts its next frame before its previous record arrives,
  or a reservation lowered under traffic, can take the buffer to its last
  cell. The write that finds no cell is cut and its frame dropped, counted
  in RX_QUEUE_FULL, so a frame admission would have kept can be lost.
* The cell ownership proof decides admission in one cycle instead of two,
  leaves out admission's counters, the register block, edits, the data words
  and writes on the preemptable and CPU channels, and its transmit FIFOs
  always have room. It proves that no cell reaches a free stack before its
  last reference leaves and that every such cell is owed to the stacks, but
  not how late the free comes. On all paths, exhaustion with multicast
  copies waiting, cut writes and discards among read copies are checked only
  in simulation, by the bound checkers in ``make unit-bm``, where no test counts a
  discard that meets a read of the same frame.
* The CPU channel's read share can be delayed further while writes keep
  hitting the bank of its next cell.
* Shared admission is checked against the frame's cells times every
  destination, which refuses shared copies slightly early when the pool is
  nearly full. A reservation lowered under traffic keeps its earlier
  charges, which the shared pool does not count until its queue drains.
* Admission sees decreases of the pool counts one cycle late, and
  ``THRESHOLD_SHIFT`` and pool-size writes apply one decision later than
  reservation writes.
* A channel waits one cycle after the last cell of a frame before its next
  frame.
* ``arn_frer`` depends on admission presenting each frame exactly two cycles
  after ``psfp_bm_rec``. A checker catches a change of that depth.
* Timeouts and latent tests on functions with no frames apply up to one
  sweep round late. Register commands take free slots ahead of the sweep,
  so commands issued back to back while every channel ends frames back to
  back lengthen the round without a stated bound. No test issues them so.
* The refund path through admission, FRER and back has been timed per unit
  against its port budget, not as one path.
* A frame that arrives with an R-tag keeps its received number and is never
  renumbered by a sequence generator.
* The frame start bound of Arnhem-TSN Egress Scheduler, section 6.2.2,
  counts the 41 words of frames read in full before a wait as 1,360 bytes on
  the line, the overhead of two frames included. The same words can hold 18
  frames of 64 bytes and the first word of a nineteenth, 1,616 bytes with
  their FCS, preamble and gap, so with short frames queued ahead the wait
  can exceed the bound, and the LATENCY_SPREAD derived from it, by up to
  205 ns. This is derived and not run.
* The reader's bound checker asserts the frame start limit and the stop
  handshake but not the start order, the waits, the express budget or the
  choice of victims. The unit phase ``start order`` checks
  their effect on the wait.
* A park adds up to 152.4 ns to a frame start wait beyond the bound of
  Arnhem-TSN Egress Scheduler, section 6.2.2, when its cause (a hold, a
  clear TX_ENABLE or a spent express budget) comes less than that time
  before the port's frame would have been read in full. The reset values of
  LATENCY_SPREAD do not include it. This is derived and not run.
* An express request that takes the token at the limit replaces its victim
  in the count, and its port can stay counted longer than the victim would
  have, so express frames of idle or parked ports during a wait can extend
  the wait beyond the bound of Egress Scheduler section 6.2.2. This is
  derived and not run.
* An express request at the limit finds no victim while every counted port
  has express work, a hold, fewer than five words in its preemptable FIFO
  and merge queue or no active preemption. It then waits in the start order
  and misses the express residence target, by up to the rest of a frame of
  another port. A victim on a port whose preemption has just been disabled
  is not cut and ends its frame first. This is derived and not run.
* At an addFragSize above 0 a victim's run to its next permitted cut is up
  to 507 bytes, so each of up to two victims can need up to 11 reads beyond
  the ten lines that the service bound of Buffer Manager section 5.1 covers.
  This is derived and not run.
* Every express request at the limit stops a new victim, taken in turn,
  whose preemptable frame is cut once more, so a stream of short express
  frames to an idle port at the limit costs the victims a cut each, and the
  place goes to the express port's own preemptable frame when no other port
  waits.
* A port that the reader has parked resumes only through the start order,
  so the release path of 25.6 ns (Egress Scheduler, section 6.2.1) does not
  hold for it, and ``+sch_latency`` can report such a resume. When the
  holds of more ports than ``FRAME_PORT_LIMIT`` end together while a start
  waits, the ports beyond the limit resume as places open, in port order
  for releases asked in the same cycle.
* ``flood_limit_low`` checks only that every port sends four copies by the
  end of the flood, not how long a start waits at a limit of 1.

4.5 Queue manager and scheduler
-------------------------------

* Writing PRIORITY_MASK or a port's PMAC_MASK while frames wait in the
  express or bulk frame FIFO can reorder copies of a queue that moves to an
  earlier group in another FIFO (Arnhem-TSN Queue Manager, section 2.4).
* A frame FIFO frees its entries from the head. A port takes an express copy
  only after its reserved copies of express classes and its express copies
  of higher classes (Arnhem-TSN Queue Manager, section 2.3), so an entry at
  the head of the express FIFO waits while such copies to one of its ports
  keep coming, and the entries behind it keep their room even when all their
  copies are linked. During such a burst the express FIFO's room falls
  earlier than its count of waiting copies needs, and express copies to
  every port can be refused sooner than with expansion in delivery order.
  The head of the reserved FIFO waits in the same way for reserved copies of
  express classes to the same port, for every express copy to the same port
  while the FIFO holds fewer than (2 x NUM_PORTS + 1) / 2 frames, and for one
  express copy before each of its port's copies of a preemptable class from
  that level on. Its bound of 42 turns of its ports in the default build and
  58 at twelve ports (Arnhem-TSN Queue Manager, section 2.3) is derived. The
  unit case preempted head under express runs one head behind express
  copies, not that bound (``make unit-qm``).
* Under an express flood to every port, a port takes two reserved copies of
  a preemptable class for each express copy while the reserved FIFO is
  filling (Arnhem-TSN Queue Manager, section 2.3), which is not enough at twelve ports for a reserved broadcast
  at the 64-byte line rate while every port dequeues in every free access
  cycle. The unit case reserved under flood with class-6 broadcasts, compiled
  with the twelve-port defines (not a make target, seed 1), refuses 408 of
  2,300 reserved copies, and 23 when group 3 goes first for every pick while
  the FIFO is filling. The eight-port build refuses none (``make unit-qm``).
  This load was not run at the top level.
* While the reserved FIFO is filling and copies of a class preempted at a
  port wait there, a burst of express frames to that port is linked one
  frame every three turns of the port (Arnhem-TSN Queue Manager, section
  2.3), up to 78 cycles (173.3 ns) apart at twelve ports against 67.2 ns
  for a 64-byte frame on the line. The fourth of four 64-byte class-5
  frames that complete together then shows at its queue head up to 320
  cycles (711.1 ns) after delivery while the three ahead of it need 202 ns
  of line, so the express line can idle between them. This is derived and
  not run.
* PRIORITY_MASK applies to every port, so an unpoliced flood of a class
  that carries reserved streams elsewhere fills the reserved frame FIFO,
  and reserved copies are then refused at its room threshold (derived: 327
  million reserved copies a second against about 286 million of expansion
  at twelve ports). The rule for software keeps to PRIORITY_MASK the classes
  of reserved streams, which their meters bound (Arnhem-TSN Queue Manager,
  section 2.3).
* The latency terms of the selection-to-pins path (Egress Scheduler, section
  6.2.3) alone leave 30.4 ns of the residence target at eight ports and
  exceed it by 22.9 ns at twelve ports for a copy at its queue head five
  cycles after delivery. For a copy behind one round of all ports, at its
  head by cycle ``n + 8 + 2 x NUM_DEST`` (Arnhem-TSN Queue Manager, section
  2.3), they exceed it by 16.3 ns at eight ports and by 87.4 ns at twelve.
  An express copy that one reserved copy of a class preempted at its port
  goes ahead of, at its head by cycle ``n + 8 + 4 x NUM_DEST``, waits one
  round more, and for it they exceed the target by 56.3 ns at eight ports
  and by 145.2 ns at twelve. Behind two such copies, while other express
  copies to its port wait, they exceed it by 96.3 ns and 203.0 ns. These
  figures are derived from the documents and not run. The worst
  measured residence is 175.5 ns (``make top-default.residence_busy``) and
  226.4 ns at twelve ports behind 132 bulk copies (``make
  top-large.residence_burst``), and 230.1 ns at twelve ports behind up to 30
  reserved copies of a class that the port preempts, with the reserved FIFO
  at 16 to 19 frames (``make top-large.residence_preempt_reserved``, seeds 1
  to 3). With every other port transmitting, the
  worst measured residence is 186.6 ns at eight ports and 197.6 ns at twelve
  (``make top-default.residence_loaded`` and ``make
  top-large.residence_loaded``, seed 1). The other channels start their
  frames at random times there, not in the cycle of the express frame's
  start, and the whole residence at twelve ports is shorter than the 103
  cycles (228.9 ns) of both arbitration terms, so those terms were not
  reached.
* A frame delivered to a full frame FIFO, which admission prevents, would be
  lost with its cells. Only a flag and an assertion catch it.
* An event prepared before a configuration change was planned takes
  ConfigChangeTime as its close while the change is pending, as does a class
  open under ``ADMIN_GATE`` while a first list is pending. The close is early
  when the new list keeps the class open. The clamp takes effect three core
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
* The list hold does not follow addFragSize, so ``HOLD_ADVANCE`` must grow
  by 102.4 ns for each addFragSize step (Egress Scheduler, section 7.1).
* A write of ``LATENCY_SPREAD`` acts only on events prepared after it, so the
  event in force and up to three queued events keep the old value. Their
  clamp to a pending change compares a close with the old value against
  ConfigChangeTime with the new one.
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
* At eleven and twelve ports ``LATENCY_SPREAD`` resets to 16,342 and
  16,347 ns, because a frame start can wait for ``FRAME_PORT_LIMIT`` busy
  ports to send the words left in their FIFOs, the express frames that cut
  into their preemptable frames and the rest of a preemptable frame of
  9,216 bytes (Egress Scheduler, sections 6.2.2 and 6.2.3). At reset every
  gate window of those builds therefore loses about 16.4 us, and a shorter window carries no frame until software lowers the
  spread for the longest frame its ports send, to 4,044 ns at twelve ports
  for frames of up to 1,518 bytes. The wait itself is not shortened.
* Section 6.2.2 of Arnhem-TSN Egress Scheduler counts four reads a start
  and leaves out the reads of busy lines. When class 5 opens on all eight
  ports behind preemptable frames (``make top-default.gate_start_burst``,
  seed 1), a start whose edit removes the VLAN tag waited for a fifth read
  147 ns after the fourth, and of the 65 reads in between 53 went to
  preemptable lines at the pins. The test passes, with its latest start at
  252.8 ns against 368.4 ns behind a preemptable fragment, but the margin of
  LATENCY_SPREAD for simultaneous starts behind preemptable frames is not
  derived.
* The selection lead leaves about 5 cycles of margin at twelve ports, which
  is not measured.
* The scheduler meets the core clock by only 36 ps on register paths, on
  the selection's fit path from ``config_q`` to ``fit_ns_q``, and by 73 ps on
  port paths, from ``tb_ptp_time`` to ``step_raw_q``
  (``syn/synth.sh -b default arn_egress_scheduler``).

4.6 Management, statistics and editor
-------------------------------------

* No mutant is waived. M20 is proved equivalent with Yosys by
  ``scripts/mutants.py prove``, which takes the matched state of both sides
  as equal at the start and models the asynchronous resets as synchronous.
  The proof is not run again in CI. The check that kills M70 takes its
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

* The latency probe's greatest bound (Egress Scheduler, section 6.2.4) leaves
  out the reader's fill share, which section 6.2.3 counts, so it is up to 6
  core cycles stricter than the derived greatest latency.
* The latency probe judges a resume after a release of ``sch_mac_hold``
  against the release path without knowing whether four words of the frame
  were in hand, so a resume that waits for the reader after a short hold can
  fail a run with ``+sch_latency``. Where express frames interleave with
  preemptable fragments on one port, it pairs some preemptable starts with
  the wrong request and prints times below the least latency, down to
  -6.8 ns (``make top-large.residence_start_wait`` and ``gate_start_limit``
  with ``+sch_latency``). Those lines fail no run without the plusarg, and
  the cause was not traced.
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
* ``pool_last_cells`` accepts a frame that finds no free cell as counted
  when any receive drop counter of its ingress port (ids 4 to 16) or
  ``QUEUE_DROP`` of its egress port moves, not only ``RX_QUEUE_FULL``,
  which the Buffer Manager document names for it. ``frer_outcomes`` checks
  ``LATENT_RESETS`` only between 1 and the periods that fit its window plus
  2, because the first latent reset follows the unit count of the cycle
  counter, and it times the latent test through ``IRQ_STATUS`` with 4,000
  cycles of margin. ``meter_colour_modes`` runs its meters at rates of 0, so
  refills and coupling are left to ``psfp_meter_rates``.
  ``gate_close_load`` sends frames of at most 1,518 bytes on every port and
  lowers ``LATENCY_SPREAD`` to 1,286 ns for them (1,282 ns at eleven ports),
  below the 4,044 ns (4,040 ns) that Egress Scheduler section 6.2.3 allows,
  because its windows of 3 us leave no room for a frame at that value. Its
  closes are therefore not covered by the frame start bound, and no closing
  gate is run with the twelve-port reset value. It allows losses on every
  port of its twelve-port load as long as each is counted.
* A mutant row is built with Verilator only, so a row that slang refuses
  counts as built (one such row was removed from the table). No mutant row
  names a single case, because no unit testbench selects one, and a row
  runs for up to 20 minutes on a loaded machine against its 3,600 s bound.
