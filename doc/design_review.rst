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
     - None yet. Stream gates are not built.
   * - DR-2
     - A red jumbo frame of a metered stream is charged cell by cell to a
       queue's reservation while it arrives, so a reserved stream to that
       queue loses frames.
     - high
     - Arriving cells are charged to a per-channel in-flight allowance.
       Queues are charged only at completion, after the drop verdicts.
     - ``unit-bm``, phase ``isolation``: policed jumbo frames to a reserved
       queue while a flood fills the shared pool, every reserved copy
       admitted. The top-level isolation test with a metered stream needs the
       policing unit and does not exist yet.
   * - DR-3
     - A preemptable frame that fits before its gate closes is preempted and
       its remainder ends after the close.
     - high
     - The port scheduler owns the line and asserts hold when a preemptable
       remainder no longer fits.
     - None yet. The MAC merge sublayer and the gate control list are not
       built.
   * - DR-4
     - Copy A of a sequence number is recorded by FRER and then dropped at
       admission, so copy B is eliminated and the number is lost.
     - high
     - Superseded by R2-1: admission runs before the recovery decision.
     - ``make model``, runs ``frer_fixed_*`` pass and ``frer_arch_*`` fail
       as expected. No RTL test yet, because FRER is not built.
   * - DR-5
     - One chain released at the link RAM round trip frees about one cell in
       four cycles, while drops can need one a cycle.
     - high
     - The release engine interleaves eight chains and frees one cell a
       cycle. Cells awaiting release count as used.
     - ``unit-bm``, phase ``release``: minimum frames all dropped at one
       write a cycle, release backlog bounded. Top level: ``drop_storm``, which
       fails today and is in the known-issues list.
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
       Top level: ``reset_core`` passes. ``reset_port`` fails today and is
       in the known-issues list.
   * - DR-7
     - A frame passes the fit test against the old gate list and runs into
       the new list's closed window, and a jumbo frame in a class open across
       many short entries blocks its queue for ever.
     - high
     - A frame longer than its class's maximum SDU is discarded at the queue
       head and counted. The open time after each entry is precomputed at
       commit.
     - ``unit-sched`` case ``max SDU``. The precomputed open time needs the
       gate control list, which is not built, so that part has no test yet.
   * - DR-8
     - Two ways of 128 four-entry buckets cannot hold 1,024 streams.
     - high
     - Twice as many slots as streams plus an eight-entry stash, and a
       refused insert is reported and counted.
     - None yet. Stream identification is not built.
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
     - Line rate at every size is specified up to ten ports. The CPU channel
       is guaranteed one word in every 32 cycles.
     - ``unit-fwd`` case ``arbiter``. Top level: ``port_scaling`` on the
       twelve-port build, which fails today and is in the known-issues
       list.
   * - DR-11
     - A fixed latency register cannot place gate transitions at the pins,
       because the selection-to-pins latency varies by a few cycles.
     - medium
     - The gate list is evaluated at PTP time plus the minimum latency, and
       the spread is included in every guard band.
     - None yet. The gate control list is not built.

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
       FRER-D) and the fixed one passes. The RTL test waits for FRER.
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
     - Two frame FIFOs, the priority classes served first, and best-effort
       copies refused at admission while their FIFO is nearly full.
     - ``unit-qm`` cases ``priority`` and ``room``.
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
