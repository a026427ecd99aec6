=====================================
Statistics
=====================================

1 Design
========

The statistics counters are 64 bits wide and kept in one-read one-write RAMs
(``arn_ram_1r1w``) inside ``arn_stats``. Every RAM has its own
read-modify-write pipeline (``arn_stats_bank``), and the RAMs are arranged so
that no RAM ever needs more than one update in a cycle. No event is lost,
whatever the mix of events in one cycle.

The banks are listed in the following table.

================= ========================= ============================ ==============================
Bank              Entries                   Source                       Update
================= ========================= ============================ ==============================
Receive           ``NUM_DEST`` x 16         ``fwd_mgmt_rx_stat``         +1 frames or one drop kind
Receive bytes     ``NUM_DEST``              ``fwd_mgmt_rx_stat``         +bytes, frames kept only    
Transmit          ``NUM_DEST``              ``edit_mgmt_tx_stat``        +1
Transmit bytes    ``NUM_DEST``              ``edit_mgmt_tx_stat``        +bytes
Class             ``NUM_DEST`` x 8          ``edit_mgmt_tx_stat``        +1
Class bytes       ``NUM_DEST`` x 8          ``edit_mgmt_tx_stat``        +bytes
Merged            ``NUM_DEST`` x 16         pending counts, see below    +pending count
================= ========================= ============================ ==============================

Each statistics source delivers at most one event a cycle, and each event
touches one entry of each of its banks. The single-bit events can hit many
counters in one cycle. A queue drop (``bm_mgmt_drop_stat``) names every
refused port in its mask, and ``mac_mgmt_rx_overflow`` and
``sch_mgmt_sdu_drop`` carry one bit per port. Each of these counters has a
pending count in registers, which adds its events every cycle. A round-robin
drain writes one non-zero pending count a cycle into the merged bank and
clears it. Every source is visited within ``NUM_DEST x 8 + 2 x NUM_PORTS``
drain slots. The drain also waits for window reads and for a clear sweep, and
the pending counts are sized for twice the sum of both waits, so they never
wrap (the bound checker tests this).

1.1 Update pipeline
-------------------

An event reads its counter in the cycle it arrives, adds its increment two
cycles later and writes the sum in the same cycle. An event to the counter
that arrived one cycle earlier joins that update instead of reading, and an
event to the counter written in the cycle of its read takes the written value
from a bypass register. Updates to one counter in consecutive cycles are
therefore merged and never lost.

1.2 Reads
---------

A window read needs the RAM read port for one cycle. In the banks fed
directly by a source, the read takes the first cycle without an event that
needs the read port. Frames take at least two words on the core path, so
these sources leave such a cycle at least every other cycle on average. In
the merged bank the read goes first and the drain waits. A read returns the
counter as it was at most three cycles earlier. When the bank is idle, the
read is answered three cycles after the request reaches the block.

1.3 Clear
---------

Every bank clears all its entries with one write a cycle, in cycles without a
counter write. The sweep runs after reset and after a write of 1 to
``CONTROL.CLEAR``. Its length is ``NUM_DEST x 16`` cycles without traffic (144
cycles in the default build, 208 with twelve ports), far shorter than the
buffer manager's sweep. An event to a counter that the sweep has not yet
reached is cleared with it, and an event to a counter already cleared is
counted. The pending counts are zeroed when the clear is requested, and the
drain into the merged bank waits until the sweep ends, so single-bit events
during the sweep are counted after it. The AXI4-Lite slave stays not ready
until the first sweep is done.

2 Counter index
===============

A counter is selected by ``index = port x 64 + id``. The port is 0 to
``NUM_PORTS - 1`` for the port MACs and ``NUM_PORTS`` for the CPU port. The
counter ids are listed in the following table. A byte counter adds the frame
length plus 4 for the FCS, on the CPU port too. RX_FRAMES counts every frame
that passed the lookup, including a frame whose copies were all refused at
admission, and such refusals are counted per copy in QUEUE_DROP. RX_QUEUE_FULL
therefore stays 0 in this release.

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
14         RX_DUPLICATE    Dropped, ``DROP_DUPLICATE``
15         RX_QUEUE_FULL   Dropped, ``DROP_QUEUE_FULL``
16         RX_OVERFLOW     Frame lost in the MAC receive FIFO
17         TX_SDU_DROP     Frame discarded by the scheduler for its maximum SDU
32 + c     TX_CLASS_FRAMES Transmit frames of class c
40 + c     TX_CLASS_BYTES  Transmit bytes of class c
48 + c     QUEUE_DROP      Copies of class c refused at admission on this port
========== =============== =====================================================

Ids 16 and 17 exist for ports below ``NUM_PORTS`` only and read as 0 for the
CPU port. Other ids, and ports above ``NUM_PORTS``, read as 0.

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
