=====================================
Arnhem-TSN Top-Level Test Plan
=====================================

1 Testbench
===========

The top-level testbench ``arn_tb_top`` instantiates ``arn_switch`` with a
450 MHz core clock and one 156.25 MHz XGMII clock per port. Each port clock is
offset by 1 to 10 ppm and has a random phase, both drawn from the run seed.
A test can delay a port clock to a chosen phase against another port's by
stretching one low half period. Every reset is asserted at the start of a run. The design is built with
``--x-initial unique --x-assign unique`` and run with
``+verilator+rand+reset+2`` on a fixed ``+verilator+seed``, so every run
starts from a random but repeatable initial state. The checker modules of
the design are bound in every build, so their assertions are on in every
test.

A test is selected with ``+TEST=<name>``. Each test sets a core-cycle
watchdog, which ends the run with ``$fatal`` when it expires. The run writes
its pcap files and the scoreboard summary to the folder given by
``+OUTDIR``.

1.1 Bus-functional models
-------------------------

The models attached to the switch are listed in the following table.

=============================== ===========================================================
Model                           Behaviour
=============================== ===========================================================
XGMII driver, per port          Start in lane 0 or 4, preamble and SFD, FCS from a
                                bit-serial CRC-32, gap of 12 bytes on average with the
                                deficit idle count. Injects a bad FCS, a runt, an
                                oversize frame or an error character inside a frame.
                                Sends preemptable frames as an SMD-S fragment and SMD-C
                                continuations cut at given bytes, each ending with the
                                mCRC of the frame so far, and verify and respond
                                mPackets. Plants lost fragments, a bad mCRC, a skipped
                                fragment count, an SMD-C without a start, long idle
                                between fragments and express frames between them.
XGMII monitor, per port         Decodes transmit mPackets, checks preamble, SMD, start
                                lane, FCS, a gap of at least 9 bytes and an idle deficit
                                of at most 3. Reassembles preemptable frames and checks
                                the frame count of every SMD-S and SMD-C, the fragment
                                count, every mCRC, the cut rule (cuts at multiples of 8
                                bytes, every fragment and the remainder at least the
                                minimum fragment) and that no SMD-S arrives while a
                                frame is suspended unless a reset came between. Checks
                                verify and respond mPackets and answers a verify with a
                                respond from the port's driver when the test asks for
                                it. Counts the SMD-C mPackets since the last port
                                reset for ``MM_FRAG_TX``. Writes one pcap file per port,
                                with reassembled frames, the FCS included and
                                nanosecond timestamps. A
                                second monitor on the receive side decodes the driver
                                in the same way and only notes the planted errors.
AXI4-Lite master                Random delays, address and data in either order, one
                                access at a time, checks every response.
CPU stream master               Drives ``s_axis_cpu`` with random ``tvalid`` gaps, the
                                ``tuser`` fields on the first beat and random ``tuser`` on
                                the others.
CPU stream slave                Takes ``m_axis_cpu`` with random ``tready``, checks
                                ``tkeep`` and that ``tuser`` is held for the whole frame.
Gate pin monitor, gated port    Places every frame and fragment at the pins in PTP time.
                                The first byte is the start character, in lane ``i``
                                0.8 ns x ``i`` after the rising XGMII edge that launches
                                its word. The PTP time of a core edge comes from a time
                                base capture and its cycle count (Time Base section 2),
                                so pin times are exact to 1 ps of the simulation. Every
                                span must start in an open period of its class and end
                                before the close, less GUARD_BAND when it ends the
                                frame. The first byte of a class whose frame was queued
                                at an opening that it has alone, with the line free,
                                must follow the opening within ``MIN_LATENCY +
                                LATENCY_SPREAD - OPEN_LEAD`` plus 8 ns (Egress Scheduler
                                section 11.4). The worst opening and closing errors and
                                the opening latencies are printed by every gate test
                                that runs a list at the pins.
=============================== ===========================================================

The XGMII driver, transmit monitor and receive monitor of a port are stepped
in that order by one process of the testbench top on the falling edge of the
port clock. A class that waited on the clock through a virtual interface
would be woken at every time step of every clock to test for its edge.

1.2 Reference model and scoreboard
----------------------------------

The reference model is written from the interface specification, sections 2
and 3. It classifies each frame, checks VLAN membership, looks up and learns
the FDB with aging and station moves, floods, applies the trap rules and the
directed CPU sends, and edits every copy for its egress port. It is called
at the last byte of every stimulus frame and returns the expected copies.

The scoreboard keeps one queue per egress port and class. A frame leaving a
port must match a copy waiting in one of that port's class queues, so
classes may interleave. Within a class, a copy may overtake another only if
their frames completed within 100 ns of each other, because the completion
order of frames that end on different ports at nearly the same time is not
visible at the pins. The twelve-port flood tests allow 600 ns, because a
frame completes when its last word leaves its 16-word receive FIFO, and a full
FIFO takes about 460 ns to drain at a thirteenth of the core path while the
write path of twelve ports runs behind. A copy that admission or a reset may lose is marked as
such, and only such a copy may be missing. Every other copy must have left
when the test drains, and any frame that matches no copy is an error.
Frames to the CPU are also checked for their ingress port, trap reason and,
in the tests that enable it, an ingress timestamp that keeps one offset (within
20 ns) to the start of the frame at the receive pins.

At the end of every test, after the drain, the testbench reads the buffer
manager and queue manager registers and checks that the buffer is idle: the
bank free counts add up to ``NUM_CELLS - NUM_CHANNELS``, the shared pool and
descriptor pool hold their values for the reservations in force, and every
use counter, in-flight count, frame FIFO level and queue count is zero.
Tests that state so also read the statistics counters of every port and
compare them with the counts of the model.

A port reset may lose receive frames that are still inside the MAC, so
every copy of a frame that ended on the wire up to 1 us before the reset (the
16-word receive FIFO holds 410 ns of line time) may be missing. On transmit,
every copy waiting for the port at the reset, and every copy that completes
before the joint FIFO reset has ended (the release plus 1.2 us), may be
missing, because the transmit FIFO discards what it holds and what it is
given during its joint reset. The first copy of a class that starts at the
pins after the release was read after the joint reset, so every copy of that
class that completed more than 100 ns after it is required again.

A lookup that would read an FDB entry changed less than 2 us before the
frame started, or an entry between one and two aging periods old, is a race
that the specification leaves open. The scoreboard reports it as an error,
because a test must not depend on it.

1.3 Independent decode
----------------------

``dv/scripts/check_pcap.py`` decodes every egress pcap file with tshark, with
FCS checking on, and compares the count, length, VLAN ID and FCS status of
each frame with the summary that the scoreboard writes from the model's
copies. A frame cut by a reset is expected with a bad FCS, and one shorter
than 18 bytes, for which tshark reports no FCS status, counts as bad. It
fails when tshark is missing, a file is missing or a line cannot be parsed.

1.4 Stimulus
------------

Directed frames are built with scapy by ``dv/scripts/gen_frames.py`` into
``dv/tests/cases``, one file per test and one frame per line with its
ingress port, start time, gap, start lane and error options. Traffic tests
build their frames in the testbench with ``$urandom`` on the run seed.

2 Tests
=======

The tests are listed in ``dv/tb/tests.txt`` with the build and seed of each
run. The builds are listed in the following table.

========= =========== ============== ============
Build     Ports       Buffer         Streams
========= =========== ============== ============
default   8           1 MiB          1,024
small     4           256 KiB        256
large     12          4 MiB          4,096
========= =========== ============== ============

Each test, what it checks and its cover points are given in the following
table. Every test also checks every frame with the scoreboard and the pcap
decode.

=================== ============================================================ ===============================================
Test                Checks                                                       Cover points
=================== ============================================================ ===============================================
smoke               One port pair through the MACs, buffer, scheduler and        Frames of 64, 1,518 and 9,216 bytes. Flood of
                    editor. The first frame floods, the rest are unicast after   an unknown address. Unicast to a learned one.
                    learning.
traps               Reserved multicast and PTP frames are redirected to the      Reserved addresses 0x0, 0x1, 0x2, 0xE, 0xF and
                    CPU at the reset settings, 01-80-C2-00-00-10 is not. The     0x10. PTP untagged and tagged. Trap reasons 1
                    same frames are then copied with part of the mask enabled,   and 2 in ``tuser``. Redirect, copy and off for
                    and forwarded as usual with both rules off.                  each rule.
rx_errors           Bad FCS, runt, oversize and error-character frames are       Each error kind. Error character in the first
                    dropped and their sources are not learned.                   and last byte. Frame of exactly 9,216 bytes
                                                                                 passes.
vlan_edit           Membership drop, PVID, priority tag, tag add, strip and      Each of the four edits. Padding of a stripped
                    rewrite with PCP remapping, padding to 60 bytes, DEI kept.   64-byte frame. VLAN with no members. CPU copy
                                                                                 unedited.
learning            Learning, station move, group addresses, a static entry,     Unicast after learning. Move to another port.
                    learning turned off on a port, aging of a quiet station and  Group source not learned. Static entry kept.
                    refresh of a talking one, with an aging period of one unit   Entry aged out. Entry refreshed.
                    (65,536 cycles). The quiet station is looked up again after
                    four half periods.
cpu_stream          Directed sends to every port and class leave unedited,       ``tready`` low 65% of cycles. ``tvalid`` gaps.
                    forwarded CPU frames flood or go to learned stations,        Directed to every port. Trap copies under
                    trapped frames reach the CPU under backpressure. Egress      backpressure. ``irq`` with the timestamp FIFO
                    timestamps are read from the timestamp FIFO and matched by   not empty and empty.
                    tag, once each, from the right port, at one offset to the
                    frame start at the pins.
line_rate           Every port at line rate with any-to-any unicast after        Frames of 64 to 9,216 bytes. Every port pair.
                    learning, no loss, egress at least 99% of the offered line   Minimum gap with the deficit idle count.
                    rate. Prints the throughput figure.
line_rate_shuffle   Every port sends back to back in segments of 10,000 to       Two senders to one egress port at once on
                    20,000 wire bytes, each segment to the next destination of   every port. Peak backlog per port printed.
                    a random derangement, with frame sizes drawn per port and a
                    random offset of up to 8,000 bytes on each port's first
                    segment. Every egress port is offered at most line rate over
                    the run, and no copy may be lost. Each port sends 12
                    segments.
buffer_exhaust      Reservations of 2 cells and 1 descriptor, then broadcast of  At least one refused copy. Multicast copies
                    maximum frames from every port until admission refuses       freed while others are still queued.
                    copies, then a drain. Every admitted copy arrives intact
                    and in order, the QUEUE_DROP counters add up to the copies
                    that never left, and the buffer is idle afterwards.
drop_storm          Bad-FCS and error-character frames on every port at line     Release of minimum and long dropped frames.
                    rate, with a clean stream from port 0 to port 1 that must    Clean stream with no loss.
                    lose nothing.
flood_load          Port 0 floods 64-byte frames at line rate while the other    Flood copies refused while unicast is not.
                    ports run class 7 unicast at line rate. Unicast loses
                    nothing.
reset_port          A port reset in mid-traffic, twice on different ports.       Frame cut on the wire. Frame cut on receive.
                    No phantom, replayed or truncated-but-good frame. Trapped    Register read and CPU frame in the first cycle
                    PTP frames keep their timestamp offset after the reset.      after the reset.
reset_core          A core reset in mid-traffic. Queued frames are lost, frames  Register read and CPU frame in the first cycle
                    on the wire end with an error character, and traffic after   after the reset, both waiting for the sweep.
                    relearning is exact.
residence_idle      Residence of a 64-byte class 7 frame on an idle egress       Four trials, one in each quarter of the
                    port, from its last ingress byte to its first egress byte.   egress clock period.
residence_busy      The same with egress busy with a 9,216-byte class 0 frame,   Eight trials, express frame arriving at a
                    port 0 preempting classes 0 to 6 with verification           random point of the first 6 us of the long
                    disabled. Every long frame must be preempted and arrive      frame and in its own eighth of the egress
                    whole. ``MM_FRAG_TX`` and ``MM_HOLD`` as for mm_mixed.       clock period.
mm_verify           Verification succeeds when the partner answers (one verify   SUCCEEDED, DISABLED and FAILED. Verify with a
                    mPacket, then SMD-S frames), is disabled (no verify          bad mCRC not answered.
                    mPacket, SMD-S frames at once) and fails after one verify
                    mPacket and 1 ms without a respond (frames sent whole with
                    SMD-E). A verify from the partner is answered by exactly one
                    respond. ``MM_FRAG_TX`` and ``MM_HOLD`` as for mm_mixed.
mm_rx_errors        Preemptable frames received in one to seven fragments, then  MM-A, MM-B, MM-C, MM-D. Bad mCRC. SMD-C
                    the receive errors, each followed by a good fragmented frame without a start. Skipped fragment count.
                    that must arrive. Each errored frame is discarded, and the   Express frames between fragments.
                    four merge counters of the port are compared with the
                    counts the specification gives, before and after the port
                    reset of MM-B.
mm_mixed            Every port sends long preemptable frames, cut at random on   More cuts at the pins than rounds.
                    ingress, and one to four express frames per round through a
                    rotating permutation, all ports preempting. Every frame
                    arrives intact and in order per class. ``MM_FRAG_TX`` of
                    every port equals the SMD-C mPackets its monitor counted,
                    and ``MM_HOLD`` is 0, because no gate list runs.
mm_frag_size        As mm_mixed for six rounds, with ``ADD_FRAG_SIZE`` of port   Preempted frames for each of the four values.
                    ``p`` set to ``p`` modulo 4. The monitor checks every
                    fragment and remainder against ``64 x (1 + ADD_FRAG_SIZE)
                    - 4`` bytes.
mm_cut_edge         A 64-byte express frame against a 1,000-byte preemptable     A request on the edge that takes bytes 928
                    frame to port 0. Four requests are placed on the edge that   to 935 and one on the edge after it, four
                    takes bytes 928 to 935 and four on the edge after it, each   times each. Cut at 64 of 124 bytes. No cut
                    worked back through the stages of Port MAC section 3.5.4     of 123 bytes.
                    to the ingress sampling edge of the start word. The ingress
                    clock is aligned so that the write into the receive FIFO
                    falls at least 0.8 ns from a core edge and the count moves
                    at least 0.4 ns from an egress edge. The first must
                    cut at 936 and the second send the frame whole. A sweep of
                    the last FCS byte in quarter cycles around the edge must
                    give a cut that the latency window of that section (133.6
                    to 142.4 ns, the tag being stripped at egress) allows.
                    Frames of 124 bytes are cut only at 64 and frames of 123
                    bytes never. ``MM_FRAG_TX`` and ``MM_HOLD`` as for
                    mm_mixed.
mm_reset            A port reset and then a core reset of port 0 while its       Frame cut on the line. Suspended frame
                    preemptable frame is suspended behind express frames. The    abandoned and the next one started with
                    next preemptable frame starts with SMD-S and arrives whole.  SMD-S.
                    ``MM_FRAG_TX`` and ``MM_HOLD`` as for mm_mixed.
port_scaling        Twelve ports. Learning: a new station in every 64-byte       Learn requests lost. Stations learned on a
                    frame from every port at line rate, learns between two       second frame. Frames to the CPU and directed
                    reads of ``LEARN_OVERFLOW`` at least 0.103 a cycle (the      CPU frames under full load.
                    requests completed less those lost and the 33 the learn
                    FIFO and engine can hold), requests lost, none lost again
                    at one frame in 132 byte times a port, none refused by
                    full buckets, and frames to every new station sent to its
                    port alone. A burst frame missing at the pins must be
                    counted in ``RX_OVERFLOW`` or ``RX_OTHER_ERROR`` of its
                    port, with no copy refused at admission, and any such
                    loss fails, because Forwarding section 6.4 keeps the
                    64-byte line rate while the learn FIFO is full.
                    Throughput: 69-byte and 1,518-byte frames on every port
                    paced to the limit of Buffer Manager section 5.1 less the
                    CPU share, no loss, egress at least 99% of the offer, and
                    six frames to the CPU delivered within one word in 32
                    cycles after the first arrives.
port_overload       Twelve ports at line rate with 69-byte and 1,518-byte        Copies refused at admission above the core
                    frames, above the core limit. No frame leaves corrupted,     limit.
                    egress at least 98% of the core limit, and the missing
                    copies equal ``QUEUE_DROP`` plus ``RX_OVERFLOW`` and
                    ``RX_OTHER_ERROR`` of every port.
time_base           Two snapshots are exactly their cycle-count difference of    Seconds and nanosecond wrap together.
                    increments apart, at the reset increment, at 3.5 ns and      Offsets across a second both ways. Refused
                    back. Times written by a set or an offset are reached from   set of one second. Stamps of both start
                    the written value by whole increments. A set of 10^9 ns is   lanes on every port.
                    refused with SLVERR and changes nothing. The ingress stamp
                    of 16 trapped PTP frames lies within the receive latency
                    of Time Base section 6.2 less ``RX_DELAY`` and 1 ns of
                    dropped fraction (-1.58 to +1.64 ns) from the PTP time of
                    its timestamp point (section 6.1). That time is taken
                    from a snapshot and its cycle count, with edge 0 the
                    third core edge that samples ``core_rst_n`` high.
axil_access         SCRATCH read back, a partial strobe answered SLVERR with no  SLVERR and DECERR, ``rdata`` of 0 with both.
                    effect, unknown offsets SLVERR, unmapped blocks and ports    A write and a read outstanding together.
                    above ``NUM_PORTS`` DECERR, read-only registers unchanged.
regs_header         Every register of the C header with an offset and a reset    Each register block in the header.
                    value reads its reset value through AXI4-Lite. A C program
                    built against the header writes the table.
isolation           A flood at line rate (64-byte, then 64 to 9,216 bytes) and a Metered and reserved stream sharing one egress
                    stream at ten times its meter beside credit-based classes 5  queue (DR-2). Scheduled class with its own
                    and 6 and a scheduled class 4 with its own gate window, then window. Closed gates of the credit-based
                    a strict class 7 stream beside the mixed flood with the      classes. Highest strict class (section 11.2)
                    gates open. Every reserved frame within its Egress           with the gate list stopped.
                    Scheduler section 11 bound, zero loss, metered colours
                    against a window model, ``QUEUE_DROP`` equal to the lost
                    copies. No byte at the pins where the list keeps its class
                    closed for longer than ``LATENCY_SPREAD``. Worst latency
                    and slack of each stream printed with its bound. The
                    plusargs ``+isolation_bound_less_ns=N`` (every bound N ns
                    lower) and ``+isolation_closed_more_ns=N`` (every closed
                    time at the pins N ns longer at each end) show that the
                    checks can fail, and are set by no listed run. Each of the
                    three phases lasts 60 us.
isolation_preempt   As isolation with the flood preemptable on the egress port.  Guard hold under a preemptable flood. The
                                                                                 148-byte interference of section 11.1.
shaper_shares       Strict class 7, credit-based class 5 (hiCredit 20,000 bits)  Order of transmissions from the credit and
                    and DWRR classes 2 and 1 (3,000 and 1,000 bytes) queued      deficit rules, ``WIRE_OVERHEAD`` of 40 bytes.
                    behind a closed ``ADMIN_GATE`` and released together, twice: Credit held while the gate is closed. loCredit
                    with loCredit 8,000 bits, never reached, and with 7,000      setting the credit.
                    bits, which sets the credit after every class 5 pick. The
                    class of every frame at the pins in the order of a
                    cycle-by-cycle shaper model, frame starts within
                    ``LATENCY_SPREAD`` of the model's start times, shares over
                    the backlog within what that spread allows, and every
                    credit read within hiCredit, loCredit and the model's
                    credit over the read's time range.
psfp_meters         Meter colours, maximum SDU with and without blocking, gate   Blocked state latched and cleared. Small and
                    states with IPV and GateClosedDueToInvalidRx, a commit under large builds as well.
                    traffic, and the per-stream counters against the model.
psfp_meter_rates    Eight meters with random CIR, EIR, CBS, EBS and frame sizes. Colour-blind and colour-aware, coupling,
                    Green, yellow and red counts against a trTCM model that      DropOnYellow, MarkAllFramesRed, frames of one
                    keeps each bucket as a range, so no colour depends on the    meter from three ports at once.
                    unknown meter time. A case sends 32 frames, or 12 rounds
                    of three frames when three ports send at once.
psfp_gate_lists     Stream gates running their own lists. At every change a long Internal priority values.
                    frame stamped 10 to 20 ns before and a short frame 10 to 20  GateClosedDueToInvalidRx latched, frames
                    ns after, across a list swap in which the running and the    dropped, cleared (DR-1). Running list's
                    new list have different extensions. Receive stamps against   extension at a swap.
                    a time snapshot within Time Base section 6.3.
stream_fill         ``NUM_STREAMS`` keys inserted, handles at both ends of the   All three builds (DR-8).
                    range, every stream identified by one frame. The frames are
                    sent from ports 0 and 1 at once, with VLAN 1 narrowed to the
                    two ports, so each floods to the other port alone.
frer                Sequence generation with split and R-tag insertion, recovery One copy of each number leaves.
                    of duplicates from two ports with loss, reordering and rogue
                    numbers, R-tag strip and keep at egress, and the recovery
                    counters.
frer_exhaust        Broadcasts fill the class-0 queues while copy A of each      Copy A refused at admission (DR-4).
                    recovered number arrives, copy B from another port after the
                    drain, in three rounds of four numbers. Every number leaves
                    exactly once.
frer_split_exhaust  A generated stream split to two ports meets an empty shared  Multicast copies in flight at buffer
                    pool. ``QUEUE_DROP`` equals the copies that never left, the  exhaustion.
                    buffer returns to its idle counts, and the accepted copies
                    sent back in reach a recovery function whose counters match
                    the model.
frer_wrap_timeout   Recovery numbers across the wrap from 65,535 to 0, placed    Wraparound racing the reset timeout.
                    300 cycles before or after each reset deadline, with
                    duplicates and rogue numbers. Counters and ``RCVY_STATE``
                    against the model.
psfp_gate_step      Forward and backward PTP steps while gates run lists.        Restart bound of Stream Filtering and
                    Verdicts past the restart bound match the model, frames      Policing section 2.6.
                    before the earliest restart are dropped.
psfp_ipv_class      Internal priority values through rotated ``PORT_CLASS``      Non-identity class tables.
                    tables of the ingress ports.
gate_timing         A list with random intervals for many cycles, across a swap  Reads aimed at the decision cycle.
                    and a forward and a backward step. Every transition read
                    through the gate-state register with the time base fraction
                    against its scheduled time, worst error printed.
gate_base_past      As gate_timing with a base time in the past.                 Next cycle start found without a divide.
gate_guard_swap     A swap that closes a window early while frames wait in their DR-7, DR-11.
                    guard band. The pin monitor checks no byte before an opening
                    or after a close.
gate_hold           Preemption verified, Set-And-Hold-MAC and Set-And-Release-   Frames cut at the hold (DR-3).
                    MAC in the list. No preemptable byte crosses a closed gate.
gate_dwrr           DWRR classes with quanta of 1,500, 3,000 and 6,000 bytes,    Selection rate.
                    each sent 100 frames of 1,000 bytes from its own port at
                    once. The byte shares of the first 150 frames at the pins
                    within two frames of the quanta.
gate_short_window   A 300 ns and a 3 us window of class 3 with 300 to 1,518-byte Interval shorter than a frame.
                    frames. No frame starts in the short window.
gate_max_sdu        A 2 us window. Frames over MAX_SDU dropped and counted per   Maximum SDU longer than the window.
                    class, a 3,000-byte head with reset MAX_SDU waits until the
                    gates are disabled.
gate_extension      A configuration change 1.2 us into a 2.5 us cycle time       Extension and one-entry list at the pins.
                    extension, a new list of one entry.
gate_step_pins      A backward time step of 30,145 ns mid-schedule. No frame     Backward step at the pins.
                    starts before the predicted restart, frames resume in the
                    first cycle after it.
gate_shaper         Strict priority, CBS and DWRR with the gates open, shares    Credit read back within loCredit and at
                    against a shaper model with WIRE_OVERHEAD, loCredit and      hiCredit.
                    hiCredit.
gate_short_entries  Two lists in which windows of classes 7 and 2 are followed   Entries of 1 to 5 core cycles, a list that
                    by entries of 1 to 5 core cycles, and a swap between them.   ends with two of them.
                    Each transition read through the gate-state register in its
                    decision cycle and in the cycle after it, against the
                    schedule. Frames judged at the pins with a guard band of 40
                    bytes.
gate_config_change  Out-of-range and busy-time writes refused with no effect, a  Egress Scheduler sections 5.3 and 5.4.
                    pending list replaced before any list runs, a change
                    replaced before its last accepted moment and a replacement
                    refused in the cycle that ends at the change, late changes
                    with a base time just ahead and in the past, a commit
                    refused while resynchronising. ConfigChangeTime,
                    ConfigPending, ConfigChangeError and every Oper object read
                    back against the model after each change.
preempt_gate_burst  Preemptable class 2 open 5 us and express class 7 open 7 us  Preempted frame whose remainder no longer fits
                    of an 8-us cycle, with a guard band of 16 bytes. In every    (DR-3). Express windows kept.
                    other cycle four class 2 frames wait at the opening, the
                    last of them ending 400 to 900 ns before the close, and a
                    burst of three to five express frames reaches the pins 1,000
                    to 1,900 ns before it. An mPacket monitor of its own checks
                    every fragment and express frame against the gate windows of
                    the model, and every frame arrives once. Traffic fills 25
                    cycles, so every burst offset is used at least twice.
preempt_flood_gates Back-to-back 64-byte and mixed-size preemptable frames       Guard hold under a preemptable flood.
                    through a gate open 2.5 us of 4 us, with express frames
                    between them. Every frame once and intact, none across a
                    close. The three floods start 14 cycles (56 us) apart.
preempt_frag_size   addFragSize 1, 2 and 3 with HOLD_ADVANCE grown by 102.4 ns a Cut rule of Port MAC section 3.5.4 at the pins.
                    step (Egress Scheduler section 7.1). Set-And-Hold-MAC and    Frames that cannot be cut once started.
                    Set-And-Release-MAC in a list that keeps the preemptable
                    class open. Every cut checked against the rule, every
                    fragment on the line once the list hold has reached the MAC
                    ends at its first permitted cut, and no preemptable byte
                    reaches the pins between Set-And-Hold-MAC and the release.
pool_last_cells     Every allowance and cell reservation at 0 and                Writes with no free cell. Jumbo refused one
                    ``THRESHOLD_SHIFT`` at +7, so frames held by a closed        cell short of its size. Buffer at its last cell
                    ``ADMIN_GATE`` take the buffer down to 287, 3, 1 and 0 free  and at none.
                    cells, the last two through a reservation. At each, a
                    9,216-byte frame and the next frame arrive back to back on
                    one port for an open port. Each frame arrives intact or is
                    counted in a drop counter of its ingress port or in
                    ``QUEUE_DROP``, the jumbo never leaves, and the free cells,
                    pool counters and in-flight counts return to their values
                    before the event. The held frames then leave intact, the
                    buffer reads its reset counts and later traffic is
                    delivered.
reservation_lower   A queue's reservation lowered from 100 to 20 to 0 cells and  Reservation below the cells and descriptors in
                    from 10 to 2 to 0 descriptors while its frames wait behind a use. Charges kept where they were made.
                    closed gate, with frames before and after each write. After
                    every frame and write, the queue's four use counters,
                    ``SHARED_POOL``, ``SHARED_USED``, ``DESC_POOL``,
                    ``DESC_SHARED_USED`` and the free cells against an admission
                    model of Buffer Manager sections 3.2, 3.4 and 7, and every
                    count at zero after the drain.
admission_refusals  Frames one at a time to one held queue in four phases: a     Refusal by cell reservation, descriptor
                    cell reservation of 200 with a shared pool of 0, a           reservation, dynamic threshold and empty pool.
                    descriptor reservation of 3 with a descriptor pool of 0,     A short frame admitted after refusals.
                    ``THRESHOLD_SHIFT`` at -8, and a shared pool of 300 cells at
                    +7. Refusals, ``QUEUE_DROP``, the queue and pool counters
                    and the delivered frames against the admission model, which
                    names the test that refuses each copy.
frer_outcomes       One recovery function of history 8: passed, discarded, lost, Every counter of the function. Latent error
                    out-of-order and rogue numbers, tagless frames with          raised and not raised. Tagless frame passed and
                    ``TAKE_NO_SEQUENCE`` clear and set, the latent accumulator   eliminated.
                    read back after two paths and after one, the latent test
                    below and above ``LATENT_DIFFERENCE`` through
                    ``IRQ_STATUS``, latent resets, and a reset timeout applied
                    by the sweep. Counters against the model, ``LATENT_RESETS``
                    within the count that the periods allow.
meter_colour_modes  Three meters with zero rates, colour-blind, colour-aware,    Colour-aware mode with untagged frames. Each
                    and colour-aware with DropOnYellow, each given untagged,     colour in each mode. Drop-eligible frames green
                    tagged and drop-eligible frames in turn until both buckets   only when colour-blind.
                    are empty. Colours, stream counters and the DEI of yellow
                    copies against the meter model.
gate_close_load     Twelve ports (large build) loaded back to back. Egress port  Class closed with frames waiting under full
                    0 runs classes 5 and 2, each offered the full line, in       load on twelve ports.
                    windows of 3 us of a 7-us cycle, with ``LATENCY_SPREAD``
                    lowered for frames of up to 1,518 bytes. The pin monitor
                    checks that no byte of either class is at the pins in a
                    closed period or its guard band and the opening latency of
                    section 1.1, class 5 sends in every window while its
                    frames wait,
                    and the missing copies equal ``QUEUE_DROP``, ``RX_OVERFLOW``
                    and ``RX_OTHER_ERROR``.
size_pairs          After learning, seven rounds of a rotation for each of the   Every size class through every port pair
                    seven frame size classes of section 5.2, every port sending  (``cg_size_pair``).
                    one frame a round, so every ordered port pair carries one
                    frame of every class. Counters and every frame against the
                    model.
frer_latent         A recovery function with TAKE_NO_SEQUENCE and latent-error   Tagless frames. Latent error.
                    detection for two paths, fed on one path. No latent error
                    with no frame and after tagless frames, FRER_LATENT_ERROR
                    in IRQ_STATUS once ten tagged frames have passed. The eight
                    recovery counters against the model.
mm_frag_count       One 9,216-byte preemptable frame to port 0 with twelve       SMD-C fragment counts 0 to 3 of one frame.
                    64-byte express frames placed 500 ns apart in its egress
                    time. At least four continuations of the one frame,
                    ``MM_FRAG_TX`` against the monitor, every frame intact.
fdb_learn_race      Forty 64-byte broadcasts from new stations in VLAN 1, one    Learn in the cycle a management command ends.
                    every 250 ns over the eight ports, first while software      Learn beside aging visits to buckets without
                    issues FDB lookups of an unrelated key back to back, then    dynamic entries.
                    with ``AGE_PERIOD`` 1 and no register traffic. Every station
                    is looked up within 6 us of the last frame and must be on
                    its port, unless ``LEARN_OVERFLOW`` and ``LEARN_FULL`` count
                    the miss, and ``LEARN_OVERFLOW`` must stay 0. A unicast to
                    each station then goes to its port alone, against the model.
table_windows       With ``AGE_PERIOD`` 1, 160 FDB inserts and lookups, each     Status read in the cycle after a command write.
                    written after a random wait of up to 31 cycles, then 40      Lookup hit in the stash. Every command register
                    commands each of the VLAN, stream identification, stream     given a value outside its range.
                    filter, stream gate, gate list pool and meter windows. Every
                    status read that follows a command write at once shows BUSY
                    or DONE alone, and at DONE the result registers hold the
                    command's result from an independent hash and table model.
                    Ten keys that share both stream identification buckets,
                    found from the kernel of the CRC-32 hash, fill both buckets
                    and stash entries 0 and 1, and lookups return those
                    locations in ``SID_INDEX``. Command values outside each
                    documented range, with high bits set, are answered with
                    SLVERR and change neither the status, the window registers
                    nor the table, also for the FRER commands.
tx_threshold        TX_THRESHOLD of 14, 15, 16, 17 and 31 on the eight egress    Threshold at and above the FIFO depth on both
                    ports. Single frames of 1,000 and 2,000 bytes, longer than   channels. Express and preemptable frames of 64
                    the transmit FIFO, on the express channel with PMAC_MASK     to 9,216 bytes under load.
                    clear, on the preemptable channel with PMAC_MASK set, and on
                    both with preemption active. Then 24 permutation rounds of
                    mixed sizes, a third of the frames in class 7. Each frame
                    must leave within 4,000 core cycles, otherwise the
                    scheduler's STATUS is reported. No underruns, counters
                    against the model.
reset_core_config   MAX_FRAME of 1,518 on one port drops a 2,000-byte frame as   Register read in the first cycle after the
                    oversize. TX_THRESHOLD of 14 on another port delays the      reset, waiting for the sweep. Both settings
                    start of a 2,000-byte frame against the reset value of 4 by  changed before the reset.
                    more than one XGMII cycle, in four trials over the egress
                    clock period. After a core reset of 40 cycles without
                    traffic the registers read their reset values, frames of
                    2,000, 4,004 and 9,216 bytes are flooded, and the start
                    moves back to within half that step of the reset value.
reset_core_sweep    Every port sends frames of 64 to 700 bytes back to back to   Frames arriving during the sweep on every port.
                    its partner port, and the core reset is held for 30 cycles   First access after the reset. Lookups racing
                    in the middle of them. No frame starts from 1.5 us before to the relearning.
                    1 us after the planned end of the sweep (8,209 cycles after
                    the release). Frames overlapping the reset or the sweep must
                    be dropped, later frames forwarded intact, flooded until
                    learned. RX_PORT_DROPS counts the frames that start after
                    the reset is asserted (a start within 100 ns of it may go
                    either way). Counters after the sweep against the model.
residence_burst     Twelve ports (large build). One egress port preempts classes Eight trials, classes 4 to 7 twice, each in
                    0 to 3 with verification answered by the partner. While a    its own eighth of the egress clock period and
                    9,216-byte class 0 frame from another port is on its line,   at a random point of the first 5.5 us of the
                    every port but one completes a 64-byte broadcast of class 0  long frame. Eleven broadcasts of twelve copies
                    to 3 in the 40 ns before the last port completes a 64-byte   each just ahead of the express frame.
                    express frame of class 4 to 7 to the egress port. The
                    residence of each express frame against the limit of
                    section 4, every broadcast copy, the long frame reassembled
                    and the express frames against the model, and the counters.
                    ``MM_FRAG_TX`` and ``MM_HOLD`` as for mm_mixed.
flood_preempt       Twelve ports (large build), every PMAC_MASK random,          Overload of the reader with both channels of
                    ``ADD_FRAG_SIZE`` 1 and preemption verified with the partner the busy ports in use. Copies refused at
                    on every port. After one learning frame per port, every      admission. Fragments under overload.
                    port receives 18 frames of 64 to 1,504 bytes back to back,
                    VLAN 1 with a random PCP, 40 % broadcast and the rest
                    unicast to another port. No frame at any pin is cut or
                    errored, ``TX_UNDERRUNS`` stays 0, every frame delivered is
                    one the model expects, ``RX_FRAMES`` of each port rose by
                    its frames less those lost whole at ingress
                    (``RX_OVERFLOW``, ``RX_OTHER_ERROR``, ``RX_QUEUE_FULL``),
                    ``QUEUE_DROP`` of each port lies between its copies missing
                    from partly delivered frames and all its copies missing,
                    and the missing copies equal the refusals plus the copies
                    of some choice of undelivered frames as many as each port
                    lost at ingress.
flood_preempt_off   As flood_preempt with ``MM_CONTROL`` left at 0, so           Overload with PMAC_MASK set and preemption
                    preemptable classes leave whole with SMD-E.                  off.
flood_limit_max     Twelve ports (large build). ``FRAME_PORT_LIMIT`` is written  Write above the largest limit. Frames waiting
                    15 and must read back 10 (Buffer Manager section 8). Then    to start on all twelve ports.
                    the flood of flood_preempt_off with PMAC_MASK 0 on every
                    port, so no copy takes a preemptable channel. The checks of
                    flood_preempt.
flood_short         As flood_preempt with frames of 97 to 160 bytes, whose words Frame starts at their highest rate with
                    drain fastest after a start at four words (Buffer Manager    preemption on every port.
                    section 5.1).
flood_short_default As flood_short on eight ports (default build), with          Limit above the port count.
                    ``FRAME_PORT_LIMIT`` written 15, which must read back 10.
flood_limit_low     As flood_preempt with ``FRAME_PORT_LIMIT`` written 1, which  Smallest limit. Frame starts shared by every
                    must read back 1, so frames start on one idle port at a      port.
                    time. The checks of flood_preempt, and every port has sent
                    at least four flood copies when the drain ends.
flood_threshold_low Default build with 26 frames a port and ``TX_THRESHOLD`` 0   Thresholds below the reset value of 4 under
                    to 3, large build with 18 frames a port and 2 to 3. Every    overload, 0 acting as 1. Preemption on every
                    port writes its ``TX_THRESHOLD`` with ``TX_ENABLE`` clear    port.
                    (``CONTROL`` 0x1, the value, ``CONTROL`` 0x3) and must read
                    it back. One port takes the lowest value, and on the default
                    build another port takes 1. Then the set-up and flood of
                    flood_preempt with its checks. No underrun may occur at any
                    legal threshold (Port MAC sections 3.2 and 4, Buffer Manager
                    section 5.1), so ``a_no_underrun`` must not fire and
                    ``TX_UNDERRUNS`` must stay 0.
residence_loaded    Default and large builds. One egress port E preempts classes Last byte of each express frame in its own
                    0 to 3 with verification answered by the partner, and        eighth of the core clock period, class 7 in
                    carries a 9,216-byte class 0 frame from port X in each of    trial ``t`` and class 5 in trial ``t + 4``,
                    eight trials. The other ports receive a chain of line-rate   each in the first 5.7 us of the long frame.
                    streams of untagged unicast frames of 1,500 to 9,000 bytes,  A frame queued for every port but E, and as
                    of class 0 to 3 by the default priority of their ingress     many reading as ``FRAME_PORT_LIMIT`` allows.
                    port, from E through the remaining ports to X, so every port
                    but E transmits. The first frame of each stream is its
                    longest, so no egress waits for a frame still arriving. In
                    each trial X completes a 64-byte class 7 frame to E and
                    later a class 5 frame, while the long frame is on the line.
                    Each residence must be within the limit of section 4, and
                    the loaded lines must carry between them at least 95% of
                    the lines that ``FRAME_PORT_LIMIT`` lets the reader serve
                    besides E. Every long frame is preempted. Stream frames may
                    be lost at ingress or admission, and the copies missing
                    must equal the losses that the statistics count.
                    ``MM_FRAG_TX`` and ``MM_HOLD`` as for mm_mixed.
residence_starts    As residence_loaded on the large build, with streams of      Frame starts on every port channel but E's
                    frames of 64 to 200 bytes, so that the other ports start a   while the express frames start.
                    frame every 67 to 176 ns.
gate_start_burst    Every port preempts classes 0 to 3 with verification         Eight express channels starting together while
                    answered by the partner, and class 5 opens on all eight      every preemptable channel drains (Egress
                    ports at once for the last 1,606 ns of a 5,001-ns cycle. The Scheduler, section 6.2.2). Ten openings stepped
                    window just fits one 1,518-byte frame by the fit test, with  by 0.45 core and 0.41 XGMII cycles.
                    the first cut of a preemptable frame in the bytes owed, a
                    GUARD_BAND of 16 bytes and the reset MIN_LATENCY,
                    LATENCY_SPREAD and OPEN_LEAD. In each of ten trials a class
                    5 frame waits on every port and a 1,518-byte preemptable
                    frame starts at every port's pins shortly before the
                    opening. Every express frame starts in its own window, no
                    later than MIN_LATENCY + LATENCY_SPREAD - OPEN_LEAD + 8 ns
                    (250 ns) after the opening, or 118.4 ns later when it
                    follows a preemptable fragment directly (the first cut of
                    section 6.1), every span keeps its gate and
                    the guard band, a preemptable fragment is on the line at
                    every opening, every preemptable frame is cut once and no
                    frame is lost. The worst start is printed.
gate_start_limit    Twelve ports (large build). Every port preempts classes 0 to Twelve express channels starting at the frame
                    3 with verification answered by the partner, and             start limit while preemptable frames drain on
                    LATENCY_SPREAD is lowered to 4,044 ns, the value for frames  every line (Egress Scheduler, sections 6.2.2
                    of up to 1,518 bytes (Egress Scheduler section 6.2.3). Every and 6.2.3). Two openings.
                    port runs the same list from the same base time. Classes 0
                    to 3 are open throughout, and class 5 only in entry 1 of W
                    ns between entries of 12,000 and 8,000 ns. W is the sum of
                    MIN_LATENCY, 3 ns, LATENCY_SPREAD, 1,352 ns for the first
                    cut of a preemptable frame and one 1,518-byte frame with
                    their overhead, and 2 to 9 ns, so the window just fits one
                    express frame by the fit test. In each of two cycles port p
                    sends to port p + 1 a class 5 frame that completes 2 to 4 us
                    into the cycle and five 1,518-byte frames of classes 0 to 3
                    from 3.5 us before the opening. Every express frame starts
                    in its own window, no later than MIN_LATENCY plus
                    LATENCY_SPREAD plus 3 ns (4,103 ns, sections 5.7 and 6.2)
                    after the opening, or 118.4 ns later when it follows a
                    preemptable fragment directly (the first cut of section
                    6.1). Every span keeps its gate and the close, and every
                    frame is delivered once and intact. The first and last
                    express start, the lines busy at the opening and the ends
                    past the close are printed for each opening.
start_limit_hold    Twelve ports (large build) and eight ports (default build).  An opening on an idle port while
                    Every port but X preempts classes 0 to 3 with verification   FRAME_PORT_LIMIT or more ports hold a suspended
                    answered by the partner. The default build writes            preemptable frame at the pins.
                    FRAME_PORT_LIMIT 6 and LATENCY_SPREAD 16,294 ns, the reset
                    value plus one frame start term for 9,216-byte frames
                    (Egress Scheduler section 6.2.3), and the large build keeps
                    its reset values. Every list has base time B and a cycle of
                    36,000 ns. On X class 5 is closed for 12,000 ns and then
                    open for 24,000 ns. On the other ports every class is open,
                    with Set-And-Release-MAC for 12,000 ns and Set-And-Hold-MAC
                    for 24,000 ns. From B - 6 us each held port, the eleven
                    others or the six after X, receives six back-to-back
                    9,212-byte frames of classes 0 to 3 from the port before it,
                    and X receives one 1,514-byte class 5 frame that completes 3
                    to 6 us after B. The class 5 frame must start no later than
                    MIN_LATENCY plus LATENCY_SPREAD plus 3 ns after its opening
                    (16,406 ns at twelve ports and 16,353 ns at eight, sections
                    5.7 and 6.2) and end before its close. Every held frame is
                    delivered once and intact, TX_UNDERRUNS stays 0 on every
                    port, and at least FRAME_PORT_LIMIT held ports keep a frame
                    suspended from the hold to the release.
start_limit_tx_off  Twelve ports (large build) in the reset configuration.       Frame starts on two idle ports while ten ports
                    CONTROL is written 0x1 on every port but A and B, and each   hold queued frames behind a clear TX_ENABLE.
                    of those ten ports then receives one 9,212-byte frame from
                    another of them. 12 us later A and B send each other ten
                    1,000-byte frames each, one every 4 us. Every such frame
                    must reach its pins within MIN_LATENCY plus LATENCY_SPREAD
                    (16,403 ns, Egress Scheduler section 6.2) of its selection,
                    which is taken two core cycles before the edge at which its
                    dequeue request rises (section 6.2.1, recorded by
                    arn_tb_request_tap). A frame not at its pins 4 us after that
                    bound for the last one counts as missing. No frame may leave
                    a port with TX_ENABLE clear (Port MAC section 4). CONTROL is
                    then written 0x3, and each queued frame must leave whole,
                    with TX_UNDERRUNS 0 on every port.
=================== ============================================================ ===============================================

Each of the limits tests (pool_last_cells to gate_close_load) reads one
plusarg that skews one of its comparisons, to show that the check can fail.
None is set by a listed run. They are ``+limits_drop_skew=N`` (pool_last_cells,
frames counted per event), ``+limits_cell_skew=N`` (reservation_lower, the
shared cells of the model), ``+limits_refusal_skew=N`` (admission_refusals,
refusals of the model), ``+limits_history=N`` (frer_outcomes, the history
length of the model), ``+limits_burst_skew=N`` (meter_colour_modes, the
committed burst of the model) and ``+limits_closed_more_ns=N``
(gate_close_load, the guard band of the pin monitor).

The flood tests read ``+overload_pmac_zero``, which keeps every PMAC_MASK at
0, so every copy takes the express channel. No listed run sets it. A run with
it checks the accounting of missing copies on a flood that uses one channel
of each port.

The tests of the frame FIFOs under floods run on the large build. They are
listed in the following table.

========================= ============================================================ ===============================================
Test                      Checks                                                       Cover points
========================= ============================================================ ===============================================
reserved_flood            Twelve ports, PMAC_MASK 0x02 on ports 1 to 11. Port 0 sends  Express FIFO at its room threshold with
                          200 64-byte class 0 broadcasts back to back, which are       reserved copies arriving every few cycles.
                          express copies at ports 1 to 11, while ports 1 to 11 each
                          send 200 64-byte class 7 unicast back to back to another of
                          them, one stream per egress port. Every class 7 copy is
                          delivered and ``QUEUE_DROP`` of class 7 stays at 0 on every
                          port. The broadcast copies missing equal the class 0
                          refusals plus the copies of frames lost at the ingress of
                          port 0. Copies from one port to one queue leave in the order
                          in which they were sent, and the transmit counters match the
                          model.
mask_write_load           The traffic of reserved_flood with PMAC_MASK 0, except that  Writes of both masks with the bulk FIFO at its
                          ports 0 and 1 both send broadcasts, in classes 0 and 2 in    room threshold and reserved copies arriving in
                          turn, and ports 2 to 11 send the class 7 streams. The        the cycles after each write.
                          broadcasts are bulk copies at every port. While they run,
                          every 200 to 500 ns, PMAC_MASK of a random port of 1 to 11
                          is written with 0 or a value with bits 0 and 2 set, or
                          PRIORITY_MASK with bit 7 set and bits 0 and 2 clear, so each
                          write moves a class without traffic. ``FIFO_LEVEL`` read
                          before each write shows the bulk FIFO within four entries of
                          full in at least half of the reads, over at least 30 writes.
                          Then the checks of reserved_flood.
residence_reserved_burst  Twelve ports, PMAC_MASK 0x01 on every port, preemption       Eight trials, each in its own eighth of the
                          verified on one egress port. While a 9,212-byte class 0      egress clock period and at a random point in
                          frame is on that line, every port but one completes a        the first 5.5 us of the long frame. A reserved
                          64-byte class 1 broadcast in the 40 ns before the last port  copy behind about 120 express copies.
                          completes a 64-byte class 7 unicast to the egress port. The
                          worst residence of the unicast over eight trials is within
                          the limit of section 4, with the other checks of
                          residence_burst.
residence_express_burst   As residence_reserved_burst with the unicast in class 4,     An express copy behind express broadcasts.
                          an express copy at the egress port, against the same limit.
residence_express_others  Twelve ports (large build) and eight ports (default build).  Eight trials, classes 4 and 5 in turn, each in
                          VLAN 77 has every port but the egress port as a tagged       its own eighth of the egress clock period and
                          member, PMAC_MASK is 0x01 on every port and PRIORITY_MASK    of the first 5.5 us of the long frame. An
                          0xC0, and preemption is verified on the egress port. While   express copy behind 100 express copies to other
                          a 9,212-byte class 0 frame from another port is on that      ports (36 at eight ports).
                          line, every port but the egress port and one other
                          completes a 64-byte broadcast of class 1 to 3 in VLAN 77 in
                          the 40 ns before that port completes a 64-byte unicast of
                          class 4 or 5 in VLAN 1 to the egress port. No broadcast
                          copy goes to the egress port. The worst residence of each
                          class over eight trials is within the limit of section 4.
                          ``FIFO_PEAK`` shows the burst in the express FIFO and the
                          reserved FIFO empty. The other checks are those of
                          residence_burst.
residence_reserved_others As residence_express_others with broadcasts of class 6 or    A copy of a class in PRIORITY_MASK behind 100
                          7, and with PRIORITY_MASK 0xD0 for a class 4 unicast and     reserved copies to other ports (36 at eight
                          0xE0 for class 5, so that the unicast's class is set as      ports).
                          Arnhem-TSN Queue Manager, section 2.3 asks. ``FIFO_PEAK``
                          shows the burst in the reserved FIFO and the express FIFO
                          empty. Same limit.
========================= ============================================================ ===============================================

The tests of a burst of reserved copies of a class that the egress port
preempts run on the large build. They are listed in the following table.

========================== ============================================================ ===============================================
Test                       Checks                                                       Cover points
========================== ============================================================ ===============================================
residence_preempt_reserved Twelve ports, PRIORITY_MASK 0xC0 and every port a tagged     Eight trials, each in its own eighth of the
                           member of VLAN 1. PMAC_MASK 0x4F and preemption verified on  egress clock period and of 1.5 to 3.5 us into
                           the egress port only, so class 6 is reserved and preemptable the long frame. An express copy behind 30
                           there. While a 9,212-byte class 0 frame is on that line,     reserved copies of a class that its port
                           every port but the egress port and one other sends three     preempts, with the reserved FIFO at or past the
                           64-byte class 6 broadcasts back to back from 1.5 to 3.5 us   level of Arnhem-TSN Queue Manager, section 2.3.
                           into the long frame, and the last of each completes in the
                           40 ns before that port completes a 64-byte class 5 unicast
                           to the egress port. In each of eight trials the unicast's
                           residence is within the limit of section 4, ``FIFO_LEVEL``
                           read as the unicast completes shows (2 x NUM_PORTS + 1) / 2
                           frames or more in the reserved FIFO, and each of the 30
                           class 6 copies to the egress port leaves it whole as a
                           preemptable frame or is counted in its ``QUEUE_DROP``. Every
                           missing copy is counted there. The other checks are those of
                           residence_burst.
reserved_burst_room        The stimulus and checks of residence_preempt_reserved        30 class 6 frames with 12 copies each within
                           without the residence limit, and no copy may be refused, so  about 200 ns, each port's burst of 204 bytes.
                           every class 6 copy is delivered and ``QUEUE_DROP`` stays at
                           0 on every port.
========================== ============================================================ ===============================================

The test of express residence while a frame start waits for
``FRAME_PORT_LIMIT`` runs on the large and default builds. It is listed in
the following table.

======================== ============================================================ ===============================================
Test                     Checks                                                       Cover points
======================== ============================================================ ===============================================
residence_start_wait     PMAC_MASK 0x01 and preemption verified with the partner on   Start of the frame to W held at the frame start
                         every port. A chain of line-rate streams of untagged         limit by ten busy ports (large build) while
                         1,518-byte class 0 frames runs from an idle port W through   express frames reach E. Express last bytes from
                         the egress port E and every other port but X, so ten lines   100 ns before the frame to W arrives to about
                         transmit in the large build and six in the default build.    1.8 us after, each in its own eighth of the
                         In each of 16 trials the last port of the chain, whose       core clock period in turn.
                         ingress is free, sends a 1,518-byte class 0 frame to W at a
                         random point of the frame on E's line, and X completes
                         64-byte class 4 frames to E from 100 ns before to 200 ns
                         after the last byte of that frame: two about 1 us apart in
                         trials 0 to 3, and three or four at spacings of 200 ns to
                         1 us in the others. The residence of every express frame
                         must be within the limit of section 4. W's frame must start
                         within that limit plus the frame start wait of Egress
                         Scheduler section 6.2.2 for 1,518-byte frames on the other
                         ports, (48 - 8) x 25.6 ns = 1,024 ns in the large build and
                         none in the default build, which gives 1,405.1 ns and
                         381.1 ns. The loaded lines must carry between them at least
                         95% of ``FRAME_PORT_LIMIT`` less one lines, because W's
                         frame takes one of the ports that read at once. No frame
                         may be lost, every frame is delivered once and intact, and
                         the counters match the model. ``MM_FRAG_TX`` and
                         ``MM_HOLD`` as for mm_mixed.
======================== ============================================================ ===============================================

The test of express residence while more ports have frames than
``FRAME_PORT_LIMIT`` runs on the large and default builds. The limit is the
reset value of 10 in the large build and is written as 6 in the default
build, and the ports P0 to Pn, one more than the limit, carry long frames
(n is 10 in the large build and 6 in the default build). It is listed in the
following table.

======================== ============================================================ ===============================================
Test                     Checks                                                       Cover points
======================== ============================================================ ===============================================
residence_start_order    Every port a tagged member of VLAN 1. ``FRAME_PORT_LIMIT``   Express frames that follow a 1,000-byte express
                         read back, and on P0 to Pn the MAC merge sublayer verified   frame while a preemptable frame is on E's line,
                         with the partner and PMAC_MASK 0x0F. E is P0. At time T      express frames that arrive while E's line
                         each of P0 to Pn starts to receive six back-to-back          carries no preemptable frame and E still has
                         9,212-byte frames of random classes 0 to 3, P0 from Pn+1     long frames to send, and the others, each
                         and Pk from Pk-1. From T + 12 us, with trial starts 5 to     counted and required at least once a run. A
                         8 us apart, Pn sends E a 1,000-byte class 5 frame and 2.5    frame behind another express frame on E's line
                         to 4 us later a 64-byte one, or a single 64-byte class 5     is counted and not judged.
                         frame, in turn from a random first. A single frame goes at
                         the first moment of its spacing that E's line is between
                         preemptable frames, or at 8 us. Every express frame with no
                         other express frame on E's line between its last ingress
                         byte and its first egress byte must be within the limit of
                         section 4. Every long frame must be delivered whole,
                         ``TX_UNDERRUNS`` must be 0 on every port, and the counters
                         must match the model. ``MM_FRAG_TX`` and ``MM_HOLD`` as for
                         mm_mixed.
======================== ============================================================ ===============================================

3 Requirements and review findings
==================================

The design review findings and requirements that are covered at the top
level are listed in the following table with the test that covers each.

=================================== ================================ ==========================================
Finding or requirement              Test                             Note
=================================== ================================ ==========================================
DR-3, preemptable remainder after   gate_hold, preempt_gate_burst,   Hold from the list and guard hold, no
a gate close                        preempt_flood_gates,             preemptable byte across a close. The
                                    preempt_frag_size                express side is covered by mm_cut_edge
                                                                     and residence_busy, and express bursts
                                                                     just before a close by
                                                                     preempt_gate_burst.
MM-A, four lost continuations       mm_rx_errors                     Frame discarded, next frame arrives.
MM-B, port reset while suspended    mm_rx_errors                     Continuations after the reset find no
                                                                     frame open.
MM-C, idle line while suspended     mm_rx_errors                     20 us of idle, frame delivered whole.
MM-D, lost final fragment           mm_rx_errors                     Open frame ended at the next SMD-S,
                                                                     express frames unaffected.
DR-1, stream gate verdict           psfp_gate_lists                  Frames stamped either side of every change.
DR-2, policed frames and            isolation                        Metered and reserved stream in one queue.
reservations
DR-4, copy A refused                frer_exhaust
DR-7, fit test and maximum SDU      gate_guard_swap,
                                    gate_short_window, gate_max_sdu
DR-8, stream table capacity         stream_fill                      All three builds.
DR-11, gate placement at the pins   gate_timing, gate_short_entries  Worst error at the gate-state register,
                                    and the pin monitors             exact opening and closing errors at the
                                                                     pins.
DR-5, release rate                  drop_storm                       Clean stream loses nothing. Free cell
                                                                     counts read back at their idle values.
                                                                     FRER duplicates are not generated.
DR-6, one-sided FIFO reset          reset_port, reset_core           Timestamps checked on trapped frames.
DR-9, completion budget             flood_load                       Unicast must lose nothing.
DR-10, twelve ports                 port_scaling, port_overload      Paced to the per-size limit, and at
                                    (large build)                    line rate with admission losses only.
Line rate, any-to-any unicast       line_rate                        Figure printed by ``make test``.
Residence of an express frame       residence_idle, residence_busy   Limit of 120 core cycles plus 143 byte
                                                                     times, with preemption on the busy port.
Reset of each domain alone          reset_port, reset_core
Core reset under traffic, frames    reset_core_sweep                 Access in the first cycle after the reset.
during the sweep                                                     Lookup lag bound asserted.
Core reset of the port settings     reset_core_config                MAX_FRAME and TX_THRESHOLD, an access in
                                                                     the first cycle after the reset.
Every legal TX_THRESHOLD sends      tx_threshold                     Both channels, single frames and load.
every frame
Buffer exhaustion with multicast    buffer_exhaust,                  Split FRER copies at an empty shared pool.
copies in flight                    frer_split_exhaust
Sequence-number wraparound racing   frer_wrap_timeout                Frames 300 cycles either side of each
the reset timeout                                                    deadline.
A preemption request on the last    mm_cut_edge                      Placed from Port MAC section 3.5.4.
byte at which a fragment may be cut
Backward time step in a schedule    gate_step_pins, psfp_gate_step   Egress gates and stream gates.
Isolation of reserved streams       isolation, isolation_preempt     Egress Scheduler section 11 bounds.
Shares of strict, credit-based and  shaper_shares, gate_shaper       Order of picks from Egress Scheduler
DWRR classes                                                         section 4.
Residence of an express frame       residence_burst (large build)    The limit of section 4 with 132 broadcast
behind a burst of broadcasts                                         copies completing in the 40 ns before it.
Overload with preemptable channels  flood_preempt,                   Buffer Manager section 5.1 and Port MAC
in use, no transmit underrun        flood_preempt_off (large build)  sections 3.1 and 3.2. Copies lost only
                                                                     where the statistics count them.
Every FRAME_PORT_LIMIT value legal, flood_limit_max,                 Buffer Manager sections 5.1 and 8. A write
no transmit underrun                flood_limit_low,                 of 15 reads back 10, and at a limit of 1
                                    flood_short_default              every port sends.
Every legal TX_THRESHOLD under      flood_threshold_low (default     Port MAC sections 3.2 and 4, Buffer
overload, no transmit underrun      and large builds)                Manager section 5.1. Thresholds of 0 to 3,
                                                                     with 0 and 1 on every default run.
Frame starts at the sizes that      flood_short (large build),       Frames of 97 to 160 bytes with preemption
drain fastest, no transmit underrun flood_short_default              on every port.
Room of reserved copies under       reserved_flood, mask_write_load  Queue Manager section 2. No class 7 copy
express and bulk floods and mask    (large build)                    refused, order of every queue kept.
writes
Room of reserved copies of a burst  reserved_burst_room (large       Queue Manager sections 2.2 and 2.3. No
that its meters pass                build)                           class 6 copy refused.
Residence of a reserved or express  residence_reserved_burst,        The limit of section 4 with 121 express
frame behind express broadcasts     residence_express_burst (large   copies completing in the 40 ns before it.
                                    build)
Residence of an express frame       residence_express_others,        The limit of section 4 with ten broadcasts
behind broadcasts to other ports,   residence_reserved_others        to other ports completing in the 40 ns
in and outside PRIORITY_MASK        (default and large builds)       before it.
Residence of an express frame       residence_preempt_reserved       The limit of section 4 with 30 reserved
behind reserved copies of a class   (large build)                    copies to its port of a class that the
that its port preempts                                               port preempts, and the reserved FIFO at
                                                                     the level of Queue Manager section 2.3.
Residence of an express frame       residence_loaded (default and    The limit of section 4 with every other
with every other port               large builds), residence_starts  port transmitting long frames, or starting
transmitting                        (large build)                    frames of 64 to 200 bytes.
Residence of an express frame       residence_start_wait (large and  The limit of section 4 while a frame to an
while a frame start waits for       default builds)                  idle port waits behind ten busy ports, and
FRAME_PORT_LIMIT                                                     that frame's start within the limit plus
                                                                     the wait of Egress Scheduler section
                                                                     6.2.2.
Residence of an express frame       residence_start_order (large     The limit of section 4 for express frames
while ports wait in the start       and default builds)              after a 1,000-byte express frame, between
order                                                                preemptable frames, and others, with one
                                                                     port more than FRAME_PORT_LIMIT loaded.
=================================== ================================ ==========================================

4 Measurements
==============

The residence limit is 120 core cycles plus 143 byte times, which is
381.1 ns at 2.2222 ns a cycle and 0.8 ns a byte. The residence tests print
each trial in nanoseconds, core cycles and byte times, and the worst trial
with its make target (``make top-default.residence_busy``), and fail when the
worst trial exceeds the limit. With port 0 preempting and the arrival phase
swept over the egress clock period, the worst of eight trials behind a
9,216-byte frame was 175.5 ns (79.0 core cycles) in
``make top-default.residence_busy``, and the worst of four trials on an idle
port was 156.9 ns in ``make top-default.residence_idle``. The residence is measured from the cycle
that carries the last FCS byte at the receive pins to the cycle that carries
the start character at the transmit pins.

With every port but the egress port transmitting, the worst residences of
eight trials were 180.5 ns (class 7) and 186.6 ns (class 5) in
``make top-default.residence_loaded``, 197.6 ns (class 7) and 191.4 ns
(class 5) in ``make top-large.residence_loaded``, and 185.0 ns (class 7) and
185.1 ns (class 5) in ``make top-large.residence_starts``, each with seed 1.
In the twelve-port runs the eleven loaded ports carried 10.09 lines between
them with long frames and 11.00 lines with short ones. With long frames, 7
stream frames were lost at a full receive FIFO (``RX_OVERFLOW``).

With one port more than ``FRAME_PORT_LIMIT`` carrying 9,212-byte frames, the
worst residences with seeds 1 to 3 were 223.7 ns after a 1,000-byte express
frame, 231.6 ns between preemptable frames and 242.6 ns for the other express
frames in ``make top-large.residence_start_order``, and 205.6, 210.6 and
204.2 ns in ``make top-default.residence_start_order``. Every kind was judged
at least once in every run, and every long frame was delivered whole.

The throughput tests print the frames a second and the frame bits a second
of every port and of the switch. The line share of a port counts the
preamble and a 12-byte gap for every frame, over the time from the first
frame start to the last frame end.

The learning rate is printed as a lower bound over the window between two
reads of ``LEARN_OVERFLOW``. In ``make top-large.port_scaling`` it was at
least 0.191 learns a cycle over 7,891 cycles, against the 0.103 of
Arnhem-TSN Forwarding, section 6.4, with 1,817 of 3,840 learn requests lost at
line rate, none lost on the paced second frame and none of the 3,840 burst
frames lost at receive. In the same run the CPU received 288 words (six
1,518-byte frames) 7.6 us after the first arrived under full port load, where
one word in 32 cycles allows 20.9 us.

In ``make top-default.time_base`` the 16 receive stamps lay -1.23 to +1.25 ns
from the PTP time of their timestamp point, against -1.58 to +1.64 ns. In
``make top-default.mm_cut_edge`` all four requests placed on the edge that
takes bytes 928 to 935 cut the 1,000-byte frame at 936, and all four placed on
the edge after it left the frame whole. In ``make top-default.mm_hold``
``MM_HOLD`` matched the Set-And-Hold-MAC entries started in all 11 reads, 26
at the last.

5 Coverage
==========

5.1 Method
----------

Every unit and top-level model is built with ``--coverage-line`` and
``--coverage-user``, and every run of ``make test`` writes its own data file,
``build/unit/<unit>/coverage.dat`` (``coverage-<case>.dat`` for a unit run in
cases) or ``build/top/<build>/run/<test>/coverage.dat``. The coverage
configuration ``dv/coverage.vlt`` leaves the testbenches, the models, the
bound checkers, the bind files and the latency probes uninstrumented. A
top-level run that stops on ``$fatal`` writes its data from an exit callback,
so a failing run still shows what it reached. ``make coverage`` runs the
tests and then the report, and CI runs the report after its own runs without
building anything again.

The report merges every data file with ``verilator_coverage`` and joins the
points of all instances and builds by source position. Verilator 5.052 places
a line point on each block of statements and a branch point on each arm of an
``if``, each ``case`` item (the default included) and each arm of a ``?:``.
The figures are defined as follows.

============ =================================================================
Figure       Definition
============ =================================================================
Lines        Source lines of ``rtl/`` that carry a point, hit when any point
             on the line was counted
Branches     ``if`` and ``else`` arms, ``case`` items and ``?:`` arms, hit when
             counted at least once
Cover points Bins of the covergroups of the testbench, each hit at least once
============ =================================================================

Verilator gives no expression or FSM coverage, and toggle coverage is not
collected. The lcov file of ``--write-info`` mixes block points into its
branch records, so the figures are taken from the data file. The bound
checkers (``*_checker.sv``, ``*_bind.sv``) and the latency probes
(``arn_*_probe*.sv``, ``arn_probe_pkg.sv``) are left out, and so are the lines
of ``dv/coverage_exclusions.tsv``, each with its reason.

The check ``coverage`` fails when a line or branch figure of a unit or of the
total is below 90%, when a bin was never hit or its covergroup is not named in
section 5.2, when a run left no data file (a run whose failure is a known
issue excepted), or when an exclusion matches no point. On one unit model
(``make unit-time``) the instrumentation added about 9% to the compile CPU time
and nothing measurable to the run.

5.2 Cover points
----------------

The cover points are the covergroups of ``arn_tb_cover``, which is
instantiated in ``arn_tb_top`` and observes the switch through hierarchical
references and the XGMII pins. Each bin must be hit by some run. The cover
points and the tests that are meant to hit them are listed in the following
table.

===================== ========================================================== ================================
Covergroup            Counts                                                     Tests
===================== ========================================================== ================================
cg_size_pair          Copies handed to the egress reader, by ordered port pair   size_pairs
                      and frame size class (64, 65 to 127, 128 to 255, 256 to
                      511, 512 to 1,023, 1,024 to 1,518 and 1,519 to 9,216 bytes
                      with the FCS), in the eight-port build only. Cross
                      ``x_pair_size``, 392 bins.
cg_mm_frag_count      SMD-C fragment count of every continuation a port sends.   mm_frag_count, mm_mixed
                      Bins ``frag_count[0]`` to ``frag_count[3]``.
cg_mm_add_frag_size   addFragSize of the port at every cut. Bins                 mm_frag_size, preempt_frag_size
                      ``add_frag_size[0]`` to ``add_frag_size[3]``.
cg_mm_cut_edge        A cut after which no later slice of the frame could be     mm_cut_edge
                      cut, because the rest holds less than a minimum fragment
                      plus 8 bytes. Bin ``last_cut``.
cg_gate_op            Egress gate list entries as they fire, by operation, and   gate_hold, preempt_frag_size,
                      swaps of the operational list at the configuration change. gate_guard_swap,
                      Bins ``set_gate_states``, ``set_and_hold_mac``,            gate_config_change
                      ``set_and_release_mac`` and ``list_swap``.
cg_meter_color        Meter decisions by colour (green, yellow, red) in colour-  psfp_meters, psfp_meter_rates
                      blind and colour-aware mode. Cross ``x_mode_color``, six
                      bins.
cg_frer_outcome       Recovery statistics events by flag. Bins ``passed``,       frer, frer_wrap_timeout,
                      ``discarded``, ``out_of_order``, ``rogue``, ``lost`` (an   frer_latent
                      event whose lost count is not zero), ``tagless``,
                      ``reset`` and ``latent_error``.
cg_admission_refusal  Copies refused at admission, a refund cycle left out. Bin  buffer_exhaust, flood_load
                      ``reservation`` when the queue has a cell or descriptor
                      reservation that the copy does not fit, ``empty_pool``
                      when the free shared cells or descriptors are fewer than
                      the copy needs, and ``threshold`` when they suffice but
                      the queue's shared use has reached the dynamic threshold.
cg_reset_traffic      Resets asserted under traffic. Bins ``core_mid_traffic``   reset_core, reset_port
                      (core reset while any port receives or sends a frame),
                      ``port_mid_receive`` and ``port_mid_transmit`` (port reset
                      while the port receives or sends).
===================== ========================================================== ================================

5.3 Figures
-----------

The figures below come from the ``coverage`` check of ``make checks``, run
by ``.ci/run`` on a clean clone, over the data of 94 runs (every unit run and
every top-level run of the three builds, the failing ``port_scaling``,
``port_overload`` and ``gate_close_load`` included) with the two exclusions of
``dv/coverage_exclusions.tsv``. Every one of the 493 bins of the cover points
of section 5.2 was hit. The top-level module ``arn_switch`` holds no
coverage point of its own. The figures per unit are given in the following
table.

========== ============== ======== ============== ========
Unit       Lines          %        Branches       %
========== ============== ======== ============== ========
buffer     903 of 903     100.0    336 of 338     99.4
common     149 of 158     94.3     84 of 86       97.7
egress     1,436 of 1,443 99.5     455 of 468     97.2
forward    1,227 of 1,234 99.4     471 of 477     98.7
frer       380 of 384     99.0     133 of 135     98.5
mac        1,070 of 1,092 98.0     379 of 384     98.7
mgmt       617 of 619     99.7     274 of 276     99.3
psfp       962 of 968     99.4     393 of 399     98.5
queue      273 of 273     100.0    120 of 120     100.0
time       181 of 181     100.0    83 of 83       100.0
total      7,198 of 7,255 99.2     2,728 of 2,766 98.6
========== ============== ======== ============== ========
