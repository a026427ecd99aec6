=====================================
FRER
=====================================

1 Design
========

``arn_frer`` carries out frame replication and elimination for reliability
(IEEE Std 802.1CB-2017) in the completion pipeline, between queue admission
and the queue manager. It holds 256 recovery functions and one sequence
generator per stream filter (``NUM_STREAMS``), decides for every admitted
frame whether it passes or is eliminated, assigns sequence numbers, and
marks on which egress ports each copy carries an R-tag. Splitting needs no
logic here, because forwarding ORs a stream's split mask into the frame's
destination mask, so every added copy is admitted and charged against its
own queue like any other copy.

A frame record passes through completion in the following order.

#. Forwarding looks up the stream filter and fills ``lookup.frer``:
   ``rtag_present`` and ``rtag_seq`` from the parser, and the filter's
   recovery function, sequence generator and R-tag insert mask.
#. Admission charges every admitted copy provisionally and presents the frame
   on ``bm_frer_frame_valid`` when at least one copy was admitted.
#. The decision stage of ``arn_frer`` applies any due reset timeout, decides,
   writes the recovery state and the generator, and in the same cycle either
   returns the frame on ``frer_bm_refund_valid`` or keeps it.
#. A passed frame leaves on ``frer_qm_frame_valid`` one cycle later.

The unit is built from the following modules.

===================== ======================================================
Module                Function
===================== ======================================================
``arn_frer``          Slot choice, state RAMs, forwarding and stage registers
``arn_frer_decide``   Recovery decision and next state of one function
``arn_frer_regs``     Register bus, configuration staging and commands
``arn_frer_pkg``      Internal types and sizes
``arn_frer_checker``  Bound assertions, including the history rule
===================== ======================================================

2 Sequence generation
=====================

Each stream filter has one 16-bit sequence generator, selected by
``lookup.frer.seqgen_id`` when ``seqgen_valid`` is set. A frame takes a
number from its generator when it arrives without an R-tag, at least one copy
was admitted and the frame is not eliminated by recovery. The number is the
generator's value, which then advances by one modulo 65,536. The number is
written to ``lookup.frer.rtag_seq`` and ``seq_assigned`` is set.

A frame with no admitted copy never reaches ``arn_frer``, so it leaves the
generator unchanged and the next frame takes the same number. A frame that
arrives with an R-tag keeps its received number and does not advance the
generator. Generators reset to 0 and can be set and read through the
registers (section 8).

3 Recovery
==========

3.1 Selection
-------------

A frame with ``lookup.frer.recovery_valid`` set is given to the recovery
function ``recovery_id``. Every other frame passes. Each function has the
settings listed in section 8.2. The recovery state of a function is listed
below.

================ ======= ======================================================
Field            Bits    Meaning
================ ======= ======================================================
``take_any``     1       The next sequence number is accepted (TakeAny)
``recov_seq``    16      Highest sequence number accepted (RecovSeqNum)
``history``      64      Bit ``k`` set: ``recov_seq - k`` was accepted
``armed``        1       The reset timeout is running
``deadline``     48      Cycle count at which the reset timeout fires
================ ======= ======================================================

After reset and after a reset timeout, ``take_any`` is set, ``history`` is
clear and the timeout is not running. The frame's sequence number is
``rtag_seq``. Let ``H`` be the function's history length (2 to 64) and
``delta`` the difference ``rtag_seq - recov_seq`` modulo 65,536 taken as a
signed 16-bit number, so sequence numbers wrap at 65,536 without special
cases.

3.2 Tagless frames
------------------

A frame that carries no R-tag is counted as tagless. It passes when the
function's TAKE_NO_SEQUENCE bit is set and is eliminated otherwise. In both
cases the recovery state is unchanged and no other counter moves.

3.3 Vector algorithm
--------------------

The vector algorithm (ALGORITHM 0) decides as the following table states, in
order of the rows.

========================== ============ =====================================================
Condition                  Outcome      State change and counters
========================== ============ =====================================================
``take_any``               pass         ``recov_seq`` = seq, ``history`` = 1, ``take_any``
                                        clear, passed
``delta >= H`` or          eliminated   none, rogue
``delta <= -H``
``delta <= 0`` and bit     eliminated   none, discarded
``-delta`` of ``history``
set
``delta <= 0``, bit clear  pass         bit ``-delta`` set, passed, out of order
``delta > 0``              pass         ``history`` shifted up by ``delta`` with bit 0 set and
                                        bits ``H`` and above cleared, ``recov_seq`` = seq,
                                        passed, lost increased by the clear bits shifted out
========================== ============ =====================================================

The bits shifted out by ``delta`` are bits ``H - delta`` to ``H - 1`` of the
old history. Each clear bit among them is a sequence number given up as lost.

3.4 Match algorithm
-------------------

The match algorithm (ALGORITHM 1) ignores the history length. With
``take_any`` set the frame passes as in the vector algorithm. Otherwise a
frame with ``delta`` equal to 0 is eliminated and counted as discarded, and
every other frame passes, is counted as passed, sets ``recov_seq`` to its
number and is counted as out of order when ``delta`` is not 1.

3.5 Reset timeout
-----------------

Every passed frame restarts the timeout, setting ``armed`` and ``deadline``
to the frame's decision cycle plus RESET_PERIOD cycles of the monotonic
cycle counter (``tb_cycle_count``). With INDIVIDUAL set, a frame eliminated
as discarded also restarts it, because duplicates on one member stream show
that the stream is alive. A RESET_PERIOD of 0 leaves the timeout stopped.

The timeout fires in the first decision stage of the function at or after
``deadline``, before a frame of the same cycle is decided. It sets
``take_any``, clears ``history`` and ``armed`` and is counted as a reset, so
the frame of that cycle is taken as the first after the reset. A function
that receives no frames is visited by the sweep (section 5.3), so its reset
is applied and counted at most one sweep round late. A frame sees the reset
whenever it arrives, because the check is made in its own decision stage.

3.6 Individual and sequence recovery
------------------------------------

A sequence recovery function merges the member streams of one stream, and an
individual recovery function (INDIVIDUAL set) removes repeated numbers within
one member stream. Both run the same algorithms in the same pipeline. Apart
from the timeout restart of section 3.5 the setting changes nothing. A frame
meets at most one recovery function in this switch, selected by its stream
filter.

4 Latent-error detection
========================

Latent-error detection (802.1CB, 7.4.4) is enabled per function by
LATENT_ENABLE. Each function keeps a signed accumulator ``A`` of 32 bits,
which gives the difference between the frames that passed, weighted by
LATENT_PATHS minus 1, and the frames discarded as duplicates since the last
latent reset.

* Every passed frame adds LATENT_PATHS minus 1 to ``A``, and every frame
  counted as discarded subtracts 1. Rogue and tagless frames leave it
  unchanged. ``A`` saturates at its limits.
* Every LATENT_PERIOD, the test compares the magnitude of ``A`` with
  LATENT_DIFFERENCE. A larger magnitude is a latent error, which raises the
  latent error event. The management unit counts it and sets the FRER
  latent error interrupt cause.
* Every LATENT_RESET_PERIOD, ``A`` returns to 0 and a latent reset is
  counted.

Both periods are counted in units of 1,024 core cycles of the cycle counter.
Each function keeps the unit count of its last test and of its last latent
reset, and a period is due when the count has advanced by at least the
period since then. A due test or reset is applied in the next decision stage
of the function, by a frame or by the sweep, before that frame is decided.
When both are due in one stage, the test is made on ``A`` before the reset
clears it. A period of 0 disables the test or the reset.

With two member paths and both working, each sequence number passes once and
is discarded once, so ``A`` stays near 0. When one path fails, ``A`` grows
by one for each number, and the test reports the error once ``A`` exceeds
LATENT_DIFFERENCE.

5 Pipeline
==========

5.1 Stages
----------

Each function's state, its latent-error state and its settings sit in RAMs
behind ``arn_ram_1r1w``, and the generators in another. The unit sees each
record twice: first as it enters admission on ``psfp_bm_rec_valid`` (the
lookahead), and exactly ``ADMISSION_LATENCY`` (2) cycles later on
``bm_frer_frame_valid`` when a copy was admitted. The stages are listed in
the following table, with ``D`` the decision cycle.

========= ========= ==============================================================
Cycle     Stage     Action
========= ========= ==============================================================
D - 2     Slot      One access is chosen and reads the state, latent, settings
                    and generator RAMs
D - 1     Merge     RAM data arrives, the write of cycle D - 2 to the same entry
                    replaces it, timer checks are precomputed
D         Decision  The write of cycle D - 1 to the same entry replaces the
                    merged state, due timers are applied, the frame is decided,
                    the new state and generator are written and an eliminated
                    frame is refunded
D + 1     Output    A passed frame leaves on ``frer_qm_frame_valid``, and the
                    lost count and latent test result are found
D + 2     Event     The statistics event is given on ``frer_mgmt_stat``
========= ========= ==============================================================

The RAM read of the decision is issued two cycles before it, so every write
between the read and the decision is forwarded. The write of cycle D - 2 is
taken in the merge stage, and the write of cycle D - 1 in the decision stage,
both from one register of the last write with its index. A RAM read of an
entry written in the same cycle returns the old word, which the merge stage
replaces. Two frames of one function can therefore be decided in consecutive
cycles, and completion keeps one frame a cycle.

5.2 Slot choice
---------------

Each cycle one access is chosen for the slot, in the following order of
priority.

#. The lookahead of a record with ``drop`` clear and ``recovery_valid`` or
   ``seqgen_valid`` set.
#. A pending register command (section 8.3).
#. The sweep, which visits the recovery functions in turn.

Forwarding issues a record in the cycle after the last word of a frame leaves
its fixed pipeline, so records in consecutive cycles are frames whose last
words were taken in consecutive cycles. Of ``L`` such frames, at most
``NUM_CHANNELS`` were started before the run, one in each channel, and the
others took their start words within it, which the arbiter spaces by at
least two cycles. ``L`` is therefore at most ``NUM_CHANNELS + L / 2``
rounded up, so at most ``2 x NUM_CHANNELS + 1`` lookaheads follow each other
and every ``2 x NUM_CHANNELS + 2`` cycles (36 in the default build) leave at
least one slot to the commands and the sweep. The checker asserts both the
run length and the wait of a command for its slot (section 9.1).

A register command therefore takes its slot within ``2 x NUM_CHANNELS + 2``
cycles. A sweep round takes at most 256 free slots, or 256 x
``(2 x NUM_CHANNELS + 2)`` cycles when every channel ends frames back to
back and no command is pending. A command takes a free slot ahead of the
sweep, so commands issued back to back under that load lengthen the round
further.

5.3 Decision and refund
-----------------------

The decision stage handles one access a cycle. For a frame it decides, writes
the function's state, writes the generator when a number was taken, and
drives the result. The sweep writes back its function with any due timeout,
latent test or latent reset applied. An eliminated frame (discarded, rogue or
tagless without TAKE_NO_SEQUENCE) is returned in the decision cycle on
``frer_bm_refund_valid`` with ``frer_bm_refund``, which is the record exactly
as admitted, ``admit_mask`` included. Admission
uncharges every copy of ``admit_mask`` and forwards the refund to the record
it admits in the same cycle (Buffer Manager, refund). The eliminated frame
never reaches the queue manager.

A passed frame leaves one cycle later with ``rtag_seq`` and ``seq_assigned``
as section 2 states and ``rtag_insert_mask`` replaced by the carry mask of
section 6. The extra stage is one more frame in flight between the class room
check and the frame FIFOs, within the four the room margin allows.

5.4 Initialisation
------------------

After the core reset the unit writes every RAM entry once, one index a cycle,
with the reset state and settings: ``take_any`` set, generators 0, history
length 2, ALGORITHM vector and all other settings 0. This takes
``NUM_STREAMS`` cycles. ``frer_init_done`` is low until then, and the switch
takes no frame before it is high.

6 R-tag insertion and removal
=============================

The egress R-tag of each copy is decided from the record and the RTAG_STRIP
register, and the egress editor carries out the action. The decision stage
replaces ``rtag_insert_mask`` with the carry mask, the ports whose copy
leaves with an R-tag.

* A frame with an R-tag keeps it on the ports of ``rtag_insert_mask`` and on
  every port not set in RTAG_STRIP, so the carry mask is
  ``rtag_insert_mask | ~RTAG_STRIP``.
* A frame without an R-tag that took a sequence number gets one on the ports
  of ``rtag_insert_mask``. Otherwise the carry mask is 0.

The queue manager turns the carry mask into each copy's ``rtag_action`` as
the following table states. Copies to the CPU port and directed frames are
not edited and take ``RTAG_KEEP``.

============== ===================== ================= ==================
Arrived        ``seq_assigned``      Port in carry     Action
============== ===================== ================= ==================
With R-tag     clear                 yes               ``RTAG_KEEP``
With R-tag     clear                 no                ``RTAG_STRIP``
Without R-tag  set                   yes               ``RTAG_INSERT``
Without R-tag  either                no                ``RTAG_KEEP``
============== ===================== ================= ==================

``RTAG_STRIP`` is thus given only to a frame that carries an R-tag, and a
strip set in RTAG_STRIP for a frame without one leaves it unchanged, so it is
charged at its true edited length (Queue Manager, edited length) and sent
correctly. An R-tag in a frame that leaves with ``RTAG_KEEP`` keeps its
received sequence number.

7 Statistics
============

The decision stage gives at most one ``frer_stat_t`` event a cycle on
``frer_mgmt_stat``, two cycles after the decision, for every frame of a
recovery function and for every sweep visit that applied a reset, a latent
test with an error or a latent reset. The management unit keeps the eight
64-bit counters of IEEE 802.1CB for each function from these events, as the
following table lists.

======================= ================= ===================================================
Event field             Counter           Counted for
======================= ================= ===================================================
``passed``              PassedPackets     every frame that passes a sequence number check
``discarded``           DiscardedPackets  a duplicate within the history, or ``delta`` 0
``out_of_order``        OutOfOrderPackets section 3.3 and 3.4
``rogue``               RoguePackets      a number outside the history window
``tagless``             TaglessPackets    a frame without an R-tag
``lost``                LostPackets       the count given, 0 to 63
``reset``               Resets            a reset timeout
``latent_reset``        LatentErrorResets a latent reset
``latent_error``        (interrupt cause) a latent test that found an error
======================= ================= ===================================================

A reset and a frame of the same cycle are given in one event. Register
commands give no event.

8 Register map
==============

8.1 Registers
-------------

Offsets are byte addresses inside the FRER block at 0x08_0000. Every
register is 32 bits wide. Bits not listed read as 0 and ignore writes. An
unknown offset is answered with the error flag. The registers are listed in
the following table.

======== ===================== ====== ========== ==========================================================
Offset   Name                  Access Reset      Description
======== ===================== ====== ========== ==========================================================
0x000    STATUS                RO     0x00000001 Bit 0 INIT_DONE, bit 1 BUSY (a command is pending)
0x004    RTAG_STRIP            RW     0x00000000 Bit p: strip a received R-tag on egress port p,
                                                 ``p < NUM_PORTS``
0x010    RCVY_INDEX            RW     0x00000000 Recovery function of the commands, bits 7:0
0x014    RCVY_CONFIG           RW     0x00000200 Bit 0 ALGORITHM (0 vector, 1 match), bit 1 INDIVIDUAL,
                                                 bit 2 TAKE_NO_SEQUENCE, bit 3 LATENT_ENABLE,
                                                 bits 14:8 HISTORY_LENGTH
0x018    RCVY_RESET_PERIOD     RW     0x00000000 Reset timeout in core cycles, 0 stops it
0x01C    LATENT_DIFFERENCE     RW     0x00000000 Latent error threshold
0x020    LATENT_PERIOD         RW     0x00000000 Latent test period in units of 1,024 cycles, 0 off
0x024    LATENT_PATHS          RW     0x00000000 Member paths, bits 7:0
0x028    LATENT_RESET_PERIOD   RW     0x00000000 Latent reset period in units of 1,024 cycles, 0 off
0x02C    RCVY_COMMAND          WO     --         1 write the settings, 2 read the settings and state,
                                                 3 reset the function's state
0x030    RCVY_STATE            RO     0x00000000 Bits 15:0 ``recov_seq``, bit 16 ``take_any``,
                                                 bit 17 ``armed``, as last read
0x034    RCVY_HISTORY_LOW      RO     0x00000000 ``history`` bits 31:0, as last read
0x038    RCVY_HISTORY_HIGH     RO     0x00000000 ``history`` bits 63:32, as last read
0x03C    LATENT_ACCUMULATOR    RO     0x00000000 ``A``, as last read
0x040    SEQGEN_INDEX          RW     0x00000000 Generator of the commands, ``STREAM_W`` bits
0x044    SEQGEN_VALUE          RW     0x00000000 Next number, bits 15:0
0x048    SEQGEN_COMMAND        WO     --         1 set the generator to SEQGEN_VALUE, 2 read it into
                                                 SEQGEN_VALUE
======== ===================== ====== ========== ==========================================================

A HISTORY_LENGTH below 2 is stored as 2 and one above 64 as 64. Settings
written with command 1 take effect for frames whose slot comes after the
command's slot.

8.2 Commands
------------

A write to RCVY_COMMAND or SEQGEN_COMMAND is answered when the command has
been carried out. Command 1 writes RCVY_CONFIG and the five period and
latent registers into the settings of function RCVY_INDEX. The other
commands take a slot (section 5.2) and go through the decision stage like a
frame, so they see and are seen by the frames around them through the same
forwarding. Command 2 loads the settings registers and the state registers
from the function. Command 3 puts the function in its reset state with the
timers and ``A`` cleared, and counts nothing. A SEQGEN command 1 sets the
generator and command 2 reads it. Other command values are answered with the
error flag and do nothing.

8.3 Access timing
-----------------

Register reads and writes of the staging registers are answered in the cycle
after the request is taken. A command waits for its slot and is answered at
most ``2 x NUM_CHANNELS + 6`` cycles after it is taken.

9 Verification
==============

9.1 Assertions
--------------

``arn_frer_checker`` is bound into ``arn_frer``. It checks that every
admitted frame matches the lookahead read two cycles before it (head cell,
function, generator and received number), that no record arrives during the
initialisation sweep, that a refund comes only with a frame, and that a frame
is counted in at most one outcome. It asserts that no more than
``2 x NUM_CHANNELS + 1`` lookaheads take the slot in consecutive cycles and
that a pending command waits no longer for its slot (section 5.2).

A shadow of the numbers each vector function has passed since its last reset
sets a flag when a number passes twice while it lies within the history of
the newest number passed, and the concurrent assertion ``a_history_rule``
fails on that flag one cycle after the decision.

9.2 Unit testbench
------------------

``make unit-frer`` runs ``tb_frer``, which holds its own model of sequence
generation and recovery written from this document. It drives the lookahead
and admits each frame two cycles later, or refuses all its copies, and checks
every decision, refund, output record and statistics event. It covers the
protocol model cases FRER-A to FRER-F, two member paths with skew, loss and
refusal at histories 8, 16 and 64, the match algorithm, frames of one
function in consecutive cycles, wraparound racing a reset timeout of 24
cycles, latent-error detection with one path failed, tagless frames,
individual recovery, generator bursts and the registers. Odd seeds start the
cycle counter 3,000 cycles below its wrap.

The record source never offers more than ``2 x NUM_CHANNELS + 1`` records in
consecutive cycles, as forwarding cannot. The case ``full load`` drives that
worst case, runs of 35 lookaheads and one free slot, for three sweep rounds,
with two copies of every number on eight functions, register commands about
every 600 cycles and four idle functions armed with a reset timeout of 60
cycles. Every timeout of an idle function must be applied by the sweep
within ``(256 + 16) x 36`` cycles of its deadline, and every command answered
within ``2 x NUM_CHANNELS + 8`` cycles of its request. ``make unit-frer``
measured the latest timeout 6,886 cycles after its deadline and the slowest
command at 40 cycles.

9.3 Proofs
----------

Two SymbiYosys proofs in ``dv/unit/frer/formal`` show that a vector function
passes each sequence number at most once while the number stays within the
history of the newest number passed, and that the history holds exactly the
numbers passed within that window. The following table lists them.

================================ ============================= ============== ==============
Make target                      Design under proof            Engine, depth  Cover depth
================================ ============================= ============== ==============
``formal-frer.frer_pipeline.*``  ``arn_frer`` as built         k-induction, 4 24
``formal-frer.frer_history.*``   ``arn_frer_decide`` alone     k-induction, 6 12
================================ ============================= ============== ==============

The pipeline proof takes ``arn_frer`` whole: the slot choice, the state RAM
read two cycles ahead, the merge stage, the decision with its history write in
one stage, the forwarding of the last write to the merge and decision stages,
the register block and the initialisation sweep. It is built with two
recovery functions and two sequence generators (``ARN_NUM_RECOVERY`` and
``ARN_NUM_STREAMS`` set to 2). The sequence number keeps its 16 bits, and
numbers are free, so the wrap is reached in a few frames. After the
initialisation sweep the harness sets both functions through the registers
to the vector algorithm with a history of 8, a free INDIVIDUAL bit and a free
reset period from 0 to 15 cycles. From then on a record of either function
can arrive in every cycle with any received number, with or without an
R-tag, and is admitted or refused two cycles later. The cycle counter starts
at any value and counts up, so the reset timeout and the wrap of the counter
are reached. The watched function and number are free and held.

The induction is closed by invariants that the harness asserts as well: the
stored state of the watched function matches the set of numbers passed, the
last write is in the RAM, the merge and decision stages see the RAM word of
their function as it is after every earlier write, each admitted record meets
its own lookahead, and the settings stay as written. The task ``cover``
reaches a duplicate eliminated through the decision-stage forwarding, an
older missing number passed, a new number across the wrap, a reset timeout
met by a frame of the function, and frames of both functions in consecutive
cycles. The same property is written as a concurrent assertion in
``arn_frer_checker`` (section 9.1) and runs in every simulation.

The decision proof runs ``arn_frer_decide`` on its own state register with
frames, timeouts and sweep visits free in every cycle and any history length
from 2 to 64. Its ``cover`` task reaches a duplicate eliminated, an older
number passed that was missing, and a timeout with a frame.
