=====================================
Egress Scheduler
=====================================

1 Design
========

Every port has one ``arn_egress_scheduler``. It runs the port's IEEE 802.1Q
gate control list, watches the head state of the port's eight class queues,
picks the next frame shortly before the line becomes free, and asks the queue
manager to dequeue it on the port's express or preemptable transmit channel.
It drives the hold request of the port's MAC merge sublayer.

The unit is built from the following modules.

======================== ===================================================
Module                   Function
======================== ===================================================
``arn_egress_scheduler`` Registers, list windows and counters
``arn_sch_gate``         Gate control engine: list windows, commit and
                         search control, bank swap
``arn_sch_gate_cycle``   Cycle planner: cycle ends and the change decision
``arn_sch_gate_entry``   Entry prefetch and close-offset pipeline
``arn_sch_gate_queue``   Queue of prepared gate events
``arn_sch_gate_open``    Gate states, open time left, opening lead, list hold
``arn_sch_commit``       Copy and backward open-time sweep of a list
``arn_sch_search``       Cycle start search without a divide operator
``arn_sch_hold``         Guard band of the preemptable frame on the line
``arn_sch_select``       Line model, eligibility, fit, selection, DWRR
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
  (section 6).
* Its channel has fewer than two jobs outstanding.
* A credit-based class has a credit of 0 or more.
* For a preemptable class, ``sch_mac_hold`` is low.

While the line is nearly free (section 3) one frame is picked, in this order:

1. the highest eligible strict or credit-based express class,
2. the best-effort express classes by DWRR,
3. the highest eligible strict or credit-based preemptable class,
4. the best-effort preemptable classes by DWRR.

PMAC_MASK is also driven to the queue manager on ``sch_qm_pmac_mask``.
While it is not 0, the queue manager expands the copies of the port's express
classes ahead of bulk copies, which it cannot pick out without the mask
because the mask differs from port to port (Arnhem-TSN Queue Manager, section
2).

The dequeue is requested with ``sch_qm_deq_pmac`` set for a preemptable
class. A head longer than MAX_SDU of its class is dequeued with
``sch_qm_deq_discard`` set, ahead of any other pick and whatever the line
state or gate state, and the class's bit of ``sch_mgmt_sdu_drop`` pulses
once, so an oversize frame never blocks its queue. The class's SDU_DROPS
counter counts it as well. ``qm_sch_head_len`` is the head frame's length
after its edit and padding, FCS excluded, so MAX_SDU limits the frame as it
is sent. Its reset value of 9,222 bytes is the longest frame an edit can
produce (a 9,212-byte frame with a VLAN tag and an R-tag added), so nothing
is discarded at reset.

A head that is not longer than MAX_SDU but longer than any window of its
class can never fit and waits at its queue head. Software keeps MAX_SDU of a
gated class within its shortest window (IEEE 802.1Q queueMaxSDU), so that
such a frame is discarded rather than blocking its queue.

3 Late Selection
================

The line model counts the bytes owed to the line by frames already picked,
one count for each channel. A picked frame adds its head length plus
WIRE_OVERHEAD to the count of its channel. Every core cycle LINE_RATE is
subtracted from the express count, stopping at zero, and from the
preemptable count in the cycles in which no express byte is owed. The
preemptable count stands still while ``mac_sch_preempt_active`` and
``sch_mac_hold`` are both high, because the MAC merge sublayer sends no
preemptable byte then. The bytes owed are the sum of the two counts, and
STATUS shows them.

An express frame sees its own view of the bytes owed. While
``mac_sch_preempt_active`` is low it is the sum. While it is high, the
express frame waits for a preemptable frame on the line only up to its next
permitted cut, so the view is the express count plus at most the first-cut
length of section 6.1 plus WIRE_OVERHEAD of the preemptable count. Express picks and the fit test of
express classes use this view, and preemptable ones use the sum. Each view
is registered a cycle after the counts. WIRE_OVERHEAD resets to 24 bytes,
which are the FCS (4), preamble (8) and inter-packet gap (12). The head length
already includes the edit, so the model charges exactly the bytes sent, and
frames of 64 bytes are selected back to back at 2.7778 wire bytes a cycle
(``make unit-sched``, case line rate 64). LINE_RATE resets to 0x2C71C, 2.7778
bytes a cycle, which is 10 Gb/s at 450 MHz in 8.16 fixed point.

A frame is picked only while the bytes owed, in the view of its selection,
are at most SELECT_LEAD, and a frame that is eligible in every other respect,
with no request pending (section 8), is picked in the cycle after its view
first allows it. The pick is registered as the request on
``sch_qm_deq_valid``, which therefore rises 3 cycles after the counts that
form the view fall to SELECT_LEAD. The reset lead of 192 bytes is 69 core
cycles at line rate. It covers the time from a pick to the first byte at the
MAC: 2 cycles in the scheduler, up to ``2 x NUM_DEST`` cycles of dequeue
arbitration (18 at eight ports), 3 in the queue manager, about 15 in the
reader and editor, 8 in the transmit FIFO crossing and about 10 in the
transmit MAC. That leaves about 13 cycles of margin, so back-to-back frames
keep the line busy.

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
Queue not empty                Plus IDLE_SLOPE, stopping at HI_CREDIT
Queue empty, credit negative   Plus IDLE_SLOPE, stopping at 0
Queue empty, credit positive   Set to 0
============================== =============================================

When a frame of the class is picked, ``(length + WIRE_OVERHEAD) x 8`` bits
are subtracted, one cycle after the pick, with the head length after the edit, and the result stops at
minus LO_CREDIT. Adding IDLE_SLOPE while the frame is on the line and
subtracting its bits at the pick gives the sendSlope of IEEE 802.1Q without a
multiply. HI_CREDIT and LO_CREDIT are the hiCredit and loCredit of IEEE
802.1Q Annex L in whole bits, both given as magnitudes. Their reset value of
0x7FFFFF is the largest credit the register holds, which is no limit.
Because a negative credit recovers while the queue is empty, a class that
sends exactly its reservation finds its credit back at 0 when its next frame
arrives. The class just dequeued counts as not empty until its next head
shows. A class in another mode holds a credit of 0.

4.2 DWRR
--------

The best-effort classes of each selection share the line by deficit round
robin. Each selection has a ring pointer and each class a deficit counter in
bytes of frame length. The class at the pointer sends its head while its
deficit is at least the head length, and the length is subtracted. Otherwise
the pointer moves to the next eligible best-effort class of the selection,
found by a rotating priority encoder, and that class's QUANTUM is added to its
deficit. A class left with an empty queue has its deficit cleared.

The pointer moves one class a cycle, also while the line is busy, and stops
at the first class that can send. The search for the next sender therefore
runs while the previous frame is on the line. A frame of ``L`` wire bytes
leaves ``L / 2.7778`` cycles of search, which adds at least that many quanta
to the deficits, so a QUANTUM of 64 bytes keeps the line full with frames of
any length (``make unit-sched``, case DWRR 64).

5 Gate Control
==============

5.1 Lists
---------

Each port holds three lists of 256 entries in RAM wrappers: the
administrative list, which software writes, and two operational banks. One
bank runs while the other can be loaded. An entry holds the following
fields.

============ ====== =========================================================
Field        Bits   Meaning
============ ====== =========================================================
Gate states  8      Bit ``c`` set opens the gate of class ``c``
Operation    2      0 SetGateStates, 1 Set-And-Hold-MAC, 2
                    Set-And-Release-MAC, 3 is treated as SetGateStates
Interval     30     TimeInterval in nanoseconds, 0 to 999,999,999
============ ====== =========================================================

A bank entry also holds, for every class, the open time that follows the
start of the entry and a flag telling that the class stays open to the end of
the list. The commit sweep (section 5.3) computes both.

5.2 Managed objects
-------------------

The managed objects of IEEE 802.1Q 12.29 map onto the registers of section
9 as the following table states. Times are PTP times of the port's time base
in seconds and nanoseconds. Cycle times and extensions are whole nanoseconds
from 1 to 999,999,999 (the extension from 0).

============================ =================================================
Managed object               Register
============================ =================================================
GateEnabled                  GATE_ENABLED
AdminGateStates              ADMIN_GATE
AdminControlListLength       ADMIN_LIST_LENGTH
AdminControlList             ADMIN_ENTRY window
AdminCycleTime               ADMIN_CYCLE_TIME
AdminCycleTimeExtension      ADMIN_CYCLE_EXTENSION
AdminBaseTime                ADMIN_BASE_SEC_HIGH, _SEC_LOW, _NS
ConfigChange                 CONFIG_CHANGE
ConfigChangeTime             CONFIG_CHANGE_TIME_SEC_HIGH, _SEC_LOW, _NS
ConfigPending                GATE_STATUS.CONFIG_PENDING
ConfigChangeError            CONFIG_CHANGE_ERROR
CurrentTime                  CURRENT_TIME_SEC_HIGH, _SEC_LOW, _NS
OperGateStates               OPER_GATE_STATES
OperControlListLength        OPER_LIST_LENGTH
OperControlList              OPER_ENTRY window
OperCycleTime                OPER_CYCLE_TIME
OperCycleTimeExtension       OPER_CYCLE_EXTENSION
OperBaseTime                 OPER_BASE_SEC_HIGH, _SEC_LOW, _NS
============================ =================================================

While GATE_ENABLED is 0 the gates follow ADMIN_GATE, stay open for as long as
they are open, and no list runs. This keeps the reset behaviour (all gates
open). Clearing GATE_ENABLED stops the operational list at once, drops a
pending change and releases the list hold.

5.3 Commit
----------

A write of 1 to CONFIG_CHANGE while GATE_ENABLED is 1 starts the commit. It
is refused with error while the engine is busy, when ADMIN_LIST_LENGTH is 0,
and while GATE_ENABLED is 0. The commit copies the administrative list into
the bank that is not running and sweeps it backward, from the last entry to
the first. For entry
``k`` and class ``c`` with its gate open, the open time that follows is the
entry's interval plus the open time that follows entry ``k + 1`` if the class
is also open there. The last entry's open time is its interval, and its
to-the-end flag is set. Open times stop at 999,999,999 ns. The sweep takes
one cycle an entry.

The commit then computes ConfigChangeTime with the cycle start search of
section 5.6, using AdminBaseTime and AdminCycleTime. A base time at or after
the search's start point is taken as it is. An earlier base time is moved to
the first cycle start ``AdminBaseTime + N x AdminCycleTime`` at or after the
start point. If a list is operational in that case, CONFIG_CHANGE_ERROR is
incremented and the change still takes place at the moved time.
ConfigPending is set when the commit ends and cleared at the change. The
administrative registers can be written again while ConfigPending is set,
and they affect only the next commit. A write to the administrative list,
its length, cycle time, extension or base time is refused with error while
the engine is busy. The commit of 256 entries and its search take at most 400
cycles.

A commit while ConfigPending is set replaces the pending change, as the List
Config state machine of IEEE 802.1Q (8.6.9) allows. ConfigPending falls when
the commit starts and rises again with the new ConfigChangeTime when it ends,
and the pending change never takes place. Before a list is operational the
replacement is always accepted. While a list is operational it is accepted
until the engine prepares the cycle that ends at the pending
ConfigChangeTime (section 5.4), and refused with error while the list
resynchronises after a time step. A cycle that starts at ``S`` is prepared
in the first core cycle ``n`` in which ``S <= T(n - 3) + MIN_LATENCY +
256 ns``, once the cycle before it has been prepared. A write of
CONFIG_CHANGE decoded in cycle ``n + 1`` or later is refused with error, and
the pending change takes place as committed. A change can therefore always
be replaced until OperCycleTime plus OperCycleTimeExtension, MIN_LATENCY and
256 ns before ConfigChangeTime. A write of CONFIG_CHANGE waits for up to two
cycles while the engine plans a cycle, so that a replacement never meets a
half-made plan.

5.4 Change of the operational list
----------------------------------

If no list is operational, the gates follow ADMIN_GATE until
ConfigChangeTime, and the new list starts there with entry 0.

If a list is operational, its cycles run on, and the change is considered
when each cycle is prepared. When a cycle that starts at time ``S`` is
prepared and ConfigChangeTime is at or before ``S + OperCycleTime +
OperCycleTimeExtension``, that cycle ends at ConfigChangeTime instead of ``S
+ OperCycleTime``. It is shortened when the change falls inside the cycle and
extended when it falls within the extension after it. The last entry that
started holds its gate states until the end. At the end the banks swap, the
administrative values become the operational ones (OperBaseTime is
AdminBaseTime), ConfigPending falls, and the new list starts with entry 0.

A cycle is prepared 256 ns ahead of the evaluation time (section 5.3). A
change lies at least 1,024 ns less the 422 ns of the search ahead of it when
it becomes pending (section 5.6), so every prepared cycle starts before it. A change that becomes pending after
the cycle that holds it was prepared cuts that cycle at ConfigChangeTime, as
the List Config state machine of IEEE 802.1Q (8.6.9) applies a change at
ConfigChangeTime. The entries before the change run as prepared, and the
last of them holds its gate states until the change. A change after the end
of the last prepared cycle is considered when the next cycle is prepared, as
above. In every case the new list starts at ConfigChangeTime.

A cycle whose entries end before the cycle time holds the last entry's
states to the end of the cycle. Entries that would start at or after the end
of the cycle are skipped.

5.5 Transition time
-------------------

Every gate transition is placed in PTP time at the pins. The engine compares
the scheduled time ``t`` of the next event with ``E(n) = T(n) +
MIN_LATENCY``, where ``T(n)`` is ``tb_ptp_time`` in core cycle ``n``. In the
first cycle ``n`` with ``E(n) >= t`` the gate state register of the engine
loads the new states, and the selection uses them from cycle ``n + 1``. The
register stage belongs to MIN_LATENCY, which is measured from the cycle of
the comparison. The error of a transition, ``E(n) - t``, is therefore 0 or
more and less than one core period. OPER_GATE_STATES reads this register.

A close reaches the selection and the guard hold with the register. An
opening reaches them later, once ``MIN_LATENCY - OPEN_LEAD`` of PTP time has
passed since the register loaded it, so that no byte of the class can reach
the pins before the gate opens (section 6.2). The wait is counted per class
from the time base, in whole nanoseconds and one cycle behind it, so an
opening is shown in the first cycle ``m`` with ``T(m) >= t - OPEN_LEAD``
or up to about three cycles later. When OPEN_LEAD is at least MIN_LATENCY
an opening is shown one cycle after the register.

The events are prepared ahead of the running entry. The cycle planner
computes the start and end of each cycle and makes the change decision, in
five core cycles a cycle. The entry prefetch reads the running bank ahead in
list order, continuing into the next prepared cycle, and passes one entry a
core cycle into a five-stage pipeline that forms the entry's time, hold time
and close times. A queue of three events feeds the comparison, and keeps
the event that fired last for the open time. An entry is passed on only
while it starts at most ``256 ns + min(HOLD_ADVANCE, 320 ns)`` after
``E(n - 4)``, so that its list hold can act in time (section 7.1), and at
most two cycles are prepared at a time. Every transition is on time if both
of the following hold.

* Every entry lasts at least one core period (3 ns in whole nanoseconds at
  450 MHz), or 0.
* Every cycle lasts at least 5 core cycles (12 ns), and at least as many
  core cycles as it has entries that start in it, plus 3 when later entries
  are skipped because the cycle ends first.

A list of one entry is therefore on time for a cycle time of 12 ns or more.
An entry with an interval of 0 never takes effect. Only the last entry of a
cycle is kept at 0, because it holds its states to the end of the cycle. A
change can cut an entry to less than one core period, so an event due in the
same core cycle as the one before it replaces that one, which never shows.
At most two events take effect in one core cycle.

5.6 Cycle start search, time steps and the base time
----------------------------------------------------

The search finds the first cycle start ``B + N x C`` at or after a start
point ``P = T(n) + MIN_LATENCY + 1,024 ns``, for base ``B`` and cycle time
``C``, where ``n`` is two cycles before the search starts. It forms the
elapsed time ``P - B`` in nanoseconds with a shift-and-add product of the
seconds (two cycles a seconds bit), and reduces it modulo ``C`` with a
restoring shift-and-subtract loop, one bit a cycle. It has no divide operator
and takes at most 190 cycles (422 ns), well inside the 1,024 ns of ``P``, so
the found start is still in the future when the search ends.

A ``tb_discontinuity`` pulse while a list is operational stops the list. The
search runs for the pending change if there is one, with AdminBaseTime and
AdminCycleTime, and otherwise for the operational list, with OperBaseTime and
OperCycleTime. The list starts with entry 0 at the found time. From the pulse
until that start all gates are closed, ``sch_mac_hold`` is high and no frame
is picked, so no new frame starts. Frames already picked go on. The gates are
closed for at most 1,024 ns plus one cycle time. A step that occurs while no
list is operational only reruns the search of a pending change.
GATE_STATUS.RESYNC is high during that time.

5.7 Close time and open time
----------------------------

When an entry is prefetched, the engine computes for each class whose gate
it opens the time at which the gate next closes, as an offset from the
entry's start: its open time, if the entry's start plus that time is before
the end of the cycle. Otherwise the class is open to the end of the cycle
and the close is the end of the cycle plus the open time that follows entry
0 of the list of the next cycle. That is the new list while a change is
pending for the end of this cycle, so the open time wraps through the cycle
and into the next list. If entry 0 of the next list keeps the class open to
the end of its own cycle, the class has no close in sight and its open time
is unlimited. The offset is below a cycle time plus its extension and one
open time, which is less than 3 s, and it is held in 32 bits.

Entries of the cycle that ends at a pending change are prepared with the
new list's entry 0, so their closes follow the schedule through the change.
Every other entry, including one prepared before the change became
pending, may have a close that the change moves earlier. While a change is
pending, such an entry's close at or after ConfigChangeTime, and its
unlimited open time, are replaced by ConfigChangeTime itself. This is never
later than the schedule's close, whatever the new list does, and earlier by
at most the time that the new list keeps the class open. The replacement
takes effect three core cycles after ConfigPending rises. While no list is
operational and a first list is pending, every class open under ADMIN_GATE
takes ConfigChangeTime as its close in the same way. A time step, a
replacement before the first list starts and clearing GATE_ENABLED empty
the queue, and the events are prepared again from the next list start.

In every cycle the engine forms, per class, the open time left at the pins,

``open(c) = close(c) - E(n - 1) - 3 ns - LATENCY_SPREAD``

in nanoseconds, stopping at 0 and at 2^32 - 1. The time of the cycle before
is taken, registered at the input, and 3 ns bound the core period that it
lags (2.222 ns at the reset increment of the time base).

The open time is formed from the close offset less the time since the
event. The time since an event, plus ``LATENCY_SPREAD + 3 ns``, is formed
from the registered time ``T(n - 2)`` as the event enters the queue, exactly
from one second before the event to four seconds after it. In every later
cycle it is advanced by the step ``T(n - 1) - T(n - 2)`` of the time base,
registered from the input as nanoseconds modulo 512, and it stops once it
reaches 2^32 ns, past every close. In cycle ``n`` the open time subtracts
that step as well, so it uses ``T(n - 1)`` as above. The step is exact
because a second is a multiple of 512 ns and the time base advances by less
than 512 ns a cycle. After a time step the times since the events are wrong
until the next event fires, and the list is stopped with all gates closed
until then (section 5.6). For the replacement by ConfigChangeTime, the
change is taken as an offset from each entry's start, which is the time since
the entry plus ConfigChangeTime less the time. That difference is formed
once for all entries.

6 Fit and Guard Band
====================

6.1 Fit test
------------

A frame of class ``c`` fits when

``(owed + length + WIRE_OVERHEAD + GUARD_BAND) x BYTE_TIME <= open(c)``

where ``owed`` is the line model's bytes owed, ``length`` the head length and
the product is rounded up to whole nanoseconds. The left side is the time at
which the line is projected to be free of the frame, measured from
``E(n)``. An unlimited open time always fits. BYTE_TIME is the time of one
byte on the line (0.8 ns at 10 Gb/s). GUARD_BAND, in bytes, is extra margin
that software may add.

For an express class and for a preemptable class while
``mac_sch_preempt_active`` is low, ``length`` is the whole head length, so a
frame is selected only if it ends before its gate closes. For a preemptable
class while ``mac_sch_preempt_active`` is high, ``length`` is the smaller of
the head length and the first-cut length ``128 x (1 + addFragSize) - 4``
bytes, which is the longest part of a frame that the MAC merge sublayer may
have to send before its first permitted cut (Port MAC, section 3.5.4). The
rest is covered by the hold of section 7.2. The first-cut length is 124, 252,
380 or 508 bytes. addFragSize is the value that the MAC reports with its
progress (``mac_sch_add_frag_size``, Port MAC section 3.5.6), and the
first-cut length is registered from it.

6.2 Latency to the pins
-----------------------

The latency from the selection to a frame's first byte at the pins is not
fixed (DR-11). A picked frame passes the whole egress pipeline, whose length
varies with the arbitration of the queue manager and the reader, the frame's
word count, the edit and the phase of ``xgmii_clk``. A preemptable frame that
waits in the MAC at a hold is much quicker, because it needs only the hold
synchronizer once ``sch_mac_hold`` falls. Both paths start when the selection
or the guard hold sees a gate open, so the earliest and the latest byte of a
class are placed by separate registers.

* OPEN_LEAD is the least time from the cycle in which a gate is shown open
  (section 5.5) to a byte of the class at the pins, over both paths. An
  opening is shown no earlier than ``t - OPEN_LEAD``, so no byte crosses an
  opening.
* MIN_LATENCY is the least time from the cycle of the comparison of section
  5.5 to the first byte of a picked frame, so ``E(n)`` is the earliest time at
  which a frame picked on a state loaded in cycle ``n`` can reach the pins.
  It must be at least OPEN_LEAD.
* ``MIN_LATENCY + LATENCY_SPREAD`` is the greatest time from the cycle whose
  open time the selection uses to the first byte of the picked frame, when
  the line is free. Both are subtracted in ``open(c)`` (section 5.7), so the
  spread is included in every guard band, express and preemptable alike, and
  no frame overruns a close.

A window of class ``c`` is usable for ``MIN_LATENCY + LATENCY_SPREAD -
OPEN_LEAD`` less than its length. Every latency is taken to the XGMII edge
that launches the word holding the first byte, plus 3.2 ns when the frame
starts in lane 4.

6.2.1 Stages
^^^^^^^^^^^^

The stages of a pick are given in the following table, for ``TX_THRESHOLD``
at its reset value of 4 words. Core cycles are 2.222 ns and XGMII cycles
6.4 ns. The request edge is the core edge at which ``sch_qm_deq_valid``
rises, two cycles after the start of the cycle in which the selection sees
the gate and the open time.

========================= ========================== ========================= ======================================
Stage                     Module                     Ends at                   Cycles
========================= ========================== ========================= ======================================
Eligibility               ``arn_sch_select``         ready flag registered     1 core
Pick                      ``arn_sch_select``         request edge              1 core
Dequeue grant             ``arn_queue_manager``      ``qm_sch_deq_ready``      0 core, plus the dequeue arbitration
Descriptor read           ``arn_queue_manager``      ``qm_bm_job_valid``       3 core
Job FIFO and first read   ``arn_bm_reader``          read issued               2 core, plus the read arbitration
Cell read                 ``arn_bm_reader``          ``bm_edit_valid``         1 core, each further word 2 core later
Editor                    ``arn_egress_editor``      word written into the     3 core, or 4 after an edit that adds a
                                                     transmit FIFO             word or removes bytes without removing
                                                                               one
Start condition           ``arn_mac_tx``,            frame eligible            see below
                          ``arn_async_fifo``
Start decision            ``arn_mac_tx``             preamble slice taken      1 XGMII
Line register             ``arn_mac_tx_line``        first byte launched       1 XGMII
========================= ========================== ========================= ======================================

A frame becomes eligible in the port domain in one of three ways. A frame of
four words or more is eligible once its fourth word is counted by the FIFO's
write pointer, which crosses in two synchronizer stages from the first XGMII
edge after the write. An express frame of two or three words waits for its
complete-frame count, which moves one core cycle after the last word is
written and crosses in three stages. A preemptable frame of two or three
words is eligible once its last word has crossed in two stages and has been
moved into the MAC merge queue, one XGMII cycle later. The same three ways
hold at every ``TX_THRESHOLD`` below 4, which acts as 4 (Port MAC, section 4).

Without arbitration, word ``i`` of a frame (from 0) is written into the
transmit FIFO ``9 + 2i`` core cycles after the request edge, and the last
word one cycle later after the edits named in the table. The
wait for the first XGMII edge after a write is up to one XGMII cycle, and
only the phase of ``xgmii_clk`` decides it. The resulting latencies from the
request edge, with the line free and no arbitration wait, are given in the
following table.

================================================ ============ ============
Frame                                            Least        Greatest
================================================ ============ ============
Express, two words (up to 64 bytes)              52.3 ns      60.9 ns
Express, three words                             56.7 ns      65.3 ns
Express, four words or more                      52.5 ns      61.2 ns
Preemptable, two words                           50.0 ns      58.7 ns
Preemptable, three words                         54.5 ns      63.1 ns
Preemptable, four words or more                  52.5 ns      61.2 ns
Release of ``sch_mac_hold`` to a start or resume 19.2 ns      25.6 ns
================================================ ============ ============

Each greatest includes the editor's extra cycle and a full XGMII cycle of
phase. The release path is timed from the core edge at which
``sch_mac_hold`` falls. Its two synchronizer stages and the start decision
take three XGMII edges after it, and the line register one more. Its
greatest holds when the line has been idle for four XGMII cycles. A start
in lane 4, which follows a frame end directly, adds 3.2 ns, and the gap
after a frame adds up to three XGMII cycles. The gap is part of the line
model's bytes owed. A resumed fragment takes the same path as a start once
four words of its frame, or its last word, are in hand (Port MAC, section
3.5.3). After an express mPacket the queue of a suspended frame is full, so
the release path holds for it. A frame suspended by hold alone right after a
cut can hold fewer words, and its resume then also waits for the reader to
refill its channel, which the release path does not bound. So does a port
that the reader has parked because another port waits for a frame start
(Buffer Manager, section 5.3). It resumes only once the reader releases it
in its start order, so its release path adds that wait, which section 6.2.2
bounds, and the stop synchronizer.

6.2.2 Arbitration
^^^^^^^^^^^^^^^^^

The queue manager grants one dequeue or one enqueue a cycle. Dequeues are
served round robin over the ``NUM_DEST`` requesters, and an enqueue that has
lost once wins the next cycle. A request therefore waits at most ``2 x
NUM_DEST`` cycles.

The reader ranks its port channels (Buffer Manager, section 5). A channel
that starts a frame holds fewer than four words, and until four words of
the frame are issued it ranks below only the frames at the pins that hold
fewer than four words, so it goes ahead of
every frame at the pins with more words in hand and of every channel that
only fills. Among starting channels the one with the most room goes first,
which is the channel with the fewest words. Each of the four reads waits for
at most one read of every other channel that may take reads and for one
bank conflict. With ``k = min(NUM_CHANNELS, 2 x FRAME_PORT_LIMIT + 1) - 1``
such channels, the four reads take ``4 x (k + 1)`` cycles against 7 without
arbitration. The fill share takes one pick in 32 cycles and may leave an
idle cycle for a tail word after it, which adds 2 cycles for every 32 of the
wait.

The reads of frames at the pins that hold fewer than four words also go
first. They are not counted in the figures below. They are needed only when
the reads fall behind the busy lines, and each takes at most one cycle in
11.52 for every such line (Buffer Manager, section 5.1).

A frame start on an idle port also waits while ``FRAME_PORT_LIMIT`` other
ports are counted (Buffer Manager, section 5.1). At the reset limit of 10
this can happen only in builds of eleven ports or more. Waiting ports, among
them parked ports that ask for their release, start in the order of their
requests, and while one waits a counted port starts no preemptable frame and
starts express frames only within a budget of 512 bytes (Buffer Manager,
section 5.2). A port that is counted when the wait begins leaves the count
in one of two ways. It is idle again once its line has sent, in this order,
the words of frames read in full before the wait that are still in its
transmit FIFOs and MAC merge queue, the express frames that are in progress
or start during the wait, and the rest of its preemptable frame. Or the
reader parks it, at most 152.4 ns after a hold, a clear TX_ENABLE or the
spent budget (Buffer Manager, section 5.3), so a line that cannot drain ends
the port's part of the wait. The first are at most 41 words (16 in the
express FIFO, 16 in the preemptable FIFO and 9 in the queue), 1,360 bytes
with the 24 bytes of FCS, preamble and gaps of each of the two frames. For
frames of ``L`` bytes the express frames take less than ``(512 + L + 44) x
0.8`` ns, because each one takes its length and 44 bytes for its preamble
and gap and the check word, gap and resume preamble of the cut, and the last
one starts below the budget. The last cell of the preemptable frame is read
``(ceil((L - 4) / 32) - 8) x 25.6`` ns after the line is free for it. The
registered count opens the start 2 cycles after that read, and the order,
registered from the waits of the cycle before, passes to the next waiting
port 3 cycles after a start, so a second start can follow 5 cycles after the
read. The same holds for a port that has no preemptable frame in progress.
In a twelve-port build at most one waiting port is ahead, because two ports
are not counted while the limit is reached, and the ten ports that are
counted when the wait begins all leave within this time, so the first two
of them give both starts. The wait is therefore at most

``(1,360 + 512 + L + 44) x 0.8 + (ceil((L - 4) / 32) - 8) x 25.6`` ns plus 5 cycles,

which is 16,084.7 ns for frames of 9,216 bytes and 3,782.3 ns for frames of
1,518 bytes. With ``FRAME_PORT_LIMIT`` at ``n`` below ``NUM_PORTS``, a start
waits for at most ``ceil((NUM_PORTS - n) / n)`` such terms. An express
request of an idle or parked port at the limit starts at once beside a
victim (Buffer Manager, section 5.2) and adds no wait, and where no port can
be a victim it waits as a frame start. The bound leaves out a park whose
cause comes less than 152.4 ns before the port's frame would have been read
in full, which can add up to that time, and the express requests that take a
token during the wait, whose ports can stay counted longer than their
victims would have. A run of bank conflicts longer than one cycle a read is
not bounded here.

6.2.3 Register values
^^^^^^^^^^^^^^^^^^^^^

The greatest latency adds, to the greatest of section 6.2.1, the two cycles
from the open time to the request edge, both arbitration terms, the frame
start limit and 5.6 ns for the line model. The line model does not know
that a frame starts only in lane 0 or lane 4 (up to 4 bytes) or the deficit
idle count (up to 3 bytes). The reset values are derived in the following
table.

=================== =========== ================================================
Register            Reset       Derivation
=================== =========== ================================================
OPEN_LEAD           23 ns       2 cycles from the shown opening to the fall of
                                ``sch_mac_hold``, plus 19.2 ns of the release
                                path, is 23.6 ns
MIN_LATENCY         56 ns       3 cycles from the comparison to the request
                                edge, plus 50.0 ns of a two-word preemptable
                                frame, is 56.7 ns
LATENCY_SPREAD      per build   The greatest latency rounded up to whole
                                nanoseconds, less the 56 ns of MIN_LATENCY
=================== =========== ================================================

The arbitration terms follow the port count ``NUM_PORTS`` of the build, as
the following table gives them with the greatest latency and the reset value
of LATENCY_SPREAD. The read arbitration is ``4 x (k + 1) - 7`` cycles plus the
fill share, and the frame start limit is taken for frames of 9,216 bytes on
the other ports.

====== =========== ============= ============= ============ ============ ==========
Ports  Dequeue     Competitors   Read          Frame start  Greatest     Reset of
       arbitration ``k``         arbitration   limit        latency      SPREAD
====== =========== ============= ============= ============ ============ ==========
4      10 cycles   8             33 cycles     none         170.9 ns     115 ns
5      12 cycles   10            41 cycles     none         193.1 ns     138 ns
6      14 cycles   12            49 cycles     none         215.4 ns     160 ns
7      16 cycles   14            57 cycles     none         237.6 ns     182 ns
8      18 cycles   16            67 cycles     none         264.2 ns     209 ns
9      20 cycles   18            75 cycles     none         286.4 ns     231 ns
10     22 cycles   20            83 cycles     none         308.6 ns     253 ns
11     24 cycles   20            83 cycles     16,084.7 ns  16,397.8 ns  16,342 ns
12     26 cycles   20            83 cycles     16,084.7 ns  16,402.3 ns  16,347 ns
====== =========== ============= ============= ============ ============ ==========

At reset a window of the default build therefore loses 242 ns, and one of
the twelve-port build 16,380 ns. Where no port sends frames longer than
``L`` bytes, software may set LATENCY_SPREAD of an eleven- or twelve-port
build to the value derived with the frame start limit for ``L`` bytes. For
frames of up to 1,518 bytes that limit is 3,782.3 ns, the greatest latency
4,095.4 ns at eleven ports and 4,099.9 ns at twelve, and LATENCY_SPREAD
4,040 ns and 4,044 ns. The reset values hold one frame start term in builds
of eleven and twelve ports and none in smaller builds. Software that writes
``FRAME_PORT_LIMIT`` below its reset value must add to LATENCY_SPREAD the
terms that section 6.2.2 then counts beyond those, for example 7 terms of
3,782.3 ns at a limit of 1 in the default build for frames of up to 1,518
bytes. With
``TX_THRESHOLD`` above 4 the words of a start beyond the fourth rank with
the channels that only fill and wait for the fill share, so the greatest
latency is not bounded here. A lower ``TX_THRESHOLD`` makes long frames
quicker, which changes none of the three registers, because OPEN_LEAD is set
by the release path.

6.2.4 Measurement
^^^^^^^^^^^^^^^^^

A probe bound into the switch (``arn_sch_latency_probe``) times every frame
of every top-level test from its request edge to the launch of its first
byte, and every fall of ``sch_mac_hold`` to the next preemptable start or
resume. Every time is checked against its least value from section 6.2.1.
A frame is checked against the greatest latency with both arbitration terms
when the line was free at its request, no frame started ahead of it and, for
a preemptable frame, ``sch_mac_hold`` stayed low. A release is checked
against 25.6 ns when the line had been idle for four XGMII cycles, no
express frame started first and the preemptable frame had been picked
longer ago than the greatest latency. The probe allows 0.1 ns for the
testbench's XGMII clocks, which run up to 10 ppm off nominal. In the
eleven- and twelve-port builds its greatest bound includes the frame start
limit for frames of 9,216 bytes of section 6.2.2. A time outside
its bounds is printed with its port, class and start time. A run made with
the plusarg ``+sch_latency`` then fails, and the extremes of every path are
printed in every run. The measured figures are given in the following table.

Each run was made in the default build with seed 1 and ``+sch_latency``
added to the simulation arguments of its make target, except
``gate_start_burst``, which was run with seed 2. Every time is taken
from the request edge or the release, so the bounds checked are 52.2 ns
(express) and 50.0 ns (preemptable) to 241.0 ns for frames, and 19.2 to
25.6 ns for releases. No time was outside its bounds.

====================================== ================ ========================= ====================
Make target                            Path             All                       Line free
====================================== ================ ========================= ====================
``make top-default.gate_hold``         express          106, 54.8 to 218.6 ns     49, 54.8 to 70.0 ns
``make top-default.gate_hold``         preemptable      50, 54.8 to 2,444.3 ns    48, 54.8 to 61.1 ns
``make top-default.gate_hold``         release to start 42, 19.5 to 2,098.0 ns    1, 19.9 ns
``make top-default.gate_guard_swap``   express          176, 55.3 to 218.6 ns     70, 55.3 to 70.0 ns
``make top-default.gate_shaper``       express          1,033, 54.8 to 218.6 ns   510, 54.8 to 70.0 ns
``make top-default.line_rate``         express          1,976, 57.2 to 260.6 ns   32, 57.2 to 115.4 ns
``make top-default.residence_busy``    express          64, 61.2 to 219.0 ns      8, 61.2 to 73.6 ns
``make top-default.residence_busy``    preemptable      8, 55.4 to 56.9 ns        8, 55.4 to 56.9 ns
``make top-default.isolation``         express          15,722, 57.0 to 243.3 ns  112, 57.0 to 96.4 ns
``make top-default.isolation_preempt`` express          13,963, 57.1 to 249.8 ns  95, 57.1 to 107.5 ns
``make top-default.isolation_preempt`` preemptable      1,588, 59.7 to 5,662.6 ns 2, 59.7 to 90.8 ns
``make top-default.isolation_preempt`` release to start 16, 22.5 to 4,540.2 ns    4, 23.9 to 24.7 ns
``make top-default.gate_start_burst``  express          136, 62.3 to 256.9 ns     8, 62.3 to 71.0 ns
``make top-default.gate_start_burst``  preemptable      80, 103.4 to 145.2 ns     80, 103.4 to 145.2 ns
====================================== ================ ========================= ====================

The least times lie 2.5 ns (express), 4.8 ns (preemptable) and 0.3 ns
(release) above the derived least values. Free frames took up to 145.2 ns
(the preemptable frames of ``gate_start_burst``), more than the 65.3 ns
without arbitration. In ``gate_hold`` every free frame
above 65.3 ns was requested within 45 ns of a request on another port, when
the gates of all eight ports opened together. In one such opening seven
ports requested within 16 ns of each other and took 59.3 to 69.8 ns. No
resumed fragment followed a release directly in these runs, so that path is
derived only. In ``gate_start_burst`` all eight ports request an express
frame within about 20 ns of each other while a preemptable frame is on every
line and its channel is still filling, which reaches the read arbitration of
section 6.2.2. These express frames start behind a preemptable fragment, so
their times include the cut and the gap after it, which the line model owes
(section 6.2.1).

A pin monitor that checks the gates must find no byte of class ``c`` before
an opening of its gate in the schedule. It may accept a byte at a time ``t``
when the gate of ``c`` is open at some time in ``[t - LATENCY_SPREAD, t]``.

7 Hold and Release
==================

7.1 List hold
-------------

The operation of an entry acts at the entry's start minus HOLD_ADVANCE:
Set-And-Hold-MAC raises the list hold and Set-And-Release-MAC lowers it.
SetGateStates leaves it as it is. The comparison is made as in section 5.5
against ``t - HOLD_ADVANCE``. HOLD_ADVANCE accepts 0 to 512 ns, and a write
of a larger value is refused with error.

The hold of an entry can act only once the entry is in the event queue and
the entry before it has taken effect. Entries are passed on up to ``256 ns +
min(HOLD_ADVANCE, 320 ns)`` ahead of their start (section 5.5) and no
further, so that every entry passed on lies ahead of a change that becomes
pending later (section 5.4). At 512 ns this leaves 64 ns for the prefetch
pipeline and the queue, which take about ten core cycles. The hold is
therefore on time for every accepted HOLD_ADVANCE when both of the following
hold.

* The entry before it lasts at least HOLD_ADVANCE.
* It starts at least ``HOLD_ADVANCE - 256 ns`` after the start of its cycle,
  so that its cycle has been prepared (section 5.3).

Otherwise the hold acts as soon as the entry before it has taken effect and
its cycle has been prepared. Software writes a list that uses
Set-And-Hold-MAC so that both conditions hold.
The list hold is kept across cycles and list changes, and falls when
GATE_ENABLED is cleared.

HOLD_ADVANCE is the time from the decision to hold to the end of the last
preemptable byte at the pins. Its reset value of 142 ns is the sum of the
following times, 141.5 ns in all.

* Five cycles of the guard hold up to ``sch_mac_hold`` (11.1 ns, section
  7.2). The list hold takes two.
* The wait for the first XGMII edge, the second synchronizer stage and the
  cut decision at the next edge (19.2 ns at most).
* Up to 127 bytes from that decision, which are 123 bytes of a preemptable
  frame before its next permitted cut or its end and the mCRC or FCS. They
  are 16 slices, and the last leaves the pins two XGMII cycles after its
  decision in a fragment that started in lane 4 (111.2 ns).

It holds for an addFragSize of 0. The guard hold adds the line time of the
longer fragments itself (section 7.2), so a larger addFragSize needs no
change of HOLD_ADVANCE for the guard hold. For the list hold it does not. The
longest run of a preemptable frame to its next permitted cut or its end is
``128 x (1 + addFragSize) - 5`` bytes (123, 251, 379 or 507), because a frame
of up to twice the shortest fragment plus 3 bytes has no permitted cut
(Port MAC, section 3.5.4). HOLD_ADVANCE must therefore grow by 102.4 ns (128
byte times) for every step of addFragSize when the list uses
Set-And-Hold-MAC, to 449.2 ns at addFragSize 3, which the limit of 512 ns
allows. Because the list is evaluated MIN_LATENCY ahead of the
pins (section 5.5), the list hold rises ``MIN_LATENCY + HOLD_ADVANCE`` before
the start of its entry, which is MIN_LATENCY more than the preemptable bytes
need.

7.2 Guard hold
--------------

The guard hold stops a preemptable frame at a permitted cut before its
gate closes, and keeps a preemptable frame from starting when its gate will
not stay open long enough (DR-3).

The scheduler records the class, the length and the wire bytes (length plus
WIRE_OVERHEAD plus GUARD_BAND, as they stand at the pick) of every
preemptable frame that it picks and does not discard, in a FIFO of 16
entries. Frames are recorded whatever the state of preemption, because the
MAC sends all of them in pick order on its preemptable channel. The MAC
reports with ``mac_sch_pmac_busy`` and ``mac_sch_pmac_sent`` the number of
preemptable frames that have ended, ``mac_sch_pmac_ended`` (Port MAC,
section 3.5.6). In the cycle in which a report arrives, the scheduler removes
as many entries as that count has advanced, so the oldest entry left is
always the frame that busy and sent describe. This holds however many frames
end between two reports. Ends beyond the recorded frames are dropped.

The FIFO depth follows from the frames that can be picked and not yet
reported ended. These are at most two jobs (section 8), twelve frames of two
words in the 16 words of the preemptable transmit FIFO and the 9 words of its
queue (Port MAC, section 1), the frame on the line, and one frame whose end
is still crossing, because the report lags by at most 64 ns and the shortest
frame takes 67.2 ns on the line. That is 16 frames, and an assertion checks
that every pick finds room.

The guard hold is high while the frame recorded oldest, or the next frame
during the last bytes of the oldest, does not fit. A frame of class ``c``
does not fit when the gate of ``c`` is closed or when

``ceil(bytes x BYTE_TIME) + advance > open(c)``

with ``bytes`` and ``advance`` from the following table. ``extra`` is
``128 x addFragSize``, the bytes by which the longest run to the next
permitted cut exceeds that of addFragSize 0, which HOLD_ADVANCE covers.

================================= ====================================================== ============
Frame                             bytes                                                  advance
================================= ====================================================== ============
Busy (the oldest, while           ``length - mac_sch_pmac_sent`` (at least 0)            HOLD_ADVANCE
``mac_sch_pmac_busy`` is high)    ``+ WIRE_OVERHEAD + GUARD_BAND + extra``
Not started, preemption active    ``WIRE_OVERHEAD + GUARD_BAND + extra``                 HOLD_ADVANCE
Not started, preemption not       ``length + WIRE_OVERHEAD + GUARD_BAND``                0
active
================================= ====================================================== ============

Because ``mac_sch_pmac_sent`` is a lower bound, the remainder of a busy
frame is an upper bound. A frame that has not started can wait in the MAC
past its pick, for example behind Set-And-Hold-MAC, and a release would start
it while its gate is closed. While preemption is active such a frame needs
room for its first fragment, which HOLD_ADVANCE covers. While preemption is
not active it will be sent whole, so it needs room for the whole frame. It
cannot be cut, so only the release path to the pins matters, and that path
is shorter than MIN_LATENCY, which ``open(c)`` already leaves out
(section 6.2). No advance is added for it.

The next frame can start before the end of the oldest is reported. It is
therefore also judged, as not started, while fewer than
``64 x (1 + addFragSize) + 76`` bytes of the oldest are reported unsent. That
is the shortest final fragment, ``64 x (1 + addFragSize) - 4`` bytes, plus
the 80 byte times of report lag. A hold raised for the next frame can cut the
oldest only within those last bytes.

The report is registered at the input of the guard hold, and the rule is
evaluated in four further registered stages, each carrying the class and
validity of its own frame. The guard hold in cycle ``n`` is the rule applied
to the report of cycle ``n - 5`` and to the gates of cycle ``n - 1``. It
changes only when the rule does and never pulses on data of a frame that
has ended. An older report only gives a larger remainder, so between a
change of the gates and the MAC lie only the last stage and the register of
``sch_mac_hold``.

Preemption may change while frames are recorded or on the line. Recording
does not depend on it, and the rule of every cycle uses the present
``mac_sch_preempt_active``. A frame picked with the first-cut fit of
section 6.1 that is sent whole after preemption falls is therefore held
until its whole remainder fits. ``mac_sch_preempt_active`` lags the port
domain by up to three core cycles, so a frame that the MAC starts within
that lag of a change is judged in the form it was not started with for up to
eight cycles.

The progress report is reset together with the joint reset of the
preemptable transmit FIFO, which a port reset and a core reset both cause
(Port MAC, section 5). ``mac_sch_pmac_flush`` is high while the core side of
the report is in that reset. The FIFO is then emptied, no pick is recorded,
no preemptable class is picked, and the guard hold falls five cycles later.
A frame picked before the flush whose first word reaches the transmit FIFO
after the joint reset is sent without an entry. Its end then removes a later
entry, so the hold is judged on the wrong frame until the preemptable
channel is empty again.

7.3 Hold output
---------------

``sch_mac_hold`` is registered and high while the list hold, the guard hold
or a resynchronisation (section 5.6) is high. Preemptable classes are not
picked while it or ``mac_sch_pmac_flush`` is high.

8 Jobs and Timing
=================

Jobs outstanding are counted per channel, plus one at every dequeue handshake
and minus one at every ``bm_sch_job_done`` pulse of the channel. A channel
with two outstanding jobs is not eligible. The request is registered and held
until ``qm_sch_deq_ready``. After a handshake in cycle ``n`` the next pick is
made in cycle ``n + 6`` at the earliest, once the queue manager shows the next
head and every eligibility flag, including the fit product, has been
registered again, so picks are at least seven cycles apart. A new head
becomes eligible two cycles after it shows, once its fit product has been
formed. The fit product uses the bytes owed two cycles earlier, which is
conservative because the bytes owed only fall between picks.

9 Register Map
==============

Offsets are byte addresses inside the scheduler block of the port. Every
register is 32 bits wide. Bits not listed read as 0 and ignore writes. An
unknown offset, a write to a read-only register and a write of a value out of
range answer with error 1 and change nothing. A list window access takes one
cycle more than a register access. The registers are listed in the following
table.

=============== ============================ ====== ============ ===============================================
Offset          Name                         Access Reset        Description
=============== ============================ ====== ============ ===============================================
0x000           CLASS_MODE                   RW     0x00000000   Bits 2c+1:2c, mode of class c: 0 strict,
                                                                 1 credit-based, 2 best-effort, 3 strict
0x004           PMAC_MASK                    RW     0x00000000   Bits 7:0, preemptable classes. A class
                                                                 that carries reserved streams must also
                                                                 be set in PRIORITY_MASK of the queue
                                                                 manager (Arnhem-TSN Queue Manager,
                                                                 section 2)
0x008           LINE_RATE                    RW     0x0002C71C   Bits 23:0, line bytes per cycle, 8.16
0x00C           SELECT_LEAD                  RW     0x000000C0   Bits 15:0, selection lead in bytes
0x010           GUARD_BAND                   RW     0x00000000   Bits 15:0, extra guard band in bytes
0x014           ADMIN_GATE                   RW     0x000000FF   Bits 7:0, AdminGateStates, 1 open
0x018           WIRE_OVERHEAD                RW     0x00000018   Bits 7:0, bytes added to a length on the wire
0x01C           STATUS                       R      0x00000000   Bits 1:0 express jobs, bits 3:2 preemptable
                                                                 jobs, bits 31:16 bytes owed to the line
0x020 + 4 x c   QUANTUM                      RW     0x00002400   Bits 19:0, DWRR quantum of class c, bytes
0x040 + 4 x c   IDLE_SLOPE                   RW     0x00000000   Idle slope of class c, bits per cycle, 16.16
0x060 + 4 x c   MAX_SDU                      RW     0x00002406   Bits 13:0, largest frame of class c after
                                                                 its edit, bytes without FCS (9,222)
0x080 + 4 x c   CREDIT                       R      0x00000000   Credit of class c in whole bits, signed
0x0A0 + 4 x c   DEFICIT                      R      0x00000000   Bits 20:0, deficit of class c in bytes
0x0C0 + 4 x c   SDU_DROPS                    R      0x00000000   Frames of class c discarded for MAX_SDU,
                                                                 wrapping
0x0E0 + 4 x c   HI_CREDIT                    RW     0x007FFFFF   Bits 22:0, hiCredit of class c in bits
0x100 + 4 x c   LO_CREDIT                    RW     0x007FFFFF   Bits 22:0, loCredit of class c in bits,
                                                                 as a magnitude
0x200           GATE_ENABLED                 RW     0x00000000   Bit 0, GateEnabled
0x204           CONFIG_CHANGE                W      0x00000000   Bit 0, writing 1 starts the commit. Reads 0
0x208           GATE_STATUS                  R      0x00000000   Bit 0 CONFIG_PENDING, bit 1 BUSY (commit or
                                                                 search), bit 2 RUNNING (a list is
                                                                 operational), bit 3 RESYNC, bit 4 HOLD
                                                                 (``sch_mac_hold``)
0x20C           CONFIG_CHANGE_ERROR          R      0x00000000   ConfigChangeError count, wrapping
0x210           ADMIN_BASE_SEC_HIGH          RW     0x00000000   Bits 15:0, seconds 47:32 of AdminBaseTime
0x214           ADMIN_BASE_SEC_LOW           RW     0x00000000   Seconds 31:0 of AdminBaseTime
0x218           ADMIN_BASE_NS                RW     0x00000000   Bits 29:0, nanoseconds, below 10^9
0x21C           ADMIN_CYCLE_TIME             RW     0x000F4240   Bits 29:0, AdminCycleTime in ns, 1 to
                                                                 999,999,999 (reset 1 ms)
0x220           ADMIN_CYCLE_EXTENSION        RW     0x00000000   Bits 29:0, AdminCycleTimeExtension in ns,
                                                                 below 10^9
0x224           ADMIN_LIST_LENGTH            RW     0x00000000   Bits 8:0, AdminControlListLength, 0 to 256
0x228           CONFIG_CHANGE_TIME_SEC_HIGH  R      0x00000000   Bits 15:0, seconds 47:32 of ConfigChangeTime
0x22C           CONFIG_CHANGE_TIME_SEC_LOW   R      0x00000000   Seconds 31:0 of ConfigChangeTime
0x230           CONFIG_CHANGE_TIME_NS        R      0x00000000   Bits 29:0, nanoseconds of ConfigChangeTime
0x234           OPER_GATE_STATES             R      0x000000FF   Bits 7:0, gate states in use
0x238           OPER_LIST_LENGTH             R      0x00000000   Bits 8:0, OperControlListLength
0x23C           OPER_CYCLE_TIME              R      0x00000000   Bits 29:0, OperCycleTime in ns
0x240           OPER_CYCLE_EXTENSION         R      0x00000000   Bits 29:0, OperCycleTimeExtension in ns
0x244           OPER_BASE_SEC_HIGH           R      0x00000000   Bits 15:0, seconds 47:32 of OperBaseTime
0x248           OPER_BASE_SEC_LOW            R      0x00000000   Seconds 31:0 of OperBaseTime
0x24C           OPER_BASE_NS                 R      0x00000000   Bits 29:0, nanoseconds of OperBaseTime
0x250           CURRENT_TIME_SEC_HIGH        R      none         Bits 15:0, seconds 47:32 of ``tb_ptp_time``.
                                                                 A read captures the time for the two below
0x254           CURRENT_TIME_SEC_LOW         R      none         Captured seconds 31:0
0x258           CURRENT_TIME_NS              R      none         Captured nanoseconds
0x260           MIN_LATENCY                  RW     0x00000038   Bits 15:0, lead at which the list is
                                                                 evaluated, ns
0x264           LATENCY_SPREAD               RW     see note     Bits 15:0, longest latency to the pins less
                                                                 MIN_LATENCY, ns
0x268           HOLD_ADVANCE                 RW     0x0000008E   Bits 15:0, hold advance in ns, 0 to 512
0x26C           BYTE_TIME                    RW     0x0000CCCD   Bits 19:0, line time of a byte in ns, 4.16
0x270           OPEN_LEAD                    RW     0x00000017   Bits 15:0, shortest latency from an opening
                                                                 to the pins, ns
0x1000 + 8 x k  ADMIN_ENTRY_GATES            RW     none         Bits 7:0 gate states, bits 9:8 operation
                                                                 of administrative entry k
0x1004 + 8 x k  ADMIN_ENTRY_INTERVAL         RW     none         Bits 29:0, interval of entry k in ns, below
                                                                 10^9
0x1800 + 8 x k  OPER_ENTRY_GATES             R      none         Operational entry k, as above
0x1804 + 8 x k  OPER_ENTRY_INTERVAL          R      none         Operational entry k, as above
=============== ============================ ====== ============ ===============================================

LATENCY_SPREAD resets to the value of the build's port count in section
6.2.3 (0x000000D1, 209 ns, in the default build). The list RAMs are not
reset, so an entry reads as written and an entry never written reads an
undefined value. MIN_LATENCY is taken when a list starts
after a commit or a time step, so a change acts from the next commit.
OPEN_LEAD acts from the next opening. LATENCY_SPREAD acts on the gate events
prepared after the write, so the event in force and up to three prepared
ones keep the value before it.
HOLD_ADVANCE is taken when an entry is prefetched. A read of the operational
list waits while the engine reads the running bank ahead.

10 Verification
===============

The unit testbench ``dv/unit/sched`` runs with ``make unit-sched``. It plays
the queue manager, with the same head reload timing, the reader and the time
base, and keeps its own model of the line in real arithmetic. Its queues hold
each frame's stored length and edit. It computes the head length from the
edit rules, and the wire bytes as that length plus the FCS, preamble and gap.
The gate cases compute every scheduled transition from the list, the base
time and the time base model as this document states, and compare each with
the cycle in which the engine's gate state changes. The cases are listed
below.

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
max SDU                 Oversize heads discarded and counted per class, in
                        queue order, with the limit applied to the length
                        after the edit
gate and fit            A closed gate, a frame that does not fit with a
                        guard band of 100 bytes, and a fit that waits for the
                        bytes owed, with the gate inputs forced directly
job limit               Two jobs on each channel with the reader stalled
DWRR                    Four classes with quanta 2,000 to 9,216 bytes, served
                        bytes within one largest frame of rounds x quantum
                        after every round
DWRR 64                 Four best-effort classes with a QUANTUM of 64 bytes
                        and frames of 64 bytes, then of 1,500 bytes: no line
                        gap
CBS rate                A 2 Gb/s class on a busy line sends its idleSlope
                        within two frames
CBS idle recovery       A 100 Mb/s class sending one frame of 1,250 wire
                        bytes every 100 us picks every frame within 69
                        cycles of its arrival
CBS gate                A negative credit is held for 2,000 cycles while the
                        gate is closed
CBS limits              The credit stops at HI_CREDIT and at minus LO_CREDIT,
                        and the charge uses WIRE_OVERHEAD
gate timing             Lists of 10 and 12 random intervals (40 ns to 1 us)
                        across a swap whose change falls in the cycle time
                        extension, a forward step of 123 ms and backward and
                        forward steps. The gate state is compared with the
                        schedule in every cycle, every opening shown to the
                        selection with its time less OPEN_LEAD (never
                        before, at most five cycles after), the open time of
                        every open
                        class every eighth cycle (not in the four cycles
                        after ConfigPending rises, nor before the testbench
                        has read the new ConfigChangeTime), and the worst
                        transition error is printed (target one core cycle)
base time past          A base time of 0 with no list running, and one 3.7 ms
                        in the past with a list of 40 to 60 ns entries
                        running: the change time is
                        the next cycle start after the search point, and
                        ConfigChangeError counts only the second. The
                        operational objects and list read back. A third
                        change, committed after the cycle that holds it was
                        prepared, takes place at its time, and open times
                        taken at it are no later than the schedule's
replace pending         A pending first list replaced by one that starts
                        later, which alone starts. A change pending 12 cycles
                        ahead of a running list replaced by one 6 cycles
                        ahead, which alone takes place. A replacement in the
                        cycle that ends at the change refused with error,
                        and that change taking place as committed
wrap before change      A class open across the end of a cycle into the next
                        one, which a pending change truncates with a list
                        that closes the class: the open time ends at the
                        change, checked against the schedule
short lists             A list of one entry open for good, a 100-ns window
                        shorter than its 64-byte frame with the spread and
                        the opening lead, which waits and is sent once both
                        are set to 0, and a frame longer than MAX_SDU
                        discarded and counted for its class
guard band              Express frames of random length in 3-us windows,
                        across a change that closes their class 500 ns early.
                        Every frame ends at the pins before its gate closes
                        by the schedule, with the full spread
gate short entries      Lists of 24 entries, 30% of 150 to 400 ns and the
                        rest of 3, 5, 7 and 12 ns (1, 2, 3 and 5 core
                        cycles), then of 12 short entries only, across a
                        change, and a forward step of 3 ms and a backward
                        step of 77.8 us while the queue runs ahead. At least
                        10,000 transitions, each against the schedule
gate one entry          Lists of one entry with cycle times of 12 and 13 ns,
                        two entries of 3 and 9 ns in a 12-ns cycle, and five
                        entries of 5 ns in a 20-ns cycle that skips the
                        last, each reached by a change. At least 4,000
                        transitions
gate zero intervals     Intervals of 0 first, in the middle and last, with
                        the last held to the end of a 450-ns cycle. No entry
                        of 0 shows, and no class is shown opening at one
gate late change        A change 3,517 ns into a running 5-us cycle,
                        committed after the cycle was prepared, and a base
                        time in the past moved to 1,701 ns into a running
                        6-us cycle, which counts a ConfigChangeError. Both
                        cut the cycle at the change, with every transition
                        against the schedule
gate replace edge       A replacement written 20 ns before the cycle that
                        ends at the pending change is prepared is accepted,
                        and the replaced change never takes place. One
                        written 20 ns after it is refused with error, and
                        the change takes place as committed
express preempts        With preemption active, a 64-byte express frame
                        queued 500 cycles into a 9,000-byte preemptable frame
                        is picked within 20 cycles, while that frame is
                        still on the line
hold                    Set-And-Hold-MAC and Set-And-Release-MAC edges within
                        one core cycle of their entry less HOLD_ADVANCE, and
                        40 preemptable frames against a MAC model that cuts
                        at permitted points: no preemptable byte while the
                        gate is closed. Then 40 frames that reach the MAC
                        700 ns after their pick, past Set-And-Hold-MAC and a
                        release into a closed gate: no byte while the gate
                        is closed
hold advance limit      HOLD_ADVANCE of 512 ns: every list hold edge within
                        one core cycle of its entry less 512 ns. Writes of
                        513 and 65,535 ns refused with error, and the
                        register keeps 512
hold back to back       With preemption active, 400 back-to-back preemptable
                        frames of 64 bytes in 3-us windows with the progress
                        reported every 4 to 10 cycles, then 300 with a report
                        every 120 cycles, so that several frames end between
                        two reports
hold preempt switch     Frames of 1,000 to 1,500 bytes in 3-us windows while
                        preemption is switched 16 times, then a flush in
                        mid-traffic: no frame tracked after it
hold frag size          Frames of 64 to 1,500 bytes in 2.5-us windows for
                        addFragSize 1 to 3, cut at the longer fragments, the
                        first-cut length of section 6.1, and in every cycle
                        the express view of the bytes owed (section 3)
                        against the two counts of the line model
hold completion         300 frames of two preemptable classes whose windows
                        close at different times, reported every 4 to 10
                        cycles
mixed random            Random arrivals, modes, channels and ready delays
======================= =====================================================

In the last four hold cases the MAC model starts, cuts and ends frames and
reports busy, sent and the ended count as one snapshot. Every cycle the
guard hold is compared with a model of the rule of section 7.2, which keeps
its own list of preemptable picks and finds the frame of each snapshot from
its ended count. The model takes the gate state and open times from the
engine, which the gate cases check against the schedule. No preemptable
byte may leave while its gate is closed.

The measured figures are listed in the following table.

=============================== ============= ==================================
Figure                          Target        Measured (``make unit-sched``)
=============================== ============= ==================================
Worst gate transition error     2.222 ns      2.111 ns over 1,099 transitions
Same, entries of 3 to 12 ns     2.222 ns      2.111 ns over 14,289 transitions
Same, late changes              2.222 ns      2.111 ns over 61 transitions
Opening shown after its lead    0 ns or more  4.8 to 6.9 ns over 1,893 openings
Open times against the schedule section 5.7   150,791 checked, 4,428 of them
                                              at a pending change
Worst list hold edge error      2.222 ns      1.111 ns over 16 edges
Same, HOLD_ADVANCE of 512 ns    2.222 ns      1.556 ns over 16 edges
Least guard band slack          0 ns or more  22.0 ns over 108 express frames
Line gap with QUANTUM of 64     0 cycles      0 cycles (64 and 1,500 bytes)
=============================== ============= ==================================

The bound checkers assert that no express frame is picked that cannot end
before its gate closes, that no preemptable frame is picked while hold is
high, that the guard hold equals the rule of section 7.2 four cycles after its
input register, that every preemptable pick finds room in its FIFO, that the
gates are closed during a resynchronisation, that gate events enter the event
queue in time order and wait while it is full, that the banks swap only with
a change pending, and that the search and the sweep end in bounded time.

The gate checker also keeps its own copy of the administrative list from the
window writes and takes it with the schedule at every commit. It asserts
that ConfigChangeTime is a cycle start ``AdminBaseTime + N x
AdminCycleTime`` at or after the base time (``a_change_time_on_grid``), and
that the gate state register changes in cycle ``n`` only when an entry of
the list in force starts in ``(E(n - 2), E(n - 1)]`` with the states that the
register shows (``a_change_at_entry``). An entry of a list starts at its base
time plus a whole number of cycle times plus the intervals before it, and
the pending list is in force from ConfigChangeTime. Shortened and extended
cycles move no entry off that grid, so the check holds for both. It is
suspended for two cycles after a time step.

``arn_sch_gate_compliance_checker`` is bound into every port scheduler. It
keeps its own list of preemptable picks, finds the frame of each progress
report from its ended count, and records when the gate state register of
each class closes. It asserts that ``mac_sch_pmac_sent`` of a frame never
grows once the close of its gate at the pins lies less than GUARD_BAND x
BYTE_TIME after the point 64 ns (the report lag) before the earlier report
(``a_pmac_byte_in_gate``), taking the pins to close ``MIN_LATENCY`` after the
register. It forgets every close while no list runs, during a
resynchronisation and at a time step, because the gates then change without
the lead. Express bytes leave no trace at the scheduler's ports. For them
the checkers assert the fit of section 6.1 at the pick, and the bytes
themselves are checked only by the proof below and by the pin monitors of
the top-level tests.

10.1 Gate compliance proof
--------------------------

A SymbiYosys harness in ``dv/unit/sched/formal`` checks that no byte of a
class reaches the pins while the gate of that class is closed, or less than
GUARD_BAND byte times before it closes, with express traffic unconstrained
(DR-3). It runs the scheduler RTL of one port (``arn_egress_scheduler`` with
its registers, selection, shapers and guard hold) and replaces the gate
control engine by a model of its contract (``arn_sch_gate_contract.sv``, a
module of the same name and ports). The engine is proved against its list by
a second harness (section 10.2).

The contract follows one watched class, chosen freely at reset, through a
free schedule. Its transitions are at least 1,300 ticks (28.9 ns) apart,
where a tick is 1/45 ns, so that a core cycle is 100 ticks and a line byte
36, and so that no two transitions fall within MIN_LATENCY and two cycles.
The model derives from that schedule what section 5.5 and 5.7 allow the
engine to show:

* a close in the cycle after ``E(n)`` reaches it,
* an opening once ``MIN_LATENCY - OPEN_LEAD`` has passed since ``E(n)``
  reached it, or up to three cycles later,
* any open time up to ``close - E(n - 1) - 3 ns - LATENCY_SPREAD``, plus
  one nanosecond for the whole nanoseconds of the time base, and never an
  unlimited one.

Every other class is open for good with an unlimited open time, so its
frames compete with those of the watched class whenever they can. The list
hold is free in every cycle, so the guard hold alone must protect the
watched class. Resynchronisation is not modelled.

The environment is written from the interface documents. Its terms are
given in the following table.

======================== =====================================================
Part                     Model
======================== =====================================================
Registers                Written through the register port after reset:
                         PMAC_MASK and GUARD_BAND (0 to 40 bytes) free, and
                         MIN_LATENCY, LATENCY_SPREAD and OPEN_LEAD as derived
                         below. The other registers keep their reset values
                         (HOLD_ADVANCE 142 ns, BYTE_TIME 0.8 ns, all classes
                         strict). The hold cover alone also writes
                         HOLD_ADVANCE and BYTE_TIME (below)
Queue heads              Any class, 60 to 1,500 bytes, from the end of the
                         register writes. A head stays until granted, is
                         absent for two cycles after its grant (Queue Manager
                         section 5), and a request is granted within three
                         cycles
Path to the MAC          A frame reaches the MAC 8 to 10 cycles after its
                         request rises, and ``bm_sch_job_done`` pulses then.
                         Frames of a channel arrive in order
Line                     25 byte slots in 9 cycles (10 Gb/s at 450 MHz). An
                         mPacket is 8 bytes of preamble, its data, 4 check
                         bytes and a 12-byte gap, and only the gap belongs to
                         no class
Merge sublayer           Port MAC section 3.5: express first, a preemptable
                         frame cut only at the permitted points of section
                         3.5.4 for a free ADD_FRAG_SIZE, no preemptable start
                         or resumption while hold is seen. A frame is sent
                         whole while preemption is not active, which is free
                         and constant
Hold at the MAC          ``sch_mac_hold`` seen 3 to 8 cycles late, the lag
                         growing by at most one cycle a cycle
Progress report          busy, sent and the ended count as one snapshot of
                         the pins 0 to 28 cycles (64 ns) back, the snapshot
                         time never moving backwards
======================== =====================================================

The latency terms are derived from these paths as section 6.2.3 derives the
reset values from the design, and are given in the following table. The
selection sees the state that the comparison loaded one cycle after the
comparison, registers its eligibility in the next cycle and raises the
request one cycle later. An opening reaches ``sch_mac_hold`` two cycles
after it is shown.

=================== ======== ===================================================
Register            Value    Derivation
=================== ======== ===================================================
OPEN_LEAD           13 ns    Release path: 2 cycles to the fall of
                             ``sch_mac_hold``, one to the hold history and 3 of
                             hold lag, 6 cycles (13.3 ns). The frame path takes
                             11 cycles
MIN_LATENCY         24 ns    3 cycles from the comparison to the request, 1 to
                             the grant and 8 to the MAC, 12 cycles (26.7 ns)
LATENCY_SPREAD      8 ns     From the cycle whose open time is used: 2 cycles to
                             the request, 3 to the grant, 8 more to the MAC and
                             up to one cycle to the first slot, 14 cycles.
                             ``open(c)`` counts from ``E(n - 1)`` plus 3 ns and
                             may be 1 ns long, so MIN_LATENCY plus
                             LATENCY_SPREAD must be at least 31.3 ns, and is
                             32 ns
HOLD_ADVANCE        142 ns   Reset value. The harness needs 12 cycles from the
                             gates to the cut decision with a hold lag of 8,
                             and at most 135 byte slots from there (7 of
                             preamble, 123 data bytes and the check), 134.7 ns
=================== ======== ===================================================

The hold lag of 3 to 8 cycles follows from the design as well. A frame can
be picked only in a cycle after ``sch_mac_hold`` was low, and reaches the MAC
at least 11 cycles after that fall, while the MAC sees the fall within 9
cycles. The frame path takes at least 50.0 ns (section 6.2.1), so a frame
picked after a release never finds the MAC still holding.

The property is checked in every byte slot. A slot of a frame of the
watched class, from its preamble to its last check byte, must lie wholly
inside an open interval of its gate at the pins, which is the schedule moved
back by MIN_LATENCY. While the gate is open at the start of the slot's
cycle, GUARD_BAND byte times after the slot must also lie before the close.
That covers the last byte of every frame, because no frame fits between an
opening and the end of the cycle that follows it. The harness also asserts
that the register writes took effect and that the MAC model never holds
more than four frames of a channel.

Before these terms were derived, the harness wrote MIN_LATENCY 16 ns and
LATENCY_SPREAD 8 ns, kept OPEN_LEAD at 16 ns, and let the MAC see the hold
5 to 15 cycles late. Its short-frame task then failed the byte property in
step 53, with a preemptable frame of the watched class started about 50 ns
before the close. MIN_LATENCY plus LATENCY_SPREAD was 24 ns where the
harness needs 31.3 ns from the cycle of the fit, and a hold lag of up to 15
cycles was longer than the harness's frame path and than the release path of
the design. The harness was therefore at fault, and the RTL was not changed.
The former trace was not kept. The tasks with the derived terms pass to
their depths, which stop short of step 53, so the repair is shown by the
derivation and not by a run to that step.

The tasks are listed in the following table. Each is run with
``make formal-sched.sched_gate.<task>`` and stops after 10 minutes, which
fails it. The proof tasks use ``abc bmc3``, and the covers ``smtbmc`` with
Bitwuzla. The checks are bounded from reset. No induction was attempted, so
nothing is claimed beyond the depth. ``bmc_small`` and the covers fix the
watched class and the classes that send in the netlist, so that the logic
of the silent classes folds away.

================= ====== ================================================== ===================
Task              Depth  Checks                                             Result
================= ====== ================================================== ===================
``bmc``           27     The byte property and the model limits, with all   PASS, 109.6 CPU s
                         traffic free                                       (472 s wall clock)
``bmc_small``     34     As ``bmc``, with every frame 60 to 128 bytes long, PASS, 90.5 CPU s
                         class 1 watched and only classes 0 to 2 sending,   (285 s wall clock)
                         one on either side of it in priority
``cover_hold``    80     A preemptable frame of the watched class is cut at Reached in step 63
                         a hold and stays suspended while its gate is       after 523 s, then
                         closed at the pins, with the assumptions of the    stopped at 10
                         next table                                         minutes while
                                                                            writing its trace.
                                                                            Not run by ``make
                                                                            formal``
``cover_express`` 60     The last check byte of an express frame of the     Not reached by
                         watched class leaves less than 16 ns before its    step 47 in 10
                         close. Only the watched class sends, with frames   minutes (stopped),
                         of 60 to 64 bytes, every request granted at once,  not run by
                         every frame at the MAC 10 cycles after its request ``make formal``
                         and every opening shown without delay
================= ====== ================================================== ===================

The results above were measured with the make targets on a machine shared
with other jobs, so the wall clock times vary with its load. The register
writes, the first pick and the path to the MAC take the first 25 cycles or
so of every trace, so both depths cover only the first cycles of line
traffic after reset, against a close or an opening at any point. A
preemptable frame of 128 bytes takes 55 cycles on the line, so a depth that
follows one longest frame of ``bmc_small`` and one whole gate cycle to their
ends is about 85 cycles. That depth is not reached within the time limit,
and no induction was tried (known-issues list). The GUARD_BAND margin in
the byte property makes every step slower, so ``bmc`` was cut from 29 to 27
cycles. ``bmc_small`` reaches one cycle more than the former
short-frame task, because its silent classes now fold away.

With the reset registers a preemptable frame of 128 bytes is picked only
while its gate stays open for its first 124 bytes and WIRE_OVERHEAD (118
ns), and the guard hold lets it start only while the gate stays open for
(WIRE_OVERHEAD + GUARD_BAND) x BYTE_TIME + HOLD_ADVANCE (162 ns), both
beyond the latency terms that ``open(c)`` leaves out. The hold scene then
needs about 130 cycles. The hold cover therefore narrows its scene with the
assumptions in the following table, which apply to ``cover_hold`` only.

======================== =====================================================
Term                     Value in ``cover_hold``
======================== =====================================================
HOLD_ADVANCE             20 ns, written through the register port after the
                         other registers
BYTE_TIME                1/16 ns (``0x01000``), written the same way, so that
                         the fit of section 6.1 and the guard hold need a
                         short open time only
GUARD_BAND               0
Traffic                  Watched class 1 only, preemptable, 128 bytes, which
                         permits a single cut after 64 data bytes.
                         Preemption active, ADD_FRAG_SIZE 0
Grant and path           Every request granted at once, the frame at the MAC
                         8 cycles after its request
Lags                     Hold seen 3 cycles late, progress report without
                         lag, every opening shown without delay
Byte property            Assumed instead of asserted, so that only compliant
                         traces are searched
======================== =====================================================

These HOLD_ADVANCE and BYTE_TIME values are below what the bounds of
section 6.1 need for the stated lags and the line rate. They are used only
so that the scene falls within the depth, and the byte property is assumed
there for that reason. The cover shows that the hold and the cut work as a
sequence. It does not show that the reset values reach the scene, and the
proof tasks keep them. The resumption after the next opening is not covered.

10.2 Gate engine proof
----------------------

A second harness (``tb_sch_gate_engine_formal.sv``) runs the gate engine
itself, ``arn_sch_gate`` with its commit sweep, search, cycle planner, entry
prefetch, event queue and gate state, on its own ports and parameters. It
writes a list of four entries through the list window, commits it and
checks the gate state register against its own model of the list in force.
The list RAMs are the RAM wrapper cut to its first four words
(``arn_ram_1rw_formal.sv``, a module of the same name and ports). The cut
model asserts that no access reaches past entry 3, so it hides no read.

The harness is given in the following table.

======================== =====================================================
Part                     Model
======================== =====================================================
List                     Four entries with free gate states and operations.
                         Entries 0 to 2 last 3 or 8 ns, entry 3 the same or
                         0, so every entry is on time (section 5.5)
Schedule                 Cycle time 21, 30, 42 or 63 ns, extension 0, length
                         4. AdminBaseTime is MIN_LATENCY plus 1,088 ns after
                         the commit, so the search takes it as it is
Registers                GATE_ENABLED set and ADMIN_GATE free from reset.
                         MIN_LATENCY and HOLD_ADVANCE 16 ns, below their
                         reset values to shorten the reach of the prefetch.
                         LATENCY_SPREAD and OPEN_LEAD at their reset values
Register side            Eight window writes, each issued in the cycle the
                         one before is done, then CONFIG_CHANGE as the
                         register block accepts it: not while the engine is
                         busy or locked, held while it plans
Time base                Seconds 0, from 1 ms. The time advances by 3 ns a
                         cycle, the bound of one core period, or by 8 ns
                         while the next change lies more than 32 ns after
                         ``E(n)``. While nothing is due within the engine's
                         reach and 8 cycles have passed without a change, a
                         commit or a write, the time jumps to 24 ns short of
                         the reach of the next change (its time less
                         MIN_LATENCY, 256 ns and HOLD_ADVANCE). No time step
======================== =====================================================

The model takes the list's changes in time order at ``E(n) = T(n) +
MIN_LATENCY``: before ConfigChangeTime the gates follow ADMIN_GATE, from it
entry 0 starts a cycle every cycle time, and an entry that would start at or
after the end of its cycle is skipped. The task asserts in every cycle that
the gate state register shows the states of the entry in force, that it
does not change between two entry times, that GATE_STATUS.RUNNING rises at
ConfigChangeTime, and that the engine's ConfigChangeTime is the base time.
The harness also asserts that no window write is refused and that at most
two changes fall in one cycle. With the shortest cycle time the time base
and the register side take the same steps in every trace, and the list
starts its second cycle in step 89. The task asserts that it has done so,
which fails if the engine stalls and shows that the depth reaches past the
commit, the bank swap at the start of the list and one whole cycle of it.

The time model and the few interval values are what make the task fit the
limit. With free intervals of 3 to 18 ns and cycle times of 21 to 63 ns a
trial reached only step 77 in 225 s of wall clock time. The engine compares
time only at the reach of an entry, its hold time and its own time, so a
jump that crosses none of these after the engine has settled leaves it in
the state that the stepped time would. The 8 ns steps still leave it 36 cycles
between the reach of a change and the change, against about 15 that it
needs to plan a cycle and pass its entries on. Both are arguments from the
design and not part of the proof.

The task is listed in the following table. It runs with ``make
formal-sched.sched_gate.engine``.

================= ====== ================================================== ===================
Task              Depth  Checks                                             Result
================= ====== ================================================== ===================
``engine``        90     The properties above and the progress to step 89   PASS, 155.8 CPU s
                                                                            (554 s wall clock)
================= ====== ================================================== ===================

The task leaves out a change of a running list (a second commit, the
shortened and extended cycle, the replacement of a pending change), a base
time that the search moves, time steps and resynchronisation, a cleared
GATE_ENABLED, other interval and cycle values, lists longer than four
entries and every entry index above 3. Those remain with the gate cases of
``make unit-sched`` and with ``a_change_at_entry`` in the gate checker, which
checks every gate change of every test against the list in force.


11 Latency Bounds of Reserved Streams
=====================================

11.1 Terms
----------

The bounds below give the time from the last FCS byte of a frame at the
receive pins to its start character at the transmit pins of the egress port.
Each is the residence ``R0`` of the frame through an idle egress port, where
its queue is empty, its gate is open and the line is idle, plus the waiting
that the egress scheduler adds. ``R0`` is the switch's own residence and is
measured by the residence tests of the top level. The terms of the bounds
are listed in the following table.

================= =============================================================
Term              Meaning
================= =============================================================
``b``             BYTE_TIME, 0.8 ns at 10 Gb/s
``w(L)``          Wire bytes of a frame with head length ``L``,
                  ``L + WIRE_OVERHEAD``
``A``             SELECT_LEAD in bytes (192 at reset)
``I``             Largest interfering frame in wire bytes (below)
``B(c)``          Wire bytes of frames of class ``c`` that can be queued
                  ahead of the frame, from the reservation of the class
``r``             Line rate, 10 bits/ns
``S(c)``          IDLE_SLOPE of class ``c`` in bits/ns, which is the register
                  value / 65,536 / 2.2222 at 450 MHz
``C``, ``W(c)``   Cycle time and the length of the window of class ``c``
``G(c)``          Longest time in the gate list for which the gate of class
                  ``c`` is closed, across the end of the cycle included
``O(c)``          Shortest time in the gate list for which the gate of class
                  ``c`` is open
================= =============================================================

The largest interfering frame ``I`` is taken over the classes of lower
priority than the reserved class, and over every class for a scheduled
class. Without preemption it is the longest of their frames,
``w(L_max)``, with ``L_max`` the largest MAX_SDU among them. With preemption
active, an express reserved class and every lower class preemptable, it is
124 + WIRE_OVERHEAD = 148 bytes, because an express frame waits for a
preemptable frame only up to its next permitted cut (section 3). If some
lower classes are express, ``I`` is the larger of 148 and their longest
frame. The selection lead adds up to ``A`` bytes, because a lower frame can
be picked while ``A`` bytes are still owed to the line.

11.2 Highest strict class
-------------------------

For the express strict class of the highest priority, with its gate open
throughout,

``D <= R0 + (A + I + B(c)) x b``.

11.3 Credit-based class
-----------------------

A credit-based class ``c`` is served at least at its idle slope once the
interference has passed, which is the rate-latency service of the
credit-based shaper with latency ``hiCredit(c) / S(c)``. With ``B(c)`` in
wire bytes,

``D <= R0 + (hiCredit(c) + 8 x B(c)) / S(c)``.

For the credit-based class of the highest priority, hiCredit is that of
IEEE 802.1Q Annex L for the interference of this port,

``hiCredit(c) = S(c) x (A + I) x b``,

so the bound is ``R0 + (A + I) x b + 8 x B(c) / S(c)``. For a credit-based
class ``c`` below a credit-based class ``h``, Annex L gives

``hiCredit(c) = S(c) x ((A + I) x 8 / (r - S(h)) + w(L_max(h)) x b)``,

with ``L_max(h)`` the MAX_SDU of class ``h``. The bound holds while
HI_CREDIT of the class is at least ``hiCredit(c)`` (the reset value has no
limit) and the reservation of the class conforms to its idle slope, so that
its arrivals in any time ``t`` are at most ``B(c) + S(c) x t / 8`` bytes.
With preemption, ``I`` is 148 bytes as above, so the bound falls with it.

The bound above holds while the gate of the class stays open. While the
gate is closed the class is not served and its credit is held (section 4.1),
so its service stops and later resumes where it stopped. For the selection a
closed time of the gate list begins earlier, once no frame of the class fits
before the close (section 6.1), and ends later, when the opening is shown
(section 5.5). It therefore lasts at most

``G'(c) = G(c) + MIN_LATENCY + LATENCY_SPREAD - OPEN_LEAD
+ (w(L_max(c)) + GUARD_BAND) x b + 11 ns``,

where 11 ns are the 3 ns of section 5.7 and the 8 ns by which an opening
can be shown late. The open time left between two such closed times is at
least ``U(c) = O(c) - (G'(c) - G(c))``, which must be positive. With
``X = (hiCredit(c) + 8 x B(c)) / S(c)``, the service of the frame meets at
most ``N = 1 + floor(X / U(c))`` closed times, so

``D <= R0 + X + N x G'(c)``.

With the gate of the class open throughout, ``N x G'(c)`` is 0 and the bound
is the one given first. Across a change of the gate list, ``G(c)`` is the
largest and ``O(c)`` the smallest of both lists.

11.4 Scheduled class
--------------------

A scheduled class ``c`` has a window ``W(c)`` in every cycle in which its gate
is open and every other gate is closed. No other frame crosses into the
window, because of the fit test and the guard hold (section 6), so only the
wait for the window remains. A frame that no longer fits the current window
waits for the next opening, whose first byte may appear from ``OPEN_LEAD``
after the selection sees it, and the class's frames ahead of it are sent
first. For ``B(c) + w(L) + GUARD_BAND`` bytes that fit in one window less
``MIN_LATENCY + LATENCY_SPREAD - OPEN_LEAD``,

``D <= R0 + (C - W(c)) + (MIN_LATENCY + LATENCY_SPREAD - OPEN_LEAD)
+ (w(L) + GUARD_BAND + B(c)) x b + 8 ns``.

The last term covers the time in which an opening is shown after its lead
and the selection that follows it (section 5.5). A class with more than one
window in a cycle replaces ``C - W(c)`` by the longest time its gate is
closed. The bound does not depend on preemption, because a preemptable
frame is held before the window by the guard hold.
