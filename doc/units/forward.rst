=====================================
Forwarding
=====================================

1 Design
========

``arn_forward`` takes one word a cycle from the receive channels, writes it to
the buffer manager, classifies the first word of every frame and looks it up
in the VLAN table and the FDB. The lookup is a fixed pipeline with no stall,
and every word, not only the first, passes through it. The lookup result of a
frame therefore reaches the channel state together with its first word, and a
frame record is issued when the last word leaves the pipeline. Since the
pipeline carries at most one word a cycle, at most one frame ends in a cycle
and no completion queue is needed. The record counts in ``cells`` only the
words that the buffer manager stored, and a frame with a word that it cut
(``bm_fwd_wr_cut``) is dropped with reason ``DROP_QUEUE_FULL`` (Arnhem-TSN
Buffer Manager, section 2.2).

The unit is built from the following blocks.

========================= ====================================================
Module                    Function
========================= ====================================================
``arn_ingress_arbiter``   Channel choice, start spacing, CPU guarantee
``arn_parser``            First word classification and port settings
``arn_vlan_table``        VLAN RAM, initialisation sweep, management access
``arn_fdb``               Two FDB ways, lookups, learn FIFO, table engine
``arn_fdb_aging``         Paced aging sweep
``arn_fwd_complete``      Channel state, frame records, statistics, learning
``arn_stream_id``         Stream identification table, stash, table engine
``arn_stream_filter``     Stream filter table, shadow copy
``arn_fwd_regs``          Register block on the register bus
========================= ====================================================

The pipeline stages are listed below, counted from the cycle in which a word
is taken from its channel (S0).

===== ===========================================================================
Stage Work
===== ===========================================================================
S1    Word issued on ``fwd_bm_wr_valid``, start word classified
S2    VLAN read, FDB hashes, head cell taken from ``bm_fwd_wr_cell``, both
      stream identification ways read
S3    Both FDB ways read for the destination address, stream keys compared
S4    Both FDB ways read for the source address, stream filter read
S5    Destination decision, stream gate query on ``fwd_psfp_gate_query``
S6    Lookup result registered
S7    Gate verdict taken, channel state updated, frame record built
S8    ``fwd_psfp_rec_valid`` and ``fwd_mgmt_rx_stat`` issued
===== ===========================================================================

2 Ingress Arbitration
=====================

The arbiter pops at most one word a cycle and none before ``init_done``. A
start word is not taken in the cycle after a start word was taken, or while
the FDB engine holds starts back (section 6.3). Port channels are served round
robin. A channel that loses its turn only because its start word cannot go is
remembered, one channel at a time, and served as soon as the start word may
go.

The CPU channel is served when no port channel can be, and first once it has
waited 20 cycles with data. Start spacing and an FDB hold delay it by at most
seven more cycles, so it is served at least once in every 32 cycles while it
has data. The checker bound into ``arn_forward`` asserts this guarantee and
the start spacing. The timestamp of a CPU frame is the PTP time in the cycle its first
word is taken, without the fraction.

3 Classification
================

Classification follows the interface specification, section 2.1, on the first
word of the frame. The following rules settle the cases it leaves open.

* A priority-tagged frame (VID 0) counts as tagged (``tagged_in`` set), takes
  the port's PVID and keeps the PCP and DEI of its tag.
* The PTP rule compares the EtherType that follows the VLAN tag and the
  R-tag.
* Frames from the CPU port are never trapped.
* A copied frame whose ingress port is not a member of its VLAN goes to the
  CPU port alone and is not counted as a VLAN drop.
* A directed CPU frame takes the class from its ``tuser``, an untagged mask of
  zero and ``dest_mask = 1 << port``. A port value above ``NUM_PORTS`` gives
  an empty mask and the frame is dropped with ``DROP_NO_DEST``.
* A frame that is dropped carries an empty ``dest_mask``.
* ``drop_reason`` is ``DROP_RX_ERROR`` for any receive error, otherwise
  ``DROP_VLAN`` or ``DROP_NO_DEST`` as found by the lookup.
* The frame length saturates at 16,383 bytes. The receive statistic adds
  four bytes for the FCS to every frame, also to CPU frames, which carry
  none, so that every byte counter counts frames the same way.

4 Register Map
==============

The block is placed at 0x02_0000 in the AXI4-Lite address space. Every
register is 32 bits wide, and an offset not listed returns an error. The
registers are listed below.

========= ================== ====== ========== ==================================================
Offset    Name               Access Reset      Description
========= ================== ====== ========== ==================================================
0x000     ``STATUS``         RO     0x1        Bit 0: initialisation sweep done
0x004     ``AGE_PERIOD``     RW     0x1F6EA1   Aging period in units of 65,536 cycles, 0 disables
0x008     ``TRAP_MASK``      RW     0xFFFF     Bit n enables DA 01-80-C2-00-00-0n
0x00C     ``TRAP_CTRL``      RW     0x2        Trap actions, section 4.1
0x010     ``LEARN_FULL``     RW     0x0        Learns refused by two full buckets
0x014     ``VLAN_DROP``      RW     0x0        Frames dropped with ``DROP_VLAN``
0x018     ``LEARN_OVERFLOW`` RW     0x0        Learn requests lost to a full learn FIFO
0x100+16p ``PORT_VLAN[p]``   RW     0x00010001 Port p settings, section 4.2
0x104+16p ``PORT_CLASS[p]``  RW     0x76543210 Port p priority-to-class table
0x200     ``VLAN_INDEX``     RW     0x0        VID of the VLAN window
0x204     ``VLAN_MEMBER``    RW     0x0        Member mask, bit ``NUM_PORTS`` is the CPU
0x208     ``VLAN_UNTAGGED``  RW     0x0        Untagged mask
0x20C     ``VLAN_LEARN``     RW     0x0        Bit 0: learning enable
0x210     ``VLAN_CMD``       RW     0x0        Command on write, status on read
0x300     ``FDB_MAC_LO``     RW     0x0        MAC bits 31:0
0x304     ``FDB_MAC_HI``     RW     0x0        MAC bits 47:32 in 15:0, VID in 27:16
0x308     ``FDB_ENTRY``      RW     0x0        Entry fields, section 5.2
0x30C     ``FDB_INDEX``      RW     0x0        Way 13, bucket 12:2, slot 1:0
0x310     ``FDB_CMD``        RW     0x0        Command on write, status on read
0x400     ``SID_MAC_LO``     RW     0x0        Stream key, destination address bits 31:0
0x404     ``SID_MAC_HI``     RW     0x0        Address bits 47:32 in 15:0, VID in 27:16
0x408     ``SID_HANDLE``     RW     0x0        Stream handle of the entry
0x40C     ``SID_INDEX``      RO     0x0        Location of the entry, section 7.3
0x410     ``SID_CMD``        RW     0x0        Command on write, status on read
0x414     ``SID_REFUSED``    RW     0x0        Inserts refused for want of room
0x418     ``STREAM_COMMIT``  RW     0x0        Bank swap on write, status on read
0x500     ``SF_INDEX``       RW     0x0        Stream handle of the filter window
0x504     ``SF_GATE``        RW     0x0        Stream gate, section 8.2
0x508     ``SF_METER``       RW     0x0        Flow meter
0x50C     ``SF_SDU``         RW     0x0        Maximum SDU and blocking enable
0x510     ``SF_FRER``        RW     0x0        Recovery function and sequence generator
0x514     ``SF_SPLIT``       RW     0x0        Split port mask
0x518     ``SF_RTAG``        RW     0x0        R-tag insert mask
0x51C     ``SF_CMD``         RW     0x0        Command on write, status on read
========= ================== ====== ========== ==================================================

The port registers exist for p from 0 to ``NUM_PORTS``, the CPU port
included. The CPU port's PVID and class table apply to frames from the CPU
that are not directed. The reset of ``AGE_PERIOD`` gives 300 s at 450 MHz.

The four counters are 32 bits wide and saturate. A write of any value clears
a counter. A clear and an event in the same cycle leave the counter at zero.

4.1 TRAP_CTRL
-------------

The trap control fields are listed below. The reset redirects both rules.

===== ================= =====================================================
Bit   Name              Meaning
===== ================= =====================================================
0     ``RESERVED_COPY`` Reserved multicast: 0 redirect, 1 copy
1     ``PTP_ENABLE``    EtherType 0x88F7 rule enabled
2     ``PTP_COPY``      PTP: 0 redirect, 1 copy
===== ================= =====================================================

4.2 PORT_VLAN and PORT_CLASS
----------------------------

The fields of ``PORT_VLAN`` are listed below.

======= ================ ================================================
Bits    Name             Meaning
======= ================ ================================================
11:0    ``PVID``         VID of untagged and priority-tagged frames
14:12   ``DEFAULT_PCP``  Priority of untagged frames
16      ``LEARN``        Source learning on this port
======= ================ ================================================

``PORT_CLASS`` holds the traffic class for priority c in bits 4c+2:4c.

5 Table Windows
===============

Each table is changed and read through a window of data registers and a
command register. The busy bit of a window is set from the command write
until the cycle in which done is set and the result registers are loaded, so
a status read shows at least one of the two.

5.1 VLAN window
---------------

A write of 1 to ``VLAN_CMD`` reads entry ``VLAN_INDEX`` into the data
registers, and a write of 2 writes the data registers to it. A read of
``VLAN_CMD`` returns busy in bit 0 and done in bit 1. Done is cleared by the
next command. A command written while busy, or any other value, is refused
with an error and has no effect. Writes to the data registers are ignored
while a command is busy.

The VLAN RAM is read once per frame in S2. Since two start words are never
taken in consecutive cycles, a management access waits at most one cycle,
and busy lasts at most four cycles, which the checker bound into
``arn_vlan_table`` asserts. A lookup whose read comes
before a management write sees the old entry, and one whose read comes after
it sees the new entry.

The initialisation sweep writes VID 1 with every port and the CPU as members,
all untagged and learning on, and every other VID with no members, no
untagged ports and learning off. It takes 4,096 cycles.

5.2 FDB window
--------------

The key of every command is ``FDB_MAC_HI`` and ``FDB_MAC_LO``. The commands
are listed below.

===== ========= ===================================================================
Value Command   Action
===== ========= ===================================================================
1     Insert    Create or overwrite the key with ``FDB_ENTRY`` port and static bit, age set
2     Delete    Invalidate the key
3     Lookup    Find the key and return its entry and index
4     Read      Read the entry at ``FDB_INDEX``, key returned in ``FDB_MAC_*``
===== ========= ===================================================================

The fields of ``FDB_ENTRY`` are listed below. Valid and age are results only.

===== ========== ===============================================
Bits  Name       Meaning
===== ========== ===============================================
3:0   ``PORT``   Destination port, ``NUM_PORTS`` is the CPU
8     ``STATIC`` Never aged and never changed by learning
9     ``AGE``    Used since the last aging visit
10    ``VALID``  Entry holds a key
===== ========== ===============================================

A read of ``FDB_CMD`` returns the status below. A command written while busy,
or a value outside 1 to 4, is refused with an error and has no effect. Writes
to the key and entry registers are ignored while a command is busy. At done,
``FDB_ENTRY`` and ``FDB_INDEX`` hold the entry found, inserted or read.

===== ========= ========================================================
Bit   Name      Meaning
===== ========= ========================================================
0     ``BUSY``  Command in progress
1     ``DONE``  Last command finished
2     ``FOUND`` Key found (insert, delete, lookup) or entry valid (read)
3     ``FULL``  Insert refused, both buckets full
===== ========= ========================================================

6 FDB
=====

6.1 Organisation and hash
-------------------------

The FDB has two ways of 2,048 buckets of four entries. Each slot of a way is
a one-port RAM of its own, so that one entry can be written without reading
its bucket. An entry holds valid, static, age, VID, MAC and port. The key is the 60-bit
value {VID, MAC} with the VID in the upper bits, so learning is independent
per VLAN.

The bucket hash is the CRC-32 polynomial 0x04C11DB7 applied to the key, most
significant bit first, with an initial remainder of zero and no final
inversion. Way 0 takes bits 10:0 of the remainder, and way 1 bits 26:16. For
each key bit from 59 down to 0, the remainder is shifted left by one, and
XORed with the polynomial when the bit shifted out differs from the key bit.

A search checks way 0 before way 1 and lower slots first, and takes the first
valid entry with the key. An insert takes the way whose bucket has fewer valid
entries (way 0 on a tie) and its lowest free slot. When that bucket is full,
both are full, and the insert is refused.

6.2 Lookups and learning
------------------------

Each frame reads both ways for {VID, DA} in S3 and for {VID, SA} in S4. A hit
on a unicast DA gives one port, and a miss or a group DA floods. Learning
follows the interface specification, section 2.3, and is done at completion
through a learn FIFO of 32 entries and the table engine, so a frame with a
receive error never changes the table. A frame whose source entry was static,
or on the ingress port with its age set, at its S4 read sends no learn
request. A delete or an aging step between that read and the end of the frame
is therefore not undone by that frame. A learn request that finds the learn
FIFO full is lost and counted in ``LEARN_OVERFLOW``, and the station is
learned from its next frame.

6.3 Table engine and bounds
---------------------------

Learning, aging and management share one engine. An operation reads both
buckets in one cycle, decides in the next from the RAM output, and writes the
changed ways in a later cycle. No other operation runs in between, so every
operation is atomic with respect to the others. The engine uses only cycles
without a lookup read, and takes the next operation in the cycle the last one
ends. A learn from a hint (below) taken in the cycle that an operation ends
without a write loads its own entry for the write, in place of the rows of
the operation that ended.

A learn is done with a single write when a current hint for its key is held.
Every SA read at S4 leaves a hint in a table of 16, one for each of the last
16 lookups. A hint records whether the key was found, with its way, slot and
static bit, and otherwise the way and slot an insert would take, or that both
buckets are full. Any write to either bucket of a hint drops it, including a
write in the cycle the hint is taken.

A learn request takes the current hint of its key from the table as it enters
the learn FIFO, and each FIFO entry keeps that hint under the same rule, so
a write to either of its buckets drops it. At the head of the FIFO the kept
hint is used, or else a current hint of the key still in the table. The learn
therefore sees what a read of its buckets would return, and writes only the
entry it changes. A hint of a static entry or of two full buckets ends the
learn with no table access. A learn without a current hint takes the read,
decide and write path. A 64-byte frame completes within 16 lookups of its own,
so its request finds its hint however long it then waits in the FIFO.

When an access has waited four cycles, the engine holds start words back at
the arbiter for two cycles. Two cycles without a start word leave the RAMs
free four cycles later, so each access waits at most eight cycles, and an
operation takes at most 19 cycles. Each hold costs the ports at most one
start word. The hold is not kept up until the slot arrives, because the
lookups of the start words already in the pipeline still take the RAMs for
three cycles, and a longer hold would only take further start words from the
ports.

6.4 Learning rate
-----------------

A learn from a hint takes one free cycle and a learn without one takes three.
Each frame takes two lookup reads, so at a rate of ``F`` frames a cycle,
``1 - 2F`` cycles a cycle are free. A learn whose request found its hint
completes with a single write whatever the backlog, so the engine completes up
to ``1 - 2F`` learns a cycle. Learns without a hint, such as those of long
frames, run at ``min(1/3, (1 - 2F) / 2)`` learns a cycle. The following table
gives these bounds for frames that each bring a new station.

=============================== ======= ============== ============== ===============
Load                            ``F``   Single write   Three cycles   Frames learned
=============================== ======= ============== ============== ===============
One frame in three cycles       0.333   0.333          0.167          every frame
8 ports, 64-byte frames         0.265   0.471          0.235          every frame
12 ports, 64-byte frames        0.397   0.206          0.103          52 %
=============================== ======= ============== ============== ===============

Learning keeps up with a new station in every frame up to one frame in three
cycles (150 million frames a second), which covers the default build at the
64-byte line rate. The unit test sends 64-byte frames with a new station in
each from all eight ports at the line rate and requires every station learned
with no request lost (``make unit-fdb``).

The twelve-port build cannot learn a new station in every 64-byte frame at the
line rate. The learn FIFO fills and the engine learns at most 0.206 a cycle, or
52 % of the frames, from the kept hints. The required rate is 0.103 learns a
cycle (26 % of the frames), which is the three-cycle bound. These figures
follow from the cycle counts above. ``make top-large.port_scaling`` checks
only a lower bound of the sustained rate against the 0.103, and measured at
least 0.192 learns a cycle with no frame lost at receive. Requests that
find the FIFO full are lost and counted in ``LEARN_OVERFLOW``, and each
station is learned from a later frame. The engine takes only the free cycles
and at most one start word for each hold, so the ports keep their 64-byte
line rate while the FIFO is full. A burst of one new station per port, as
every port starts at once, is learned in full on every build.

A due aging visit is taken first. Otherwise management and learning alternate
while both wait. A management command is done within 128 cycles of its
command write, and a due aging visit starts within 64 cycles. The checker
bound into ``arn_fdb`` asserts these bounds in ``make unit-fwd``.

When management and a frame meet on one entry, the outcome follows the order
of their table accesses. A lookup sees the table as written before its read.
A learn and a management command take effect in the order the engine takes
them, and each sees the result of the one before. A static entry inserted
before a learn is kept, and a learn after a delete creates the entry again
unless the frame's own lookup found it current (section 6.2).

6.5 Aging
---------

The sweep visits one bucket index of both ways every ``AGE_PERIOD x 32``
cycles and pauses 128 cycles after the last index, so the sweep period is
``P = AGE_PERIOD x 65,536 + 128`` cycles. A visit clears the age bit of every
dynamic entry that has it set and invalidates every dynamic entry that has it
clear. A learn hit sets the age bit. A visit waits at most 64 cycles behind
other table work. An entry is therefore removed no earlier than
``AGE_PERIOD x 65,536`` cycles and no later than ``2P + 64`` cycles after it
was last refreshed. The initialisation sweep clears both ways in 2,048 cycles.

7 Stream Identification
=======================

7.1 Organisation and hash
-------------------------

Stream identification matches the 60-bit key {VID, destination address} of
every frame that is not a directed CPU send, with the VID after the PVID
substitution of section 3. A hit gives the frame's stream handle, a value
below ``NUM_STREAMS`` chosen by software. A miss leaves the frame without a
stream, and it is forwarded as before.

The table has two ways of ``NUM_STREAMS / 4`` buckets of four entries, which
is twice as many slots as streams, and a stash of eight entries in registers.
An entry holds valid, the key and the handle. The bucket hash is the CRC-32
remainder of the FDB hash (section 6.1) over the stream key, and with
``B = log2(NUM_STREAMS / 4)`` way 0 takes remainder bits ``B-1:0`` and way 1
bits ``16+B-1:16``. Both ways are read for every start word in S2, the eight
keys and the eight stash entries are compared in S3, and the handle is
registered for S4. The lookup has no stall and adds no cycle to the spacing
of start words.

Each way is one ``arn_ram_1r1w`` holding both banks, with the bank as the
upper address bit. The stash is held once per bank. Lookups read the active
bank, and commands read and write the shadow bank.

7.2 Commands
------------

The key of every command is ``SID_MAC_HI`` and ``SID_MAC_LO``. A command
writes its value to ``SID_CMD`` and acts on the shadow bank only. The commands
are listed below.

===== ========= ===================================================================
Value Command   Action
===== ========= ===================================================================
1     Insert    Create the key with ``SID_HANDLE``, or give an existing key that handle
2     Delete    Invalidate the key
3     Lookup    Find the key and return its handle in ``SID_HANDLE``
===== ========= ===================================================================

A search checks way 0, then way 1, then the stash, lower slots first. An
insert of a new key takes the way whose bucket has fewer valid entries (way 0
on a tie) and its lowest free slot. When both buckets are full, it takes the
lowest free stash entry. When the stash is full as well, the insert is
refused, ``FULL`` is set, and ``SID_REFUSED`` counts it. The same handle may
be given to several keys.

A read of ``SID_CMD`` returns the status below. A command written while busy,
or a value outside 1 to 3, is refused with an error and has no effect. Writes
to the key and handle registers are ignored while a command is busy.

===== ========= ========================================================
Bit   Name      Meaning
===== ========= ========================================================
0     ``BUSY``  Command or shadow copy in progress
1     ``DONE``  Last command finished
2     ``FOUND`` Key found (insert, delete, lookup)
3     ``FULL``  Insert refused, both buckets and the stash full
===== ========= ========================================================

A command reads both buckets of the shadow bank in a cycle with no lookup
read, which comes within two cycles, decides in the next cycle and writes the
changed way or stash entry. It is done within 8 cycles of the command write,
unless a shadow copy is running (section 7.4). The checker bound into
``arn_stream_id`` asserts this bound, the bound of the shadow copy and that
no command or copy read takes the cycle of a lookup read.

7.3 SID_INDEX
-------------

``SID_INDEX`` holds the location of the entry found, inserted or deleted, as
listed below.

======= ========== ============================================
Bits    Name       Meaning
======= ========== ============================================
1:0     ``SLOT``   Slot in the bucket, or stash entry bits 1:0
11:2    ``BUCKET`` Bucket, or stash entry bit 2 in bit 2
12      ``WAY``    Way 1
13      ``STASH``  Entry is in the stash
======= ========== ============================================

7.4 Banks and commit
--------------------

The stream identification table and the stream filter table (section 8) are
double-buffered together. Lookups use the active bank and software changes
the shadow bank. A write of 1 to ``STREAM_COMMIT`` swaps the banks at the
next start word boundary, so that every frame reads both tables from one
bank. The bank is taken with the start word in S2 and carried to the filter
read in S4.

After the swap the unit copies every bucket, stash entry and filter of the
new active bank into the new shadow bank, so that the shadow again equals the
active bank and software continues from the committed contents. The copy uses
cycles without a lookup read and takes at most ``2 x NUM_STREAMS + 16``
cycles. A read of ``STREAM_COMMIT`` returns the status below. A commit or a
table command written while the copy runs is refused with an error.

===== ========== ========================================================
Bit   Name       Meaning
===== ========== ========================================================
0     ``BUSY``   Swap waiting or shadow copy in progress
1     ``BANK``   Active bank
===== ========== ========================================================

The initialisation sweep clears both banks of both tables in
``2 x NUM_STREAMS`` cycles, and ``STATUS`` bit 0 waits for it.

8 Stream Filters
================

8.1 Lookup
----------

``NUM_STREAMS`` stream filters are indexed by the stream handle, one
``arn_ram_1r1w`` holding both banks. The filter of a frame with a stream is
read in S4 from the bank of its identification read. Its fields reach the
frame record in ``lookup.psfp`` and ``lookup.frer``, and act as follows.

* The split mask, without the ingress port, is ORed into the destination
  mask in S5, before the no-destination check, for a frame that is not
  dropped by the VLAN check and not redirected to the CPU.
* A valid gate is queried in S5 with the frame's timestamp, and the verdict
  returned in S7 is written into ``gate_open``, ``ipv_valid`` and ``ipv``
  (Stream Filtering and Policing, section 2.4). The record keeps the IPV
  itself, and ``lookup.tclass`` stays the class of the frame's priority.
  ``arn_psfp`` maps the IPV through the ``PORT_CLASS`` tables, which
  forwarding presents on ``fwd_psfp_class_map`` (Stream Filtering and
  Policing, section 1.1).
* The meter, maximum SDU and blocking enable are applied in ``arn_psfp``.
* The recovery function, the sequence generator and the R-tag insert mask
  are carried for the FRER unit. The sequence generator of a filter is
  numbered by its stream handle.

A frame without a stream carries an all-zero ``psfp`` field except
``gate_open``, which is set, and FRER fields of zero except the R-tag
received. Directed CPU sends are never identified.

8.2 Filter window
-----------------

A write of 1 to ``SF_CMD`` reads the shadow filter ``SF_INDEX`` into the
field registers, and a write of 2 writes them to it. A read of ``SF_CMD``
returns busy in bit 0 and done in bit 1. A command written while busy or
during a shadow copy, or any other value, is refused with an error. A read
waits at most two cycles for the read port and is done within four cycles.
The field registers are listed below.

========== ======= ====================== ======================================
Register   Bits    Name                   Meaning
========== ======= ====================== ======================================
SF_GATE    7:0     ``GATE``               Stream gate
SF_GATE    31      ``GATE_VALID``         The filter has a gate
SF_METER   8:0     ``METER``              Flow meter
SF_METER   31      ``METER_VALID``        The filter has a meter
SF_SDU     13:0    ``MAX_SDU``            Maximum SDU in bytes, 0 for no check
SF_SDU     31      ``BLOCK_OVERSIZE``     StreamBlockedDueToOversizeFrameEnable
SF_FRER    7:0     ``RECOVERY``           Recovery function
SF_FRER    30      ``SEQGEN_VALID``       Sequence generation for this stream
SF_FRER    31      ``RECOVERY_VALID``     The filter has a recovery function
SF_SPLIT   12:0    ``SPLIT_MASK``         Ports added by the split function
SF_RTAG    12:0    ``RTAG_MASK``          Egress ports that carry the R-tag
========== ======= ====================== ======================================

Mask bits at and above ``NUM_DEST`` read as zero.
