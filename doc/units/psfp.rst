=====================================
Stream Filtering and Policing
=====================================

1 Design
========

Per-stream filtering and policing follows IEEE 802.1Qci. Forwarding
identifies the stream of a frame and reads its stream filter (Forwarding,
sections 7 and 8). The stream gate is judged at lookup for the frame's
ingress timestamp, and ``arn_psfp`` applies the maximum SDU, the gate verdict
and the flow meter to the frame record in the completion pipeline, before
queue admission. A frame dropped here never charges a queue.

The unit is built from the following blocks.

========================= ====================================================
Module                    Function
========================= ====================================================
``arn_psfp``              Record pipeline, SDU check, blocking, counters
``arn_psfp_gates``        Gate list pool, gate engine, gate verdicts
``arn_psfp_gate_commit``  Gate and pool windows, commit check
``arn_psfp_gate_search``  Cycle start search after a time step
``arn_psfp_meter``        Flow meter read-modify-write pipeline
``arn_psfp_regs``         Register block on the register bus
========================= ====================================================

A record enters ``arn_psfp`` on ``fwd_psfp_rec_valid`` and leaves on
``psfp_bm_rec_valid`` exactly 6 cycles later, one record a cycle, in order.
Records of frames that are already dropped, and of frames without a stream,
pass unchanged. The checker bound into ``arn_psfp`` asserts the latency, the
empty destination mask of every dropped record and the verdict latency of
section 2.4.

After reset a sweep of 512 cycles sets every gate open without a list and
clears every meter. It ends well inside the forwarding sweep, so no frame and
no register access meets it.

1.1 Order of the checks
-----------------------

A record of a frame that was received without error, is not already dropped
and has ``stream_valid`` set is checked in the following order. The first
check that fails decides the drop reason.

====== ====================================== =============== ====================
Step   Check                                  Drop reason     Counter event
====== ====================================== =============== ====================
1      Stream blocked (section 5)             ``DROP_SDU``    ``not_passing_sdu``
2      Length above a non-zero maximum SDU    ``DROP_SDU``    ``not_passing_sdu``
3      Gate closed (``gate_open`` clear)      ``DROP_FILTER`` ``not_passing``
4      Meter colour red                       ``DROP_FILTER`` ``red``
5      Meter colour yellow with DropOnYellow  ``DROP_FILTER`` ``red``
====== ====================================== =============== ====================

A frame that fails step 2 of a filter with ``BLOCK_OVERSIZE`` set blocks the
stream. A frame that fails step 3 of a gate with ``INVALID_RX_ENABLE`` set
closes the gate (section 2.5). Only frames that pass steps 1 to 3 reach the
meter, so a dropped frame takes no tokens. A dropped frame carries an empty
``dest_mask`` and ``drop`` set, and the receive statistics event of the
frame, which forwarding issues with the record and policing carries along,
takes the same drop reason, so the port's ``RX_FILTER`` and ``RX_SDU``
counters count it. The frame length of every check is the stored
length, FCS excluded, except the meter, which charges the length plus four
bytes of FCS as MEF 10.3 counts a service frame.

A frame that passes with an internal priority value (``ipv_valid``) is queued
as if the IPV were its priority. As IEEE 802.1Qci requires, the IPV takes the
place of the frame's priority in the priority-to-class mapping, so the traffic
class is the entry for the IPV in the ``PORT_CLASS`` table of the frame's
ingress port (Forwarding, section 4.2), the table that gives the class of
every other frame (Interface, section 2.1). Forwarding presents all the
tables on ``fwd_psfp_class_map``. The PCP of the frame is not changed. A yellow frame passes as drop eligible, which sets
``lookup.dei``. The egress editor writes that DEI into every tag that it adds
or rewrites, and a frame that leaves untagged, or with its tag unchanged,
keeps no mark. Admission treats yellow and green frames alike.

2 Stream Gates
==============

2.1 Schedule
------------

There are 256 stream gates. The state of a gate is open or closed, with an
optional internal priority value (IPV). Each gate follows a list of entries
taken from a shared pool of 1,024 gate list entries. An entry holds a state
and a time interval in nanoseconds. A gate's list is the run of ``LENGTH``
pool entries starting at ``BASE``.

The cycle of a list starts at a cycle start time ``S``. Entry ``i`` starts at
``S`` plus the intervals of the entries before it. When the intervals add up
to more than the cycle time, the entry that runs at ``S`` plus the cycle
time is cut there, and the entries that would start later are not used. When
they add up to less, the last entry holds until ``S`` plus the cycle time.
The next cycle starts at ``S`` plus the cycle time. A list of length 0 holds
the gate in its administrative state (``GATE_CTRL``) for good.

At reset every gate is open without IPV and has no list.

2.2 Configuration change
------------------------

Software writes the administrative list (``GATE_LIST``, ``GATE_CYCLE_TIME``,
``GATE_CYCLE_EXT``, ``GATE_BASE_*``, ``GATE_CTRL``) and commits it with a
``GATE_CMD`` of 3. The configuration change time ``CT`` is the base time. If
``CT`` has passed when the gate engine takes the change up, it is moved on by
the administrative cycle time, once a visit, until it lies in the future, so
the change happens at the first cycle start ``base + N x cycle time`` after
that visit. Software should give a base time in the future.

The operational list runs until ``CT``, and the new list starts its first
cycle at ``CT``. The entry that runs at ``CT`` is cut there, except when the
operational list starts a new cycle at a time ``S'`` with
``CT - E <= S' < CT``, where ``E`` is the ``CYCLE_EXT`` committed with the
operational list (OperCycleTimeExtension of IEEE 802.1Q, 0 for a gate that
has never had a list). That cycle is then not started, and the entry before
it is extended to ``CT``. The ``CYCLE_EXT`` of the new list applies to the
change after it.

A change is pending from its commit until the PTP time reaches ``CT``, and
``GATE_OPER.PENDING`` reads 1 for exactly that time. The engine loads the new
list's first entry as the gate's next state before ``CT``, which does not end
the pending time.

2.3 Minimum entry interval and refusal
--------------------------------------

The minimum entry interval is 1,000 ns. A commit checks the administrative
list in one pass over its pool entries and is refused, with ``REFUSED`` set
in ``GATE_CMD`` and the operational schedule left as it was, in any of the
following cases.

* The cycle time is below 1,000 ns or at or above 10\ :sup:`9` ns.
* ``BASE + LENGTH`` exceeds 1,024.
* An entry that starts before the cycle time ends runs for less than
  1,000 ns, counting the cut at the cycle end.
* ``GATE_BASE_NS`` is at or above 10\ :sup:`9`, or ``CYCLE_EXT`` is at or
  above 10\ :sup:`9`.
* The gate already has a change pending.
* The gate is searching its place after a time step (section 2.6), or a step
  occurs while the commit runs.

An entry with an interval of zero that starts after the cycle end is never
used and is accepted. The check takes one cycle per entry, and a commit is
done within ``LENGTH + 16`` cycles. The cut of the running entry at ``CT``
can leave an interval shorter than the minimum, and the verdict of a frame
stamped within the lookup lag of that cut is not guaranteed (section 2.4).

2.4 Verdict at lookup
---------------------

Each gate keeps four states with their change times: the older state from
``T_older``, the previous state from ``T_prev``, the current state from
``T_cur`` and the next state from ``T_next``. The gate engine visits one gate
a cycle, so each gate once every 256 cycles. A visit with the PTP time at or
past ``T_next`` moves the states on by one entry and loads the entry after
the new next one from the pool.

Forwarding sends ``fwd_psfp_gate_query`` with the gate and the frame's
ingress timestamp in S5, and ``arn_psfp`` answers ``psfp_fwd_gate_verdict``
exactly ``STREAM_GATE_LATENCY`` (2) cycles later. The verdict is the state
that holds at the timestamp: the older state from ``T_older`` and before
``T_prev``, the previous state from ``T_prev`` and before ``T_cur``, the
current state from ``T_cur`` and before ``T_next``, and the next state from
``T_next``. Timestamps compare as {seconds, nanoseconds}. A timestamp before
``T_older`` is older than every state kept and is judged closed without IPV,
so a late query is never answered with a wrong open state.

The verdict is exact when a frame's gate query follows its timestamp by at
most two minimum intervals (2,000 ns) and every interval of the schedule is
at least the minimum of 1,000 ns. The engine lags the PTP time by at most one
rotation and its pipeline, 256 + 8 cycles or 587 ns, which is less than one
interval, so the next state is loaded before a timestamp can reach it and the
engine is never more than one entry behind. ``T_cur`` is never later than
the query, so ``T_prev`` lies at least one interval and ``T_older`` at least
two intervals before it, and every timestamp up to 2,000 ns before the query
falls within the states kept. A frame stamped just before a change is judged
by the state before it, whenever its last word arrives.

The lag from the timestamp to the query is bounded for every frame of a
conforming link partner at full load, with every channel holding data,
jumbo frames on the other channels and the CPU channel taking its share. Its
parts are listed in the following table.

================================= =============================== ==========================================
Part                              Bound                           Reason
================================= =============================== ==========================================
Receive path                      70 ns                           The start word holds the 32 bytes after the
                                                                  timestamp point and is written into the
                                                                  channel FIFO at most 8 XGMII cycles after
                                                                  the point (Port MAC, section 3.5.4), then
                                                                  presented within 3 core cycles
Words ahead in the channel FIFO   12                              A frame is taken only with 4 of the 16
                                                                  entries free at its SFD (Port MAC,
                                                                  section 2.4), and earlier frames have all
                                                                  their words in the FIFO by then
Arbiter round                     ``4 x NUM_PORTS + 1`` cycles    Between two grants of a requesting channel
                                                                  every other port channel is granted at most
                                                                  twice, once in its turn and once as the
                                                                  remembered channel, and the CPU channel at
                                                                  most twice, each after a wait of 20 cycles
Start word                        3 rounds and 8 cycles           A start word held back by start spacing or
                                                                  an FDB hold is remembered and served in the
                                                                  next cycle its start may go. It loses its
                                                                  turn only when another channel is
                                                                  remembered already, which needs an FDB hold
                                                                  or an urgent CPU grant in its blocked cycle.
                                                                  Two such losses and 8 blocked cycles are
                                                                  allowed
Arbiter to S5                     5 cycles                        Fixed pipeline (Forwarding, section 1)
================================= =============================== ==========================================

The bound is therefore 70 ns plus ``15 x (4 x NUM_PORTS + 1) + 13`` core
cycles of 2.22 ns, which the following table gives for each build. Every
build stays below the 2,000 ns that the states kept cover.

========= ======= ============ ==========
Build     Ports   Cycles       Bound
========= ======= ============ ==========
small     4       268          666 ns
default   8       508          1,199 ns
large     12      748          1,733 ns
========= ======= ============ ==========

A CPU frame is stamped when its first word is taken, so its lag is the five
cycles to S5. A preemptable frame is stamped at its SMD-S, and its start word
is complete in its first fragment when the transmitter keeps the minimum
fragment size of IEEE Std 802.3br (60 bytes and the mCRC), so the
preemptable path adds no wait of its own. A first fragment shorter than 32
bytes, which the reassembly accepts but which a conforming partner never
sends, makes the start word wait for the next fragment. Such a frame can
exceed the bound and is then judged exactly or closed.

``arn_stream_lag_checker``, bound into ``arn_forward`` in the switch, asserts
the bound of its build for the start word of every frame in S5, whether the
frame has a gate or not, and prints the number of lookups and the worst and
least lag at the end of every simulation. Lookups within 4,096 cycles of the
reset or of a step of the PTP time are not checked, because a step moves the
time against which the lag is measured. The lags measured are listed in the
following table (default build, seed 1). These tests keep the arbiter far from its
bound, so the worst lag is the receive path and a short wait.

========================================= ========== ============ ============
Make target                               Lookups    Worst lag    Least lag
========================================= ========== ============ ============
``make top-default.line_rate``            1,928      106 ns       59 ns
``make top-default.line_rate_shuffle``    810        91 ns        59 ns
``make top-default.isolation``            2,694      91 ns        59 ns
========================================= ========== ============ ============

2.5 GateClosedDueToInvalidRx
----------------------------

When ``INVALID_RX_ENABLE`` of a gate is set and a frame is dropped because
that gate is closed, ``CLOSED_INVALID_RX`` of the gate is set at the drop.
While it is set, every verdict of the gate is closed without IPV. Software
clears it by writing 1 to its bit. A frame whose query was answered before
the latch was set keeps its verdict.

2.6 Time steps
--------------

A ``tb_discontinuity`` pulse flags every gate. A flagged gate takes no other
engine action, and a commit to it is refused. At its next visit the engine
treats it as follows.

* A gate that holds one state for good and has no change pending keeps that
  state for every timestamp and is cleared at once.
* A gate with a change committed or loaded but not started searches the
  first time ``CT + N x AdminCycleTime`` at or after the search point, for a
  whole ``N``. A ``CT`` still past the search point is kept. The running list
  is dropped.
* A gate with a running list searches the first cycle start of its own grid
  at or after the search point, forwards or backwards, so the list keeps its
  phase.

The search point is the PTP time at the start of the search plus 1,024 ns. A
single search unit forms the elapsed time modulo the cycle time by Horner's
rule over the seconds and a restoring reduction of 10\ :sup:`9` and the
nanoseconds, without a divide operator, in at most 150 cycles. It serves one
flagged gate at a time and is done before that gate comes round again, when
the engine writes the found start as the gate's next change. The gate is
closed without IPV until that start and then follows the list from its first
entry. A further step drops the search in progress and flags every gate
again.

From the pulse until its restart is written, the verdict of a flagged gate is
closed without IPV, except for a gate that holds one state with no change
pending, which keeps its state. ``GATE_OPER`` reads the same state. With
``N`` gates that have a list or a pending change, every gate follows its
schedule again at most ``(N + 2) x 256 + 16`` cycles plus 1,024 ns plus one
cycle time after the step, which is 148 us plus one cycle time for all 256
gates. A frame stamped before the step but queried after it is judged by the
same rule.

A frame that a gate drops during that time sets ``CLOSED_INVALID_RX`` when
``INVALID_RX_ENABLE`` is set, as any drop by a closed gate does.

3 Flow Meters
=============

3.1 Algorithm
-------------

There are 512 two-rate three-colour meters as MEF 10.3 and IEEE 802.1Qci
define them. Each has a committed rate ``CIR`` and burst size ``CBS``, an
excess rate ``EIR`` and burst size ``EBS``, the coupling flag ``CF``, the
colour mode ``CM``, DropOnYellow and MarkAllFramesRedEnable. Its state is the
committed bucket ``C``, the excess bucket ``E``, the time ``T`` of its last
update and the MarkAllFramesRed flag.

The buckets hold tokens in units of 2\ :sup:`-16` byte, and the rates are in
units of 2\ :sup:`-24` byte per core cycle. A frame of length ``L`` bytes
(FCS included) that reaches the meter at core cycle ``t`` is metered as
follows.

#. ``e = min((t - T) mod 2^40, 2^26 - 1)`` and ``T = t``.
#. ``C1 = C + floor(e x CIR / 2^8)``. If ``C1 > CBS x 2^16`` then
   ``O = C1 - CBS x 2^16`` and ``C1 = CBS x 2^16``, otherwise ``O = 0``.
#. ``E1 = min(E + floor(e x EIR / 2^8) + (CF ? O : 0), EBS x 2^16)``.
#. In colour-blind mode every frame enters green. In colour-aware mode a
   frame with ``dei`` set enters yellow, and every other frame green.
#. If MarkAllFramesRed is set, the frame is red.
#. Otherwise a green frame with ``L x 2^16 <= C1`` is green and
   ``C = C1 - L x 2^16, E = E1``.
#. Otherwise a frame with ``L x 2^16 <= E1`` is yellow and
   ``C = C1, E = E1 - L x 2^16``.
#. Otherwise the frame is red and ``C = C1, E = E1``. With
   MarkAllFramesRedEnable set, a red frame sets MarkAllFramesRed.

The elapsed time saturates at 2\ :sup:`26` cycles (149 ms), so a bucket whose
burst size takes longer than that to fill at its rate is not full after a
long pause. A meter idle for a multiple of 2\ :sup:`40` cycles (40.7 minutes)
sees a short elapsed time. A rate register of ``R`` gives
``R x 8 x 450 x 10^6 / 2^24`` bit/s, so 100 Mb/s is ``R = 466,034``.

3.2 Pipeline
------------

A meter is read when its record enters ``arn_psfp`` (P0), its buckets are
updated and its colour is given at P5, and its state is written back at P6,
one record a cycle. The stages are listed in the following table.

===== ==========================================================================
Stage Work
===== ==========================================================================
P0    Configuration and state RAMs read
P1    Elapsed time from the stored ``T``, saturated to 26 bits
P2    Refill products, each rate split in bytes
P3    Refill sums, bypass distance, burst and length terms
P4    Refill choice, bucket pick from the state or the history, constant terms
      of the update, MarkAllFramesRed flag with the updates at P5 and P6
P5    Bucket update and colour
P6    State RAM write, history and MarkAllFramesRed flag write
===== ==========================================================================

A record that follows an earlier record of the same meter by one to six
cycles misses that record's write, and takes its new state from the history
instead. Its elapsed time is then the distance in cycles, so back-to-back
frames of one meter are metered exactly as if they were spread out. The time
``t`` of a frame is the cycle of its bucket update.

The state of a record two or more cycles back is taken at P4, so the bucket
update at P5 chooses only between that and the update of the cycle before.
The update from state to state is the one path that cannot be pipelined,
because a record of the same meter can follow in the next cycle. P5 holds
only that update. Its sums are carry-select adders of two 22-bit halves, and
the excess bucket is formed both with and without the overflow of the
committed bucket, so that the committed compare chooses between the two
late. The colour leaves at P5, and the writes of the state, the history and
the flag array are registered into P6. At P1 only the lower 26 bits of the
elapsed time are subtracted after the RAM read, and the upper bits of the
stored time are compared with two registered copies of the time.

A write of a meter through the window sets both buckets full, ``T`` to the
cycle of the write and MarkAllFramesRed clear. It takes the bucket update
slot of a cycle with no record and is done within 32 cycles.

4 Maximum SDU and Blocking
==========================

A frame whose length exceeds the filter's non-zero ``MAX_SDU`` fails the SDU
check. When ``BLOCK_OVERSIZE`` is set, the stream handle is blocked
(StreamBlockedDueToOversizeFrame), and every later frame of the handle is
dropped with ``DROP_SDU`` until software clears the bit in ``STREAM_BLOCKED``.
A frame that follows the blocking frame by one cycle is already dropped.

5 Per-Stream Counters
=====================

Every record checked by section 1.1 gives one ``psfp_mgmt_stream_stat``
event for its stream handle, in the cycle in which the record leaves. The event
fields are listed below. The statistics block keeps six 64-bit counters per
handle from them.

===================== ========================================================
Field                 Set for
===================== ========================================================
``matching``          Every checked frame
``passing_sdu``       Frames that pass steps 1 and 2
``not_passing_sdu``   Frames dropped by steps 1 or 2
``passing``           Frames that pass step 3 (the gate), or pass step 2 with
                      no gate in their filter
``not_passing``       Frames dropped by step 3
``red``               Frames dropped by steps 4 or 5
===================== ========================================================

A frame with a receive error, a frame already dropped by forwarding and a
frame without a stream give no event.

6 Register Map
==============

The block is placed at 0x07_0000 in the AXI4-Lite address space. Every
register is 32 bits wide, and an offset not listed returns an error. The
registers are listed below.

=============== ============================= ====== ========== =================================================
Offset          Name                          Access Reset      Description
=============== ============================= ====== ========== =================================================
0x000           ``MIN_INTERVAL``              RO     0x3E8      Minimum gate entry interval in ns
0x004           ``POOL_SIZE``                 RO     0x400      Gate list pool entries
0x100           ``GATE_INDEX``                RW     0x0        Gate of the gate window
0x104           ``GATE_CTRL``                 RW     0x1        Administrative state, section 6.1
0x108           ``GATE_LIST``                 RW     0x0        ``BASE`` in 9:0, ``LENGTH`` in 26:16
0x10C           ``GATE_CYCLE_TIME``           RW     0x0        Cycle time in ns
0x110           ``GATE_CYCLE_EXT``            RW     0x0        Cycle time extension in ns
0x114           ``GATE_BASE_NS``              RW     0x0        Base time, nanoseconds
0x118           ``GATE_BASE_SEC_LOW``         RW     0x0        Base time, seconds bits 31:0
0x11C           ``GATE_BASE_SEC_HIGH``        RW     0x0        Base time, seconds bits 47:32
0x120           ``GATE_CMD``                  RW     0x0        Command on write, status on read
0x124           ``GATE_OPER``                 RO     0x0        Operational state, section 6.1
0x200           ``POOL_INDEX``                RW     0x0        Pool entry of the pool window
0x204           ``POOL_STATE``                RW     0x0        Entry state, as ``GATE_CTRL`` bits 4:0
0x208           ``POOL_INTERVAL``             RW     0x0        Entry interval in ns
0x20C           ``POOL_CMD``                  RW     0x0        Command on write, status on read
0x300           ``METER_INDEX``               RW     0x0        Meter of the meter window
0x304           ``METER_CIR``                 RW     0x0        Committed rate, 2^-24 byte per cycle
0x308           ``METER_CBS``                 RW     0x0        Committed burst size in bytes, 23:0
0x30C           ``METER_EIR``                 RW     0x0        Excess rate, 2^-24 byte per cycle
0x310           ``METER_EBS``                 RW     0x0        Excess burst size in bytes, 23:0
0x314           ``METER_CTRL``                RW     0x0        Meter flags, section 6.2
0x318           ``METER_CMD``                 RW     0x0        Command on write, status on read
0x400+4w        ``METER_MARK_RED[w]``         W1C    0x0        MarkAllFramesRed of meters 32w to 32w+31
0x600+4w        ``GATE_INVALID_RX_ENABLE[w]``  RW    0x0        INVALID_RX_ENABLE of gates 32w to 32w+31
0x680+4w        ``GATE_CLOSED_INVALID_RX[w]``  W1C   0x0        CLOSED_INVALID_RX of gates 32w to 32w+31
0x800+4w        ``STREAM_BLOCKED[w]``         W1C    0x0        Blocked state of handles 32w to 32w+31
=============== ============================= ====== ========== =================================================

``w`` runs to 15 for the meters, to 7 for the gates and to
``NUM_STREAMS / 32 - 1`` for the handles. A W1C register clears the bits
written as 1. An event and a clear of one bit in the same cycle leave the
bit set.

6.1 Gate window
---------------

A write of 1 to ``GATE_CMD`` reads the administrative configuration of gate
``GATE_INDEX`` into the window registers and its operational state into
``GATE_OPER``. A write of 2 writes the window registers to the
administrative configuration, and a write of 3 commits it (section 2.2). A
read of ``GATE_CMD`` returns busy in bit 0, done in bit 1 and refused in bit
2. A command written while busy, or any other value, is refused with an
error and has no effect. Writes to the window registers are ignored while a
command is busy. A read or write is done within 8 cycles.

The fields of ``GATE_CTRL`` and ``GATE_OPER`` are listed below.

=========== ======= ================== =======================================
Register    Bits    Name               Meaning
=========== ======= ================== =======================================
GATE_CTRL   0       ``OPEN``           Administrative state open
GATE_CTRL   1       ``IPV_VALID``      Administrative IPV given
GATE_CTRL   4:2     ``IPV``            Administrative IPV
GATE_OPER   0       ``OPEN``           Current state open
GATE_OPER   1       ``IPV_VALID``      Current IPV given
GATE_OPER   4:2     ``IPV``            Current IPV
GATE_OPER   8       ``PENDING``        A committed change has not started yet
=========== ======= ================== =======================================

The pool window works as the gate window with commands 1 (read) and 2
(write) on entry ``POOL_INDEX``. Software must not write the entries of an
operational or pending list.

6.2 Meter window
----------------

A write of 1 to ``METER_CMD`` reads meter ``METER_INDEX`` into the window
registers, and a write of 2 writes them to it (section 3.2). A read of
``METER_CMD`` returns busy in bit 0 and done in bit 1. Commands are refused
as in the gate window. The fields of ``METER_CTRL`` are listed below.

===== ========================= ============================================
Bit   Name                      Meaning
===== ========================= ============================================
0     ``COUPLING``              CF, committed overflow fills the excess bucket
1     ``COLOR_AWARE``           CM, frames with DEI set enter yellow
2     ``DROP_ON_YELLOW``        Yellow frames are dropped
3     ``MARK_RED_ENABLE``       MarkAllFramesRedEnable
===== ========================= ============================================
