=====================================
Buffer Manager
=====================================

1 Design
========

``arn_buffer_manager`` holds every frame in a shared buffer of ``NUM_CELLS``
cells of 32 bytes. The cells are spread over ``NUM_BANKS`` (4) one-port data
banks, and a cell address keeps its bank in the low bits. Each cell entry holds
the frame data and the address of the next cell of the frame, written in the
same access. In each cycle the unit performs at most one data write (ingress)
and one data read (egress), always on different banks.

The unit is built from the following blocks.

======================= ====================================================
Module                  Function
======================= ====================================================
``arn_bm_write``        Pre-allocated cells, allocation bank, write stage, init sequence
``arn_bm_free_stack``   Free cells of one bank, a register cache over a stack RAM
``arn_bm_admission``    Completion records, queue and pool counters, drop statistics
``arn_bm_refcount``     Copies admitted and copies departed per multicast frame
``arn_bm_release``      Link RAM and the chain-walking release engine
``arn_bm_reader``       Job FIFOs, channel choice, data reads towards the editor
``arn_bm_regs``         Register block on the register bus
======================= ====================================================

2 Writes and Allocation
=======================

Every ingress channel holds one pre-allocated cell. A write on
``fwd_bm_wr_valid`` is never stalled. It goes to the channel's pre-allocated
cell, the cell taken from a free stack in the same cycle is stored as the next
pointer, and the channel keeps that new cell as its pre-allocated cell. The data
bank and the link RAM are written one cycle after the request, and
``bm_fwd_wr_cell`` holds the used cell address in that cycle. A write that
finds no free cell is cut instead (section 2.2).

2.1 Allocation bank
-------------------

The allocation bank is the bank with the most free cells, among the banks
that are ready. Ties go to the first bank at or after a rotation pointer, which
moves past the bank used by each allocation. The choice is registered, so it is
made on the free counts of the previous cycle. A bank is ready when its stack
cache will still hold a cell after the pop of the current cycle, or when a fill
from its stack RAM is on its way. In the cycle of the choice the chosen bank can
lose one cell and any other bank can gain two, so the following bound holds.

At every allocation, the chosen bank has at most three cells more in use than
any other bank that was ready in the previous cycle.

A write in cycle ``t`` finds a cached cell whenever a cell was free at the
start of cycle ``t - 1`` besides the one taken in that cycle, down to the last
free cell of the buffer. A cell freed in cycle ``t - 1`` can be allocated from
cycle ``t + 1``. Admission keeps two cells out of the shared pool, so that
while every channel stays within its in-flight allowance at least two cells
are always free and no write finds an empty cache. The unit test takes the
buffer down to its last free cell with back-to-back writes (``make unit-bm``).

The allowance is not enforced at the write. A channel that starts its next
frame before the record of its previous frame arrives still counts the
previous frame in ``CHANNEL_INFLIGHT``, and a reservation lowered under
traffic keeps charges that the shared pool no longer covers (section 3.4).
Either can take the buffer to its last cell.

A bank's use grows only by allocation, so cells that wait in the buffer for a
long time are spread evenly over the banks whatever the mix of waiting and
departing frames. Plain rotation over the banks does not have this property.
When one frame size waits and another leaves at once, the waiting cells can
gather in some banks until every write falls on the remaining bank, whose one
port cannot then carry both the writes and the reads.

2.2 Cut frames
--------------

A write cut in cycle ``t`` finds no bank ready for allocation, so no cell was
free at the start of cycle ``t - 1`` besides the one taken then. A cut write
stores nothing and takes no cell, and every later word of its frame is cut
too, even when cells have been freed by then. The channel keeps its
pre-allocated cell, so the cells stored before the cut still link to the head
of the channel's next frame and the channel's chain stays whole.
``bm_fwd_wr_cut`` is high with ``bm_fwd_wr_cell`` one cycle after every cut
write, and ``bm_fwd_wr_cell`` then holds the pre-allocated cell, which is the
head of a frame cut at its first word.

``arn_forward`` counts only the stored words in the record's ``cells`` and
completes a frame with a cut word as dropped, with reason ``DROP_QUEUE_FULL``
and an empty destination mask. Admission admits no copy and hands the stored
cells to the release engine, and cut words never enter ``CHANNEL_INFLIGHT``.
A frame cut at its first word has no stored cell, and the release engine
ignores it, because its head is the head of the channel's next frame. The
frame is counted once, in RX_QUEUE_FULL of its ingress port (Arnhem-TSN
Statistics, section 2.1), and not in QUEUE_DROP.

The unit test takes the buffer down to 100 free cells with frames whose
records are held, then writes a 9,000-byte frame on channel 0 followed at once
by a 60-byte frame on the same channel. The test predicts every cut word from
its own count of taken cells. The jumbo frame is cut at the last cell, the
short frame at its first word, and every cell returns to the free stacks when
the records drop them. The run cuts 1,037 words of 18 frames, and the jumbo
frame keeps 21 of its 282 cells (``make unit-bm``, phase ``last cells``).

2.3 Free stacks
---------------

The free cells of each bank form a stack in a one-port RAM of ``BANK_CELLS / 2``
words, each word holding two cell indices, below a register cache of 16
entries. A stack can take one pop and two pushes in every cycle. The cache spills
two entries to the RAM when it holds 12 or more and fills two entries from the
RAM when it holds 4 or fewer. One RAM access moves two entries, which covers
the worst net change of two cells a cycle.

2.4 Link RAM
------------

The link RAM holds a second copy of every next pointer, written with the data,
and is read only by the release engine. It is banked like the data, as four
one-port RAMs, because the RAM macros of the ASAP7 flow are one-port and the
link RAM has ``NUM_CELLS`` entries. The write always takes its bank, and the
release engine reads a bank that is not written in that cycle. Allocation
spreads the writes over all banks, so a chain outside the written bank is
normally ready.

3 Admission
===========

3.1 In-flight allowance
-----------------------

While a frame arrives, each written cell is counted against its channel
(``CHANNEL_INFLIGHT``). The channel's allowance (``CHANNEL_ALLOWANCE``, 288
cells by default) is set aside from the shared pool, so an arriving frame and a
frame that policing later drops never touch a queue's reservation. At
completion the frame's cells leave the in-flight count.

3.2 Copy admission
------------------

A completion record on ``psfp_bm_rec_valid`` in cycle ``r`` is decided in
cycle ``r + 1`` and appears on ``bm_frer_frame_valid`` in cycle ``r + 2``. One
record can be decided in every cycle. A frame with
``drop`` set admits no copy. Otherwise each destination ``d`` of
``lookup.dest_mask`` is a copy for queue ``q = 8 d + tclass``, and ``N`` is the
cell count of the record. The copy goes to one of the queue manager's three
frame FIFOs, taken from its class maps in the decision cycle. It goes to the
reserved FIFO when ``qm_bm_reserved_map[d][tclass]`` is set, to the express
FIFO when only ``qm_bm_express_map[d][tclass]`` is set, and to the bulk FIFO
otherwise (Arnhem-TSN Queue Manager, section 2). The copy is refused when
``qm_bm_fifo_room`` of its FIFO is low, or when the frame could close a
segment that the release engine's closed FIFO has no room for (section 4.2).
Otherwise it is admitted when both of the following tests pass.

The cell test charges the reservation first. With ``room = max(0, R(q) -
RU(q))``, the copy charges ``min(N, room)`` to the reservation and the rest,
``X``, to the shared pool. The test passes when ``X`` is zero, or when ``SU(q)
< T`` and ``N x C <= F``, where ``C`` is the number of destinations in the
mask.

The descriptor test passes when ``DRU(q) < DR(q)``, or when ``DSU(q) < TD`` and
``C <= FD``.

The quantities are defined in the following table.

============== ================================================================
Symbol         Meaning
============== ================================================================
``R``          cell reservation of the queue (``QUEUE_CELL_RESERVE``)
``RU, SU``     cells of the queue charged to its reservation and to the shared pool
``DR``         descriptor reservation of the queue (``QUEUE_DESC_RESERVE``)
``DRU, DSU``   descriptors of the queue charged to its reservation and to the shared pool
``P``          ``NUM_CELLS - NUM_CHANNELS - sum(CHANNEL_ALLOWANCE) - sum(R)`` (``SHARED_POOL``)
``S``          sum of ``SU`` over all queues (``SHARED_USED``)
``L``          cells handed to the release engine and not yet freed (``RELEASE_PENDING``)
``D``          cells of copies that have left and whose reference count decision is pending (section 4.1)
``F``          free shared space, ``P - S - L - D - 2`` taken one cycle early with the hold-back of section 3.3
``T``          ``F`` shifted left by ``THRESHOLD_SHIFT``, or right when it is negative, zero when ``F <= 0``
``DP``         ``NUM_DESC - sum(DR)`` (``DESC_POOL``)
``FD``         free shared descriptors, ``DP`` less the descriptors charged to the shared pool, with the same hold-back
``TD``         ``FD`` shifted as ``T``
============== ================================================================

A copy whose queue has room for all ``N`` cells and a descriptor in its
reservations is therefore admitted whatever the other traffic does.

3.3 Admission pipeline
----------------------

The queue counters ``RU``, ``SU``, ``DRU`` and ``DSU`` are read in the cycle of
the decision and updated at its end, so two frames to one queue in
consecutive cycles see each other exactly. The free space ``F`` and ``FD``,
their thresholds ``T`` and ``TD`` and the tests ``N x C <= F`` and ``C <= FD``
are registered instead. They are worked out in cycle ``t - 1`` for the
decision in cycle ``t``, from the counts as they stand in cycle ``t - 1``.

A decision in cycle ``t`` must not use space that was given away after those
counts were read. The value registered in cycle ``t - 1`` therefore holds back
the following amounts.

* ``N x C`` of the frame decided in cycle ``t - 2``, when it charged the pool,
  because its charge enters ``S`` only at the end of cycle ``t - 1``.
* The cells handed to the release engine at the end of cycle ``t - 1``
  (the increase of ``L``), and the cells of copies whose charge moves to
  ``D`` at the end of cycle ``t - 1``.
* ``N x C`` of the frame decided in cycle ``t - 1``. Two values are
  registered, with and without it, and the decision in cycle ``t`` selects
  the first when that frame charged the pool and was not refunded.

The descriptor space holds back ``C`` in the same way. A decrease of ``S``,
``L`` or ``D`` in cycle ``t - 1`` is seen one cycle late, which only makes the
decision stricter. The hold-back of the frame decided in cycle ``t - 1`` is
``N x C`` even when fewer of its copies reached the pool, and it is corrected
when its actual charge enters ``S`` one cycle later. The unit test checks in
every phase that the queue and pool counts equal the cells and descriptors of
the copies in use when traffic stops (``make unit-bm``).

3.4 Multicast accounting
------------------------

Every admitted copy charges the frame's full cell count to its own queue, and
the part of it above the queue's reservation to the shared pool, so a frame with
``k`` copies is charged ``k`` times. The shared pool is thus never charged less
than the cells that the frame occupies. Every copy takes one descriptor. When a
copy leaves, its cells are taken from the queue's shared charge first and then
from its reservation, and its descriptor likewise. While a reservation is not
changed, a queue therefore holds ``RU = min(total, R)`` and ``SU = max(0, total
- R)`` of the total cells of its present copies.

The counts satisfy the following identity in every cycle after
initialisation, where ``held`` counts the cells of each admitted frame once,
until the reader frees them or the frame goes to the release engine.

``sum(BANK_FREE) + NUM_CHANNELS + sum(CHANNEL_INFLIGHT) + held + L = NUM_CELLS``

3.5 Results
-----------

A frame with at least one admitted copy is passed on ``bm_frer_frame_valid``,
and through FRER to the queue manager, with ``admit_mask`` filled in. Of the
admitted copies, those of the reserved FIFO are set in ``reserved_mask`` and
those of the express FIFO in ``express_mask``. A frame with no admitted copy, including every
dropped frame, goes to the release engine. Copies refused at admission are
reported on ``bm_mgmt_drop_stat`` in the same cycle as the frame, with the
refused destinations in ``drop_mask``. A frame with two or more admitted copies
has its copy count written to the reference count RAM at its head cell. The
queue manager must set ``desc.multicast`` exactly when ``admit_mask`` has more
than one bit set.

3.6 FRER refund
---------------

Every admitted copy is charged provisionally. ``arn_frer`` returns a frame
that its recovery function eliminates on ``frer_bm_refund_valid`` in the same
cycle in which that frame is on ``bm_frer_frame_valid``, with
``frer_bm_refund`` equal to ``bm_frer_frame``. The bound checker asserts that
the refund has no other timing or content. A refund in cycle ``u`` has the
following effects.

* Every charge of every admitted copy is returned at the end of cycle ``u``.
  The cells and the descriptor of each copy leave the queue's reservation and
  shared use as they were charged, and the frame's pool charge never enters
  ``S`` or ``DSU``.
* The frame decided in cycle ``u`` is decided as if the refunded frame had
  never been admitted. Every count that it reads is worked out both with and
  without the refunded frame's charges, and ``frer_bm_refund_valid`` selects
  between them at the end of the cycle (the refund forward).
* No copy is reported as refused, and the frame's cells go to the release
  engine as a released frame of its channel (section 4.2). The frame's copy
  count may still be written, but it is never read.

The refund input drives only the final selects of the admission results, the
queue counters and the release hand-over, so it may arrive late in the cycle.
A frame with no admitted copy never reaches ``arn_frer`` and is released as
before. A refund in a cycle without a frame on ``bm_frer_frame_valid`` is an
error reported by the bound checker.

The unit test refunds one frame in ten under random traffic, and in phase
``refund`` sends frames in pairs on consecutive cycles to a queue whose
reservation holds one frame, with the shared pool closed, and refunds the
first of each pair. The second frame of every pair must be admitted, which is
case FRER-E of the protocol models (``make unit-bm``).

3.7 Reservation writes
----------------------

A write to ``QUEUE_CELL_RESERVE`` or ``QUEUE_DESC_RESERVE`` applies to the
next decision, and ``SHARED_POOL`` or ``DESC_POOL`` moves by the difference
at once. Charges already made stay where they were made. When a cell
reservation is lowered from ``R`` to ``R'`` while the queue holds ``RU`` above
``R'``, its counters read as follows until copies leave.

* ``QUEUE_CELL_RESERVED_USED`` keeps the value ``RU``, above the new
  reservation, and ``QUEUE_CELL_SHARED_USED`` keeps its value.
* The room ``max(0, R' - RU)`` is zero, so every new copy of the queue charges
  all its cells to the shared pool and must pass the shared tests.
* A leaving copy returns its cells to ``SU`` first and then to ``RU``, so
  ``RU`` falls below ``R'`` only after ``SU`` is empty.

When the queue drains, ``RU``, ``SU``, ``DRU`` and ``DSU`` return to zero, and
``SHARED_USED`` and ``DESC_SHARED_USED`` return to the charges of the other
queues. Until then ``RU - R'`` cells are counted neither in a reservation nor
in the pool, so the free space ``F`` overstates the free cells by that amount
and a write can find no cell (section 2.2). A descriptor reservation lowered
under traffic behaves in the same way. A raised reservation gives the queue
its room at once.

The unit test fills a closed queue within reservations of 64 cells and 32
descriptors, lowers them to 8 and 2, and reads the queue counters, the pool
sums and both pool sizes. It then drains the queue and checks that every
counter is back at zero (``make unit-bm``, phase ``reservation lower``).

4 Release
=========

A sole copy frees each cell in the cycle after the reader reads it. A multicast copy is
counted as departed after its last cell has been read, and the copy that makes
the departed count equal the admitted count hands the frame (head, cells) to the
release engine. A discard job counts as a copy that was read. A sole copy that
is discarded goes to the release engine directly.

4.1 Reference counts
--------------------

The count of copies still to leave is kept per head cell in four one-port RAM
banks of ``BANK_CELLS`` entries, chosen by the bank of the head cell. Admission
sets the count of a frame with two or more admitted copies. A copy leaving
the reader that is a multicast copy or a discard enters a decrement FIFO of 8
entries. A multicast decrement reads the count in one cycle, decides in the
next, and writes the count less one back unless it was the last copy. A
discarded sole copy needs no read. Every entry of the FIFO holds a release
credit of the reader (section 5), so the FIFO never overflows.

Each bank takes one access a cycle, in the following order of priority: the
init sweep, a set from admission, the write-back of a decrement, the read of a
decrement. A set therefore always proceeds, and a decrement that meets a set
on its bank waits, as a held write-back or as a read left in the FIFO. Only one
write-back can be held, because no read is issued while one is. Two copies of
one frame leaving one after the other are spaced by the write-back, so no
forwarding is needed. A count of zero at a read is an error caught by the
bound checker.

While the decision is pending, the copy's charge has already left its queue.
Its cells are counted in ``D`` from the cycle its charge is returned until the
release engine takes them or the count shows that other copies remain, so the
shared pool never counts fewer cells than are in use.

4.2 Release engine
------------------

The release engine walks the chain of every released frame through the link
RAM and pushes each cell onto its bank's free stack. It keeps eight chains in
slots. In each cycle it frees the current cell of one ready chain through its
own stack port, and the cell of a second ready chain through the reader's
port when the reader frees nothing in that cycle, and reads the link RAM for
each chain's next cell. The frees are registered, so a cell reaches its
stack one cycle after it is picked and stays in ``L`` until then. A chain is
ready again two cycles after its link read, so each chain frees at most one cell every two cycles and two loaded
chains keep one port busy.

Frames reach the engine from three sources, in the following table.

====================== ================================= ==========================================
Source                 Frames                            Storage while waiting
====================== ================================= ==========================================
Admission              No admitted copy, or refunded     One segment register per channel
Admission              Segments closed by a kept frame   Closed FIFO, 32 entries
Reference counts       Last multicast copy, discards     Copy FIFO, 8 entries, one per reader credit
====================== ================================= ==========================================

Each channel writes its frames into one continuous chain, because the last
cell of a frame links to the channel's pre-allocated cell, which becomes the
head of the channel's next frame. Released frames that follow each other on
one channel therefore form one segment of that chain, and the engine keeps
them as one entry. When a released frame of channel ``c`` leaves admission,
its cells are added to the waiting segment of ``c``, or start that segment
when none is waiting. When a kept frame of ``c`` leaves admission, the
waiting segment of ``c`` no longer joins the next released frame, so it moves
to the closed FIFO. A segment that is loaded into a slot stops growing, and
the channel's next released frame starts a new segment.

A free slot is loaded from the copy FIFO and the closed FIFO in turn while
both wait, and otherwise from a waiting segment, taking the channels in
round robin. Segments occupy at most six slots, so two slots are always
available to the FIFOs. A segment is not loaded in a cycle in which a record
of its channel leaves admission.

The number of entries waiting at admission is thus at most one per channel,
plus one closed segment for every kept frame that follows a released frame on
its channel while that frame still waits. Released frames of one channel
arrive at no more than the channel's write rate (a 10 Gb/s port writes one
cell in at least 11.5 cycles, the CPU channel one in four), and as segments
are loaded into further slots while they wait, every channel's released
cells are taken at the rate at which they arrive. Errored or dropped frames
of any length at line rate on every port are released as they arrive, and
the release rate of the engine is therefore the following:

* one cell a cycle through its own port whenever two loaded chains are ready,
  and a second cell a cycle through the reader's port when the reader frees
  nothing;
* one cell every two cycles for a single chain.

The reader starts a multicast last cell or a discard only while it holds one
of 8 release credits. A credit returns when the reference count decides that
other copies remain, or when the release engine takes the frame from the copy
FIFO, so the copy FIFO never overflows.

The closed FIFO is guarded by admission. Closes depend on the slots, not on
the cells, so no rate bound holds them. While long chains hold the slots,
channels that alternate released and kept frames close one segment for
every two frames. A frame decided in cycle ``t`` closes a segment in cycle
``t + 1`` at the latest, and the frame in stage 2 may close one in cycle
``t``. Admission therefore refuses every copy of a frame while the closed FIFO
holds 31 or more entries and its channel has a waiting segment or a record
in stage 2. The refused frame is released, joins the waiting segment and
closes nothing, and its copies are counted in QUEUE_DROP as any refused copy.
The bound checker asserts that neither FIFO overflows.

The unit test alternates released and kept frames on every channel at the
full write rate, each channel starting every 32 frames with a dropped
9,000-byte frame whose chain holds a slot. The test models the segments and
the closed FIFO from the admission results and predicts each refusal
exactly. In 30,000 cycles 883 frames are refused for the closed FIFO, which
holds at most its 32 entries (``make unit-bm``, phase ``closed limit``).

The unit test measures the cells waiting for release in two phases
(``make unit-bm``). In phase ``release`` every channel drops 60-byte frames
at the full write rate, and at most 9 cells wait. In phase ``drop mix`` every
sixteenth frame of a channel is a 1,518-byte frame and every fifth frame is
kept, and at most 294 cells wait, against the test's limit of one 1,518-byte
frame per channel (816 cells). Every cell returns to the free stacks in both
phases.

5 Reader
========

Jobs on ``qm_bm_job_valid`` enter a two-entry FIFO per channel. A channel is
eligible in a cycle when all of the following hold:

* its FIFO holds a job, it has no read outstanding and it was not read in the previous cycle,
* its next cell is not in the bank written in that cycle,
* ``pending + e + 1 < tx_free`` held for the channel in the previous cycle, with ``tx_free`` registered,
* the cycle is not the idle cycle described below,
* for the last cell of a multicast copy, or for a discard, a release credit is free,
* for the first cell of a frame on a port channel, the start rules of sections 5.1 and 5.2 let it start,
* for a port channel, its port is not parked (section 5.3).

``tx_free`` is registered at the input, and ``pending`` counts the words that
the editor owes the channel for the cells already read and has not yet
reported on ``edit_bm_tx_write``. The test leaves two entries to spare, one
because the room reported can lag ``edit_bm_tx_write`` by a cycle and one for
the input register. The room test is registered, which adds no lag of its
own, because a channel read in one cycle is not eligible in the next, even
after the last cell of a frame. The editor must write exactly
``ceil((length + delta) / 32)`` words per frame, with ``delta`` of +4 for
``VLAN_ADD``, -4 for ``VLAN_STRIP``, +6 for ``RTAG_INSERT`` and -6 for
``RTAG_STRIP``.

The increment ``e`` is the number of words that the editor writes for the
cell, as given in the following table, and it is taken as 2 for a channel
whose job FIFO was empty.

=============================================================== =======
Cell                                                            ``e``
=============================================================== =======
First cell of a frame whose edit removes bytes                  0
Last cell of a frame whose edit adds a word                     2
Last cell of a frame whose edit removes bytes, same word count  2
Last cell of a frame whose edit removes a word                  1
Any other cell                                                  1
=============================================================== =======

The editor runs one word behind in a frame whose edit removes bytes, so it
holds the first word until the next cell arrives and writes it then. The held
word is not counted in ``pending``, because it is written only when the
channel is read again. Counted, it would rank the channel one word below its
room for the whole frame, and while the transmit FIFOs are empty such a
channel would lose every tie.

A port channel's frame is at the pins once the channel holds fewer words
than were issued for the frame. The words held are ``PORT_TX_FIFO_DEPTH -
tx_free + pending`` plus the writes of the last two cycles, which the
registered ``tx_free`` may not show yet. This count is never low, so a frame
is taken to be at the pins only after one of its words has left the FIFO.
The mark is cleared by the first read of the channel's next frame. The FIFO
of a preemptable channel drains into the MAC merge queue ahead of the line,
also while its frame waits behind an express frame or a hold, so that
channel's frame is at the pins only while the port also shows it. It does so
with its progress report ``mac_sch_pmac_busy`` (Arnhem-TSN Port MAC, section
3.5.6), which is high from the frame's first byte at the pins to its last and
while the frame is preempted, or with a low ``mac_bm_pmac_reserve`` (below).
The buffer manager takes the report of every port on ``mac_bm_pmac_busy``.

For the same reason the FIFO of a preemptable channel at the pins stays short
while the MAC merge queue fills, so its words held do not show what its line
has left. Such a channel is urgent only while ``mac_bm_pmac_reserve`` of its
port is low, which is while a preemptable frame is open in the MAC and its
FIFO and the MAC merge queue hold fewer than five words together
(Arnhem-TSN Port MAC, section 3.1). Otherwise a short channel is taken as
short, so frame starts on every port go ahead of preemptable lines whose
queues are still filling.

The report lags the pins by up to 64 ns, which is most of the four words that
a preemptable frame may start with. A low ``mac_bm_pmac_reserve`` lags the
MAC by less than one word time, so it marks the frame at the pins while the
report is still low, and the frame ranks as urgent from its first words on
the line.

Every port channel has one of four ranks, given in the following table from
the highest. The threshold values are constants of the reader.

=========== ================================================= ======================================
Rank        Channel                                           Words held
=========== ================================================= ======================================
Urgent      frame at the pins and not yet read in full,       fewer than 4 (``LINE_URGENT_WORDS``)
            for a preemptable channel with
            ``mac_bm_pmac_reserve`` low
Start       frame not at the pins, fewer than 4 words issued  fewer than 4 (``START_WORDS``)
Short       frame at the pins and not yet read in full        fewer than 8 (``LINE_LOW_WORDS``)
Fill        any other                                         any
=========== ================================================= ======================================

Among the eligible port channels the highest rank is served, and within a
rank the channel with the largest ``tx_free - pending``. A tie goes to the
first channel at or after the one that follows the last port channel
served, wrapping round, so ports whose FIFOs show the same room take turns.
A frame starts with at least four words in hand or with its last word at
every ``TX_THRESHOLD`` (Port MAC, section 3.2), so a frame start is held
only behind frames at the pins that are nearly empty and behind other
starts. The start and fill ranks go
ahead of the urgent and short ones for one choice when one of their channels
has been eligible for 31 cycles since either was last served, so they get
at least one read in every 32 cycles while one of their channels is
eligible. This is the fill share. With every transmit
FIFO drained a word a cycle and 4,000-byte copies with random edits waiting
for every port channel, the 16 port channels read 576 to 630 words each in
10,000 cycles (``make unit-bm-tie_turns``). The ranks and room values are
compared pairwise and the order is registered, so a choice ranks the
channels by the ranks, values and turn of the previous cycle, while the
eligibility tests use the current ones. The CPU
channel is served when no port channel is eligible, and ahead of the port
channels when it has waited 31 cycles with a job and room since it was last served. It therefore gets at least
one read in every 32 cycles while it has a job and room, delayed only while a
write takes the bank of its next cell or by the idle cycle kept for a tail
word. Under full port load the unit test sees a CPU word at least every 36
cycles (``make unit-bm``). A discard job takes the read slot without a
read. A read issued in cycle ``t`` returns its next pointer in cycle ``t+1``,
so the channel is eligible again in cycle ``t+2``, when the word appears on
``bm_edit_valid``. After the last cell of a frame whose edit adds a word, or
whose edit removes bytes without changing its word count, no read is issued in
the next cycle, because the editor writes a tail word then.
``bm_sch_job_done`` is pulsed with the last word of a job, or two cycles after
a discard is taken. The job's cell and pool charges are returned at the end of
the cycle after the pulse, and its descriptor at the end of the cycle in which
the job arrives.

5.1 Service bound
-----------------

A port is busy while one of its two channels has a frame in progress in the
reader, from the read of its first cell to the read of its last. A busy port
is counted unless it is parked (section 5.3), because the line of a parked
port sends nothing and its channels are not read. The first cell of a frame
on a port that is not busy is read, and a parked port is released, only
while a frame start is open. The start is open in a cycle when fewer than
``FRAME_PORT_LIMIT`` ports were counted in the previous cycle and no frame
started on an idle port and no parked port was released in that cycle. A
port that is already counted starts the frame of its other channel without
an open start, because both channels share one line, but only as section
5.2 allows while another port waits. ``FRAME_PORT_LIMIT`` is 10 at reset
and never more, because a larger value written is stored as 10 (section 8),
so at most ten ports are counted in any build.

Only a counted port has a frame at the pins that still needs reads, and its
line drains at most one word in 11.52 cycles at 10 Gb/s. The MAC starts a
frame, and resumes a preempted one, only with at least four of its words in
hand or with its last word, whatever ``TX_THRESHOLD`` holds (Port MAC,
sections 3.2 and 3.5.3). A frame of ``W`` words therefore needs at most
``W - 4`` reader cycles after its start, the idle cycle of a tail word
included, whatever its edit. A frame read in full before it reaches the pins
may still leave one idle cycle behind. Either is less than one cycle in
11.52 of the frame's time on the line, which is at least ``11.52 (W - 1) +
9`` cycles with the FCS and the 20 bytes of preamble and gap. The CPU share
takes one read in 32 cycles, and CPU frames are never edited, so no idle
cycle follows it. The fill share takes one read in 32 cycles, and the idle
cycle after the last cell of a frame whose edit adds a word can follow it.
The demand of each term is given in the following table.

================================================ ========================
Term                                             Reader cycles a cycle
================================================ ========================
Frames at the pins, ``n`` busy ports             ``n / 11.52``
CPU share                                        0.031
Fill share, with the idle cycle after it         0.063
================================================ ========================

The sums are given in the following table. Eleven and twelve counted ports
cannot occur, and they show why the limit stops at ten.

=========== ====================== ======================================
Counted     Reader cycles a cycle  Cycles left for bank conflicts
ports
=========== ====================== ======================================
8           0.788                  0.212
10          0.962                  0.038
11          1.049                  none
12          1.135                  none
=========== ====================== ======================================

Every other read is taken only in a cycle that no channel of a higher rank
can use. A write delays only the channels whose next cell is in its bank,
for one cycle. A channel is read at most every second cycle, which is more
than five times the drain of its line, so this round trip costs a frame at
the pins no cycle. A run of writes into the bank of the only eligible
urgent channel is not bounded here. At ten busy ports it may take one cycle
in 26 before the reads fall behind the lines.

The ranks decide which line is fed first when the reads fall behind. A
frame at the pins that holds fewer than 4 words is served ahead of every
other port channel, and among such frames the emptiest first. It still has
at least 3 words, 34.6 cycles of its line, of which the read takes about 4
cycles to reach the FIFO and the write pointer about 9 to cross into the
XGMII domain. It runs dry only if more than about 21 reader cycles pass
before its read, which needs at least 19 reads of other urgent frames and
the shares. A start ranks above a short frame only until 4 words of its frame
are issued, so it takes at most 4 reads ahead of short frames and none
ahead of an urgent one.

A preemptable channel drains up to 9 words into the MAC merge queue faster
than its line, at the start or resume of a fragment. While its frame is at
the pins it then ranks as urgent while the queue still holds those words, and
it takes up to 9 reads ahead of the other urgent frames. A frame that waits
to start is not at the pins and takes none. A frame that is preempted does
not drain and leaves the urgent and short ranks once it holds 8 words.

An express request at the limit starts beside the victim that it stops
(section 5.2), so up to two ports beyond the limit are counted, each until
its victim is parked, which takes at most 152.4 ns at an addFragSize of 0
(section 5.3). A victim is chosen only with five words in its FIFO and merge
queue, which carry its line for 128 ns, and its run to the next permitted
cut is at most 127 bytes, four words. Its line therefore needs no read until
it is cut, and the express frame beside it takes its reads as any start, so
the reads still carry ten draining lines. At a larger addFragSize the run to
the cut is up to 507 bytes, and a victim can need up to 11 reads more.

Within this budget and cover, overload delays the start of the next frames
and the queues behind them, and a frame in progress is kept fed. The queues then fill and
admission refuses copies at ingress as with any other overload. The bound
checker asserts that no frame starts on an idle port and no parked port is
released while the limit is reached, that the count rises by at most one a
cycle and never above the limit, and that no port channel is read while one
of a higher rank is eligible, except for the pick of the fill share, which
goes to a start or a fill.

The unit test lets eight port lines take a word every 6 cycles with the
limit at 5, which asks for 1.33 reads a cycle, and checks that no line runs
dry within a frame and that every port starts frames (``make unit-bm``). In
its line mix phases both channels of all eight ports carry frames of 60 to
1,500 bytes, 40% of them to every port and the CPU, and the limit is written
as 15 and read back as 10. Every line takes a word every 8 cycles, more than
a 10 Gb/s line, and alternates its channels when both have a frame ready.
In the second phase the express frames preempt the preemptable ones
instead. No frame at the pins runs dry (``make unit-bm``, phases ``line
mix`` and ``line mix preempt``).

The rate that each port can sustain above ten ports follows from the core
path, which carries 450 million cells a second (Arnhem-TSN Switch
Architecture, section 1). A frame of ``L`` bytes, FCS included, takes
``ceil((L - 4) / 32)`` cells and ``(L + 20) x 0.8`` ns on the line, so with
``n`` ports offering it, each port is limited to the following fraction of
its line rate.

``min(1, 0.36 x (L + 20) / (n x ceil((L - 4) / 32)))``

While the CPU channel holds jobs it takes up to one read in 32, which lowers
every limit by that share. The limits of the twelve-port build are given in
the following table, without CPU traffic.

========== ====== =================== ============== ============== =================
Frame      Cells  Cells a second per  Ports at line  Twelve-port    Frames a second
bytes             port at line rate   rate           limit          per port
========== ====== =================== ============== ============== =================
64         2      29.8 million        15.1           100%           14.88 million
69         3      42.1 million        10.7           89.0%          12.50 million
128        4      33.8 million        13.3           100%           8.45 million
256        8      36.2 million        12.4           100%           4.53 million
512        16     37.6 million        11.97          99.8%          2.344 million
1024       32     38.3 million        11.7           97.9%          1.172 million
1518       48     39.0 million        11.5           96.1%          781,250
9216       288    39.0 million        11.5           96.2%          130,208
========== ====== =================== ============== ============== =================

The worst frame sizes are those whose stored length exceeds a multiple of 32
bytes by one, such as 69 bytes. Up to ten ports every size runs at line rate.

5.2 Start order
---------------

An idle port requests a start while its TX_ENABLE is set
(``mac_bm_tx_enable``) and one of its channels holds a job that is not a
discard and passes the room test. An idle port whose TX_ENABLE is clear
requests none, because its line would not drain the frame, and its jobs stay
in the job FIFOs until TX_ENABLE is set. A parked port requests its release
as section 5.3 gives. A request waits when it is made, or still held, in a
cycle in which ``FRAME_PORT_LIMIT`` ports are counted, and a release request
always waits. It stops waiting when the port starts a frame, is released or
withdraws the request. Waiting ports start in the order in which their
requests were made, and requests of the same cycle in port order. While any
port waits, only the oldest waiting port may take an open start, and the
other idle ports do not start. The waits and the order are registered, so
they follow a start or a new request one cycle late.

An idle or parked port makes an express request while its TX_ENABLE is set
and its express channel holds a job that passes the room test. An idle port
makes one only while its preemptable channel is in use, with a frame in
progress, a job, words in its FIFO or ``mac_bm_pmac_busy`` high. A port that
sends no preemptable frames therefore never makes one, and the limit holds
for all of its frames. Express requests are served in the order in which
they were made, and requests of the same cycle in port order. While the
limit is reached, the oldest express request takes the reader's token
together with the stop of a victim and starts at once, its first read on an
idle port or its release on a parked one. The victim is the counted port of
lowest index whose preemption is active (``mac_bm_preempt_active``, the
MAC's ``mac_sch_preempt_active``), which has a preemptable frame in
progress, five words in its FIFO and merge queue (``mac_bm_pmac_reserve``),
no hold, no express frame in progress or in its FIFO and no express job. The
victim is parked when the MAC has cut its frame and then waits in the start
order for its release. The token serves one request at a time, and it is
taken only while fewer than ``FRAME_PORT_LIMIT + 2`` ports are counted, so
at most two ports beyond the limit drain beside their victims (section
5.1). Below the limit an express request starts as any request. Where no
port can be a victim, an express request waits in the start order as a
frame start does.

While any port waits, a counted port starts no preemptable frame, and it
starts an express frame only while its express budget is left. During a wait
every express frame of a busy port that is in progress is charged once, with
its stored length and 58 bytes (``WAIT_CHARGE_BYTES``) for its FCS, up to 10
bytes that an edit adds, its preamble and gap, and the check word, gap and
resume preamble of the cut it makes in a preemptable frame. An express frame
may start while the charges of its port are below 512 bytes
(``EXPRESS_WAIT_BYTES``). The charges are cleared while the port is idle,
while no port waits and when a parked port is released. A port with a
preemptable frame in progress whose charges reach the budget is stopped once
its last express frame is on the line, and it is parked when that frame has
ended, so its later express frames are express requests of a parked port.
The budget applies also while the scheduler holds the port
(``sch_bm_hold``). The bound of the wait that follows is derived in
Arnhem-TSN Egress Scheduler, section 6.2.2. With no more than
``FRAME_PORT_LIMIT`` ports that have frames, which covers every build of up
to ten ports at reset, no port waits.

The unit test holds the limit at 5 and keeps frames of 1,500 bytes on both
channels of ports 0 to 4, whose lines take a word every 8 cycles and let
express frames preempt, so that every one of them has its next frame ready
whenever one ends. Port 5, which is idle, then takes one frame. Its first
word must be read within the line time of two frames of 48 words and their
gaps and of the 512 bytes of the express budget, plus 100 cycles for the
reads and the registered counts, 1,012 cycles in all. The word came 380
cycles after the job (``make unit-bm``, phase ``start order``).

5.3 Stop and park
-----------------

The reader stops a port with ``bm_mac_stop``, from a flop. The MAC then
starts and resumes no frame, and it cuts a preemptable frame on the line at
its next permitted cut, or lets it end where it has none, as it does for the
scheduler's hold. It raises ``mac_bm_stopped`` once its line carries nothing
from its transmit FIFOs, and it sends nothing from them until it sees the
stop low (Arnhem-TSN Port MAC). The reader takes a stop as acknowledged only
by a rise of ``mac_bm_stopped`` after it saw the signal low while the stop
was high. It raises a stop only while ``mac_bm_stopped`` is low, so that the
acknowledgement of an earlier stop is never taken for a new one. A port
whose stop is acknowledged is parked. It stays busy but is not counted, none
of its channels is read except for a discard, and no frame starts on it.
Until then the port is counted, and no frame starts on it either.

A busy port is stopped for one of the causes in the following table. A hold
or a clear TX_ENABLE stops a port only while another port that is not parked
waits, so that a hold without contention resumes at the MAC as section 6.2.1
of Arnhem-TSN Egress Scheduler gives. A stop that is not yet acknowledged is
withdrawn when its cause ends or when the port's last frame in progress has
been read in full, and the port then stays counted.

================= =========================================== ====================== ==========================
Cause             Stop raised while                           Withdrawn when         Release requested when
================= =========================================== ====================== ==========================
Transmit disabled a port waits and TX_ENABLE is clear         TX_ENABLE is set, or   TX_ENABLE is set
                                                              no port waits
Hold              a port waits, ``sch_bm_hold`` is high, and  the hold ends, an      the hold has ended, an
                  the express channel has no job and no frame express job arrives,   express job is ready, or
                  that is in progress or has not reached the  or no port waits       no port that is not
                  line                                                               parked waits
Express budget    section 5.2                                 no port waits          at once
Victim            section 5.2                                 an express job arrives at once
================= =========================================== ====================== ==========================

A release takes an open start in the start order, or the token of an express
request (section 5.2). In that cycle the reader lowers ``bm_mac_stop`` and
counts the port again, and the port is read from the next cycle as any
counted port. The MAC resumes a preemptable frame only with four of its
words or its last word in hand (Arnhem-TSN Port MAC, section 3.5.3), so a
resumed frame that holds fewer waits for its reads as a frame start does.

The time from a cause to the park, and to the start that the park opens, is
derived in the following table for an addFragSize of 0. Each further step of
addFragSize adds 102.4 ns, because the run of a preemptable frame to its
next permitted cut grows by 128 bytes (Arnhem-TSN Egress Scheduler, section
7.1).

====================================================== ==========
Step                                                   Time
====================================================== ==========
Cause registered and stop flop, 2 core cycles          4.4 ns
Stop synchronizer and decision, 3 XGMII cycles         19.2 ns
Run to the next permitted cut or the frame end, with   111.2 ns
the check word or FCS, 127 bytes
Stopped flop, 1 XGMII cycle                            6.4 ns
Stopped synchronizer and its phase, 3 core cycles      6.7 ns
Park and the open start, 2 core cycles                 4.4 ns
Total                                                  152.4 ns
====================================================== ==========

The bound checker asserts that a port is parked only after an
acknowledgement as defined above, that a parked port has its stop high and
a frame in progress, that a stop rises only while ``mac_bm_stopped`` is low,
that no frame starts on a port whose stop is high or on an idle port whose
TX_ENABLE is clear, that no channel of a parked port is read, and that the
count rises above the limit only while victims are not yet parked, and then
by at most two.

The unit test models the MAC's side of the handshake with a stop that
crosses in 3 cycles and an acknowledgement that crosses in 2, on port lines
that take a word every 8 cycles. The limit is 5, and ports 0 to 4 are busy
with frames of 9,000 bytes. The results are given in the following table,
for ``make unit-bm``. On a copy of the tree with the reader before the stop,
``park hold`` and both cases of ``park express`` failed at their bounds, and
``park transmit off`` did so once the TX_ENABLE assertion was taken out.

=================== ================================================ ======== ==========
Phase               Frame timed from its job to its first word       Bound    Measured
=================== ================================================ ======== ==========
``park hold``       1,500 bytes on idle port 5 while ports 0 to 4    300      11 cycles
                    are held
``park transmit     three frames of 1,000 bytes on each of ports 5   2,000    672 cycles
off``               and 6, timed to the last read, while TX_ENABLE
                    is clear on ports 0 to 4 and on idle port 7
``park express``    64-byte express frame on port 5, which waits     150      6 cycles
                    with a preemptable frame
``park express``    64-byte express frame on port 4 after a          150      7 cycles
                    1,000-byte one has spent its budget
=================== ================================================ ======== ==========

6 Initialisation
================

After reset the unit clears the four reference count banks in parallel, one
entry of each a cycle, and fills the four free stacks in parallel, two cells a
cycle. Then every channel takes its first cell, one channel a cycle.
``bm_init_done`` is high after exactly ``BANK_CELLS + NUM_CHANNELS`` rising
clock edges after the reset is released (8,209 in the default build). No
write may arrive before.

7 Conflicts
===========

The outcome wherever two requests meet on one resource is given in the
following table.

===================================================== ===================================================
Requests                                              Outcome
===================================================== ===================================================
Write and read on one data bank                       Never issued together. The reader skips a channel whose next cell is in the written bank, and the write proceeds.
Write and release read on one link RAM bank           The write proceeds, and the engine frees a chain in another bank or a last cell, which needs no read.
Pop and pushes on one free stack                      All take effect in the same cycle.
Reader free and release frees                         The reader's free takes stack port 0, and a second release free uses it only when the reader has none.
Frame start on an idle port and the frame port limit  The start waits until a counted port reads its last cell or is parked. Frames on counted ports go on, and an express request stops a victim and takes the start of its park.
Two frames to one queue in consecutive cycles         The second decision sees the queue charges of the first. The first frame's shared bound is held back from ``F`` and ``FD`` until the pool sums include it.
Admission and a copy leaving one queue                The decision uses the counts before the leave, and both apply in the same cycle.
Count set and decrement on one count bank             The set proceeds. The decrement's write-back is held, or its read waits in the decrement FIFO.
Two copies of a frame leaving in consecutive cycles   The second read waits for the write-back of the first.
Closed segment and reader release                     Separate FIFOs, loaded in turn while both wait, ahead of the waiting segments.
Kept frame and a closed FIFO with one entry left       Every copy of a frame whose channel has a waiting segment is refused, and the frame joins the segment.
Released frame and a load of its channel's segment    The frame joins the segment, which is loaded in a later cycle.
Refund and the decision of the next frame             The decision uses the counts without the refunded frame.
Refund and a copy leaving the refunded frame's queue  The leave is split between reservation and shared use as if the refunded frame had never been charged.
Reservation or allowance written under traffic        Applies to the next decision. ``SHARED_POOL`` moves by the difference, and charges already made stay where they are (section 3.7).
Shift or pool size written under traffic              Applies one decision later than a reservation, because the free space and threshold are registered.
===================================================== ===================================================

8 Registers
===========

The register block answers every access with ``ready`` in the cycle after the
request. An unknown offset, a write to a read-only register or a window index
out of range answers ``error`` = 1. The registers are listed in the following
table, with byte offsets inside the unit block.

======= ================================ ====== =========== ================================================
Offset  Name                             Access Reset       Description
======= ================================ ====== =========== ================================================
0x000   ``STATUS``                       RO     0           Bit 0 init done, bit 1 release engine busy
0x004   ``THRESHOLD_SHIFT``              RW     0           Bits 3:0, signed shift of the dynamic threshold, -8 to +7
0x008   ``SHARED_POOL``                  RO     see note    Shared pool size ``P`` in cells, signed
0x00C   ``SHARED_USED``                  RO     0           Cells charged to the shared pool ``S``
0x010   ``RELEASE_PENDING``              RO     0           Cells waiting for the release engine ``L``
0x014   ``DESC_POOL``                    RO     see note    Shared descriptor pool ``DP``, signed
0x018   ``DESC_SHARED_USED``             RO     0           Descriptors charged to the shared pool
0x01C   ``FRAME_PORT_LIMIT``             RW     10          Bits 3:0, ports that may be busy in the reader, 1 to 10. A write above 10 stores 10, and 0 acts as 1
0x020   ``BANK_FREE[b]``                 RO     see note    Free cells of bank ``b``, at 0x020 + 4b
0x040   ``QUEUE_INDEX``                  RW     0           Queue ``8 d + class`` selected by the window below
0x044   ``QUEUE_CELL_RESERVE``           RW     16          Cell reservation of the selected queue
0x048   ``QUEUE_DESC_RESERVE``           RW     4           Descriptor reservation of the selected queue
0x04C   ``QUEUE_CELL_RESERVED_USED``     RO     0           ``RU`` of the selected queue
0x050   ``QUEUE_CELL_SHARED_USED``       RO     0           ``SU`` of the selected queue
0x054   ``QUEUE_DESC_RESERVED_USED``     RO     0           ``DRU`` of the selected queue
0x058   ``QUEUE_DESC_SHARED_USED``       RO     0           ``DSU`` of the selected queue
0x100   ``CHANNEL_ALLOWANCE[c]``         RW     288         In-flight allowance of channel ``c`` in cells, at 0x100 + 4c
0x200   ``CHANNEL_INFLIGHT[c]``          RO     0           Cells of channel ``c`` written and not yet completed, at 0x200 + 4c
======= ================================ ====== =========== ================================================

Note that ``SHARED_POOL`` resets to ``NUM_CELLS - NUM_CHANNELS - 288
NUM_CHANNELS - 16 NUM_QUEUES`` (26,703 in the default build) and ``DESC_POOL``
to ``NUM_DESC - 4 NUM_QUEUES`` (16,096). After initialisation the bank free
counts add up to ``NUM_CELLS - NUM_CHANNELS``, and they return to that sum when
traffic stops, as do all the use counters to zero.

9 Cell Ownership Proof
======================

9.1 Harnesses
-------------

Two SymbiYosys files check the ownership of cells on the unit's own modules,
built at two ports and 16 cells (``ARN_NUM_PORTS`` = 2,
``ARN_BUFFER_BYTES`` = 512), so each of the four banks holds four cells and
five channels hold one pre-allocated cell each. ``bm_owner`` runs the write
path, the four free stacks with their caches, the reference counts, the
release engine and the reader. ``bm_alloc`` runs the write path and the free
stacks alone, with frees of any two written cells in a cycle.

The ``bm_owner`` harness takes the place of forwarding, policing, admission
and the queue manager. The express channels of both ports write one word a
cycle, and a channel may start its next frame while up to two of its frames
wait for their records. Any write can find no cell and be cut, because the
in-flight allowance is not modelled. Records arrive in frame order with any
verdict, destination mask and refund, and every destination with room in its
queue of four copies is admitted. The closed FIFO guard of admission is not
modelled either, so no property depends on it. Jobs go to the express
channel of each port and to the CPU channel, at most two per channel as the
scheduler sends them, and any of them can be a discard. The transmit FIFOs
always have room. Register writes, edits and the data words are left out,
and the data banks keep only the next pointers.

9.2 Shadow owner
----------------

The harness keeps a shadow owner for every cell. A cell is free, or taken by
one of the following owners:

* a channel, as its pre-allocated cell or the cell being written,
* a channel, as a written cell of a frame that has not left admission,
* a stored frame, with one reference for each admitted copy still to read or
  discard it,
* the path back to the free stacks, once no reference is left.

A cell of a single copy has no reference left once it is read. The cells of
a multicast frame have none left once every copy has read or discarded every
cell. Such a cell is owed to the stacks by the release engine (its pending
count), by a reference count decision still to come, or by the reader's free
stage, which frees a single copy's cell two cycles after its read.

9.3 Properties
--------------

The properties are immediate assertions, checked in every cycle after reset,
and are listed in the following table.

=========================== ==========================================================================
Property                    Assertion
=========================== ==========================================================================
One place                   A taken cell is on no stack, and a free cell is exactly once on its bank's stack: in the live part of the cache, in a stack RAM word below the word count, or in the word on its way into the cache. The free counts and the taken cells add up to 16.
Pop of a free cell          A cell leaves a stack only while the shadow has it free.
Write to an own cell        A write lands only on a taken, unwritten cell with the channel's reference alone.
Channel cells               The unwritten cells are the five pre-allocated cells and the cell being written. The written cells before admission are those of the channels' open and waiting frames.
Free after last reference   A cell reaches a stack only when no reference to it is left, and at most once in a cycle. The reader and the release engine never free into one stack port in the same cycle.
Release after last copy     A frame goes from the reference counts to the release engine only when no copy holds a cell of it.
Dead cells owed             The cells with no reference left equal the release engine's pending count, plus the cells of reference count decisions still to come, plus the reader's frees in flight.
Copies drain                With no copy queued or out, no frame holds a cell.
No underflow or wrap        A read or a discard never takes a reference that the cell does not hold, and no cell has more references than destinations. The unit's own count at a decrement is between 1 and the number of destinations.
No FIFO overflow            The closed and copy FIFOs of the release engine, the decrement FIFO of the reference counts and the reader's job FIFOs never take an entry when full.
=========================== ==========================================================================

Together these place every cell in exactly one owner in every cycle. A cell
can neither be lost, since a cell without a reference must be owed to the
stacks, nor reach a stack twice or before its last reference leaves. The
proof checks that a free is never early. It does not bound how late a free
comes, and the one-cycle lag of reader frees is listed in Arnhem-TSN Known
Issues, section 4.4.

9.4 Tasks and results
---------------------

The tasks are listed in the following table, with the CPU seconds of one
run of each make target on a shared machine.

========================== ================================== ============== ===== ===== ==================================
Task                       Checks                             Engine         Depth CPU s Make target
========================== ================================== ============== ===== ===== ==================================
``bm_owner`` ``bmc``       Every property of section 9.3      abc bmc3       17    77    ``make formal-bm.bm_owner.bmc``
``bm_owner`` ``cover``     Scenes of section 9.5, with every  smtbmc yices   62    121   ``make formal-bm.bm_owner.cover``
                           property of section 9.3 along
                           their traces
``bm_alloc`` ``bmc``       One place, pop and write, with the abc bmc3       17    28    ``make formal-bm.bm_alloc.bmc``
                           invariants of the init sequence,
                           the stacks and the channels
========================== ================================== ============== ===== ===== ==================================

The proof is bounded. The init sequence takes the first 10 cycles, so both
``bmc`` tasks check 7 cycles of traffic. Buffer exhaustion needs 22 cycles
and a fill and drain of all 16 cells 51 (section 9.5), so neither lies
within the proved depth. The cover task keeps the assertions of section 9.3
(sby option ``cover_assert``), so each of them holds along the cover traces
of section 9.5, which checks those paths only. Each cycle
beyond the depth took several times as long as the one before it.
k-induction of ``bm_alloc`` with the invariants above did not finish one
induction step in five minutes, also with its sums narrowed to seven bits.
On that narrowed harness ``abc pdr`` proved 45 of its 130 assertions and no
more in twelve minutes.
No induction or PDR run of ``bm_owner`` was made, because its release engine
and reader states have no invariants written.

The cover task runs smtbmc without its check that the assumptions can be
met at each step (``--nopresat``). A cover needs no such check, because
assumptions that cannot be met leave every cover unreached and fail the task.

9.5 Scenes
----------

The cover task drives one scene through assumptions on the harness inputs
alone. Port 0 writes four frames of 3, 3, 3 and 2 cells, each kept for
ports 0 and 1, which takes the last free cell. The copies then alternate
between the two ports, port 0 reads the first and third frames and port 1
the others, and the other copies are discarded. The scenes and the steps,
counted from 0, at which they are reached are listed in the following table.

========================================================= =====
Scene                                                     Step
========================================================= =====
No free cell while a multicast copy holds cells           21
A multicast copy discarded while another copy is read     25
Every cell taken, then every frame cell back on a stack   50
========================================================= =====

9.6 Simulation
--------------

The same properties run in simulation in the bound checker
``arn_bm_owner_checker``, in ``make unit-bm`` and in every top-level test. The
checker follows each frame's chain through a shadow of the link RAM and
numbers frames at completion, because the head of a single copy is freed and
can head a new frame while later cells of the old one are still read. Its
assertions are listed in the following table.

=============================== ==============================================
Assertion                       Properties of section 9.3
=============================== ==============================================
``a_cell_one_place``            One place (counting form), pop of a free cell
``a_write_own_cell``            Write to an own cell
``a_channel_cells``             Channel cells, against ``CHANNEL_INFLIGHT``
``a_free_after_last_reference`` Free after last reference
``a_release_after_last_copy``   Release after last copy
``a_dead_cells_owed``           Dead cells owed
``a_copies_drain``              Copies drain, counting the admitted copies that have not left the reader
``a_reference_no_underflow``    No underflow
=============================== ==============================================

The unit's own count range is asserted by ``a_count_set`` and
``a_count_in_range`` of the reference count checker, and the FIFOs by
``a_closed_fifo_no_overflow``, ``a_copy_fifo_no_overflow``,
``a_op_fifo_no_overflow`` and ``a_job_fifo_no_overflow``.

In simulation the unit test takes the buffer to its last cell while
multicast copies wait. Two closed queues reserve more cells than the buffer
holds, and every frame is a copy to both. Writes with held records are cut at
the last cell in two bursts, with 2,604 copies waiting in the second, and the
queues then drain with half of the jobs discarded (``make unit-bm``, phase
``multicast full``).
