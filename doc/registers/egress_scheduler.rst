=====================================
Egress Scheduler
=====================================

1 Design
========

Every port has one ``arn_egress_scheduler``. It watches the head state of the
port's eight class queues, picks the next frame shortly before the line
becomes free, and asks the queue manager to dequeue it on the port's express
or preemptable transmit channel. The MAC merge sublayer is not built in this
release, so the line carries one frame at a time and a preemptable frame is
sent whole.

The unit is built from the following modules.

======================== ===================================================
Module                   Function
======================== ===================================================
``arn_egress_scheduler`` Registers and the gate inputs of the selection
``arn_sch_select``       Line model, eligibility, selection, DWRR, request
``arn_sch_credit``       Credit of one credit-based class, one per class
======================== ===================================================

2 Selection
===========

A class belongs to the preemptable selection when its bit is set in
PMAC_MASK (reset 0, all express) and to the express selection otherwise. Each
class has a mode in CLASS_MODE: strict, credit-based or best-effort (reset
strict). A class is eligible when all of the following hold.

* Its queue shows a head, and the head is no longer than MAX_SDU of the class.
* Its gate is open and the frame fits in the time the gate stays open
  (section 5).
* Its channel has fewer than two jobs outstanding.
* A credit-based class has a credit of 0 or more.

While the line is nearly free (section 3) one frame is picked, in this order:

1. the highest eligible strict or credit-based express class,
2. the best-effort express classes by DWRR,
3. the highest eligible strict or credit-based preemptable class,
4. the best-effort preemptable classes by DWRR.

The dequeue is requested with ``sch_qm_deq_pmac`` set for a preemptable
class. A head longer than MAX_SDU of its class is dequeued with
``sch_qm_deq_discard`` set, ahead of any other pick and whatever the line
state, and ``sch_mgmt_sdu_drop`` pulses once, so an oversize frame never
blocks its queue. ``qm_sch_head_len`` is the head frame's length after its
edit and padding, FCS excluded, so MAX_SDU limits the frame as it is sent.
Its reset value of 9,222 bytes is the longest frame an edit can produce (a
9,212-byte frame with a VLAN tag and an R-tag added), so nothing is
discarded at reset.

3 Late Selection
================

The line model counts the bytes owed to the line by frames already picked. A
picked frame adds its head length plus WIRE_OVERHEAD, and every core cycle
subtracts LINE_RATE, stopping at zero. WIRE_OVERHEAD resets to 24 bytes,
which are the FCS (4), preamble (8) and inter-packet gap (12). The head length
already includes the edit, so the model charges exactly the bytes sent, and
frames of 64 bytes are selected back to back at 2.7778 wire bytes a cycle
(``make unit-sched``, case line rate 64). LINE_RATE resets to 0x2C71C, 2.7778
bytes a cycle, which is 10 Gb/s at 450 MHz in 8.16 fixed point.

A frame is picked only while the bytes owed are at most SELECT_LEAD. The
reset lead of 192 bytes is 69 core cycles at line rate. It covers the time
from a pick to the first byte at the MAC: 2 cycles in the scheduler, up to
``2 x NUM_DEST`` cycles of dequeue arbitration (18 at eight ports), 3 in the
queue manager, about 15 in the reader and editor, 8 in the transmit FIFO
crossing and about 10 in the transmit MAC. That leaves about 13 cycles of
margin, so back-to-back frames keep the line busy.

4 Shapers
=========

4.1 Credit-based shaper
-----------------------

A credit-based class keeps a signed credit in bits, in fixed point with 16
fraction bits. IDLE_SLOPE is the reserved rate in bits per core cycle in 16.16
fixed point (100 Mb/s is 0x38E4). The credit changes every cycle as the
following table states.

============================== =============================================
State of the class             Credit
============================== =============================================
Gate closed                    Held
Queue not empty                Plus IDLE_SLOPE
Queue empty, credit negative   Plus IDLE_SLOPE, stopping at 0
Queue empty, credit positive   Set to 0
============================== =============================================

When a frame of the class is picked, ``(length + 24) x 8`` bits are
subtracted, with the head length after the edit. Adding IDLE_SLOPE while the frame is on the line and subtracting
its bits at the pick gives the sendSlope of IEEE 802.1Q without a multiply.
Because a negative credit recovers while the queue is empty, a class that
sends exactly its reservation finds its credit back at 0 when its next frame
arrives. The class just dequeued counts as not empty until its next head
shows. The credit saturates at its largest positive value. A class in
another mode holds a credit of 0.

4.2 DWRR
--------

The best-effort classes of each selection share the line by deficit round
robin. Each selection has a ring pointer and each class a deficit counter in
bytes of frame length. The class at the pointer sends its head while its
deficit is at least the head length, and the length is subtracted. Otherwise
the pointer moves to the next eligible best-effort class of the selection,
found by a rotating priority encoder, and that class's QUANTUM is added to its
deficit. A class left with an empty queue has its deficit cleared. The pointer
moves one class a cycle, so QUANTUM should be at least the longest frame the
best-effort classes send. A smaller quantum costs one cycle for each extra
visit, which the selection lead must absorb.

5 Gates and Fit
===============

The selection has two gate inputs per class: ``gate_sel_open``, the gate
state, and ``gate_sel_open_bytes``, the byte times the gate stays open from
the present cycle. A frame fits when the bytes owed, its length,
WIRE_OVERHEAD and GUARD_BAND together are at most ``gate_sel_open_bytes``.
The gate control list is not built in this release, so the gates follow
ADMIN_GATE (reset 0xFF, all open) and the open time is unlimited.

6 Jobs and Timing
=================

Jobs outstanding are counted per channel, plus one at every dequeue handshake
and minus one at every ``bm_sch_job_done`` pulse of the channel. A channel
with two outstanding jobs is not eligible. The request is registered and held
until ``qm_sch_deq_ready``. After a handshake in cycle ``n`` the next pick is
made in cycle ``n + 4`` at the earliest, once the queue manager shows the next
head and every eligibility flag has been registered again, so picks are at
least five cycles apart.

7 Register Map
==============

Offsets are byte addresses inside the scheduler block of the port. Every
register is 32 bits wide. Bits not listed read as 0 and ignore writes. An
unknown offset, an unaligned access and a write to a read-only register
answer with error 1. The registers are listed in the following table.

=============== ============= ====== ============ ============================================
Offset          Name          Access Reset        Description
=============== ============= ====== ============ ============================================
0x000           CLASS_MODE    RW     0x00000000   Bits 2c+1:2c, mode of class c: 0 strict,
                                                  1 credit-based, 2 best-effort, 3 strict
0x004           PMAC_MASK     RW     0x00000000   Bits 7:0, preemptable classes
0x008           LINE_RATE     RW     0x0002C71C   Bits 23:0, line bytes per cycle, 8.16
0x00C           SELECT_LEAD   RW     0x000000C0   Bits 15:0, selection lead in bytes
0x010           GUARD_BAND    RW     0x00000000   Bits 15:0, guard band in bytes
0x014           ADMIN_GATE    RW     0x000000FF   Bits 7:0, gate state, 1 open
0x018           WIRE_OVERHEAD RW     0x00000018   Bits 7:0, bytes added to a length on the wire
0x01C           STATUS        R      0x00000000   Bits 1:0 express jobs, bits 3:2 preemptable
                                                  jobs, bits 31:16 bytes owed to the line
0x020 + 4 x c   QUANTUM       RW     0x00002400   Bits 19:0, DWRR quantum of class c, bytes
0x040 + 4 x c   IDLE_SLOPE    RW     0x00000000   Idle slope of class c, bits per cycle, 16.16
0x060 + 4 x c   MAX_SDU       RW     0x00002406   Bits 13:0, largest frame of class c after
                                                  its edit, bytes without FCS (9,222)
0x080 + 4 x c   CREDIT        R      0x00000000   Credit of class c in whole bits, signed
0x0A0 + 4 x c   DEFICIT       R      0x00000000   Bits 20:0, deficit of class c in bytes
=============== ============= ====== ============ ============================================

8 Verification
==============

The unit testbench ``dv/unit/sched`` runs with ``make unit-sched``. It plays
the queue manager, with the same head reload timing, and the reader, and
keeps its own model of the line in real arithmetic. Its queues hold each
frame's stored length and edit. It computes the head length from the edit
rules, and the wire bytes as that length plus the FCS, preamble and gap. The
cases are listed below.

======================= =====================================================
Case                    Checks
======================= =====================================================
registers               Reset values, unknown, unaligned and read-only offsets
strict                  Every pick is the highest class with frames, and the
                        line never idles between frames
back to back            Minimum frames, no line gap, no pick earlier than the
                        lead
line rate 64            300,000 cycles of frames that are 64 bytes on the
                        wire after their edit (unedited, stripped, stripped
                        and padded, rewritten, both tags stripped). No line
                        gap, and wire bytes selected per cycle within 0.01%
                        of 2.7778 after the first 16 picks
express first           An express class ahead of a higher preemptable class,
                        each on its own channel
max SDU                 Oversize heads discarded and counted, in queue order,
                        with the limit applied to the length after the edit
gate and fit            A closed gate, a frame that does not fit with a guard
                        band of 100 bytes, and a fit that waits for the bytes
                        owed, with the gate inputs forced directly
job limit               Two jobs on each channel with the reader stalled
DWRR                    Four classes with quanta 2,000 to 9,216 bytes, served
                        bytes within one largest frame of rounds x quantum
                        after every round
CBS rate                A 2 Gb/s class on a busy line sends its idleSlope
                        within two frames
CBS idle recovery       A 100 Mb/s class sending one frame of 1,250 wire
                        bytes every 100 us picks every frame within 69
                        cycles of its arrival
CBS gate                A negative credit is held for 2,000 cycles while the
                        gate is closed
mixed random            Random arrivals, modes, channels and ready delays
======================= =====================================================
