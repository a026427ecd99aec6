=====================================
Arnhem-TSN Protocol Models
=====================================

1 Models and runs
=================

Two protocols of the switch are model-checked in Murphi before their RTL is
written. The first model holds the MAC merge sublayer messages of IEEE Std
802.3br-2016 (clause 99) on one link. The second holds the FRER recovery
read-modify-write of the completion pipeline (Arnhem-TSN Architecture,
section 5), cycle by cycle, with the vector and match recovery algorithms of
IEEE Std 802.1CB-2017 (7.4.3.4 and 7.4.3.5). Each model is small enough that
every reachable state is explored.

``make model`` runs ``model/run_models.sh``. For every run the script copies
the model into ``build/model/``, sets the run's constants, generates the
verifier with rumur (Debian package ``rumur``), compiles it with
``cc -O2 -mcx16`` and runs it with a limit of 300 s. A run
passes when the verifier finds no error and hits every cover point. A run of
a flawed design or of a deliberately weakened receiver must stop on the named
assertion or property, so a flawed model that passes fails the target. A
missing tool, a generation or build error, a time-out or a log without a
result also fails the target. ``make model`` is not part of CI.

The runs and their results are listed in the following table, as measured by
``make model``. Passing runs search on two threads. Failing runs search on one
thread, so that they give the same counterexample every time, and only their
failure is given. Times vary with the load on the machine.

.. list-table::
   :header-rows: 1
   :widths: 28 34 14 12 6

   * - Run
     - Settings (changes from the model file)
     - Expected
     - States
     - Time
   * - ``mac_merge``
     - none
     - pass
     - 2,294,822
     - 33 s
   * - ``mac_merge_min_fragment``
     - frames of 12 and 4 units, minimum fragment 2, no port reset
     - pass
     - 683,354
     - 8 s
   * - ``mac_merge_three_faults``
     - 3 faults, no port reset
     - pass
     - 350,574
     - 5 s
   * - ``mac_merge_verify_limit3``
     - verify limit 3, 3 mPackets in flight, no port reset
     - pass
     - 856,448
     - 14 s
   * - ``mac_merge_count_only_four_lost``
     - per-mPacket CRC, 4 faults, no port reset
     - fails, spliced frame delivered
     - 
     - 1 s
   * - ``mac_merge_count_only_reset``
     - per-mPacket CRC, 1 fault
     - fails, spliced frame delivered
     - 
     - 1 s
   * - ``mac_merge_idle_timeout``
     - receive idle timeout
     - fails, discard without a fault
     - 
     - under 1 s
   * - ``mac_merge_open_reassembly``
     - receiver must close every reassembly
     - fails, liveness
     - 
     - 52 s
   * - ``frer_fixed_vector``
     - none (corrected pipeline, vector)
     - pass
     - 698,567
     - 25 s
   * - ``frer_fixed_match``
     - match algorithm
     - pass
     - 1,478,690
     - 50 s
   * - ``frer_fixed_history4``
     - history 4
     - pass
     - 1,107,743
     - 44 s
   * - ``frer_fixed_two_ticks``
     - 2 reset timeouts
     - pass
     - 1,118,070
     - 48 s
   * - ``frer_fixed_skew3``
     - path skew 3
     - pass
     - 1,230,695
     - 61 s
   * - ``frer_arch_spec_loss``
     - architecture pipeline, speculative forward, loss check only, no timeout
     - fails, sequence number lost
     - 
     - under 1 s
   * - ``frer_arch_spec_history``
     - as above, history check only
     - fails, history write lost an update
     - 
     - under 1 s
   * - ``frer_arch_committed_duplicate``
     - architecture pipeline, committed forward, duplicate check only, no timeout
     - fails, passed twice
     - 
     - under 1 s
   * - ``frer_arch_committed_history``
     - as above, history check only
     - fails, history write lost an update
     - 
     - under 1 s
   * - ``frer_fix_provisional_admission``
     - corrected pipeline without the refund forward
     - fails, copy refused for a provisional charge
     - 
     - under 1 s
   * - ``frer_fix_provisional_recovery``
     - as above, admission check off
     - pass
     - 698,567
     - 38 s

One larger run of the corrected pipeline was made once outside ``make model``,
because it takes about four minutes. The FRER model with ``SEQ_SPACE`` 16,
``HISTORY`` 4, ``NUM_FRAMES`` 12 and ``FIRST_SEQ`` 15, compiled and run as
above, passed with 3,374,351 states in 240 s.

2 MAC merge sublayer model
==========================

2.1 Scope
---------

The model holds one direction of a link. The transmitter is the local MAC
merge sublayer with its verify process, one express frame, two preemptable
frames, the hold and release signals of the scheduler and a port reset. The
receiver is the link partner with its respond process, its express MAC and
its reassembly. The reverse direction carries only respond mPackets. Each
mPacket is sent whole once its last unit is on the line, and the link keeps
the order of mPackets. A fault loses or corrupts the mPacket at the head of
either direction.

A frame is a number of units, and a fragment can be cut only where the sent
fragment and the remainder each have at least the minimum number of units.
The transmitter sends one unit per step and must cut at the first allowed
point while an express frame waits or hold is asserted. It resumes with the
next SMD-C when neither holds. An express frame goes at any frame or fragment
boundary, ahead of a start or resume of the preemptable frame.

The receiver handles every mPacket in every state, as given in the following
table. A discard on a link without a fault or port reset is an error in the
model, so an unexpected message cannot be absorbed silently.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - mPacket
     - Receiver state
     - Action
   * - verify, good mCRC
     - any
     - respond pending (a second verify before the respond is sent merges)
   * - verify, bad mCRC
     - any
     - discarded, no respond
   * - SMD-E frame, good CRC
     - any
     - delivered by the express MAC, reassembly unchanged
   * - SMD-E frame, bad CRC
     - any
     - discarded
   * - SMD-S
     - reassembly open
     - open frame discarded as errored, then handled as below
   * - SMD-S, good check
     - no reassembly open
     - reassembly opened with its frame count and fragment count 0, or
       delivered if it ends with the CRC
   * - SMD-S, bad check
     - no reassembly open
     - discarded
   * - SMD-C
     - no reassembly open
     - discarded
   * - SMD-C, frame count or fragment count not the expected one, or bad check
     - reassembly open
     - open frame and fragment discarded, reassembly closed
   * - SMD-C, counts expected, good check
     - reassembly open
     - appended, fragment count advanced modulo 4, delivered if it ends with
       the CRC
   * - respond, good mCRC
     - verify waiting
     - verification succeeded
   * - respond
     - verify sending, succeeded or failed, or initial or disabled after a
       port reset
     - ignored
   * - respond
     - initial or disabled, no verify ever sent
     - error

2.2 Sizes
---------

The model uses the sizes in the following table. The runs of section 1 vary
some of them.

=============================== ========= ==================================
Parameter                       Value     Reason
=============================== ========= ==================================
Preemptable frames              2         two frame counts, order checkable
Express frames                  1         preempts, also between fragments
Frame lengths (units)           6 and 2   6 units give 6 fragments, so the
                                          fragment count wraps
Minimum fragment (units)        1         2 in ``mac_merge_min_fragment``
Frame and fragment count        modulo 4  as in the standard
Verify limit                    2         reaches FAILED within the bound
Faults (lost or corrupted)      2         3 and 4 in other runs
Port resets of the transmitter  1
mPackets in flight per way      2
=============================== ========= ==================================

2.3 Interpretations
-------------------

The following choices were made where the standard or the architecture leaves
room.

* Verification runs only for the direction modelled. The partner's own verify
  process is symmetric and not modelled.
* The verify timer may expire at any time in the waiting state, so a respond
  can arrive after the next verify was sent, or after FAILED. The verify
  limit is 2 rather than the default 3, and ``mac_merge_verify_limit3`` uses
  3 with three mPackets in flight and no port reset.
* While preemption is not active (verification neither succeeded nor
  disabled), a preemptable frame is sent whole with SMD-E, and it keeps that
  framing if verification succeeds while it is on the line.
* Hold stops the start and resume of preemptable frames in every verify state,
  and it cuts only a frame that was started with SMD-S.
* The receiver does not check that frame counts of successive SMD-S values
  increase. It checks only that an SMD-C carries the frame count of the open
  frame.
* SMD and fragment count codes never turn into another valid code, because
  their Hamming distance is 4. A corrupted code loses the mPacket, which is
  modelled as a loss.
* A port reset of the transmitter abandons the frame in progress, cuts its
  fragment on the line short (the partner sees a bad CRC), returns
  verification to its initial state and restarts the frame count at 0. Queued
  frames stay queued.
* CRC values are abstract. With the running CRC (the default), an mCRC or CRC
  check fails when its mPacket is corrupted or when the fragments received so
  far are not one unbroken start of one frame. The per-mPacket check used in
  two runs is weaker, so it shows what the SMD and counts catch alone.

2.4 Properties
--------------

The model checks the properties in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property in the model
     - Meaning
   * - corrupted or spliced frame delivered as good
     - every delivered frame is whole and unbroken
   * - frame delivered twice
     - no frame is delivered more than once
   * - preemptable frames delivered out of order
     - preemptable frames are delivered in queue order, some possibly lost
   * - discard without a fault on the link
     - without faults or resets nothing is discarded
   * - respond mPacket without a verify mPacket
     - no respond arrives that was never asked for
   * - fault-free link delivers every frame
     - without faults or resets, a drained link has delivered every frame and
       closed its reassembly
   * - transmitter drains and verification settles (liveness)
     - from every state, a state can be reached with both queues sent, both
       ways empty and verification succeeded, failed or disabled
   * - no state without a successor (rumur ``stuck`` deadlock check)
     - the model never stops

Cover points confirm that the runs reach preemption at the last allowed
point, an express frame between fragments, the fragment count wrap, a
preemptable frame sent whole, an SMD-C without SMD-S, a fragment count out of
sequence, an open frame ended by SMD-S, a late respond and a failed
verification.

2.5 Results
-----------

The design as modelled passes every property at the sizes of section 2.2. The
four failing runs show where a weaker receiver breaks or a stronger property
does not hold, and each gives a rule in section 4.

Four lost fragments (``mac_merge_count_only_four_lost``, per-mPacket check):

#. The first preemptable frame is cut after every unit by hold, giving SMD-S
   and SMD-C with fragment counts 0, 1, 2, 3 and 0.
#. The receiver opens the reassembly on the SMD-S fragment.
#. The four continuation fragments with counts 0 to 3 are lost.
#. The last fragment carries fragment count 0, which is the expected count,
   and is appended. The frame is delivered with four units missing.

Port reset (``mac_merge_count_only_reset``, per-mPacket check):

#. With verification disabled, the first preemptable frame starts with SMD-S
   and frame count 0 and is cut by hold after one unit.
#. The transmitter is reset while the frame is suspended. The frame is
   abandoned and the frame count restarts at 0.
#. The second frame starts with SMD-S and frame count 0, is cut and resumes
   with SMD-C, frame count 0 and fragment count 0.
#. The receiver opens the reassembly on the first frame's SMD-S fragment.
   The second frame's SMD-S fragment is lost.
#. Its SMD-C fragment matches the open frame's frame count and the expected
   fragment count, so the tail of the second frame is delivered on the head
   of the first.

Receive idle timeout (``mac_merge_idle_timeout``):

#. With verification disabled, a preemptable frame starts and an express
   frame is queued.
#. The preemptable frame is cut after one unit and its SMD-S fragment is
   received.
#. The line is idle, the timeout closes the reassembly and the frame is
   discarded although no fault occurred.

Open reassembly (``mac_merge_open_reassembly``): the final fragment of the
last preemptable frame is lost. No later SMD-S arrives, so the reassembly
stays open indefinitely. The standard closes it only with the next SMD-S, and the
switch must live with it (rule MM-8).

2.6 Not modelled
----------------

The model leaves out the data direction of the partner, link failure and the
management restart of verification, byte timing and the actual minimum
fragment sizes (addFragSize), interpacket gaps, the advance of hold ahead of
a gate change, more than one express frame, timestamps, counters, and the
XGMII lane alignment. CRC values are abstract as stated in section 2.3.

3 FRER recovery pipeline model
==============================

3.1 Pipelines
-------------

The model holds one recovery function entry and its stream, whose frames
arrive as copies over two member paths. A frame record enters the completion
pipeline at most once a cycle. Frames of other streams use other entries,
which are independent, so for this entry they act as idle cycles. Every frame
has two destination copies. A copy is refused at admission when its queue is
full, or for any other reason (descriptors or the shared pool), chosen freely.
Queues send frames at any time. The reset timeout can fire in any cycle.

The pipeline of the architecture (section 5) has three stages for this entry,
given in the following table.

=========== ================================================================
Stage       Action
=========== ================================================================
Read        reads the entry (RAM plus forwards) and decides new or duplicate
Admission   admits or refuses each copy of a passed frame, result registered
Write       writes the entry if at least one copy was admitted
=========== ================================================================

The architecture says only that each pipeline forwards the newest state to a
following access of the same entry. While the earlier frame is in admission
its outcome is not known to the read stage in the same cycle, so two readings
are modelled. The speculative reading forwards the state the earlier frame
will write if it is admitted. The committed reading forwards only states
whose write is certain (the write stage, and a timeout). Both readings fail
(section 3.5).

The corrected pipeline has two stages, given in the following table.

=========== ================================================================
Stage       Action
=========== ================================================================
Admission   admits or refuses each copy and charges it provisionally, and
            issues the RAM read of the entry
Decision    applies a timeout, decides, writes the entry if a timeout fired
            or the frame passed with a copy admitted, and confirms or
            refunds the provisional charges, all in one cycle
=========== ================================================================

The decision stage takes the RAM data read in the previous cycle, unless it
wrote the same entry in the previous cycle, in which case a one-entry bypass
supplies that write. The refund of an eliminated frame reaches the admission
check of the next frame in the same cycle (the refund forward). Without the
refund forward the corrected pipeline still keeps the recovery properties but
refuses copies it need not refuse (section 3.5).

3.2 Sizes and scaling
---------------------

The model uses the sizes in the following table.

=============================== ========= ==================================
Parameter                       Value     Other runs
=============================== ========= ==================================
Sequence number                 3 bits    4 bits by hand
History length                  3         4
Frames from the talker          10        12 with 4 bits
First sequence number           7         15 with 4 bits
Path skew (frames)              2         3
Reset timeouts per run          1         2
Destination copies per frame    2
Frames per destination queue    1
=============================== ========= ==================================

The talker starts at sequence number 7, so the first frame pair meets the
wrap from 7 to 0. The hazards depend only on how many operations on one
entry are in flight between its read and its write, which is two in the
architecture's pipeline and none in the corrected one, and not on the
sequence number width or history length. The recovery algorithm uses
differences modulo the sequence space with a window smaller than half of it,
which behaves alike for 3 and 16 bits. Three bits with history 3 already
contain the wrap, the window edge (rogue frames) and duplicates across the
wrap. The runs with history 4, a 4-bit sequence number, two timeouts and a
skew of 3 give the same results.

3.3 Interpretations
-------------------

The following choices were made where the standard or the architecture leaves
room.

* The reset timeout is applied at the decision point of the entry. In the
  architecture's pipeline that is the read stage, and its write travels to
  the write stage like a frame's and is forwarded like one. In the corrected
  pipeline it is applied in the decision stage before the frame of the same
  cycle. Its write is unconditional.
* A frame that passes does not stop the timeout from firing later in the
  model, which only adds behaviours.
* After a reset the entry takes any sequence number (TakeAny) and the history
  is clear. A rogue frame (outside the window) is discarded and changes
  nothing.
* Copies on one path arrive in order. A copy can be lost on its path, and one
  path leads the other by at most the skew.
* Policing drops and frames without R-tags never reach the recovery function
  and are not modelled.
* The expected results come from a sequential reference: the same recovery
  algorithm applied to one copy of the entry, one operation at a time, in the
  order the pipeline commits them and with the admission outcomes the
  pipeline saw.

3.4 Properties
--------------

The model checks the properties in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property in the model
     - Meaning
   * - sequence number passed twice within the history
     - between two timeouts, no sequence number is delivered twice (vector
       algorithm)
   * - frame passed that sequential recovery discards
     - every delivered copy would also pass the sequential reference
   * - sequence number lost
     - no copy is eliminated that the sequential reference passes, so a
       sequence number whose first copy was refused still gets through
   * - history write lost an update
     - after every cycle the entry equals the sequential reference, so no
       write replaces a newer state with an older or invented one
   * - copy refused for a duplicate's provisional charge
     - a copy is refused for space only when the queue is full of frames
       that passed
   * - queue charge matches queued frames
     - charges equal the frames queued plus the provisional charges in flight

Cover points confirm that the passing runs reach two copies of one frame in
consecutive cycles, a duplicate eliminated, a delivered frame after the wrap,
a timeout with a frame in the decision stage, a provisional charge refunded
and a copy refused for space.

3.5 Results
-----------

The architecture's pipeline fails in both readings, with copies of one
sequence number in consecutive cycles. The earlier copy's admission outcome
is not known when the later copy is decided, and forwarding cannot supply a
state that does not exist yet. Each trace below starts from reset, with the
talker's first frame carrying sequence number 7.

Speculative forward, sequence number lost (``frer_arch_spec_loss``):

#. Cycle 1. Copy A of 7 is read. The entry takes any number, so A passes.
#. Cycle 2. Copy B of 7 is read and gets A's pending state, in which 7 is
   taken, so B is eliminated. A is refused at admission on both destinations.
#. Cycle 3. A's write is skipped because no copy was admitted.
#. Sequence number 7 is delivered by neither copy.

Committed forward, delivered twice (``frer_arch_committed_duplicate``):

#. Cycle 1. Copy A of 7 is read and passes.
#. Cycle 2. Copy B of 7 is read. A is in admission and its write is not
   certain, so B sees the old entry and passes. A is admitted to one
   destination.
#. Cycle 3. A writes the entry. B is admitted to the other destination.
#. Cycle 4. B is delivered. Sequence number 7 went out twice.

Committed forward, lost update (``frer_arch_committed_history``): frames 7 and
0 arrive on one path in consecutive cycles. Both pass, 0 on the old entry.
Both are admitted, and 0's write replaces 7's, so the history forgets 7 and
the other copy of 7 would pass again.

Speculative forward, invented history (``frer_arch_spec_history``): frames 7
and 0 arrive on one path in consecutive cycles. 0 reads 7's pending state and
passes, 7 is refused on both destinations, and 0 is admitted. 0's write
records 7 as received although no copy of 7 was delivered, so the copy of 7
on the other path would be eliminated.

The corrected pipeline with its one-entry bypass passes every recovery
property with both algorithms. A copy of the model with the bypass removed,
run once outside ``make model``, fails on the history property, which shows
that the bypass is needed and that the property can fail.

Provisional charge without refund forward
(``frer_fix_provisional_admission``):

#. Cycle 1. Copy A of 7 is admitted to queue 1.
#. Cycle 2. A passes and is confirmed. Copy B of 7 is admitted to the empty
   queue 0 and charged provisionally.
#. Cycle 3. B is eliminated and its charge refunded, but frame 0 is in
   admission in the same cycle and sees queue 0 full, so its copy to queue 0
   is refused although that queue holds no frame.

With the refund forward this run passes. The cost is one multiplexer after
the recovery decision, as rule FR-6 describes.

3.6 Not modelled
----------------

The model leaves out sequence generation, which follows admission as a
separate read-modify-write of another table. Latent-error detection,
individual recovery, counters, R-tag insertion and removal, the frame FIFO
behind completion and the timer arithmetic on the cycle counter are also
left out. The model assumes the bypass compares the recovery function index,
because frames of other streams are represented as idle cycles.

4 Rules for the RTL
===================

The models give the rules in the following table. The interface specification
repeats them, and each counterexample becomes a test (section 5).

.. list-table::
   :header-rows: 1
   :widths: 10 70 20

   * - Rule
     - Statement
     - Shown by
   * - MM-1
     - A respond mPacket with a good mCRC ends verification with success
       only in the waiting state. In every other state it is ignored.
       Verification leaves FAILED only by a port reset or restart.
     - ``mac_merge``
   * - MM-2
     - Until verification succeeds or is disabled, preemptable frames are
       sent whole with SMD-E. A frame keeps the framing it started with.
     - ``mac_merge``
   * - MM-3
     - While an express frame waits or hold is asserted, the transmitter cuts
       the preemptable frame at the first point where the sent fragment and
       the remainder both meet the minimum, and never elsewhere. It resumes
       with SMD-C only when neither holds.
     - ``mac_merge``, ``mac_merge_min_fragment``
   * - MM-4
     - The receiver discards an SMD-C when no frame is open. It discards the
       open frame and the fragment when the SMD-C frame count differs from
       the open frame's, when the fragment count is not the expected one
       (0 after SMD-S, then plus one modulo 4), or when the mCRC or CRC is
       bad.
     - ``mac_merge``
   * - MM-5
     - An SMD-S while a frame is open ends the open frame as errored and
       opens the new one. An express frame between fragments leaves the
       reassembly unchanged.
     - ``mac_merge``
   * - MM-6
     - Each mCRC and the final CRC are checked against a CRC running over the
       whole reassembled frame, never over one fragment alone. The fragment
       count misses four consecutive lost fragments, and the frame count
       restarts at 0 after a port reset.
     - ``mac_merge_count_only_four_lost``, ``mac_merge_count_only_reset``
   * - MM-7
     - The receiver never closes an open reassembly on a timeout, because hold
       can suspend a preemptable frame for as long as its gate is closed.
     - ``mac_merge_idle_timeout``
   * - MM-8
     - A reassembly whose final fragment was lost stays open until the next
       SMD-S or a port reset. Its cells stay charged to the preemptable
       channel's in-flight allowance, and the express channel is unaffected.
     - ``mac_merge_open_reassembly``
   * - FR-1
     - Queue admission runs before the recovery decision. The recovery
       decision, the history write and the reset timeout of an entry happen
       in one single-cycle stage.
     - ``frer_arch_*``, ``frer_fixed_*``
   * - FR-2
     - The RAM read for the decision stage is issued in the cycle before it.
       The stage takes its own write of the previous cycle through a
       one-entry bypass when the recovery function index matches. If the read
       is issued earlier, every write between the read and the decision must
       be forwarded.
     - ``frer_fixed_*``
   * - FR-3
     - A reset timeout is applied in the decision stage before the frame of
       the same cycle, and its write happens whether or not a frame is
       present or admitted.
     - ``frer_fixed_two_ticks``
   * - FR-4
     - The history is written only when the frame passes and at least one
       copy was admitted. A passed frame with no admitted copy leaves the
       entry unchanged, so its other copy can still pass.
     - ``frer_fixed_*``
   * - FR-5
     - Admission charges every admitted copy provisionally (cells and
       descriptors). The decision stage confirms the charges of a passed
       frame and refunds all charges of an eliminated frame, duplicate or
       rogue.
     - ``frer_fixed_*``
   * - FR-6
     - Admission of a frame sees the refund of the frame eliminated in the
       same cycle. Admission computes its result both with and without that
       refund and selects with the decision stage's elimination signal. This
       applies to every count admission reads (queue reservation, shared pool
       and dynamic threshold, descriptors).
     - ``frer_fix_provisional_admission``

5 Test cases
============

Each counterexample gives the RTL test in the following table. The expected
results follow from the rules of section 4.

.. list-table::
   :header-rows: 1
   :widths: 15 55 30

   * - Test
     - Case
     - Expected
   * - FRER-A
     - Copies A and B of sequence 7 in consecutive cycles through two ports,
       every destination of A refused at admission
     - B delivered once
   * - FRER-B
     - Copies A and B of sequence 7 in consecutive cycles, A admitted
     - 7 delivered once, B eliminated
   * - FRER-C
     - Sequence 7 then 0 in consecutive cycles on one path, both admitted,
       then the second copy of 7
     - second copy of 7 eliminated
   * - FRER-D
     - Sequence 7 then 0 in consecutive cycles on one path, 7 refused at
       admission on every destination, 0 admitted, then the copy of 7 on the
       other path
     - copy of 7 on the other path delivered
   * - FRER-E
     - Duplicate copy admitted to an empty queue with room for one frame,
       next frame to the same queue in the following cycle
     - next frame admitted
   * - FRER-F
     - Reset timeout in the same cycle as a frame of the stream, with
       sequence numbers around the wrap
     - frame taken as the first after reset, history holds only it
   * - MM-A
     - Preemptable frame cut into at least six fragments, continuation
       fragments with counts 0 to 3 dropped on the link
     - frame discarded as errored
   * - MM-B
     - Port reset while a preemptable frame is suspended, verification
       disabled, the next frame's SMD-S fragment dropped
     - spliced frame discarded as errored
   * - MM-C
     - Hold asserted after the first fragment and kept for a long gate-closed
       interval
     - frame delivered whole after release
   * - MM-D
     - Final fragment of a preemptable frame dropped, express traffic
       continues, then a new preemptable frame
     - open frame ended as errored at the new SMD-S, its cells released,
       express frames unaffected
