=====================================
Statistics
=====================================

1 Design
========

The statistics counters are 64 bits wide and kept in RAMs inside
``arn_stats``. Every RAM has its own read-modify-write pipeline
(``arn_stats_bank``), and the RAMs are arranged so that no RAM ever needs
more than one update in a cycle. Every bank takes one event in every cycle,
so no event is lost, whatever the mix of events in one cycle.

A bank needs one read and one write in each cycle, so its counters are kept
in a one-read one-write RAM (``arn_ram_1r1w``). Every bank fed directly by a
source also keeps a second copy of its counters for window reads (section
1.2), so these banks take twice their own size in RAM. A RAM of more than
4,096 bits maps to register file macros in the ASAP7 build, and a smaller one
is kept in flops.

The banks are listed in the following table.

=============== ============================ ========================= ==========================
Bank            Entries                      Source                    Update
=============== ============================ ========================= ==========================
Receive         ``NUM_DEST`` x 16            ``psfp_mgmt_rx_stat``     +1 frames or one drop kind
Receive bytes   ``NUM_DEST``                 ``psfp_mgmt_rx_stat``     +bytes, frames kept only
Transmit        ``NUM_DEST``                 ``edit_mgmt_tx_stat``     +1
Transmit bytes  ``NUM_DEST``                 ``edit_mgmt_tx_stat``     +bytes
Class           ``NUM_DEST`` x 8             ``edit_mgmt_tx_stat``     +1
Class bytes     ``NUM_DEST`` x 8             ``edit_mgmt_tx_stat``     +bytes
Merged          ``NUM_DEST`` x 32            pending counts, see below +pending count
Stream          ``NUM_STREAMS`` x 6 counters ``psfp_mgmt_stream_stat`` +1 per flag
FRER            256 x 8 counters             ``frer_mgmt_stat``        +1 per flag, +lost
=============== ============================ ========================= ==========================

Each statistics source delivers at most one event a cycle, and each event
touches one entry of each of its banks. An entry of the stream and FRER banks
holds all counters of one stream or recovery function in one word. The single-bit events can hit many
counters in one cycle. A queue drop (``bm_mgmt_drop_stat``) names every
refused port in its mask, ``mac_mgmt_rx_overflow`` carries one bit per port
and ``sch_mgmt_sdu_drop`` one bit per port and class. Each of these counters
has a pending count in registers, which adds its events every cycle. The
per-port total of maximum-SDU discards has a pending count of its own, which
adds the number of classes set in the port's mask. A drain picks one
non-zero pending count a cycle, round robin over groups of eight sources and
round robin inside each group, and in the next cycle writes it into the
merged bank and clears it. Every source is visited within
``NUM_DEST x 8 + 10 x NUM_PORTS`` drain slots, rounded up to a multiple of
eight. The drain also waits for window reads and for a clear sweep. The
pending counts are sized for twice the sum of both waits, times the largest
increment of one cycle (8), so they never wrap (the bound checker tests
this).

1.1 Update pipeline
-------------------

An event reads its counter in the cycle it is issued, adds its increment two
cycles later and writes the sum in the same cycle. An event to the counter
issued one cycle earlier joins that update instead of reading, and an event
to the counter written in the cycle of its read takes the written value from
a bypass register. Updates to one counter in consecutive cycles are
therefore merged and never lost.

1.2 Reads
---------

A window read needs the read port of one bank for one cycle. A bank fed
directly by a source has no free read cycle while its source has an event in
every cycle, so its window reads go to the second copy of its counters. That
copy is a RAM of the same size, which takes every write of the counter RAM in
the same cycle and is read only by the window. In the merged bank the read
goes first and the drain waits one cycle. Every read is therefore taken in
the cycle after the VALUE_LOW access reaches the block, whatever the traffic.

The read latencies are listed in the following table. The bus figure holds
when no other access waits in the AXI4-Lite slave. Both were measured by
``make unit-mgmt`` with an event in every cycle on every source.

======================================================= =========
Interval                                                Cycles
======================================================= =========
VALUE_LOW reaches the block to its response             3
Read address handshake to ``rvalid``                    7
======================================================= =========

A read returns the counter as written before its turn. With cycle 0 the cycle
in which the VALUE_LOW access reaches the block, and an event placed in the
cycle in which it is on the block's input, the events that a read of a
directly fed bank includes are given in the following table.

================== ==========================================================
Event in cycle     Included in the read
================== ==========================================================
-3 or earlier      Yes
-2                 Only when it joined the update of an event of cycle -3 to
                   the same bank entry (section 1.1)
-1 or later        No
================== ==========================================================

A bank entry is one port counter, or all counters of one stream or recovery
function. A counter of the merged bank includes an event once its pending
count has been drained, which happens within the drain bound of section 1.

1.3 Clear
---------

Every bank clears all its entries with one write a cycle, in cycles without a
counter write. The sweep runs after reset and after a write of 1 to
``CONTROL.CLEAR``. Its length is that of the largest bank, which is
``NUM_STREAMS`` entries in the three shipped builds, so the sweep takes 256,
1,024 and 4,096 cycles without traffic in the small, default and large
builds. That is shorter than the buffer manager's sweep in every build. An
event to a counter that the sweep has not yet reached is cleared with it,
and an event to a counter already cleared is counted. The pending counts
are discarded when the clear is requested, and the drain into the merged
bank waits until the sweep ends, so single-bit events during the sweep are
counted after it. The AXI4-Lite slave stays not ready until the first sweep
is done.

2 Counter index
===============

The INDEX register selects one counter. Its range is divided into three
regions, as the following table shows. An index outside them, and a counter
whose port, stream or recovery function is not built, reads as 0.

================ =================================== ===============================
Index            Counter                             Range
================ =================================== ===============================
0x0000 to 0x3FFF Port counter, ``port x 64 + id``    port 0 to ``NUM_PORTS`` (CPU)
0x4000 to 0x47FF FRER, ``0x4000 + function x 8 + k`` function 0 to 255
0x8000 to 0xFFFF Stream, ``0x8000 + stream x 8 + k`` stream 0 to ``NUM_STREAMS - 1``
================ =================================== ===============================

2.1 Port counters
-----------------

The port is 0 to ``NUM_PORTS - 1`` for the port MACs and ``NUM_PORTS`` for
the CPU port. The counter ids are listed in the following table. A byte
counter adds the frame length plus 4 for the FCS, on the CPU port too.
RX_FRAMES counts every frame that passed the lookup, including a frame whose
copies were all refused at admission, and such refusals are counted per copy
in QUEUE_DROP. RX_QUEUE_FULL counts only frames cut in the buffer for lack
of a free cell (Arnhem-TSN Buffer Manager, section 2.2).

========== =============== =====================================================
Id         Name            Counted event
========== =============== =====================================================
0          RX_FRAMES       Frame received and not dropped at lookup
1          RX_BYTES        Bytes of those frames
2          TX_FRAMES       Frame written to a transmit FIFO of the port
3          TX_BYTES        Bytes of those frames, after editing and padding
4          RX_FCS          Dropped, ``RX_FCS``
5          RX_RUNT         Dropped, ``RX_RUNT``
6          RX_OVERSIZE     Dropped, ``RX_OVERSIZE``
7          RX_CODING       Dropped, ``RX_CODING``
8          RX_ABORT        Dropped, ``RX_ABORT``
9          RX_OTHER_ERROR  Dropped, ``RX_FRAGMENT``, ``RX_OVERFLOW`` or ``RX_OK``
10         RX_VLAN         Dropped, ``DROP_VLAN``
11         RX_NO_DEST      Dropped, ``DROP_NO_DEST``
12         RX_FILTER       Dropped, ``DROP_FILTER``
13         RX_SDU          Dropped, ``DROP_SDU``
14         RX_DUPLICATE    Always 0. A frame that FRER recovery eliminates
                           counts in RX_FRAMES and RX_BYTES.
15         RX_QUEUE_FULL   Dropped, ``DROP_QUEUE_FULL``
16         RX_OVERFLOW     Frame lost in the MAC receive FIFO
17         TX_SDU_DROP     Frames of any class discarded by the scheduler for
                           their maximum SDU
32 + c     TX_CLASS_FRAMES Transmit frames of class c
40 + c     TX_CLASS_BYTES  Transmit bytes of class c
48 + c     QUEUE_DROP      Copies of class c refused at admission on this port
56 + c     TX_CLASS_SDU    Frames of class c discarded by the scheduler for
                           their maximum SDU
========== =============== =====================================================

Ids 16, 17 and 56 to 63 exist for ports below ``NUM_PORTS`` only and read as 0
for the CPU port. Other ids read as 0.

A CPU frame longer than 9,212 bytes is counted once, in CPU_RX_DROPS of the
management block. The forwarding unit still reports it, because the words
before the cut are already in the buffer and must be released, and the
statistics unit does not count that report, so RX_OVERSIZE of the CPU port
stays 0.

2.2 Stream counters
-------------------

Each stream filter has the six counters of IEEE 802.1Qci, listed in the
following table. Every ``psfp_mgmt_stream_stat`` event names one stream and
adds 1 to each counter whose flag it carries. An event whose handle is at or
above ``NUM_STREAMS`` is dropped and counted nowhere. Counters 6 and 7 read
as 0.

=== ================= =====================================================
k   Name              Flag of ``stream_stat_t``
=== ================= =====================================================
0   MATCHING          ``matching``, frame matched the stream filter
1   PASSING           ``passing``, frame passed the stream gate
2   NOT_PASSING       ``not_passing``, frame discarded by a closed gate
3   PASSING_SDU       ``passing_sdu``, frame passed the maximum SDU check
4   NOT_PASSING_SDU   ``not_passing_sdu``, frame failed the maximum SDU check
5   RED               ``red``, frame discarded by its flow meter
=== ================= =====================================================

2.3 FRER counters
-----------------

Each of the 256 sequence recovery functions has the eight counters of IEEE
802.1CB listed in the following table. Every ``frer_mgmt_stat`` event names
one function and adds 1 to each counter whose flag it carries. LOST adds the
event's ``lost`` field instead. An event with ``latent_error`` set also sets
FRER_LATENT_ERROR in IRQ_STATUS of the management block.

=== ================= =====================================================
k   Name              Field of ``frer_stat_t``
=== ================= =====================================================
0   OUT_OF_ORDER      ``out_of_order``
1   PASSED            ``passed``
2   DISCARDED         ``discarded``
3   LOST              ``lost``, sequence numbers given up as lost
4   TAGLESS           ``tagless``
5   RESETS            ``reset``
6   LATENT_RESETS     ``latent_reset``
7   ROGUE             ``rogue``
=== ================= =====================================================

3 Register map
==============

Offsets are byte addresses inside the statistics block (base 0x06_0000).
Every register is 32 bits wide. Bits not listed read as 0 and ignore writes.
An unknown offset is answered with SLVERR. The registers are listed in the
following table.

============= ================= ====== ============ ==========================================================
Offset        Name              Access Reset        Description
============= ================= ====== ============ ==========================================================
0x000         INDEX             RW     0x00000000   Bits 15:0, counter index
0x004         VALUE_LOW         RO     0x00000000   Bits 31:0 of the counter at INDEX. The read captures
                                                    bits 63:32 into VALUE_HIGH.
0x008         VALUE_HIGH        RO     0x00000000   Bits 63:32 captured by the last VALUE_LOW read
0x00C         CONTROL           RW     0x00000000   Bit 0 CLEAR. Writing 1 starts the clear sweep. Reads 1
                                                    while a sweep runs.
============= ================= ====== ============ ==========================================================

A counter is read by writing INDEX, reading VALUE_LOW and then VALUE_HIGH.
Both halves come from the same RAM read, so the pair is consistent.
