=====================================
Arnhem-TSN Design Review
=====================================

1 Findings
==========

The plan of the switch was reviewed twice by reviewers who had no part in
it. They worked concrete cases through the plan and reported only the faults
they could show. Each finding, its severity, the fix and the test or run
that covers it are listed below. A test named here exists in the repository
and runs under ``make test`` or ``make model``. Where no test exists yet,
the row says so.

1.1 First review
----------------

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A stream gate read at completion judges a long frame by the gate state
       about 1.2 us after its timestamp, so frames stamped just before a
       close are dropped and frames stamped in a closed window can pass.
     - high
     - The gate verdict is taken at lookup. Each gate keeps its previous,
       current and next states with their change times, and the frame's
       timestamp is compared with both. Intervals shorter than one rotation
       plus the lookup delay are refused at commit.
     - ``unit-psfp`` cases ``gates`` and ``gate_past``: timestamps on
       either side of every change, across a swap with cycle time extension
       and a cut, at a random lag up to 2,000 ns, against the schedule
       model, and ``case_stale`` (lags of 1,400 to 2,000 ns at intervals of
       1,000 ns judged exactly, 2,010 to 4,000 ns exactly or closed).
       ``unit-fwd`` checks the verdict is taken exactly
       ``STREAM_GATE_LATENCY`` cycles after the query. Top level:
       ``psfp_gate_lists``, with long frames stamped 10 to 20 ns before
       and short frames 10 to 20 ns after every change across a list swap
       with cycle time extension, internal priority values and
       GateClosedDueToInvalidRx. Every verdict matches the model, and the
       test passes.
   * - DR-2
     - A red jumbo frame of a metered stream is charged cell by cell to a
       queue's reservation while it arrives, so a reserved stream to that
       queue loses frames.
     - high
     - Arriving cells are charged to a per-channel in-flight allowance.
       Queues are charged only at completion, after the drop verdicts.
     - ``unit-bm``, phase ``isolation``: policed jumbo frames to a reserved
       queue while a flood fills the shared pool, every reserved copy
       admitted. ``unit-psfp`` and the assertion ``a_drop_empty_mask``:
       every policed record is dropped with an empty destination mask
       before admission. Top level: ``isolation``, with the metered stream
       and a reserved stream sharing one egress queue.
   * - DR-3
     - A preemptable frame that fits before its gate closes is preempted and
       its remainder ends after the close.
     - high
     - The port scheduler owns the line and asserts hold when a preemptable
       remainder no longer fits.
     - ``unit-sched`` cases ``hold``, ``hold back to back``, ``hold
       preempt switch``, ``hold frag size`` and ``hold completion`` (the
       guard hold against a remainder model every cycle, with back-to-back
       frames and several frames ending between two progress reports), and
       ``express preempts``, with the assertions ``a_hold_follows_rule`` and
       ``a_pmac_byte_in_gate``. ``unit-mac_tx`` cases ``cut_boundary``,
       ``hold_release``, ``mixed``, ``report`` and ``report_ended``, and
       ``unit-mac_link``. Top level: ``mm_cut_edge`` and ``residence_busy``
       (express side), ``gate_hold``, ``preempt_gate_burst`` (express
       bursts just before a preemptable gate closes), ``preempt_flood_gates``,
       ``preempt_frag_size`` and ``isolation_preempt``, each with a pin
       monitor. The SymbiYosys proof of the Egress Scheduler document
       (section 10.1) is bounded and replaces the gate engine by its
       contract.
   * - DR-4
     - Copy A of a sequence number is recorded by FRER and then dropped at
       admission, so copy B is eliminated and the number is lost.
     - high
     - Superseded by R2-1: admission runs before the recovery decision.
     - ``make model``, runs ``frer_fixed_*`` pass and ``frer_arch_*`` fail
       as expected. ``unit-frer`` cases FRER-A, FRER-D and ``buffer
       exhaustion`` (70% of copies refused, every number with an admitted
       copy leaves once). Top level: ``frer_exhaust``, in which copy A of
       each number is refused by a flooded queue and copy B from another
       port is delivered, every number leaving exactly once.
   * - DR-5
     - One chain released at the link RAM round trip frees about one cell in
       four cycles, while drops can need one a cycle.
     - high
     - The release engine interleaves eight chains and frees one cell a
       cycle. Cells awaiting release count as used.
     - ``unit-bm``, phases ``release`` and ``drop mix``: minimum frames all
       dropped at one write a cycle and long and short drops mixed, release
       backlog bounded. Top level: ``drop_storm``.
   * - DR-6
     - A port reset clears one side of a clock-crossing FIFO, so the core
       reads phantom frames, stale words are replayed and timestamps shift.
     - high
     - Both sides of every port FIFO, toggle and timestamp FIFO are reset
       together by a two-way handshake. Open receive frames end as aborted
       and a transmit frame cut by a core reset ends with an error
       character.
     - ``unit-async_fifo`` (resets of each side in mid-traffic at seven
       clock ratios), ``unit-mac`` cases ``port_reset`` and ``core_reset``.
       Top level: ``reset_core`` and ``reset_port``.
   * - DR-7
     - A frame passes the fit test against the old gate list and runs into
       the new list's closed window, and a jumbo frame in a class open across
       many short entries blocks its queue for ever.
     - high
     - A frame longer than its class's maximum SDU is discarded at the queue
       head and counted. The open time after each entry is precomputed at
       commit.
     - ``unit-sched`` cases ``max SDU``, ``short lists``, ``guard band``
       (a change that closes the class early) and ``gate timing`` (open
       times checked against the schedule across a swap). Top level:
       ``gate_guard_swap`` (a swap that closes a window early while frames
       wait, no frame crossing the close), ``gate_short_window`` (no frame
       starts in a window it cannot finish in) and ``gate_max_sdu`` (frames
       over the maximum SDU dropped and counted per class, a head longer
       than every window waits).
       ``gate_short_entries`` and ``gate_config_change`` (late changes
       and replacements, every Oper object read back).
   * - DR-8
     - Two ways of 128 four-entry buckets cannot hold 1,024 streams.
     - high
     - Twice as many slots as streams plus an eight-entry stash, and a
       refused insert is reported and counted.
     - ``unit-fwd`` cases ``stream_full`` (colliding keys fill both
       buckets and the stash, the next insert is refused and counted) and
       ``stream_fill`` (``NUM_STREAMS`` random keys, none refused, all
       found), in ``unit-fwd_s256``, ``unit-fwd`` and ``unit-fwd_s4096``.
   * - DR-9
     - Counting frames rather than copies, completion needs 536 million
       descriptor RAM accesses a second with one port flooding.
     - medium
     - Descriptor contents, next pointers and free list in three one-port
       RAMs, and copies expanded one a cycle from a frame FIFO.
     - ``unit-qm`` case ``pool`` (one copy linked a cycle sustained) and
       ``unit-bm`` phase ``completion``. Top level: ``flood_load``.
   * - DR-10
     - Twelve ports need more cells a second than the core path carries, and
       the CPU channel can get no cycles.
     - medium
     - Line rate at every size is specified up to ten ports. Above ten, a
       frame start on an idle port waits while ``FRAME_PORT_LIMIT`` ports
       are busy, so overload costs rate and never a started frame. The CPU
       channel is guaranteed one word in every 32 cycles.
     - ``unit-fwd`` case ``arbiter``. ``unit-bm`` case ``overload`` and
       the assertion ``a_frame_start_limit``. Top level on the twelve-port
       build: ``port_scaling`` (offer paced to the specified limit per
       frame size, learning rate, CPU frames under full load) and
       ``port_overload`` (line rate on every port, losses only where
       counted). Both fail today on per-port rate (known-issues list).
   * - DR-11
     - A fixed latency register cannot place gate transitions at the pins,
       because the selection-to-pins latency varies by a few cycles.
     - medium
     - The gate list is evaluated at PTP time plus ``MIN_LATENCY``, an
       opening is shown ``OPEN_LEAD`` before its time, and ``MIN_LATENCY``
       plus ``LATENCY_SPREAD`` is in every guard band. All three are derived
       stage by stage (Egress Scheduler, section 6.2), with reset values of
       56 ns for ``MIN_LATENCY``, 23 ns for ``OPEN_LEAD`` and 209 ns for
       ``LATENCY_SPREAD``.
     - ``unit-sched`` cases ``guard band`` and the gate timing cases (worst
       2.111 ns, entries down to one core cycle). Top level:
       ``gate_timing``, ``gate_base_past`` and ``gate_short_entries``
       (transitions read with the time base fraction), and the pin monitors
       of every gate test, which place each frame's first and last byte on
       a time line from a time base capture. ``arn_sch_latency_probe``
       checks every frame and release of every top-level test against the
       derived bounds (a run fails on it with ``+sch_latency``).

1.2 Second review
-----------------

The cases of the second review, and what each found in the design as it
stands, are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R2-1
     - Copies A and B of one sequence number complete in consecutive cycles.
       B must decide while A's admission is still open, so either both are
       lost or both are sent. The model also found that a later frame's
       history write can replace an earlier one's.
     - high
     - Admission runs first with a provisional charge. The recovery
       decision, history write and reset timeout follow in one single-cycle
       stage, and an eliminated frame is refunded in full (Arnhem-TSN
       Protocol Models, section 4).
     - ``make model``: the planned pipeline fails (counterexamples FRER-A to
       FRER-D) and the fixed one passes. ``unit-frer`` cases FRER-A to
       FRER-F, ``back to back`` and ``buffer exhaustion``, the history
       assertion ``a_history_rule``, the k-induction proof of the history
       rule on ``arn_frer`` as built (``make
       formal-frer.frer_pipeline.prove``, see C-FRER-2) and the proof of the
       decision alone (``make formal-frer.frer_history.prove``). ``unit-bm``
       phase ``refund``. Top level:
       ``frer`` (duplicates on two ports, one copy of each number leaves),
       ``frer_exhaust`` and ``frer_split_exhaust`` (a split stream meets an
       empty shared pool with copies in flight).
   * - R2-2
     - Waiting frames of three cells, alternating with five-cell frames that
       leave, fill three of the four banks under plain rotation, and the
       fourth bank's one port cannot serve both writes and reads.
     - high
     - Each cell is allocated from the bank with the most free cells, which
       keeps the banks within three cells of each other.
     - ``unit-bm``, phase ``balance``. The same test fails on a copy with
       plain rotation.
   * - R2-3
     - Broadcast copies queued ahead of an express frame in one shared frame
       FIFO push it past the residence limit, and sustained flooding fills
       the FIFO with nothing reserved.
     - high
     - Two frame FIFOs. The priority FIFO, expanded first, takes the copies
       of the PRIORITY_MASK classes and the express copies to every port
       that preempts. A copy is refused at admission while its FIFO is
       nearly full.
     - ``unit-qm`` cases ``room and priority`` and ``express copies`` (the
       latter fails on a copy that chooses the FIFO by PRIORITY_MASK
       alone). Top level: ``residence_busy``, ``flood_load`` and
       ``top-large.residence_burst`` (express classes 4 to 7 behind 132
       broadcast copies on twelve ports).
   * - R2-4
     - A frame whose source address was corrupted moves another station's
       FDB entry before its FCS error is known.
     - medium
     - Learning, moves and refreshes happen at completion, only for frames
       received without error.
     - ``unit-fwd`` case ``learning`` (a bad-FCS frame with a known source
       leaves the entry on its port).
   * - R2-5
     - A credit-based class sending exactly its reservation keeps a negative
       credit while its queue is empty, so every frame waits most of a
       period on an idle line.
     - medium
     - While the queue is empty and the credit negative, idleSlope is still
       added, stopping at zero.
     - ``unit-sched`` case ``cbs idle recovery``.

1.3 Proofs
----------

Each SymbiYosys proof guards a case that the tests reach only by chance. The
proofs are listed in the following table, each with the make target of its
tasks, which ``make formal`` and CI run.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Proof
     - Case
     - Make target
   * - Gate compliance (Egress Scheduler, section 10.1)
     - A byte of a class, express or preemptable, on the line while the gate
       of its class is closed at the pins or less than GUARD_BAND byte
       times before it closes (DR-3)
     - ``make formal-sched.sched_gate.bmc`` and
       ``make formal-sched.sched_gate.bmc_small``. The covers
       ``cover_hold`` and ``cover_express`` run only by their own targets
   * - Gate engine (Egress Scheduler, section 10.2)
     - A gate state that changes away from the entry times of the list in
       force, or shows other states than its entry, through the list
       window, the commit sweep, the search and the bank swap at the start
       of a list of four entries
     - ``make formal-sched.sched_gate.engine``
   * - MAC merge transmit order (Port MAC, section 6.1)
     - A fragment on XGMII out of sequence: a continuation with the wrong
       frame or fragment count, a preemptable frame started while another
       is suspended, anything but express frames between two fragments, a
       fragment ended with the wrong check, or a cut express frame
     - ``make formal-mac_tx.mm_tx.bmc`` (18 cycles, short of the two
       fragmented frames that ``make formal-mac_tx.mm_tx.cover_two`` reaches
       in 47) and ``make formal-mac_tx.mm_tx.cover``
   * - MAC merge receive reassembly (Port MAC, section 6.1)
     - A continuation appended to no open frame or with the wrong counts, a
       frame opened over an open one, an overflowing output queue
     - ``make formal-mac_rx.mm_rx.prove`` (unbounded),
       ``make formal-mac_rx.mm_rx.bmc`` and ``make formal-mac_rx.mm_rx.cover``
   * - Clock-crossing FIFO reset handshake (Common Wrappers, section 5.5)
     - A word read twice, read before it was written since the last joint
       reset, or overwritten before it is read, and a room or level above
       the true one, under free clocks and resets
     - ``make formal-async_fifo.async_fifo.prove_depth_2`` (two words).
       The four-word proof ``prove_pdr`` and the cover ``cover`` run only
       by their own targets (known-issues list)

1.4 Protocol model counterexamples
----------------------------------

Each counterexample of the protocol models (Arnhem-TSN Protocol Models,
section 5) is a directed test of the RTL, as the following table lists.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Id
     - Case
     - Test
   * - FRER-A
     - Copies of one number in consecutive cycles, every destination of the
       first refused
     - ``unit-frer`` case ``FRER-A``
   * - FRER-B
     - Copies of one number in consecutive cycles, the first admitted
     - ``unit-frer`` case ``FRER-B``
   * - FRER-C
     - A later number written between two copies of one number
     - ``unit-frer`` case ``FRER-C``
   * - FRER-D
     - The first copy refused, a later number admitted, then the second copy
     - ``unit-frer`` case ``FRER-D``
   * - FRER-E
     - A duplicate's provisional charge and the next frame to the same queue
     - ``unit-frer`` case ``FRER-E`` (refund in the next record's admission
       cycle) and ``unit-bm`` phase ``refund`` (967 following frames
       admitted on the refund)
   * - MM-A
     - Continuation fragments with counts 0 to 3 lost on the link
     - ``unit-mac_rx`` phase ``MM-A``, ``unit-mac_tx`` (mCRC on every
       non-final fragment), top level ``mm_rx_errors``
   * - MM-B
     - Port reset while a preemptable frame is suspended
     - ``unit-mac_rx`` phase ``MM-B``, ``unit-mac_tx`` cases
       ``port_reset_suspended`` and ``port_reset_on_line``, top level
       ``mm_rx_errors`` and ``mm_reset``
   * - MM-C
     - Idle line while a frame is suspended
     - ``unit-mac_rx`` phase ``MM-C``, top level ``mm_rx_errors``
   * - MM-D
     - Final fragment lost, express traffic continues, then a new frame
     - ``unit-mac_rx`` phase ``MM-D``, top level ``mm_rx_errors``

1.5 Closure findings
--------------------

Findings of the closure before release 1.0 that were fixed or proved are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C-FRER-1
     - The FRER sweep and register commands need a slot free of lookaheads,
       and the bound of one free slot in every ``2 x NUM_CHANNELS + 2``
       cycles was reasoned only.
     - medium
     - The bound is derived from the start spacing of the arbiter (FRER,
       section 5.2) and asserted in ``arn_frer_checker``, with the wait of a
       command for its slot.
     - ``unit-frer`` case ``full load``: runs of 35 lookaheads with one free
       slot for three sweep rounds, idle functions timed out within one
       round, commands within their bound. The assertion runs in every
       top-level test.
   * - C-FRER-2
     - The proof of the history rule took the decision logic with its state
       in a register, so the RAM read two cycles ahead, the forwarding of the
       last write and frames of one function in consecutive cycles (DR-4,
       R2-1) were covered by simulation only.
     - medium
     - The rule is proved on ``arn_frer`` as built, at a history of 8 with
       two recovery functions, the reset timeout and the sequence number
       wrap reachable (FRER, section 9.3), and written as the concurrent
       assertion ``a_history_rule`` in ``arn_frer_checker``.
     - ``make formal-frer.frer_pipeline.prove`` (k-induction, depth 4) and
       ``make formal-frer.frer_pipeline.cover``. The assertion runs in
       ``unit-frer`` and every top-level test.
   * - C-PSFP-1
     - A frame that waits long in its channel FIFO under load reaches its
       gate query more than 1,000 ns after its timestamp, beyond the states
       a gate kept, and a conforming frame is then dropped as closed.
     - high
     - The worst lag is derived from the receive path, the channel FIFO,
       the arbiter round at full load and the lookup pipeline (Stream
       Filtering and Policing, section 2.4), 1,199 ns in the default build
       and 1,733 ns in the twelve-port build. Each gate keeps an older
       state, so verdicts are exact up to 2,000 ns with the minimum interval
       of 1,000 ns unchanged. ``arn_stream_lag_checker`` asserts the bound
       for every frame and reports the worst lag.
     - ``unit-psfp`` case ``stale`` and the random lags of case ``gates``.
       ``make top-default.line_rate``, ``top-default.line_rate_shuffle``
       and ``top-default.isolation`` with the lags of the Stream Filtering
       and Policing document, section 2.4. The assertion runs in every
       top-level test.
   * - SCH-1
     - In the twelve-port build a frame start can wait behind
       ``FRAME_PORT_LIMIT`` busy ports for the read of their longest frame,
       which the reset value of ``LATENCY_SPREAD`` did not cover, so a frame
       picked near a close could overrun it.
     - high
     - The spread is derived for every port count from 4 to 12 and its reset
       value follows ``NUM_PORTS`` (16,347 ns at twelve ports, Egress
       Scheduler, section 6.2.3, with the start order of Buffer Manager
       section 5.2). The latency probe's bound includes a frame start limit
       from eleven ports on.
     - ``unit-sched`` case ``registers`` (reset value of the default
       build). ``make top-large.gate_close_load``: a class closing under
       load on twelve ports, with the spread at 1,286 ns, below the 4,044 ns
       that section 6.2.3 allows for frames of up to 1,518 bytes.
       ``make top-large.gate_start_limit`` runs twelve express starts
       behind preemptable frames at 4,044 ns. The reset values of the other
       builds are derived and not run.
   * - SCH-2
     - A ``HOLD_ADVANCE`` above about 550 ns was accepted, but the entry
       reach of the gate engine cannot honour it, so the list hold rose
       late.
     - medium
     - ``HOLD_ADVANCE`` accepts 0 to 512 ns and refuses larger writes with
       error. The list conditions under which the hold is on time are
       specified (Egress Scheduler, section 7.1).
     - ``unit-sched`` case ``hold advance limit`` (512 ns on time, 513 ns
       refused).
   * - BM-1
     - Many channels alternate released and kept frames while long chains
       hold the release engine's slots. Closed segments arrive faster than
       slots free up, and the closed FIFO of 32 entries overflows and loses
       their cells.
     - high
     - Admission refuses every copy of a frame that could close a segment
       while the closed FIFO has one entry left, so the frame joins the
       waiting segment (Arnhem-TSN Buffer Manager, section 4.2). The bound
       checker asserts that the FIFO never overflows.
     - ``unit-bm`` phase ``closed limit``: every channel alternates dropped
       and kept frames behind 9,000-byte dropped frames at the full write
       rate, with every refusal predicted by the testbench's segment model.
   * - BM-2
     - A channel starts its next frame before the record of a jumbo frame
       arrives, so its in-flight count passes its allowance, and a write
       meets an empty free stack and takes a cell that is not free.
     - high
     - A write that finds no free cell is cut, with the rest of its frame.
       The frame is dropped at its record and counted in RX_QUEUE_FULL,
       and the channel's chain stays whole (Arnhem-TSN Buffer Manager,
       section 2.2).
     - ``unit-bm`` phase ``last cells``: a 9,000-byte frame and at once a
       60-byte frame on one channel with 100 cells free, every cut word
       predicted by the testbench. ``make top-default.pool_last_cells``: a
       jumbo frame and the next frame back to back at 287, 3, 1 and 0 free
       cells, every frame delivered or counted and the buffer back at its
       reset counts.
   * - BM-3
     - A reservation lowered under traffic keeps its earlier charges, and
       the counters afterwards were not specified.
     - medium
     - The counters after the write are specified, and charges leave the
       shared use first and the reservation last (Arnhem-TSN Buffer
       Manager, section 3.7).
     - ``unit-bm`` phase ``reservation lower``: the counters read after the
       write, and every counter back at zero when the queue drains. ``make
       top-default.reservation_lower``: the same against the admission model
       of the testbench.
   * - BM-4
     - No cell is lost or duplicated, and none is freed before its last
       reference leaves, was not proved.
     - high
     - A shadow owner of every cell is kept by the proof harnesses and by
       the bound checker ``arn_bm_owner_checker``, which also requires every
       cell without a reference to be owed to the stacks by the release
       engine, a reference count decision or the reader (Arnhem-TSN Buffer
       Manager, section 9). The proof is bounded (known-issues list).
     - ``make formal-bm.bm_owner.bmc`` (depth 17),
       ``make formal-bm.bm_alloc.bmc`` (depth 17) and ``make
       formal-bm.bm_owner.cover`` (exhaustion, discard during a read, fill
       and drain). ``unit-bm`` and every top-level test run the checker.
   * - BM-5
     - With twelve ports above the core limit the reads fall behind the
       writes, and the reader's ranking gave every tie to the lower channel,
       so the highest ports waited longest. In ``top-large.port_overload``
       at 69 bytes the median frame latency of ports 10 and 11 was 1.0 us
       against 0.5 us on ports 0 to 7.
     - medium
     - A tie goes to the first channel at or after the one that follows the
       last port channel served. The word that the editor holds back in a
       frame whose edit removes bytes is not counted as pending, so such a
       channel ranks by its room and takes its turn (Arnhem-TSN Buffer
       Manager, section 5).
     - ``make unit-bm-tie_turns``: every port channel saturated with equal
       room, 600 to 604 words each and 9,635 in all in 10,000 cycles,
       against a floor of 572 (95% of the mean). With the held word
       counted the channels read 12 to 1,214 words each, and with ties to
       the lower channel 1 to 1,421. ``make top-large.port_overload``: the
       median latency of a 69-byte frame is 532 to 590 ns on every port,
       and the test still fails on its per-port floors (known-issues list).

1.6 Review of the per-copy frame FIFO choice and the core reset
---------------------------------------------------------------

The choice of frame FIFO by copy and the port's behaviour at a core reset
were reviewed from the documents by a reviewer who had no part in them. The
findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R3-1
     - For three cycles after a write of PRIORITY_MASK or a PMAC_MASK every
       copy needs room in both frame FIFOs, so a reserved class-7 copy is
       refused while the bulk FIFO is nearly full.
     - high
     - Admission chooses each copy's FIFO from the class maps in the cycle
       it checks room, needs room in that FIFO only and carries the choice
       in the record's ``reserved_mask`` and ``express_mask``. The window is
       removed (Arnhem-TSN Queue Manager, section 2.1).
     - ``unit-qm`` case ``mask write at threshold``, and the admission
       placement check of ``unit-bm``.
   * - R3-2
     - Twelve ports, PMAC_MASK 0x02 on ports 1 to 11, one port flooding
       class 0 and eleven ports of class-7 unicast: 327 million priority
       copies a second against at most 286 million of expansion, so about
       12% of priority copies, reserved ones among them, are refused.
     - high
     - Reserved, express and bulk copies have a FIFO each with its own room,
       and the reserved FIFO is expanded first. The class-0 flood is express
       and is refused at its own FIFO's threshold (Arnhem-TSN Queue Manager,
       section 2.2).
     - ``unit-qm`` case ``express flood``, ``top-large.reserved_flood``
       (fails before the fix, 27 of 2,200 class-7 copies refused on seed 1)
       and ``top-large.mask_write_load``.
   * - R3-3
     - The residence target is met only while few priority copies wait
       ahead of an express copy. Best-effort classes left express by
       PMAC_MASK 0x01 on every port put 91 copies ahead of a class-7
       unicast (at least 393 ns), and the documented latency terms exceed
       the target at twelve ports with no copy ahead.
     - high
     - A reserved copy waits only for reserved copies, and every class with
       time-critical express streams must be set in PRIORITY_MASK
       (Arnhem-TSN Queue Manager, section 2.3). An express class outside
       PRIORITY_MASK can still wait behind express broadcasts, and the
       latency terms at twelve ports are unchanged. Both stay in the
       known-issues list.
     - ``unit-qm`` cases ``room and priority`` and ``express flood``.
       ``top-large.residence_reserved_burst`` (class 7 behind 121 express
       copies, 688.6 ns before the fix, 229.9 ns after) and
       ``top-large.residence_express_burst`` (class 4, 688.6 ns, listed as
       failing). ``top-default.residence_busy``, ``top-large.residence_burst``
       and ``residence_loaded`` measure the cases that the target names.
   * - R3-4
     - The Queue Manager document did not say in which cycle arriving frames
       follow a new mask, and a switch at the write would overflow a FIFO.
     - medium
     - Frames arriving during the three-cycle window keep the old choice,
       and the new one applies after it (Arnhem-TSN Queue Manager, section
       2).
     - ``unit-qm`` case ``mask change`` (fails with the choice taken at
       once).
   * - R3-5
     - The interface specification promised completion order in every
       queue, while a mask write can let later copies overtake earlier ones.
     - medium
     - The exception is stated in Arnhem-TSN Interface Specification,
       section 3, and in the known-issues list.
     - None.
   * - R3-6
     - The frame handoff to the queue manager was named
       ``bm_qm_frame_valid`` in two documents and ``frer_qm_frame_valid`` in
       two others.
     - low
     - The architecture and the Buffer Manager document name the path
       through FRER.
     - None.
   * - R3-7
     - The interface specification said that a core reset returns every
       counter to its reset value and that sweep drops count in
       ``RX_PORT_DROPS``, which only a port reset clears.
     - medium
     - ``RX_PORT_DROPS`` and ``TX_UNDERRUNS`` keep their values through a
       core reset (Arnhem-TSN Interface Specification, section 4).
     - ``top-default.reset_core_sweep`` counts the sweep drops.
   * - R3-8
     - Port MAC section 4 did not say which MAX_FRAME a port uses after a
       port reset.
     - medium
     - The port copies take the core's values after a port reset and the
       reset values after a core reset (Port MAC, section 4, and Interface
       Specification, section 4).
     - ``top-default.reset_core_config``, ``unit-mac`` case
       ``core_reset_registers``.

1.7 Review of the three frame FIFOs and the ranked reader
---------------------------------------------------------

The three frame FIFOs chosen at admission and the reader's ranks were
reviewed from the documents by a reviewer who had no part in them. The
findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R4-1
     - A class-4 unicast of a stream waits in the bulk FIFO behind 12
       broadcasts when software clears PMAC_MASK bit 4 of its port. The next
       frame of the stream goes to the express FIFO and is linked about 100
       cycles before it, so the port sends the stream out of order.
     - medium
     - None. A move to a FIFO expanded earlier can reorder the moved
       queues, which Arnhem-TSN Queue Manager, section 2.4 and the
       known-issues list state.
     - None. ``top-large.mask_write_load`` moves only classes without
       traffic.
   * - R4-2
     - PRIORITY_MASK applies to every port, so a class that carries a
       reserved stream on one port and an unpoliced broadcast flood on
       another fills the reserved FIFO. Eleven ports of class-7 unicast at
       line rate and one port flooding class-5 broadcasts with
       PRIORITY_MASK 0xE0 offer 327 million reserved copies a second
       against about 286 million of expansion.
     - medium
     - None in hardware. The rule for software keeps to PRIORITY_MASK the
       classes of reserved streams, whose rate their meters bound
       (Arnhem-TSN Queue Manager, section 2.3). Listed in the known-issues
       list.
     - None.
   * - R4-3
     - An express frame of a class in PRIORITY_MASK in the twelve-port
       build: the derived arbitration terms alone exceed the residence
       target, and a port whose preemptable frame has been read in full is
       idle for the frame start limit, so its express frame can wait for
       ten busy ports to read frames of 9,216 bytes (up to 7,168 ns).
     - high
     - None. Both are in the known-issues list with their derived figures.
     - ``top-large.residence_loaded`` and ``residence_starts`` (worst
       191.4 ns with every other port transmitting) do not reach either
       case.
   * - R4-4
     - A starting express channel ranks below channels at the pins, so
       eight express starts behind draining preemptable frames could wait
       about 200 cycles against the 68 of Egress Scheduler section 6.2.2.
     - high
     - A start ranks above every frame at the pins that holds four words or
       more, until four words of it are issued (Arnhem-TSN Buffer Manager,
       section 5). Section 6.2.2 counts the fill share, and the reset values
       of LATENCY_SPREAD include it.
     - ``top-default.gate_start_burst`` failed with this reader and with
       the one before it, because the MAC merge queue kept the preemptable
       FIFOs nearly empty and the lines at the urgent rank. It passes since
       a preemptable line is urgent only while its FIFO and queue hold
       under five words (``mac_bm_pmac_reserve``, Buffer Manager, section
       5). ``top-default.gate_hold`` with ``+sch_latency`` passes.
   * - R4-5
     - The MAC merge queue takes up to 9 words from the preemptable FIFO
       before its frame starts, so a preemptable frame waiting behind an
       express frame was taken to be at the pins and ranked urgent, which
       gave up to 136 reads in the default build to lines that were not
       draining.
     - high
     - A preemptable channel is at the pins only while the port's progress
       report ``mac_bm_pmac_busy`` is high (Arnhem-TSN Buffer Manager,
       section 5).
     - ``top-large.flood_preempt_off`` with ``SEED=3`` (transmit underrun
       before the fix, passes after, as do seeds 1 and 2).
   * - R4-6
     - The known-issues list recorded that a reader serving frames at the
       pins first underran at the same time as the old one, which
       contradicts the claim of the service bound.
     - high
     - That reader counted the words held against a 32-word FIFO while the
       port FIFOs hold 16, so no frame was ever marked at the pins.
       ``PORT_TX_FIFO_DEPTH`` and ``CPU_TX_FIFO_DEPTH`` now give both depths.
     - ``top-large.flood_preempt`` and ``flood_preempt_off`` (seeds 1 to 3).

1.8 Review of the per-port expansion, the start order and the start threshold
-----------------------------------------------------------------------------

The per-port copy expansion of the queue manager, the order of frame starts
in the reader and the start threshold of the port MAC were reviewed from
their documents and RTL, while they were being made, by a reviewer who had
no part in them. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R5-1
     - Twelve ports. On ten of them the guard hold suspends a preemptable
       frame before a window that opens only class 5, and an eleventh port
       is idle with a class-5 frame. The idle port's start waits until the
       suspended frames resume after the window, which exceeds the bound of
       Egress Scheduler section 6.2.2. While a start waits, a busy port
       sends express frames only within its budget of 512 bytes. The first
       1,518-byte class-5 frame of each held port spends that budget, so
       the second also starts after its gate has closed. A port whose
       ``TX_ENABLE`` is clear keeps a started frame, and so its port busy,
       in the same way.
     - high
     - The scheduler's hold goes to the reader (``sch_bm_hold``), and a
       held port starts express frames without the budget (Buffer Manager,
       section 5.2), so its express frames keep their window. The idle
       port's start still waits for the hold, or for ``TX_ENABLE``, and the
       known-issues list names that wait.
     - No test yet.
   * - R5-2
     - Twelve ports. Ten ports are busy with 9,216-byte preemptable frames,
       and an idle port waits for a start. One busy port sends a 1,518-byte
       express frame during the wait, which spends its express budget. A
       64-byte express frame arrives there after that frame has left. It
       waits until its port has read the rest of its preemptable frame or
       the idle port starts, several microseconds. Its residence therefore
       exceeds 381.1 ns although its line holds only a preemptable frame.
     - high
     - Open, and named in the known-issues list. Express starts on a busy
       port must not wait for the start order, and the bound of the wait
       must count the line time that they add.
     - No test yet.
   * - R5-3
     - The bound of the wait counts the express frames charged during the
       wait and the rest of one preemptable frame. It leaves out frames
       that were read in full before the wait began and still wait ahead
       on the line, in the transmit FIFOs and the MAC merge queue. Take
       frames of up to 1,518 bytes, with 13 words of an express frame and
       24 words of a preemptable frame still queued. Four 64-byte express
       frames and one 1,518-byte express frame are sent in the wait. The
       port stays busy for about 3.5 us against the bound then stated,
       2,687.6 ns.
     - medium
     - The bound of Egress Scheduler section 6.2.2 counts up to 41 such
       words, 1,360 bytes, and the reset values of LATENCY_SPREAD and the
       value allowed for frames of 1,518 bytes follow it (see R5-7).
     - None. The figures are derived.
   * - R5-4
     - ``FRAME_PORT_LIMIT`` accepts 1 to 10 in every build. Set to 1 in
       the eight-port build, it makes a frame picked at a gate opening wait
       for another port's frame, about 2.3 us for 1,518 bytes. The reset
       LATENCY_SPREAD of 209 ns assumes no such wait, so a frame picked in
       a short window can cross the close.
     - medium
     - Egress Scheduler section 6.2.2 counts the wait in every build, and
       section 6.2.3 gives the start terms that software adds to
       LATENCY_SPREAD when it lowers ``FRAME_PORT_LIMIT``.
     - None.
   * - R5-5
     - PRIORITY_MASK 0xC0 and PMAC_MASK 0x4F on every port, so class 6 is
       reserved and preemptable. A 64-byte class-5 express broadcast
       arrives every 4 cycles. With a port's express copies taken ahead of
       its preemptable reserved copies, the class-6 entry at the head of
       the reserved FIFO waits while the flood lasts. The FIFO fills behind
       it, and admission refuses reserved copies of every class to every
       port.
     - high
     - A port takes its reserved copies of preemptable classes ahead of
       its express copies while the reserved FIFO holds ``(2 x NUM_PORTS +
       1) / 2`` frames or more (Arnhem-TSN Queue Manager, section 2.3).
     - ``unit-qm`` case ``reserved under flood``. On the unit bench, 282 of
       300 reserved copies were refused before the fix, and none after,
       with at most 9 of 21 entries held.
   * - R5-6
     - An express copy can now reach its queue head up to ``2 x NUM_DEST +
       4`` cycles later than before, one round of all ports. With that
       added, the derived latency terms exceed the residence target of
       381.1 ns by 16.3 ns at eight ports and by 87.4 ns at twelve.
     - medium
     - None in the queue manager alone, because the other terms belong to
       the scheduler and the reader. The known-issues list gives these
       figures.
     - None. The figures are derived (Queue Manager, section 2.3, and
       Egress Scheduler, section 6.2.3).
   * - R5-7
     - The 41 words of R5-3 are counted with the FCS, preamble and gap of
       two frames. They can belong to many short frames, 7 of 64 bytes in
       the express FIFO and 11 in the preemptable FIFO and queue, which take
       1,584 bytes and the first word of the next frame on the line, 256
       bytes (205 ns) more than the 1,360 counted.
     - low
     - Open, and named in the known-issues list. The term must count 24
       bytes for every two queued words, or bound the complete frames that
       the FIFOs hold.
     - None. The figures are derived.
   * - R5-8
     - PMAC_MASK 0x01 on every port and PRIORITY_MASK 0xC1, so class 0
       carries reserved streams and is preemptable. Each of six ports sends
       a class-1 express broadcast to every port but E and a class-0
       unicast to E, and then a class-4 unicast to E follows. E takes
       the six class-0 copies first, one round of all ports each, although
       on the line the express frame would pass them. In the twelve-port
       build ten such copies, with ten broadcasts, cost about 240 cycles
       (530 ns), which exceeds the residence target of 381.1 ns.
     - high
     - Express copies go ahead of preemptable reserved copies while the
       reserved FIFO holds fewer than ``(2 x NUM_PORTS + 1) / 2`` frames
       (R5-5). Above that level the wait remained. Section 1.9 (R6-6)
       bounds it to two such copies.
     - ``unit-qm`` case ``burst ahead``, with six class-0 broadcasts ahead
       under PRIORITY_MASK 0xC1. A separate run of the unit bench with the
       case above had the class-4 copy at its queue head after 71 cycles
       before the fix, 21 after, and 11 without the class-0 copies.
   * - R5-9
     - A resumed fragment now waits for four words in hand or its last word
       (Port MAC, section 3.5.3). Egress Scheduler section 6.2.1 still
       bounds the release of ``sch_mac_hold`` to a resume at 25.6 ns,
       because the queue of a suspended frame is full, and the latency
       probe checks every release against that bound. A hold that cuts a
       frame with three words in hand and is released at once leaves the
       resume waiting for the reader.
     - low
     - Section 6.2.1 bounds a resume by the release path only once four
       words are in hand, and says that a resume after a short hold also
       waits for the reader. The probe still judges every release by the
       release path, which the known-issues list names.
     - ``unit-mac_tx`` case ``resume_starved`` holds such a resume for 200
       core cycles. No top-level run yet.

The MAC's start threshold and resume rule (Port MAC, sections 3.2 and
3.5.3) gave no finding in the MAC itself. The cases worked were
``TX_THRESHOLD`` 0 to 3, frames of two, three, and four or more words, and a
resumed fragment. R5-9 is the one place where they conflict with the
scheduler's document.

1.9 Review of port parking, express starts at the limit and the turns of the reserved FIFO
------------------------------------------------------------------------------------------

The parking of ports whose lines cannot drain, the express starts at the
frame start limit, the stop input of the port MAC and the turns between
express and preemptable reserved copies in the queue manager were reviewed
from their documents and RTL, while they were being made, by a reviewer who
had no part in them. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R6-1
     - Twelve ports at the limit. The victim of an express start was the
       lowest busy port with a preemptable frame, also one whose preemption is
       not active (PMAC_MASK 0x0F, MM_CONTROL 0). Its 9,212-byte frame is sent
       with SMD-E and cannot be cut, so the stop is acknowledged only at its
       end, up to 7.4 us later, and no other victim was tried while a stop of
       any cause was unacknowledged.
     - high
     - A victim needs active preemption (``mac_bm_preempt_active``), no hold,
       five words in its preemptable FIFO and merge queue and no express work,
       and only the token blocks the choice (Arnhem-TSN Buffer Manager,
       section 5.2). The express frame starts beside its victim without
       waiting for the cut. A victim whose preemption has just been disabled
       is named in the known-issues list (section 4.4).
     - ``unit-bm`` phase ``park express`` (express frames 6 and 7 cycles from
       job to first word, bound 150). No top-level run of the case.
   * - R6-2
     - Express requests at the limit were served by port index. Port 0, idle
       with a preemptable frame waiting, receives 64-byte express frames at
       line rate, and port 11 one express frame. Every swap went to port 0, so
       port 11 waited for as long as the flood lasted.
     - high
     - Express requests are served by the age of the request (Arnhem-TSN
       Buffer Manager, section 5.2).
     - None.
   * - R6-3
     - A swap cost the victim's stop and cut before the express frame could
       start, 11 core cycles with the victim's line idle, up to 46 when its
       fragment had just begun and about 119 at ADD_FRAG_SIZE 3, and swaps ran
       one at a time. With ``FRAME_PORT_LIMIT`` 1 in the default build and
       express frames to seven waiting ports within 40 ns, the seventh could
       wait for seven swaps, 171 to 716 ns.
     - high
     - The express frame starts at once beside its victim, and up to two ports
       beyond the limit are counted until their victims are parked (Arnhem-TSN
       Buffer Manager, section 5.1). The reads beside a victim at an
       addFragSize above 0 are named in the known-issues list (section 4.4).
     - ``make top-large.residence_start_order``, seeds 1 and 2, passes with
       the parking reader (worst 231.6 ns). Acknowledgement times from ``make
       unit-mac_tx`` (Arnhem-TSN Port MAC, section 3.6). The sums are derived.
   * - R6-4
     - Every busy port held by the scheduler was parked, also when no port
       waited, so its resume needed the reader's release before the MAC's stop
       synchronizer, 28.1 to 34.5 ns from the fall of ``sch_mac_hold`` against
       the 25.6 ns of Arnhem-TSN Egress Scheduler, section 6.2.1. When the
       holds of eleven parked ports end together in the twelve-port build, the
       eleventh, always the highest port, resumes only when one of the ten
       ends its frame, up to 7.4 us into its window.
     - high
     - A hold or a clear ``TX_ENABLE`` parks a port only while a port that is
       not parked waits, so an uncontended hold resumes as before. The resume
       of a parked port through the start order and the joint release beyond
       the limit are stated in Egress Scheduler, section 6.2.1, and named in
       the known-issues list (section 4.4).
     - ``make top-large.start_limit_hold``, seed 1, passes, but its latency
       probe reports port 11 taking 1,693.5 ns from the release to its start
       against 25.6 ns, which fails the run with ``+sch_latency``. ``make top-
       default.gate_hold`` with ``+sch_latency``, seed 1, passes, with free-
       line releases of 19.3 to 22.4 ns.
   * - R6-5
     - No port is a victim while every counted port has express work. With ten
       busy ports sending 1,518-byte express frames, an express frame to an
       idle port waits until a busy port's express frame ends, about 1.2 us.
     - high
     - Open, and named in the known-issues list (section 4.4).
     - None. The figures are derived.
   * - R6-6
     - With express and preemptable reserved copies taken strictly in turn, a
       port under express load took a preemptable reserved copy on every
       second pick only. In the unit case of a class-5 flood every 4 cycles
       with class-6 broadcasts to ports with PMAC_MASK 0x4F every 30 cycles,
       the 64-byte line rate, and class-7 unicasts, 23 of 1,200 reserved
       copies were refused, 2 of them of class 7. Expansion with group 3 first
       refused none.
     - high
     - While express copies to a port wait in two entries of the express FIFO
       or more, the port takes two preemptable reserved copies for each
       express copy (Arnhem-TSN Queue Manager, section 2.3). The twelve-port
       build still refuses copies under the broadcast variant, as does
       expansion with group 3 first, which the known-issues list names
       (section 4.5).
     - ``unit-qm`` case ``reserved under flood``, which now includes the
       broadcast variant, seeds 1, 2, 3 and 7: none of 1,500 refused, peak 9
       of 21. The bench compiled for twelve ports refused 408 of 2,300 (23
       with group 3 first).
   * - R6-7
     - A held port whose express frames came back to back always had an
       express job queued, so it was never parked, and it had no express
       budget. Ten such ports kept a frame start on an idle port waiting for
       as long as their express streams lasted, 24 us in a Set-And-Hold-MAC
       window of that length in the twelve-port build, against 16,403 ns of
       MIN_LATENCY plus LATENCY_SPREAD.
     - high
     - The express budget applies to held ports, and a held port that has
       spent it parks between express frames (Arnhem-TSN Buffer Manager,
       section 5.2).
     - None.
   * - R6-8
     - Each express frame of a port idle at the limit took a victim, always
       the lowest-indexed candidate, whose preemptable frame is cut and waits
       in the start order. A stream of 64-byte express frames to one port cuts
       the same victim after each of its releases, so that port sends little
       more than its minimum fragments, also when its preemptable class
       carries a reserved stream.
     - high
     - Victims are taken in turn after the last one (Arnhem-TSN Buffer
       Manager, section 5.2). Every express request at the limit still cuts
       one victim, which the known-issues list (section 4.4) names.
     - The copy of ``unit-bm`` named under R6-10, run on the reader with
       victims in turn, seed 1: two express requests took ports 1 and 2 in
       turn, not port 0 twice.
   * - R6-9
     - The port MAC's stop input is not connected in ``arn_switch`` on the
       MAC's branch. Merged alone, the floating stop holds ports at random,
       and make lint fails on the three missing pins.
     - high
     - The MAC's branch is merged only together with the reader's, which wires
       the three signals in ``arn_switch``.
     - ``build/top/default/arn_tb +TEST=gate_hold``, seed 1, with the MAC's
       branch alone: port 5 sent none of its class-7 frames, 136 errors, and
       ``make lint-verilator-default`` failed with PINMISSING.
   * - R6-10
     - The token is taken from the registered oldest express request, which
       still names the owner in the cycle after its express frame starts, so
       one express request takes a second token and stops a second victim.
       Both preemptable frames are cut for one 64-byte frame, and the count
       falls below the limit.
     - high
     - The token owner is taken from the present requests, and no other start
       is granted while the token is held. The ``unit-bm`` phase ``park
       express`` fails when more than one victim is stopped for its frame.
     - A copy of ``unit-bm`` on the first parking reader with a phase of its
       own (limit 5, ports 0 to 4 busy with 9,000-byte preemptable frames, a
       64-byte express frame to waiting port 5), seed 1: ports 0 and 1 stopped
       and parked, four ports counted. On the mended reader one victim (port
       1) was stopped and parked, and five ports stayed counted.
   * - R6-11
     - A victim's stop is withdrawn when an express job reaches the victim,
       but the express frame that took its place has started, so the count
       stays above the limit with no victim outstanding until a port ends its
       frame. The overlap of Arnhem-TSN Buffer Manager, section 5.1, assumes
       that every victim parks. Two such tokens with 9,216-byte express frames
       keep twelve lines draining in the twelve-port build for about 3,300
       cycles, 1.042 reads a cycle before the CPU and fill shares.
     - high
     - A victim's stop is kept until it parks, and its express frame is then
       the request of a parked port (Arnhem-TSN Buffer Manager, section 5.3).
     - The same copy of ``unit-bm`` with preemption active on port 0 only and
       a 64-byte express frame released to port 0 as its stop rose, seed 1:
       six ports counted against a limit of 5, with no victim outstanding, for
       950 of 4,000 cycles. The checker does not see it, because it tests only
       a rise of the count. On the mended reader port 0 parked with its
       express job waiting, and no cycle of 4,000 had more than five ports
       counted with no victim outstanding.
   * - R6-12
     - While the reserved FIFO is filling and other express copies to a port
       wait, two preemptable reserved copies go ahead of each of its express
       copies, so a burst of express copies to one port is linked one per
       three rounds of all ports, 173 ns in the twelve-port build, slower than
       the 67.2 ns of a 64-byte frame on the line. Behind 30 class-6 copies,
       the fourth of four 64-byte express frames to one port waits about 430
       ns more than its head bound and the line time ahead explain.
     - medium
     - Open. Arnhem-TSN Queue Manager, section 2.3, states the rate, and the
       known-issues list names the wait (section 4.5).
     - None. The figures are derived from Queue Manager, section 2.3.
