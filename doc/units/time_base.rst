=====================================
Time Base (``arn_time_base``)
=====================================

1 Operation
===========

The time base holds the PTP hardware clock of the switch as 48-bit seconds,
30-bit nanoseconds and a 32-bit fraction of a nanosecond (``ptp_time_t``). In
every core cycle it adds the running increment to the time, carrying the
fraction into nanoseconds and the nanoseconds into seconds when they reach
1,000,000,000. Software trims the rate by changing the increment, steps the
clock by setting it, and slews it by adding a signed offset. Seconds count
modulo 2^48. The clock is 0 after reset.

The reset increment is 2 ns plus a fraction of 0x38E38E39, which is
2.22222222225 ns (2 + 954437177 / 2^32). This is the nominal 450 MHz core
period to within 0.012 ppb. The increment holds 0 to 255 ns and any fraction.

A set or an offset raises ``tb_discontinuity`` for one cycle, in the cycle in
which ``tb_ptp_time`` first shows the new value. An increment change raises
nothing.

The time base also keeps ``tb_cycle_count``, a 48-bit count of core cycles
since reset. It is never set, stepped or adjusted, so units that measure
elapsed time use it rather than the PTP time.

2 Outputs
=========

All outputs are registered and change just after a rising edge of
``core_clk``. The rising edges are numbered from the first one at which the
time base sees ``core_rst_n`` high, which is edge 0. The value of an output in
cycle ``n`` is the value that edge ``n`` samples, so it was set at edge
``n-1``. ``T(n)``, the value of ``tb_ptp_time`` in cycle ``n``, is the PTP
time of edge ``n``, and ``tb_cycle_count`` is ``n`` in cycle ``n``. The PTP
time of any edge ``m`` therefore follows from one pair ``(T(n), n)`` as
``T(n)`` plus ``m - n`` increments, as long as no set, offset or increment
change falls between the two edges.

The outputs are listed in the following table.

======================= ============================ =====================================================
Signal                  Type                         Value in cycle ``n``
======================= ============================ =====================================================
``tb_ptp_time``         ``ptp_time_t``               PTP time ``T(n)`` of edge ``n``
``tb_discontinuity``    ``logic``                    High when ``T(n)`` is the result of a set or offset
``tb_cycle_count``      ``cycle_count_t``            ``n``, so 0 in the cycle sampled by edge 0
``tb_mac_rx_time[p]``   ``timestamp_t``              ``T(n-1)`` less ``RX_DELAY[p]``, fraction dropped
``tb_mac_tx_time[p]``   ``timestamp_t``              ``T(n-1)`` plus ``TX_DELAY[p]``, fraction dropped
======================= ============================ =====================================================

The port times borrow from or carry into the seconds like the clock itself.
Their fraction is truncated, so a port time is never later than the exact
value.

In ``arn_switch`` the core reset passes a two-stage reset synchronizer before
it reaches the time base. Edge 0 is therefore the third rising edge of
``core_clk`` at which the switch's ``core_rst_n`` input is high, counting the
first edge that samples it high as the first.

3 Register map
==============

Offsets are byte addresses inside the time base block. Every register is 32
bits wide. Bits not listed read as 0 and ignore writes. The registers are
listed in the following table.

============= ================= ====== ============ ==========================================================
Offset        Name              Access Reset        Description
============= ================= ====== ============ ==========================================================
0x000         CONTROL           W      0x00000000   Bit 0 SNAPSHOT. Writing 1 captures ``T(W)`` and the cycle
                                                    count ``W`` of the edge ``W`` that takes the write, as a
                                                    read of TIME_SEC_HIGH does. Reads as 0.
0x010         SET_SEC_HIGH      RW     0x00000000   Bits 15:0, seconds 47:32 of the time to set.
0x014         SET_SEC_LOW       RW     0x00000000   Seconds 31:0 of the time to set.
0x018         SET_NS            RW     0x00000000   Bits 29:0, nanoseconds of the time to set. A write sets the
                                                    clock to SET_SEC_HIGH, SET_SEC_LOW and this value, with a
                                                    fraction of 0. A value of 1,000,000,000 or more answers
                                                    with error and changes nothing.
0x020         OFFSET_SEC        RW     0x00000000   Seconds of the offset, signed.
0x024         OFFSET_NS         RW     0x00000000   Nanoseconds of the offset, signed (-2^31 to 2^31 - 1). A
                                                    write adds OFFSET_SEC x 10^9 + OFFSET_NS nanoseconds to
                                                    the clock.
0x030         INC_NS            RW     0x00000002   Bits 7:0, nanoseconds of the next increment. Held until
                                                    INC_FRAC is written.
0x034         INC_FRAC          RW     0x38E38E39   Fraction of the running increment. A write loads this
                                                    value and INC_NS into the running increment together.
0x040         TIME_SEC_HIGH     R      0x00000000   Bits 15:0, seconds 47:32 of ``T(W)``, where ``W`` is the
                                                    edge that takes the read. The read also captures the
                                                    rest of ``T(W)`` and the cycle count ``W`` into the
                                                    registers below.
0x044         TIME_SEC_LOW      R      0x00000000   Captured seconds 31:0.
0x048         TIME_NS           R      0x00000000   Bits 29:0, captured nanoseconds.
0x04C         TIME_FRAC         R      0x00000000   Captured fraction.
0x050         CYCLE_LOW         R      0x00000000   Bits 31:0 of the captured cycle count, which is the
                                                    number ``W`` of the edge whose PTP time is captured.
0x054         CYCLE_HIGH        R      0x00000000   Bits 15:0, bits 47:32 of the captured cycle count.
0x100 + 8p    RX_DELAY[p]       RW     0x00000006   Bits 15:0, receive delay of port ``p`` in nanoseconds.
0x104 + 8p    TX_DELAY[p]       RW     0x0000000A   Bits 15:0, transmit delay of port ``p`` in nanoseconds.
============= ================= ====== ============ ==========================================================

A write to a read-only register, a read or write of an offset not in the
table, or of a port delay with ``p`` of ``NUM_PORTS`` or more, answers with
``error`` set. Such a write changes nothing, and such a read returns 0.

The delay registers reset to the mean latencies of the port MAC between the
timestamp point and the edge whose time a stamp holds (section 6), corrected
by the mean 0.5 ns of the dropped fraction and rounded to whole nanoseconds.
The measured means are 6.53 ns on receive and 9.45 ns on transmit.

4 Register bus timing
=====================

The block takes a request at the first rising edge of ``core_clk`` at which
``mgmt_tb_req.valid`` is high and ``tb_mgmt_rsp.ready`` is low. That edge is
called ``W`` below. The answer is given with ``ready`` high for exactly one
cycle, seen at edge ``W+1``. Because the requester holds ``valid`` until it
sees ``ready``, two requests are taken at least two cycles apart.

The effect of each write is fixed relative to ``W``, as the following table
shows. ``T(n)`` is the value of ``tb_ptp_time`` seen at edge ``n``.

======================= =============================================================================
Write                   Effect
======================= =============================================================================
SET_NS                  ``T(W+2)`` is the set time, and ``tb_discontinuity`` is high at ``W+2``
OFFSET_NS               ``T(W+4)`` is ``T(W+3)`` plus the increment plus the offset, and
                        ``tb_discontinuity`` is high at ``W+4``
INC_FRAC                ``T(W+3)`` is the first value reached with the new increment, from ``T(W+2)``
RX_DELAY, TX_DELAY      The port times seen at ``W+2`` and later use the new delay
Snapshot                The captured values are ``T(W)`` and the cycle count ``W``
======================= =============================================================================

Software reads a consistent time by reading TIME_SEC_HIGH first and then the
captured registers, which keep their values until the next capture. The
seconds high word returned by that read belongs to the captured time. A write
of CONTROL.SNAPSHOT captures without a read, for software that needs only the
low registers, since a later read of TIME_SEC_HIGH captures again.

5 Corner cases
==============

5.1 Set and offset close together
---------------------------------

A set and an offset can never be taken in the same cycle, because the
register bus carries one request at a time. Commands take effect in the order
in which they were written. An offset written two cycles before a set takes
effect in the same cycle as the set. The set then wins, which is the result of
applying the two in order, and ``tb_discontinuity`` is high for that one
cycle. An offset written three or more cycles before a set is applied first
and then overwritten by the set. A set followed by an offset gives the set time
plus the elapsed increments plus the offset. Two offsets written two cycles
apart take effect two cycles apart.

5.2 Nanosecond wrap
-------------------

When the nanoseconds plus the increment reach 1,000,000,000, the nanoseconds
wrap and the seconds advance by one in the same cycle. Seconds of
0xFFFFFFFFFFFF advance to 0.

5.3 Offset across a second
--------------------------

An offset is applied as one signed sum. A negative offset larger than the
nanoseconds of the time borrows from the seconds, and a positive offset that
takes the nanoseconds to one second or more carries into them. For example, a
time of 100 s + 500 ns and an offset of -1,000 ns give 99 s + 999,999,500 ns
plus the increment. The fraction is not changed by an offset.

5.4 Reset
---------

A core reset returns the clock, the cycle count, the port times and every
register to their reset values. A request is taken in the first cycle after
reset.

6 Timestamp accuracy
====================

6.1 Timestamp point
-------------------

A timestamp marks the start of the first byte after the SFD (or SMD-S) of a
frame at the XGMII pins, the message timestamp point of IEEE Std 802.3,
clause 90. On the 64-bit XGMII the byte in lane ``i`` of a word is taken to
cross the pins ``0.8 ns x i`` after the rising edge of ``xgmii_clk`` that
samples the word on receive, or that launches it on transmit. The point
therefore lies 6.4 ns after the start character in either start lane. For a
lane-0 start it is the edge of the word after the start word, and for a
lane-4 start it is 3.2 ns after the edge of the word that holds the SFD.
Delays between the pins and the medium are left to software, which can add
them to the delay registers.

6.2 Stamp path
--------------

The port MAC signals each stamped frame to the core side with a toggle per
start lane, through a two-stage synchronizer and an edge detector. The core
side writes the port time into its stamp FIFO at the edge after the
detected change, so a stamp captured at edge ``n+1`` holds the port time
derived from ``T(n)``. The toggles of both lanes change at a fixed distance
from the point, so the start lane does not move a stamp. The crossing takes
between two and three core cycles depending on the phase of the two clocks.
The resulting distance from the point to edge ``n`` is given in the
following table, with the make target that checks it on every frame.

=========== ========================================== ================= ================= ========================================
Direction   Edge ``n`` whose time the stamp holds       Minimum           Maximum           Checked by
=========== ========================================== ================= ================= ========================================
Receive     After the point                             5.42 ns           7.64 ns           ``make unit-mac_rx``, ``make unit-mac``
Transmit    Before the point                            8.36 ns           10.58 ns          ``make unit-mac``
=========== ========================================== ================= ================= ========================================

6.3 Error budget
----------------

A receive stamp is ``T`` at the point plus the latency of section 6.2 less
``RX_DELAY``, and a transmit stamp is ``T`` at the point less the latency of
section 6.2 plus ``TX_DELAY``. Both lose the fraction of a nanosecond. The
contributions to the error are listed in the following table, for either
direction.

=============================== ====================== ==============================================================
Contribution                    Range                  Cause
=============================== ====================== ==============================================================
Start lane                      0                      Both lanes launch their toggle 3.2 ns (receive) or 12.8 ns
                                                       (transmit) from the point
XGMII word                      0                      The point is a fixed lane of a fixed word
Clock crossing                  0 to 2.22 ns           One core cycle, one increment of the PTP clock
Dropped fraction                0 to -1 ns             Port times are truncated to whole nanoseconds
Increment                       below 1 ps             The nominal increment is within 0.012 ppb of the core period
=============================== ====================== ==============================================================

With the reset delays (receive 6 ns, transmit 10 ns) the error of every stamp
against ``T`` at its point lies between -1.58 ns and +1.64 ns, a spread of
3.22 ns, and the mean over uniformly spread clock phases is +0.03 ns.

The latencies of section 6.2 were measured on every stamp of the unit tests,
whose port time is the exact time of the previous core edge with no fraction
to drop. The results are given in the following table.

================================== ========= ========= ========= ======== ======================
Quantity                           Minimum   Mean      Maximum   Stamps   Make target
================================== ========= ========= ========= ======== ======================
Receive, lane 0 and lane 4         5.42 ns   6.53 ns   7.64 ns   11,154   ``make unit-mac``
Receive, lane 0                    5.43 ns   6.52 ns   7.64 ns   240      ``make unit-mac_rx``
Receive, lane 4                    5.43 ns   6.53 ns   7.64 ns   240      ``make unit-mac_rx``
Transmit, lane 0                   8.36 ns   9.44 ns   10.57 ns  279      ``make unit-mac``
Transmit, lane 4                   8.38 ns   9.46 ns   10.56 ns  271      ``make unit-mac``
================================== ========= ========= ========= ======== ======================

The error of stamps taken through the time base at the top level is checked
by ``make top-default.time_base`` and ``make top-default.psfp_gate_lists``.
No figure from those targets is given here.

7 Implementation
================

The accumulator forms both outcomes of the fraction carry and of the
nanosecond wrap in parallel and selects among them, so each cycle needs one
adder and two multiplexers. An offset is split into whole seconds and a
remainder below one second by comparison with constant multiples of 10^9, and
is merged with the increment of its cycle before it reaches the accumulator,
which is why it takes effect two cycles after a set. The port times are
registered in one stage that forms the borrow and carry outcomes in parallel.

Assertions bound into the block check that the nanoseconds of the clock and
of every port time stay below one second, that the time never decreases
except with ``tb_discontinuity`` or at the seconds wrap, that the cycle count
advances by one in every cycle, and that every request is answered exactly
once, in the cycle after it is taken.
