=====================================
Queue Manager
=====================================

1 Design
========

``arn_queue_manager`` keeps eight class queues for every egress port, the CPU
port included, so ``NUM_QUEUES`` is ``8 x NUM_DEST``. Queue ``q`` is egress
port ``q / 8`` and class ``q mod 8``. A queue is a linked list of
descriptors. Admitted frames wait in three frame FIFOs, each admitted copy of
a frame is expanded into one descriptor a cycle and linked to its queue, and
the schedulers dequeue one descriptor a cycle into the reader's job stream.

The unit is built from the following modules.

===================== ======================================================
Module                Function
===================== ======================================================
``arn_qm_expand``     Class maps, frame FIFOs, room, copy expansion and edits
``arn_qm_free_list``  Descriptor free stack, register cache, fresh counter
``arn_queue_manager`` Queue state, RAMs, dequeue arbitration, jobs, registers
===================== ======================================================

2 Frame FIFOs
=============

Every admitted copy waits in one of three frame FIFOs, the reserved, the
express or the bulk FIFO. Its FIFO is chosen by its class ``c`` and its egress
port ``p``, and the first row of the following table that applies gives it.

========== =============================================================
FIFO       Copy of class ``c`` to port ``p``
========== =============================================================
Reserved   ``c`` is set in PRIORITY_MASK (reset 0xC0, classes 6 and 7)
Express    PMAC_MASK of ``p`` is not 0 and ``c`` is clear in it
Bulk       Every other copy
========== =============================================================

PMAC_MASK is set per port in the port's scheduler (Egress Scheduler, section
9), which drives it to the queue manager on ``sch_qm_pmac_mask``, and is 0 for
the CPU port. A port with PMAC_MASK 0 uses no preemptable channel and has no
express copies.

2.1 Choice at admission
-----------------------

The choice is made once, by queue admission in the buffer manager, and
travels with the frame. The queue manager drives the signals in the following
table to admission. The class maps are registered from PRIORITY_MASK and
``sch_qm_pmac_mask``, so they follow a write one cycle later.

======================== =========================== ========================================
Signal                   Type                        Meaning
======================== =========================== ========================================
``qm_bm_reserved_map``   ``class_mask_t`` per        Classes whose copies to the destination
                         destination                 go to the reserved FIFO
``qm_bm_express_map``    ``class_mask_t`` per        Classes whose copies to the destination
                         destination                 go to the express FIFO
``qm_bm_fifo_room``      One bit per FIFO, indexed   The FIFO has at least four free entries
                         by ``copy_fifo_t``
======================== =========================== ========================================

Admission takes each copy's FIFO from the maps in the cycle in which it
checks the room, needs room in that FIFO only, and writes
``reserved_mask`` and ``express_mask`` into the frame record. The bulk copies
are the rest of ``admit_mask``. A frame on ``frer_qm_frame_valid`` is written,
in the same cycle, to each FIFO for which its record has copies, and the
record's masks alone decide where. A frame admitted before a mask write is
therefore placed as it was admitted, and a write needs no settling time. An
entry holds the copies of its FIFO and the multicast flag of the whole frame.

2.2 Room
--------

Each FIFO has ``2 x NUM_PORTS + 1 + 4`` entries (21 in the default build, 29
in the twelve-port build), one entry per frame. The burst it is sized for is
``2 x NUM_PORTS + 1`` frames completing within a few cycles, one a cycle,
while earlier frames are still being expanded, plus four frames in the
admission pipeline. The frame fields of each FIFO are kept in an
``arn_flop_array``, which keeps a FIFO of the twelve-port build, more than
4,096 bits, in slices under the layout flow's array limit. The copies of
each entry that are still to be linked are kept in a mask register beside
it. An entry is freed from the head of its FIFO once every copy has been
picked and read, so an entry whose copies are done keeps its place until
the entries ahead of it are freed.

The room bit of a FIFO is decoded from its own level in the present cycle, so
a copy admitted on a high bit seen three cycles or less before its frame
reaches the queue manager always finds an entry. Admission sees the bit two
cycles before. A flood of express or bulk copies is therefore refused at
admission before its own FIFO fills, and never takes room from reserved
copies.

2.3 Expansion and residence
---------------------------

Expansion picks one copy a cycle. For its reserved and express copies each
port chooses one queue, the highest class of the first group in the
following table that holds a copy to it, and offers the oldest copy of that
queue. The age of a copy is the position of its frame in its FIFO.

===== ==============================================
Group Copies to the port
===== ==============================================
1     Reserved, class clear in the port's PMAC_MASK
2     Express
3     Reserved, class set in the port's PMAC_MASK
===== ==============================================

While the reserved FIFO holds ``(2 x NUM_PORTS + 1) / 2`` frames or more (8
in the default build, 12 in the twelve-port build), a port that has copies of
both groups 2 and 3 offers group 3 for one pick after each express pick, and
for two while express copies to it wait in two entries of the express FIFO
or more. After reset group 3 goes first, and below that level group 2 goes
first. The turns keep express load from holding an entry of group 3 at the
head of the reserved FIFO, where with the finished entries behind it it
would take the room of reserved copies (section 2.2). A copy of group 3
cannot go on the line ahead of an express frame of its port, so it goes
first for only a few picks. The second pick keeps two thirds of a port's
picks for group 3 under an express flood, so that a reserved broadcast at
the 64-byte line rate finds room in the default build (section 8).

The choice is registered. It is made for each outcome of the pick in the
same cycle, the port not picked, picked with copies of its queue left, and
picked for the last one, so the pick that takes the last copy of a queue
hands over to the next queue in the following cycle and a pick of group 2
or 3 counts for the turns at once. One of the ports that offer a copy is
picked a cycle, round robin. While no port offers one, the bulk FIFO is
expanded in delivery order, lowest port first, from its head entry, or from
the entry behind it once the head is done but not yet freed. The pick is
registered, and the entry is read and the descriptor built in the next
cycle.

While descriptors are free, each copy takes one access cycle and a dequeue
can take every other access cycle. A frame delivered in cycle ``n`` with no
copy picked ahead of it shows its copy in ``qm_sch_head_valid`` in cycle
``n + 5`` when no dequeue takes the access cycle. Each copy linked before
it adds at most two cycles and a dequeue in its own access cycle one, so
with ``k`` copies linked before it the copy shows by cycle ``n + 6 + 2k``.

A reserved or express copy that its port offers from the cycle after its
delivery is linked after at most ``NUM_DEST + 1`` other copies, the two
already picked and one for every other port. It therefore shows at its queue
head by cycle ``n + 8 + 2 x NUM_DEST``, 26 cycles (57.8 ns) in the default
build and 34 cycles (75.6 ns) in the twelve-port build, however many copies to
other ports wait in any FIFO. A copy that its port does not offer at once
waits one such round for every copy that the port offers before it. These are
the older copies of its queue and the copies of a higher class of its group or
of an earlier group, also those that arrive while it waits. For an express
frame they are reserved frames of express classes to the same port, express
frames of higher classes and older express frames of its own class, and,
while the reserved FIFO is filling, one reserved frame of a preemptable class
to the same port ahead of each of these and of the frame itself, or two while
other express frames to the port wait. Its expansion wait therefore depends
neither on the traffic to other ports nor on lower express classes. An
express copy that its port would offer at once but for copies of group 3 is
linked after at most ``2 x NUM_DEST + 1`` other copies when no other express
copy to its port waits, and shows by cycle ``n + 8 + 4 x NUM_DEST``, 44
cycles (97.8 ns) in the default build and 60 cycles (133.3 ns) in the
twelve-port build. While other express copies to its port wait, it is linked
after at most ``3 x NUM_DEST + 1`` and shows by cycle ``n + 8 + 6 x
NUM_DEST``, 62 cycles (137.8 ns) in the default build and 86 cycles
(191.1 ns) in the twelve-port build.

For example, in the twelve-port build, ten 64-byte broadcasts to every port
but the egress port that complete just before a class-4 unicast put 100
copies in the express or the reserved FIFO, and the unicast still shows
within 34 cycles. So it does when eleven class-1 broadcasts to every port,
its own included, complete just before it. When the egress port preempts
class 6 and three class-6 broadcasts from each of ten ports complete just
before a class-5 unicast to it, up to 30 copies of group 3 wait at that port
while the reserved FIFO holds 12 frames or more. The unicast waits for at
most one of them and shows within 60 cycles (133.3 ns), 26 cycles more than
with no copy of group 3 ahead.

The head entry of the reserved FIFO holds the oldest copy of each of its
queues, and no entry leaves before it. Its copy to a port therefore waits
only for express copies and for reserved copies of a higher rank in the
other entries, at most one in each. While the FIFO is filling, its level
cannot fall before the head leaves, and the port takes at most one express
copy before each of its copies of group 3. The copies of the head entry are
therefore picked within ``2 x (2 x NUM_PORTS + 5)`` turns of their ports
whatever the express load, 42 in the default build and 58 in the twelve-port
build. Below the filling level express copies go first, and each reserved
frame that arrives while the head waits raises the level until the turns
begin.

Classes that carry reserved streams must be set in PRIORITY_MASK, so that
their copies find room while other classes flood (section 2.2). Their meters
keep the reserved FIFO from filling.

2.4 Queue order
---------------

Copies in one queue leave in the order in which their frames were delivered
while the masks stand still, because every copy of one queue is in one FIFO
and one group, and each port takes the copies of a queue, and its bulk copies,
oldest first. A write to PRIORITY_MASK or to a port's PMAC_MASK can move a
queue to another FIFO or group. A move to a later group of section 2.3 or to
the bulk FIFO keeps the order, and so does a move between groups 1 and 3,
because the group of a reserved copy follows the present PMAC_MASK. After a
move to an earlier group in another FIFO (bulk to express or reserved, express
to reserved), the next copies of the queue can overtake copies of it still in
the FIFO it left. The masks must therefore be written
while the express and bulk FIFOs are empty (FIFO_LEVEL bits 23:8 read 0) when
the order of the moved queues matters.

3 Descriptors
=============

Each copy gets a ``descriptor_t`` built from the frame record as follows.

================= ==========================================================
Field             Value
================= ==========================================================
``head``          Head cell of the frame
``length``        Stored frame length in bytes, FCS excluded
``tclass``        ``lookup.tclass``
``multicast``     1 when ``admit_mask`` has more than one bit set
``ingress_port``  Ingress port of the frame
``trap_reason``   ``lookup.trap_reason``
``edit``          Per copy, the rules below
================= ==========================================================

The VLAN action of a copy to port ``p`` follows the queueing and editing rules
of the interface specification. The table below gives it.

============================================= ================
Copy                                          ``vlan_action``
============================================= ================
``p`` is the CPU port, or ``record.directed`` ``VLAN_NONE``
Tagged arrival, ``untagged_mask[p]`` set      ``VLAN_STRIP``
Tagged arrival, ``untagged_mask[p]`` clear    ``VLAN_REWRITE``
Untagged arrival, ``untagged_mask[p]`` set    ``VLAN_NONE``
Untagged arrival, ``untagged_mask[p]`` clear  ``VLAN_ADD``
============================================= ================

The R-tag action of a copy to port ``p`` follows the carry mask that FRER
writes into ``lookup.frer.rtag_insert_mask`` (FRER, section 6), as the
following table states.

============================================================ ================
Copy                                                         ``rtag_action``
============================================================ ================
``p`` is the CPU port, or ``record.directed``                ``RTAG_KEEP``
R-tag present, ``p`` in the carry mask                       ``RTAG_KEEP``
R-tag present, ``p`` not in the carry mask                   ``RTAG_STRIP``
No R-tag, ``seq_assigned`` set and ``p`` in the carry mask   ``RTAG_INSERT``
No R-tag, any other case                                     ``RTAG_KEEP``
============================================================ ================

The other edit fields are the same for every copy. ``vid``, ``pcp`` and
``dei`` come from the lookup, ``rtag_seq`` from ``lookup.frer.rtag_seq``, and
``ts_request`` and ``ts_tag`` come from the record.

3.1 Edited length
-----------------

Each copy also gets its length after the edit, which is the length the egress
editor sends, FCS excluded. It is the stored length changed by the actions of
the copy's edit as the following table states, and a result below 60 bytes is
taken as 60 because the editor pads the frame to that length.

================================== ==========
Action                             Change
================================== ==========
``VLAN_ADD``                       +4 bytes
``VLAN_STRIP``                     -4 bytes
``VLAN_NONE``, ``VLAN_REWRITE``    0
``RTAG_INSERT``                    +6 bytes
``RTAG_STRIP``                     -6 bytes
``RTAG_KEEP``                      0
================================== ==========

The edited length is computed in the access cycle of the enqueue and kept in
the queue's head length, or in the link word of the copy ahead of it, so
``qm_sch_head_len`` is the head frame's length after its edit. The
descriptor's ``length`` field keeps the stored length, which the reader uses.
An ``RTAG_STRIP`` is counted as done, as the reader counts it. This is exact
because a copy is given ``RTAG_STRIP`` only when its frame carries an R-tag.

4 Storage
=========

4.1 RAMs
--------

The descriptor pool has ``NUM_DESC`` (``BUFFER_BYTES / 64``) entries. Queue
contents are kept in four one-port RAMs (``arn_ram_1rw``), listed in the
following table with their use by one enqueue and one dequeue.

============== ============================== ============================ ============================
RAM            Words                          Enqueue                      Dequeue
============== ============================== ============================ ============================
Descriptor     ``NUM_DESC``, descriptor and   Write the new descriptor     Read the head descriptor
               timestamp-valid flag
Link           ``NUM_DESC``, next pointer and Write the tail's link, when  Read the head's link
               the next copy's edited length  the queue is not empty
Free stack     ``NUM_DESC``, index            None, from the cache         None, to the cache
Timestamp      ``8 x 64``, ``timestamp_t``    Write, CPU copies only       Read, CPU queues only
============== ============================== ============================ ============================

An enqueue or a dequeue owns the RAMs for one access cycle, so every RAM sees
at most one access a cycle. When both wait, the dequeue goes first, and an
enqueue that was refused in one cycle goes in the next. Sustained traffic
needs at most 208 million enqueues a second (one port flooding 64-byte frames,
seven ports of unicast) and at most 119 million dequeues a second (eight ports
sending 64-byte frames), 327 million access cycles of the 450 million
available.

The link word holds the edited length of the copy it points to, so one read
gives both the next head and its length, and the scheduler's head state is
reloaded without a second read.

4.2 Free list
-------------

Free descriptor indices are kept on a stack in the free-stack RAM, below a
cache of eight registers, and above a fresh counter. The fresh counter holds
the indices that were never handed out since reset, from its value up to
``NUM_DESC - 1``. An enqueue takes its descriptor from the cache, a dequeue
returns its descriptor to the cache, and neither touches the RAM. The cache
is refilled one index a cycle with one cycle of latency while it holds fewer
than four indices including those in flight, from the RAM while the stack
holds any and from the fresh counter when it is empty. The cache spills one
index a cycle to the RAM while it holds more than six. Refill from the RAM and
spill are the only RAM accesses, one a cycle at most, so allocation keeps up
with one enqueue every cycle. The stack can never hold more indices than the
fresh counter has handed out, which the bound checker asserts.

The stack RAM needs no initialisation, because an index enters it only when it
is returned. ``qm_init_done`` rises in the first cycle after reset, and the
cache fills from the fresh counter in the next four cycles. When the pool is
empty, expansion waits, the frame FIFOs fill and admission sees
``qm_bm_fifo_room`` fall.

5 Queue State and Timing
========================

Head pointer, tail pointer, head length, head-valid flag and descriptor count
of every queue are registers. ``qm_sch_head_valid`` and ``qm_sch_head_len``
come straight from them, the head length being the edited length of
section 3.1.

A dequeue request is held until ``qm_sch_deq_ready``, which is high in the
cycle the request is granted. The arbiter grants at most one request a cycle,
round robin over the ``NUM_DEST`` requesters, and only a request whose queue
shows a head. The cycles after a grant in cycle ``n`` are listed below.

============ ==============================================================
Cycle        Event
============ ==============================================================
``n``        ``qm_sch_deq_ready`` high
``n + 1``    ``qm_sch_head_valid`` of the queue low, RAMs read
``n + 3``    ``qm_bm_job_valid`` pulse, and ``qm_mgmt_cpu_meta_valid`` for
             a CPU queue. ``qm_sch_head_valid`` high again with the next head
             when the queue holds one
============ ==============================================================

Two grants to one queue are therefore at least three cycles apart. The job
carries the channel ``2p`` (express) or ``2p + 1`` (``sch_qm_deq_pmac``) of
port ``p``, ``CPU_CHANNEL`` for the CPU port, and ``sch_qm_deq_discard``.

A link to an empty queue shows its head in the cycle after the link. An
enqueue and a dequeue of the same queue can meet in any order with any number
of entries queued. When the dequeue takes the last entry, the enqueue that
follows starts a new list. When the dequeue is still reloading the head, the
enqueue appends at the tail, which the dequeue does not change.

6 CPU Timestamps
================

The CPU port has one timestamp FIFO of 64 entries per class queue, kept in the
timestamp RAM. A copy linked to a CPU queue pushes the frame's timestamp, and
the dequeue of that queue pops it and sends it with the descriptor's
``trap_reason`` and ``ingress_port`` on ``qm_mgmt_cpu_meta``. A copy linked
while its FIFO holds 64 entries gets no entry. It is still queued and sent,
its sideband carries a timestamp of 0, and ERRORS.TS_LOST is set.

7 Register Map
==============

Offsets are byte addresses inside the queue manager block. Every register is
32 bits wide. Bits not listed read as 0 and ignore writes. An unknown offset
and a write to a read-only register answer with error 1.
The registers are listed in the following table.

=============== ============= ====== ============ =============================================
Offset          Name          Access Reset        Description
=============== ============= ====== ============ =============================================
0x0000          PRIORITY_MASK RW     0x000000C0   Bits 7:0, classes whose copies to every port
                                                  go to the reserved FIFO. Every class that
                                                  carries reserved streams must be set
                                                  (section 2.3)
0x0004          STATUS        R      0x00000000   Bit 0, ready (``qm_init_done``)
0x0008          ERRORS        RW1C   0x00000000   Bit 0 FIFO_OVERFLOW, a frame arrived at a full
                                                  frame FIFO and was lost. Bit 1 TS_LOST, a CPU
                                                  copy was linked with its timestamp FIFO full
0x000C          FREE_DESC     R      0            Free descriptors, ``NUM_DESC`` after reset
0x0010          FIFO_LEVEL    R      0x00000000   Bits 7:0 reserved FIFO, bits 15:8 bulk FIFO,
                                                  bits 23:16 express FIFO, frames held
0x0014          FIFO_PEAK     RW     0x00000000   Bits 7:0, 15:8 and 23:16, highest level of
                                                  each FIFO. A write restarts all three from
                                                  the present level
0x0018          PARAMS        R      build        Bits 7:0 frame FIFO depth, bits 15:8
                                                  timestamp FIFO depth, bits 23:16 ``NUM_QUEUES``
0x1000 + 4 x q  QUEUE_COUNT   R      0x00000000   Descriptors in queue ``q``, for ``q`` below
                                                  ``NUM_QUEUES``
=============== ============= ====== ============ =============================================

8 Verification
==============

The unit testbench ``dv/unit/qm`` runs with ``make unit-qm``. Its model keeps
every queue in order and computes each descriptor and edit from the frame
record. It checks every job, every CPU sideband word and, in every cycle, the
head length of every queue that shows a head against the edited length it
computes from the edit rules. It places every copy by its own copy of the rule
of section 2, and in every cycle checks the class maps against that rule once
a change has had three cycles to settle, and the room bit of each FIFO against
that FIFO's level. A checker bound into ``arn_qm_expand`` asserts the
occupancy of each frame FIFO, and that every pick takes a copy still to be
linked, with no copy of an earlier group or a higher class of its group to
that port waiting and no older copy of its queue, and a bulk copy only while
no reserved or express copy waits. The checker keeps each port's turn
between groups 2 and 3 from the picks, and it asserts that an express copy
waits for at most one copy of group 3 of its port, or two while other
express copies to the port wait, and, while the reserved FIFO is filling, a
copy of group 3 for at most one express copy. The run
fails unless head lengths of every VLAN action and padded heads have been
checked. The cases are listed below.

======================= =====================================================
Case                    Checks
======================= =====================================================
registers               Reset values, unknown and read-only offsets
edit length             The design's edited length function for every VLAN and
                        R-tag action, lengths 0 to 199 and 9,000 to 9,222
random                  Multicast masks, all requesters, discard dequeues,
                        random request gaps, one frame in four of 60 to 70
                        bytes so that stripped copies are padded
same queue              A link and a grant of one queue in the same cycle with
                        one, two and more entries queued
room and priority       Room falls before the bulk FIFO overflows, the
                        reserved and express FIFOs keep their room, a reserved
                        copy behind a full bulk FIFO of broadcast frames
                        reaches its queue head within six cycles
express copies          One port preempting classes 0 to 3, a bulk broadcast
                        from every port but one, then an express unicast of
                        class 4 and of class 5 reaches its queue head within
                        six cycles. A frame with express copies to two ports
                        and bulk copies to two others has its express copies
                        at their heads within seven cycles and its bulk copies
                        behind the broadcasts
express flood           Ports 1 to 7 preempting classes 0 to 3, express
                        broadcasts every cycle with a reserved unicast every
                        fourth. No reserved copy is refused, and a reserved
                        copy offered with the express FIFO past its threshold
                        reaches its queue head within the bound of section
                        2.3 (26 cycles)
mask change             With the bulk FIFO at its room threshold, a port stops
                        preempting while express frames to it arrive every
                        cycle, at four offsets. No frame FIFO overflows and
                        every copy keeps its queue order
mask write at threshold Every FIFO at its room threshold and, in three of
                        four trials, one of them past it. PRIORITY_MASK and a
                        PMAC_MASK are written while frames with copies in
                        every FIFO arrive each cycle. A copy finds no room
                        only when its own FIFO is past the threshold, the FIFO
                        past it refuses copies, no FIFO overflows and every
                        copy keeps its queue order
burst ahead             PMAC_MASK 0x01 on every port and dequeues on every
                        port but one. Broadcasts from six ports to every
                        port but that one, their own and the CPU port
                        complete one a cycle, then a unicast to it follows.
                        It reaches its queue head within the bound of section
                        2.3 (26 cycles) with class-1 broadcasts and a class-4
                        unicast, PRIORITY_MASK 0xD0 with class-6 broadcasts
                        and a class-4 unicast (both reserved), and class-7
                        broadcasts and a class-5 unicast. So it does when the
                        broadcasts also go to its port, with PRIORITY_MASK
                        0xC1 and class 0 (reserved and preemptable there) and
                        with class 1
reserved under flood    PMAC_MASK 0x4F on every port, so class 6 is reserved
                        and preemptable, every port dequeueing, and a class-5
                        express broadcast every fourth cycle that keeps the
                        express FIFO at its threshold. Class-6 frames and
                        class-7 unicasts to another port, each every 30
                        cycles, are never refused, in one run with class-6
                        unicasts to one port and in one with class-6
                        broadcasts to the ports of the flood
express behind          PMAC_MASK 0x4F at one port, three class-6 broadcasts
preempted               from each of six other ports, then a class-5 unicast
                        to it with the reserved FIFO at its filling level or
                        above, at four offsets. The unicast reaches its queue
                        head within the bound of section 2.3 behind one copy
                        of group 3 (44 cycles). Then two unicasts in a row
                        at two offsets, the first of which reaches its head
                        within the bound behind two (62 cycles)
preempted head under    PMAC_MASK 0x4F at four ports and class-5 frames to
express                 them in every free cycle. A class-6 unicast to one of
                        them heads the reserved FIFO, class-7 unicasts to
                        other ports follow every sixth cycle, and the class-6
                        copy reaches its queue head within 44 cycles of the
                        FIFO reaching its filling level, with no reserved
                        copy refused
turns at one port       PMAC_MASK 0xCF at one port, the only one with copies
                        in the frame FIFOs. A class-6 unicast heads the
                        reserved FIFO, class-7 unicasts behind it hold the
                        FIFO above its filling level, and class-5 unicasts
                        every second to fourth cycle, with the port picked in
                        consecutive cycles, reach their queue heads within 44
                        cycles
timestamp overflow      70 copies to one CPU queue, the last six with
                        timestamp 0, TS_LOST set and cleared
pool exhaustion         One copy linked every cycle, expansion stops with the
                        pool empty, FREE_DESC and every QUEUE_COUNT back to
                        their reset values
======================= =====================================================
