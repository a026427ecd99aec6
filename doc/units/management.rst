=====================================
Management
=====================================

1 Design
========

``arn_mgmt`` holds the AXI4-Lite slave, the address decoder that drives the
register bus of every unit, the management registers, the statistics
counters and the CPU port adapters. It runs in the core clock domain.

The unit is built from the following modules.

===================== ======================================================
Module                Function
===================== ======================================================
``arn_axil_slave``    AXI4-Lite channels, one write and one read outstanding
``arn_reg_decode``    Block decode, register bus requests, timeout
``arn_mgmt_regs``     Management block registers, timestamp FIFO, interrupt
``arn_stats``         Statistics counters and their read window
``arn_stats_bank``    Counter RAM with its update pipeline and read copy
``arn_stats_pending`` Pending counts of single-bit events and their drain
``arn_cpu_rx``        CPU stream to the switch
``arn_cpu_tx``        CPU transmit FIFO and stream from the switch
``arn_cpu_dequeue``   Dequeue of the CPU port queues
===================== ======================================================

2 AXI4-Lite slave
=================

2.1 Channels
------------

The write address and write data are taken on their own channels, in either
order, and each is held in a register until the write has been answered. The
read address is held until the read has been answered. ``awready``, ``wready``
and ``arready`` are registers. They stay low after reset until both the core
initialisation sweep (``init_done``) and the statistics sweep are done, and
each stays low from its handshake until the response of its access has been
taken. A master can therefore have one write and one read outstanding.

Accesses reach the register buses one at a time. When a complete write and a
read both wait in the same cycle, the kind that was not served last goes
first, and the write goes first after reset. A write that waits behind a read
keeps its address and data. ``bvalid`` and ``rvalid`` stay high with stable
``bresp``, ``rresp`` and ``rdata`` until ``bready`` or ``rready``.

2.2 Decode and responses
------------------------

Address bits 23:16 select the block of the address map in the interface
specification, section 5, and bits 15:2 give the word offset inside the block.
Bits 1:0 are ignored. The register bus request carries the byte offset
(bits 15:0 with bits 1:0 cleared). The responses are listed in the following
table.

=================================================== ========= ===========================
Case                                                Response  Register bus
=================================================== ========= ===========================
Block not mapped (port blocks for p >= NUM_PORTS)   DECERR    No request
Write with ``wstrb`` other than ``4'b1111``         SLVERR    No request
Unit answers with ``error`` set                     SLVERR    Request answered
Unit answers within ``REG_TIMEOUT`` (256) cycles    OKAY      Request answered
No answer in ``REG_TIMEOUT`` cycles                 SLVERR    Request withdrawn
=================================================== ========= ===========================

``rdata`` is 0 with every error response. The request is held on the unit's
bus, unchanged, from the cycle after the access is issued until the cycle
after the unit's ``ready`` pulse, so a unit must take a request only when
``valid`` is high and its own ``ready`` is low. A write withdrawn at the
timeout can still take effect in the unit if it was taken late. The
management and statistics blocks answer on the same kind of bus inside
``arn_mgmt``.

3 Register map
==============

Offsets are byte addresses inside the management block (base 0x00_0000).
Every register is 32 bits wide. Bits not listed read as 0 and ignore writes.
Writes to read-only registers are ignored and answered with OKAY. An unknown
offset is answered with SLVERR. The reset values of NUM_PORTS, BUFFER_BYTES
and NUM_STREAMS are those of the build, shown here for the default build. The
registers are listed in the following table.

============= ================= ====== ============ ==========================================================
Offset        Name              Access Reset        Description
============= ================= ====== ============ ==========================================================
0x000         ID                RO     0x41524E54   Identification
0x004         VERSION           RO     0x00010000   Bits 31:16 major, 15:0 minor
0x008         NUM_PORTS         RO     0x00000008   Build port count
0x00C         BUFFER_BYTES      RO     0x00100000   Build buffer size in bytes
0x010         NUM_STREAMS       RO     0x00000400   Build stream table size
0x014         INIT_STATUS       RO     0x00000001   Bit 0 ``init_done``. Always 1 when it can be read.
0x018         SCRATCH           RW     0x00000000   No function
0x020         IRQ_STATUS        RW1C   0x00000000   Bit 0 TS_READY, bit 1 TS_OVERFLOW, bit 2 CPU_RX_DROP,
                                                    bit 3 FRER_LATENT_ERROR
0x024         IRQ_MASK          RW     0x00000000   Bits 3:0, one enable per IRQ_STATUS bit
0x040         TS_COUNT          RO     0x00000000   Bits 4:0, entries in the timestamp FIFO
0x044         TS_OVERFLOW       RO     0x00000000   Timestamps lost because the FIFO was full, wraps
0x048         TS_PORT_TAG       RO     0x00000000   Head entry. Bits 3:0 port, bits 15:8 tag.
0x04C         TS_SEC_HIGH       RO     0x00000000   Head entry. Bits 15:0, seconds 47:32.
0x050         TS_SEC_LOW        RO     0x00000000   Head entry. Seconds 31:0.
0x054         TS_NS             RO     0x00000000   Head entry. Bits 29:0 nanoseconds. A read pops the entry.
0x060         CPU_RX_DROPS      RO     0x00000000   CPU frames dropped for their length, wraps
============= ================= ====== ============ ==========================================================

The timestamp registers read as 0 while the FIFO is empty, and a read of
TS_NS then pops nothing.

3.1 Interrupts
--------------

``irq`` is the registered OR of ``IRQ_STATUS & IRQ_MASK``. The status bits
are listed in the following table. A sticky bit is cleared by writing 1 to it.
When an event and the clearing write meet in one cycle, the bit stays set.

======= ================== ======== =================================================
Bit     Name               Kind     Set by
======= ================== ======== =================================================
0       TS_READY           Level    Timestamp FIFO not empty. Writes have no effect.
1       TS_OVERFLOW        Sticky   A timestamp lost because the FIFO was full
2       CPU_RX_DROP        Sticky   A CPU frame dropped for its length
3       FRER_LATENT_ERROR  Sticky   A ``frer_mgmt_stat`` event with ``latent_error`` set
======= ================== ======== =================================================

3.2 Egress timestamp FIFO
-------------------------

The MACs offer egress timestamps of CPU frames that asked for one on
``mac_mgmt_tx_ts``. One is taken a cycle with ``mgmt_mac_tx_ts_ready``, in
round-robin order starting after the port taken last. The FIFO holds 16
entries. A timestamp is always taken, and one that finds the FIFO full is
lost and counted in TS_OVERFLOW, so a MAC never waits. Software reads
TS_PORT_TAG, TS_SEC_HIGH and TS_SEC_LOW of the head entry, then TS_NS, which
pops it. Entries of one port leave in the order that port offered them.

4 CPU streams
=============

4.1 Receive, CPU to switch
--------------------------

Four 64-bit beats of ``s_axis_cpu`` make one 32-byte core word. ``tuser`` is
taken on the first beat of each frame and presented with every word of the
frame on ``mgmt_fwd_cpu_user``. Bytes beyond ``tkeep`` read as 0. The first
word is held until the frame is known to be at least 60 bytes long. A frame
shorter than 60 bytes is dropped whole and never reaches the switch. A frame
longer than 9,212 bytes is dropped by the adapter. Its earlier words have
already been written to the buffer, so the adapter ends the frame at the
word in which it passes that length, marks that word last with
``RX_OVERSIZE`` so that the forwarding unit releases its cells, and takes the
rest of the frame from the stream and discards it. Both kinds of drop count
in CPU_RX_DROPS and set CPU_RX_DROP, and nowhere else. The statistics unit
does not count the forwarding unit's report of such a frame (Statistics,
section 2.1). Every other frame ends with ``RX_OK``.

``s_axis_cpu_tready`` is low until initialisation is done and while a
finished word waits for room in the two-word output queue. It is also low for
one cycle after each completed word but the first of a frame, and for one more
when that word releases the held first word, so a frame of n words takes its
beats plus n cycles.

4.2 Transmit, switch to CPU
---------------------------

The editor writes the CPU channel's words into a transmit FIFO of
``CPU_TX_FIFO_DEPTH`` (32) words. The FIFO is kept in four one-port RAM banks of
eight words (``arn_ram_1rw``), small enough for flops, and consecutive words
go to consecutive banks. A write is never delayed, so a read from the bank
being written waits one cycle. ``mgmt_bm_cpu_free``
is the registered count of free entries. A look-ahead of two words is kept in
registers outside the count. Each word is sent as ``ceil(bytes / 8)`` beats.
``tkeep`` is all ones except on the last beat of the frame, and ``tlast``
marks that beat. ``tuser`` holds the metadata of the frame at the head of a
metadata FIFO of eight entries, which ``qm_mgmt_cpu_meta_valid`` fills in
dequeue order. The first beat of a frame waits for its metadata. The output
is a register stage that honours ``m_axis_cpu_tready``.

4.3 CPU queue dequeue
---------------------

``arn_cpu_dequeue`` picks the highest class with ``qm_cpu_head_valid`` set
and holds ``mgmt_qm_deq_valid`` and ``mgmt_qm_deq_class`` until
``qm_mgmt_deq_ready``. A new dequeue is raised only when fewer than two jobs
are outstanding (a job ends at its ``bm_mgmt_job_done`` pulse), the metadata
FIFO has room for every frame dequeued and not yet popped, and no dequeue was
taken in the previous cycle, so a head flag that drops one cycle after the
handshake is not taken for a new frame.
