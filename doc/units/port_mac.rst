=====================================
Port MAC (``arn_port_mac``)
=====================================

1 Operation
===========

Each port has one MAC. Its receive and transmit logic runs on the port's
``xgmii_clk``, and its FIFO core sides, timestamp queues and registers run on
``core_clk``. The MAC is built for two channels in each direction, index 0
express and index 1 preemptable. On receive, the MAC merge sublayer classifies
every mPacket and reassembles preemptable frames for channel 1 (section 2.6).
On transmit, the MAC merge sublayer of IEEE Std 802.3br (IEEE Std 802.3,
clause 99) shares the line between the express and the preemptable channel
and runs the verify process of the link (section 3.5).

The submodules are listed in the following table.

========================= ======== =================================================
Module                    Clock    Function
========================= ======== =================================================
``arn_mac_rx``            both     receive top, channel FIFOs and joint resets
``arn_mac_rx_decode``     port     XGMII decode, SMD classification, mPacket checks
``arn_mm_rx_reasm``       port     reassembly, realignment, frame CRC, merge events
``arn_mm_rx_counters``    port     merge receive counters
``arn_mac_rx_gearbox``    port     64-to-256-bit gearbox, one per receive channel
``arn_mac_rx_core``       core     timestamp FIFO and frame output, one per channel
``arn_mac_tx_core``       core     transmit FIFO write filter, tags, stamp capture
``arn_mac_tx_stamp``      core     transmit timestamp queue
``arn_mac_tx``            port     mPacket choice, cut rule, stop, 256-to-64-bit gearbox, gap
``arn_mac_tx_line``       port     XGMII word assembly, FCS and mCRC, lane 4 starts
``arn_mm_tx_queue``       port     preemptable word queue with look-ahead
``arn_mm_tx_verify``      port     verify process, verify timer, respond requests
``arn_mm_tx_report``      both     preemptable frame progress for the scheduler
``arn_mac_cfg_sync``      port     configuration crossing
``arn_mac_regs``          core     registers
``arn_crc32_64``          either   CRC-32 over 0 to 8 bytes
========================= ======== =================================================

The FIFOs are ``arn_async_fifo`` instances. Each receive FIFO holds 16 words
of ``chan_word_t``. Each transmit FIFO holds 16 words of ``tx_word_t``, which
the reader keeps filled at line rate by the service bound of the Buffer
Manager document (section 5.1). The words of the preemptable channel then
pass through a queue of 9 words in the port domain, whose look-ahead gives
the remainder of the frame for the cut rule (section 3.5.4).

2 Receive
=========

2.1 At XGMII
------------

A frame starts with the start character (0xFB) in lane 0 or lane 4, followed
by six preamble bytes (0x55) and the SFD (0xD5) as data. A frame that starts
in lane 4 is shifted by four lanes inside the MAC, so both start lanes behave
alike. A start whose preamble or SFD is wrong is ignored, together with the
rest of that frame.

A frame ends at its first control character. A terminate (0xFD) ends it
normally. Any other control character (error 0xFE, idle, a sequence or a new
start) ends it with ``RX_CODING``, and the data that follows up to the next
start is ignored. A start in lane 0 of the aligned stream that ends an open
frame also starts the next frame. Outside frames, idle and ordered sets are
ignored.

Gaps down to 5 bytes are received. A gap under 5 bytes across a change of
start lane can lose the terminate of the earlier frame, which then ends with
``RX_CODING``.

2.2 Checks
----------

The CRC-32 runs over all bytes after the SFD, FCS included, and a good frame
leaves the residue 0xDEBB20E3. The length ``L`` counts the same bytes. The
error code of a frame is the first that applies in the following table.

=============== ===================================================================
Code            Condition
=============== ===================================================================
``RX_CODING``   the frame ended at a control character other than terminate
``RX_OVERSIZE`` ``L`` is above ``MAX_FRAME``
``RX_RUNT``     ``L`` is below 64
``RX_FCS``      the residue is wrong
``RX_OVERFLOW`` the frame was cut by a full FIFO (section 2.4)
``RX_ABORT``    the frame was cut by a port reset (section 5)
``RX_OK``       none of the above
=============== ===================================================================

The FCS is removed, so the core receives ``L - 4`` bytes of a frame that ends
with a terminate. An oversized frame is closed as soon as its length passes
``MAX_FRAME``, and the core receives at most ``MAX_FRAME`` bytes of it, which
never take more than ``ceil(MAX_FRAME / 32)`` cells. A frame of fewer than 5
bytes reaches the core as one word of one byte. Frames of every error code
reach the core, and forwarding drops and counts them.

2.3 At the core
---------------

The express channel presents the read side of its FIFO on ``mac_fwd_valid[0]``,
``mac_fwd_word[0]`` and ``fwd_mac_ready[0]``. Every word but the last holds 32
bytes. The start word is presented only once its timestamp is in the timestamp
FIFO, and ``mac_fwd_ts[0]`` holds that timestamp while the start word is
presented. The error code is valid on the last word.

Each frame whose start word will be written to the FIFO toggles a start bit at
its SFD, one bit for starts in lane 0 and one for starts in lane 4. The core
side captures ``tb_mac_rx_time`` at every change of either synchronized bit
into a 20-entry timestamp FIFO, which is popped with the start word.
Timestamps therefore stay paired with frames in order.

2.4 Full FIFO
-------------

The fate of a frame is decided at its SFD. The frame is taken only when the
FIFO has at least 4 free entries and no earlier frame is still being closed,
which leaves room for the last words of the previous frame and the start word.
A frame that is not taken is dropped whole and counted by one
``mac_mgmt_rx_overflow`` pulse.

When a later word of a taken frame finds the FIFO full, that word and the
rest of the frame are dropped, and an extra last word coded ``RX_OVERFLOW`` (1
byte, data 0) is written as soon as there is room. No frame is ever presented
as good with words missing.

``mac_mgmt_rx_overflow`` pulses once for each frame dropped whole in the port
domain because the FIFO had no room at its SFD, and for no other frame. A
frame cut after its start word reaches the core with ``RX_OVERFLOW`` and is
counted through its error code only, so the statistics count every lost frame
exactly once. Frames refused while receive is disabled or the FIFO is in the
joint reset give no pulse either. They are counted in ``RX_PORT_DROPS``.

2.5 Receive latency
-------------------

A receive stamp marks the timestamp point of the Time Base document (section
6.1), the first byte after the SFD at the pins. For a lane-0 start that byte
is in lane 0 of the word after the start word, and the lane-0 start bit
changes at the falling edge of ``xgmii_clk`` half a word after the edge that
samples it. For a lane-4 start the byte is in lane 4 of the word that holds
the SFD, 3.2 ns after the edge that samples that word, and the lane-4 start
bit changes at the next rising edge. Either bit therefore changes 3.2 ns after
the point. The change passes two synchronizer stages and an edge detector,
and ``tb_mac_rx_time`` is written into the timestamp FIFO 2 to 3 core cycles
after it. A stamp captured at core edge ``n+1`` holds the port time of cycle
``n+1``, which is derived from the PTP time of edge ``n``.

The receive latency is measured from the point to edge ``n``. Its limits are
given in the following table. ``make unit-mac_rx`` and ``make unit-mac``
check every stamp against them, with ``core_clk`` at 450 MHz and
``xgmii_clk`` at 156.25 MHz (``make unit-mac`` runs it 100 ppm fast).

=============================================== ========= =========
Quantity                                        Minimum   Maximum
=============================================== ========= =========
Timestamp point to edge ``n``, both lanes       5.42 ns   7.64 ns
=============================================== ========= =========

The spread is the synchronizer uncertainty of one core cycle. Measured
values are given in the Time Base document (section 6), which also gives
the resulting reset value of ``RX_DELAY``.

2.6 MAC merge receive
---------------------

The receive side of the MAC merge sublayer (IEEE Std 802.3br, clause 99) is
always present. It classifies every mPacket by its start frame delimiter or
SMD, sends express frames to channel 0 and reassembles preemptable frames for
channel 1. It decodes every SMD whatever the state of the transmit side,
preemption enable and verification. The decode, the reassembly, the gearbox,
FIFO and core side of each channel, and the joint resets are held in
``arn_mac_rx``.

2.7 SMD classification
----------------------

An mPacket starts with the start character in lane 0 (after the lane
alignment of section 2.1) and seven data bytes. It is classified by those
bytes as given in the following table. Bytes are numbered from the start
character, which is byte 0.

=============== ================= ======== ========================================
mPacket         Bytes 1 to 5      Byte 6   Byte 7
=============== ================= ======== ========================================
express (SMD-E) 0x55              0x55     0xD5
start (SMD-S)   0x55              0x55     0xE6, 0x4C, 0x7F, 0xB3 (frame count 0-3)
continuation    0x55              SMD-C    fragment count code
verify (SMD-V)  0x55              0x55     0x07
respond (SMD-R) 0x55              0x55     0x19
=============== ================= ======== ========================================

The SMD-C values 0x61, 0x52, 0x9E and 0x2A carry frame counts 0 to 3. The
fragment count codes 0xE6, 0x4C, 0x7F and 0xB3 carry fragment counts 0 to 3.
An mPacket whose bytes 1 to 5 are 0x55 and whose bytes 6 and 7 fit none of
these rows has an unknown SMD. It is ignored with the rest of its data and
counted in aMACMergeFrameSmdErrorCount. A start with any other preamble is
ignored as in section 2.1 and is not counted.

An mPacket ends at its first control character. Its last four bytes before a
terminate are its check value, which is an mCRC or a CRC. The mCRC of a
fragment is the FCS that a frame ending after that fragment's data would
carry, with its third and fourth bytes on the wire complemented (the CRC
exclusive-or 0x0000FFFF in the bit order of IEEE Std 802.3, clause 3). An
mPacket that holds fewer than five bytes after its SMD or fragment count
fails its check.

Express frames are received exactly as sections 2.1 to 2.5 describe, and an
express frame that arrives between two fragments of a preemptable frame
leaves its reassembly unchanged.

2.8 Reassembly
--------------

At most one preemptable frame is open at a time. An SMD-S opens a frame,
records its frame count and expects fragment count 0 in its first
continuation. Each accepted continuation raises the expected fragment count
by one modulo 4. A continuation is accepted when a frame is open, its SMD-C
carries the open frame's frame count and its fragment count is the expected
one. The frame counts of successive SMD-S mPackets are not checked.

The data of every fragment, without its check value, is appended to the open
frame, and one CRC runs over the reassembled data from the byte after the
SMD-S. At the end of each mPacket of the open frame its check value is
compared with that CRC. A check value equal to the mCRC keeps the frame open
for the next fragment. A check value equal to the FCS ends the frame. The
reassembled length ``L`` counts the data of every fragment and the four bytes
of the final CRC, and it is checked against ``MAX_FRAME`` and 64 as for
express frames. The length of a single fragment is not checked. An SMD-S that
is refused at its SMD (section 2.9) still ends a frame that is open.

The reassembly is never closed by time. An idle line or any number of express
frames between two fragments leaves the frame open, because hold can suspend
a preemptable frame for as long as its gate stays closed. A frame whose final
fragment is lost stays open until the next SMD-S or a reset.

Each event and its outcome are given in the following table. A frame that is
ended with an error code has already passed some of its words to the core,
so it reaches the core as a frame whose last word carries the code, and
forwarding drops it and releases its cells. The content and byte count of
that last word are not defined. The rest of an mPacket whose frame has been
ended is ignored.

=================================================== ===================== =========================================
Event                                               Frame                 Core receives, counter
=================================================== ===================== =========================================
SMD-S taken, no frame open                          opened                start word with its timestamp
SMD-S while a frame is open                         open frame ended      ``RX_FRAGMENT``, AssError
SMD-C, no frame open                                none                  nothing, SmdError
SMD-C, frame count or fragment count not expected   ended                 ``RX_FRAGMENT``, AssError
SMD-C, counts expected                              appended              data
Unknown SMD or fragment count code                  unchanged             nothing, SmdError
mPacket ends with a good mCRC                       stays open            data
mPacket ends with a good CRC, ``L`` from 64 to max  ended                 data, last word ``RX_OK``, AssOk (*)
Check value wrong, in the SMD-S mPacket             ended                 ``RX_FCS``
Check value wrong, in a continuation                ended                 ``RX_FRAGMENT``, AssError
Control character other than terminate              ended                 ``RX_CODING``
``L`` above ``MAX_FRAME``                           ended at once         ``RX_OVERSIZE``
Good CRC with ``L`` under 64                        ended                 ``RX_RUNT``
Preemptable FIFO full (section 2.4)                 as express            ``RX_OVERFLOW``
Port reset                                          ended                 ``RX_ABORT`` (section 5)
Core reset                                          ended                 nothing (the core is reset too)
Idle line, express frames, verify, respond          unchanged             nothing
=================================================== ===================== =========================================

(*) AssOk counts only frames received in two or more fragments. It counts
a frame that reassembled correctly even when a full FIFO cut it afterwards
and the core received it with ``RX_OVERFLOW``.

An oversized frame is ended as soon as its data passes ``MAX_FRAME`` less 4
bytes, so the core receives at most ``MAX_FRAME`` bytes of it. Each
continuation mPacket with a valid SMD-C and fragment count code is counted
in aMACMergeFragCountRx, whether it is accepted or not. A continuation that
arrives after its frame was ended for any reason finds no frame open and is
counted in aMACMergeFrameSmdErrorCount too.

A port reset or a core reset empties the preemptable FIFO with the express
one and closes the reassembly, and a continuation that follows the reset
finds no frame open. After a port reset, a frame whose start word the core
had taken ends with an extra last word coded ``RX_ABORT`` on channel 1, as
on channel 0 (section 5).

2.9 Preemptable channel
-----------------------

Channel 1 presents the read side of the preemptable FIFO on
``mac_fwd_valid[1]``, ``mac_fwd_word[1]``, ``mac_fwd_ts[1]`` and
``fwd_mac_ready[1]``, with the rules of section 2.3. The reassembled frame
reaches the core as one frame without its mCRCs and its final CRC, and every
word but the last holds 32 bytes.

The fate of a preemptable frame is decided at its SMD-S with the rules of
section 2.4, using the preemptable FIFO's room. A frame refused because
receive is disabled or the FIFO is in the joint reset is counted in
``RX_PORT_DROPS``. A frame refused for room gives one
``mac_mgmt_rx_overflow`` pulse, and a pulse of each channel in the same core
cycle is delivered in consecutive cycles. Continuations are accepted while
``RX_ENABLE`` is clear, because their frame is in progress.

The frame's timestamp is taken at its SMD-S in the same way as an express
frame's at its SFD, through its own start bit and 20-entry timestamp FIFO,
with the latency of section 2.5. Continuations take no timestamp.

2.10 Verify and respond mPackets
--------------------------------

An mPacket with SMD-V is a good verify mPacket when 64 bytes follow its SMD up
to a terminate and its last four bytes are the mCRC of the 60 bytes before
them. A good verify mPacket gives one ``xgmii_clk`` pulse on
``rx_tx_verify_seen`` to the transmit side. An SMD-R mPacket that meets the
same rules gives one pulse on ``rx_tx_respond_seen``. The 60 data bytes,
which the transmitter sends as zeros, are not otherwise checked. Other verify
and respond mPackets are ignored without a count. Neither reaches the core,
and neither changes the reassembly. They are recognised whatever
``RX_ENABLE`` holds.

2.11 MAC merge receive counters
-------------------------------

The receive side keeps the counters of IEEE Std 802.3, clause 30, given in the
following table. Each is 32 bits wide and wraps, counts in the port domain,
is cleared only by the port reset and crosses to the registers as a Gray
code.

================================= ==========================================================
Counter                           Counts
================================= ==========================================================
aMACMergeFrameAssErrorCount       frames ended with ``RX_FRAGMENT``
aMACMergeFrameSmdErrorCount       mPackets with an unknown SMD or fragment count code, and
                                  SMD-C mPackets that find no frame open
aMACMergeFrameAssOkCount          frames of two or more fragments ended with ``RX_OK``
aMACMergeFragCountRx              continuation mPackets with valid SMD-C and fragment count
================================= ==========================================================

3 Transmit
==========

3.1 At the core
---------------

The editor writes ``tx_word_t`` words with ``edit_mac_valid[ch]`` on the shared
``edit_mac_word`` bus, without backpressure. ``mac_bm_tx_free[ch]`` is the
free count of the channel's FIFO as the core sees it. It does not include a
write made in the same cycle, and the buffer manager must never write into a
full FIFO. The MAC merge queue takes the words of the preemptable FIFO ahead
of the line (section 3.5.4), so that free count does not show the words left
for the line. ``mac_bm_pmac_reserve`` is high while the preemptable FIFO, as
its read side counts it, and the queue hold at least five words together, and
while no preemptable frame is open, from its start to its last byte or abort
and while it is preempted. It is registered in the port domain and crosses into the core in two stages, so
it lags by less than one word time. The buffer manager ranks the preemptable
line by it (Arnhem-TSN Buffer Manager, section 5). The following conditions
are assumed and are not checked by the MAC beyond its assertions.

* Every frame holds at least 60 bytes. No padding is added.
* Once a frame has been started, the core delivers at least one word every
  four core cycles on that channel, or keeps its FIFO full.
* ``ts_request`` and ``ts_tag`` are set on start words only.

A start word with ``ts_request`` pushes its ``ts_tag`` into the channel's tag
FIFO (20 entries) when it is written.

3.2 At XGMII
------------

A frame is started when its start word is at the head of its FIFO and either
the FIFO holds at least the start threshold, which is ``TX_THRESHOLD``
within the limits of section 4, or the frame's last word is in the FIFO. A
frame therefore starts with fewer than four words only when it is whole in
the FIFO. On the preemptable channel the words in the MAC merge queue
(section 1) count with those in the FIFO. The express channel is chosen
first. Channels are chosen only between frames, and no frame is started
while the transmit stop of section 3.6 is high.

The MAC sends the start character, six preamble bytes and the SFD, the frame
data, an FCS computed over the data, and a terminate. A frame starts in lane 0
or lane 4 and ends in any lane. The gap is set by the deficit idle count of
10GBASE-R: it is 12 bytes counted from the terminate to the next start, made 1
to 3 bytes shorter while the deficit stays within 3, and longer otherwise, so
the average gap under full load is 12 bytes and the shortest 9. A frame that
was not ready when its gap ended starts in lane 0, and the deficit is then
cleared, so a gap of 16 bytes or more always ends in lane 0. Idle (0x07) is
sent between frames.

A frame whose FIFO runs empty before its last word is ended with an error
character (0xFE) followed by a terminate, and its remaining words are
discarded up to the next start word. Every such underrun is counted in
``TX_UNDERRUNS``. With the assumptions of section 3.1 this does not happen.

3.3 Transmit timestamps
-----------------------

A frame whose start word had ``ts_request`` toggles a stamp bit of its
channel at the edge at which the start word is taken for the line, from the
head of the FIFO for the express channel and from the head of the queue for
the preemptable channel. Below, the start word leaves the FIFO at that edge.
A frame that starts in lane 0 toggles the lane-0 bit at that edge. A frame
that starts in lane 4 toggles the lane-4 bit, which is copied on the falling
edge half a word later. The core side captures ``tb_mac_tx_time`` at every
change of either synchronized bit and pops the tag. The stamp is queued in a
4-entry FIFO one cycle later, and ``mac_mgmt_tx_ts`` presents ``{valid,
PORT, tag, timestamp}`` until ``mgmt_mac_tx_ts_ready``. A stamp that finds
the queue full is lost and counted in ``TX_STAMP_LOST``. A frame whose start
word has left the FIFO is stamped even when a reset cuts it before or during
its transmission.

3.4 Transmit latency
--------------------

The word holding the SFD is launched on the pins one ``xgmii_clk`` cycle
(6.4 ns) after the start word leaves for a lane-0 start and two (12.8 ns)
for a lane-4 start, because the SFD of a lane-4 start lies in the following
word. The timestamp point of the Time Base document (section 6.1) is lane 0
of the next word for a lane-0 start and lane 4 of the SFD word for a lane-4
start, so it follows the start word by 12.8 ns and 16.0 ns. The stamp bits
change 12.8 ns before the point in both lanes. The time is captured 2 to 3
core cycles after the change, so a stamp captured at edge ``n+1`` holds the
port time derived from the PTP time of edge ``n``, which precedes the point
by the transmit latency of the following table. A word written by the core
becomes visible at the read side 2 to 3 ``xgmii_clk`` cycles after the
write, and a frame starts once it is eligible (section 3.2).

=============================================== ========= =========
Quantity                                        Minimum   Maximum
=============================================== ========= =========
Edge ``n`` to the timestamp point, both lanes   8.36 ns   10.58 ns
=============================================== ========= =========

``make unit-mac`` checks on every stamped frame the start word to SFD word
latency (to within 2 ps of one or two ``xgmii_clk`` periods), the capture
edge, and the limits of the table.

3.5 MAC merge sublayer
----------------------

3.5.1 mPackets
^^^^^^^^^^^^^^

Every transmission on the line is one mPacket. An mPacket begins with the
start character in lane 0 or lane 4 and seven bytes that name its kind, and
it ends with a four-byte check and a terminate, like a frame. The kinds are
listed in the following table. Bytes are given in the order they are sent
after the start character.

======================= =================================== =================================
mPacket                 Bytes 1 to 7 after the start        Contents and check
======================= =================================== =================================
Express frame           0x55 six times, 0xD5 (SMD-E)        frame data, FCS
Initial fragment        0x55 six times, SMD-S of the frame  frame data from byte 0, mCRC, or
                        count (0xE6, 0x4C, 0x7F, 0xB3 for   the FCS when the frame ends in it
                        counts 0 to 3)
Continuation fragment   0x55 five times, SMD-C of the       frame data from the byte after
                        frame count (0x61, 0x52, 0x9E,      the previous fragment, mCRC, or
                        0x2A), fragment count (0xE6, 0x4C,  the FCS in the last fragment
                        0x7F, 0xB3 for counts 0 to 3)
Verify                  0x55 six times, 0x07 (SMD-V)        60 bytes of 0x00, mCRC
Respond                 0x55 six times, 0x19 (SMD-R)        60 bytes of 0x00, mCRC
======================= =================================== =================================

The frame count is 0 after a port reset and advances by one, modulo 4, with
every frame that is started with SMD-S. Every fragment of a frame carries its
frame count. The first continuation fragment of a frame carries fragment
count 0, and each further one the next count modulo 4.

The CRC of a preemptable frame runs from the initial value of IEEE 802.3 over
every byte of the frame sent so far, across all of its fragments. The last
fragment ends with the FCS of the whole frame. Every other fragment ends with
the mCRC, which is the CRC value of the bytes sent so far XORed with
0x0000FFFF, in the bit order of IEEE 802.3 in which ``x^31`` is sent first.
On the wire, the first two bytes of an mCRC are the first two bytes the FCS
would have at that point, and the last two bytes are their complements. The
mCRC of a verify or respond mPacket is taken over its 60 zero bytes in the
same way.

3.5.2 Preemption active
^^^^^^^^^^^^^^^^^^^^^^^

Preemption is active while ``PREEMPT_ENABLE`` is set and the verify status
is SUCCEEDED or DISABLED (section 3.5.7). The port domain holds this level in
a flop of its own, which changes with the status or one XGMII cycle after
``PREEMPT_ENABLE`` changes, and both the transmit sequencer and the crossing
to the scheduler take it from that flop. The MAC shows the level to the
scheduler as ``mac_sch_preempt_active``.

While preemption is active, every preemptable frame is started with SMD-S
and may be cut into fragments. While it is not active, preemptable frames are
sent whole with SMD-E, as IEEE 802.3 prescribes for a MAC merge sublayer whose
preemption capability is not active, and the partner receives them on its
express MAC. A frame keeps the form it was started with. A frame started with
SMD-E is never cut, even if preemption becomes active while it is sent, and a
frame started with SMD-S may still be cut after preemption becomes inactive.

3.5.3 Order of mPackets
^^^^^^^^^^^^^^^^^^^^^^^

A preemptable frame is open from its first byte until its last fragment has
been sent or it is abandoned by a reset. It is suspended while it is open
and none of its fragments is on the line. When the line is free and the gap
of section 3.2 has passed, the next mPacket is the first of the following
that applies.

#. An express frame that is eligible (section 3.2), while ``TX_ENABLE`` is
   set and the stop is low.
#. A respond mPacket, when one is pending and no preemptable frame is open,
   while ``TX_ENABLE`` is set.
#. A verify mPacket, when one is pending and no preemptable frame is open,
   while ``TX_ENABLE`` is set.
#. The next fragment of the suspended preemptable frame, while hold and the
   stop are low and either four of its words are in the queue and the FIFO
   or its last word is. It is sent even while ``TX_ENABLE`` is clear,
   because it belongs to a frame in progress.
#. A new preemptable frame that is eligible, while ``TX_ENABLE`` is set and
   hold and the stop are low.

The gap after every mPacket, a fragment included, follows the deficit idle
count of section 3.2, counted from its terminate.

3.5.4 Cut rule
^^^^^^^^^^^^^^

Let ``L`` be the length of the preemptable frame in bytes with the FCS
excluded, as the core writes it, and ``M = 64 x (1 + ADD_FRAG_SIZE) - 4``,
which is 60, 124, 188 or 252 bytes. A fragment that began with frame byte
``s`` (0 for the initial fragment) may end after frame byte ``n - 1``, so
that the next fragment begins with byte ``n``, only when all of the following
hold.

* ``n`` is a multiple of 8.
* ``n - s`` is at least ``M``, so every non-final fragment holds at least
  ``M`` data bytes and, with its mCRC, at least ``64 x (1 + ADD_FRAG_SIZE)``
  bytes.
* ``L - n`` is at least ``M``, so the remainder is never shorter than the
  minimum fragment either.

The second and third conditions are the minimum fragment size of IEEE 802.3
clause 99, applied to the remainder as well. For ``ADD_FRAG_SIZE`` 0 the
remainder condition is the standard's 64-byte final fragment, FCS included,
and for larger values it is stricter than the standard requires. Cuts only at
multiples of 8 keep every fragment aligned to the 64-bit XGMII path.

A frame is cut at the first permitted ``n`` at which a cut is requested. A
cut is requested while an express frame is eligible and ``TX_ENABLE`` is set,
or while hold or the transmit stop (section 3.6) is high. The decision to
end the fragment after byte ``n - 1`` is taken at the XGMII edge at which
the sequencer takes bytes ``n - 8`` to ``n - 1``, from the express
eligibility and the synchronized hold and stop at that edge. Those bytes are on the pins one XGMII cycle later for a fragment that
started in lane 0, and one or two for lane 4.

The remainder is known from the queue of the preemptable channel
(section 1), whose 8 words after the current one hold at least 256 bytes.
Until the frame's last word is in the queue, the remainder is taken as one
byte more than the queued bytes. The rule is therefore applied exactly
whenever the queue holds the frame's last word or enough words for ``M``,
and a cut is never made early.

With the delivery condition of section 3.1 the queue holds enough at every
decision. The core then writes word ``k`` of a frame at most ``4k`` core
cycles (8.89 ns each) after word 0, and the word is in the queue at most
three XGMII cycles after its write. The frame starts no earlier than two
XGMII cycles after word 0 is written, and the decision for ``n`` is taken
``n / 8`` XGMII cycles after the start. At the first decision that
``n - s`` permits, the queue therefore holds at least the words given in the
following table after the current one. The figures count every word after
the first by the delivery condition alone and leave out the four words that
a start holds (section 3.2), so they are lower bounds.

============== ========== ================= ================ =============
ADD_FRAG_SIZE  First n    Words after       Bytes known      Needed
============== ========== ================= ================ =============
0              64         3                 97               60
1              128        7                 225              124
2              192        8 (queue full)    257              188
3              256        8 (queue full)    257              252
============== ========== ================= ================ =============

After that decision the core gains at least 1.88 words on the line every
25.6 ns, so the margin only grows until the last word enters the queue. A
suspended frame gains at least 7 words during the shortest express mPacket
and its gap, so a fragment resumed after it starts with a full queue. A cut
can leave as few as ``M - 1`` bytes in hand, and a suspension by hold alone
can be much shorter, so the next fragment also waits for four words or the
last one (section 3.5.3). A core that delivers more slowly than section
3.1 allows can make a cut late, never early. ``make unit-mac_tx`` (case
cut_starved) checks the cut at the first permitted point with one word every
four core cycles and a start at four words (``TX_THRESHOLD`` 1), for every
``ADD_FRAG_SIZE``, and checks with one word every eight core cycles that a
late cut still keeps the rule.

As an example, take ``L`` = 1,000 and ``ADD_FRAG_SIZE`` 0, so ``M`` = 60. The
last permitted cut is ``n`` = 936, because 1,000 - 936 = 64 is at least 60
and the next multiple of 8 leaves only 56. A request that is present when
bytes 928 to 935 are taken ends the fragment after byte 935, and the last
fragment then holds bytes 936 to 999 and the FCS. A request that first
appears when bytes 936 to 943 are taken is too late, and the frame is sent to
its end without a further cut. For a frame that is requested to be cut from
its start, ``L`` = 124 gives one cut at ``n`` = 64, and ``L`` = 123 gives no
cut, because 123 - 64 = 59 is less than 60.

After a cut, every express frame that is eligible is sent, and the
preemptable frame resumes with its next fragment once none is eligible and
hold is low (section 3.5.3). A resumed fragment may be cut again by the same
rule, with ``s`` its own first byte.

An express request reaches the merge sublayer when the express frame becomes
eligible (section 3.2). For a frame of fewer words than the start threshold,
such as a 64-byte frame, that is when its complete-frame count has crossed.
The count moves one core cycle after the core writes the frame's last word
and passes three synchronizer stages, so the frame is eligible from the
third XGMII edge after the first edge that samples the count. The cut
decision is taken at every edge from the request on, so the fragment ends at
the first permitted point at or after the request, and a later request never
gives an earlier cut. The timing is given in the following table. The
figures were measured by ``make unit-mac_tx`` (case cut_sweep, 64 express
frames written in steps of half a core cycle into a 1,000-byte frame, with
``core_clk`` at 450 MHz and ``xgmii_clk`` at 156.25 MHz).

=================================================== ================= =================
Step                                                Latency           Spread
=================================================== ================= =================
Last express word written to request (edge)         about 22 to 28 ns one XGMII cycle
Request to cut decision                             0                 none
Decision to end of the fragment at the pins         fixed per lane    none
Last express word written to end of fragment (pins) 40.7 to 46.9 ns   6.2 ns
=================================================== ================= =================

The first two rows follow from the design and are not measured separately.

The request latency of an express frame runs between two edges. It starts
at the rising edge of the ingress port's ``xgmii_clk`` that samples the XGMII
word holding the frame's start character (0xFB with its control bit set, in
lane 0 or lane 4). It ends at the request, which is the first rising edge of
the egress port's ``xgmii_clk`` at which the cut decision sees the express
frame eligible. The decision taken at that edge already ends the fragment
when its point is permitted.

On a switch that carries no other frame, a 64-byte express frame passes the
stages given in the following table. A preemptable frame on the line of the
egress port leaves them unchanged once all its words have been read, which
holds for a frame of up to 1,312 bytes (the transmit FIFO and the queue).
Each stage ends at the event named, and its length is given in cycles of the
clock that runs it.

=============================== ================================== ======== ==================== ===========================
Stage                           Ends at                            Clock    Cycles               Varies with
=============================== ================================== ======== ==================== ===========================
Receive decode and gearbox      last word written into the         ingress  12 (lane 0),         start lane
                                receive FIFO                                13 (lane 4)
Receive FIFO crossing           last word taken by the ingress     core     2 after the first    phase of ``core_clk``
                                arbiter                                     core edge after the
                                                                            write
Forwarding                      ``fwd_psfp_rec_valid``             core     8                    none
Policing, admission and FRER    ``frer_qm_frame_valid``            core     9                    none
Queue link                      ``qm_sch_head_valid``              core     4                    none
Scheduler and dequeue grant     ``qm_sch_deq_ready``               core     4                    none
Job and first cell read         first word on ``bm_edit_valid``    core     6                    none
Second cell read                last word on ``bm_edit_valid``     core     2                    none
Editor                          last word written into the         core     3, or 4 after an     tag edit
                                transmit FIFO                               edit that adds a
                                                                            word or removes
                                                                            bytes without
                                                                            removing one
Complete-frame count            count moved                        core     1                    none
Count crossing                  request                            egress   3 after the first    phase of the egress
                                                                            egress edge after    ``xgmii_clk``
                                                                            the move
=============================== ================================== ======== ==================== ===========================

The fixed part is therefore 12 ingress cycles (76.8 ns), 39 core cycles
(86.67 ns) and 3 egress cycles (19.2 ns), 182.67 ns in all for a lane-0
start. The two crossings add a wait after the write edge of up to one core
cycle (2.22 ns) and a wait after the count edge of up to one egress cycle
(6.4 ns), each depending only on the phase of the receiving clock. A lane-4
start adds one ingress cycle, because the receive alignment forms the frame's
first word one word later. An edit that removes a VLAN tag or an R-tag from
a 64-byte frame, or inserts an R-tag, adds one core cycle in the editor (Arnhem-TSN
Switch Architecture, section 4.6). The resulting bounds are given in the
following table. Counted from the edge that samples the last FCS byte (51.2
ns after the start for lane 0, 57.6 ns for lane 4), both lanes give the same
bounds.

=================================================== ================= =================
Start character to request, 64-byte express frame   Minimum           Maximum
=================================================== ================= =================
Start in lane 0                                     182.6 ns          191.3 ns
Start in lane 4                                     189.0 ns          197.7 ns
Last FCS byte to request, either lane               131.4 ns          140.1 ns
Start in lane 0, editor one cycle later             184.8 ns          193.6 ns
Start in lane 4, editor one cycle later             191.2 ns          200.0 ns
Last FCS byte to request, editor one cycle later    133.6 ns          142.4 ns
=================================================== ================= =================

The spread of 8.6 ns is one core cycle and one XGMII cycle, more than one
decision step (6.4 ns, 8 frame bytes). An express frame whose start
character is sampled at time ``t`` is therefore seen by every decision at or
after ``t`` plus the maximum and by none before ``t`` plus the minimum, and
the decisions between those times may go either way.

Other traffic can only lengthen the path. The ingress arbiter serves port
channels round robin and holds starts back for the FDB engine (Forwarding,
section 2). The scheduler waits for express bytes still owed to the line,
for a closed gate or for shaper credit, and the dequeue arbitration takes up
to ``2 x NUM_DEST`` cycles when several ports request (Egress Scheduler,
section 6.2). The reader skips a cycle when the next cell lies in the bank
being written, serves the channels by rank (Buffer Manager, section 5) and keeps an idle
cycle after a tail word. An express frame still
in the transmit FIFO delays the next one until it has been sent. The minimum
therefore holds for every 64-byte express frame. Longer frames are not
covered by these bounds, because the terminate lane and ``TX_THRESHOLD``
change their receive and transmit stages.

A simulation probe bound into the switch (``arn_mm_latency_probe``) times
every express frame of every top-level test between these two edges. It
names the frame at the request by the start word at the head of the express
transmit FIFO and finds it at the pins by its addresses and first payload
bytes, which the editor leaves unchanged. Every 64-byte frame that takes
less than the minimum, and every 64-byte frame that crossed a quiet switch
and takes more than the maximum, is printed, and a run made with
``+mm_latency`` then fails. A frame counts as quiet when, from 400 ns
before its start to its request, no other frame started or ended at an
ingress port, no CPU frame was sent, no reader job of another port was open,
no earlier express frame left the egress port's FIFO, the egress port ran no
gate list and no shaper, and ``TX_ENABLE`` was set. The plusarg
``+mm_latency`` prints every timed frame, the stage times of quiet frames
and the figures of the run.

The figures measured with the probe are given in the following table. Each
run was made with ``+mm_latency`` added to the simulation arguments of its
make target, in the default build with seed 1. The stage times of every
quiet frame match the cycle counts of the stage table.

==================================== ======================================== ====== ================= =================
Make target                          Frames                                   Count  Measured          Bounds
==================================== ======================================== ====== ================= =================
``make top-default.smoke``           quiet, lane 0                            1      185.7 ns          182.6 to 191.3 ns
``make top-default.mm_cut_edge``     quiet, lane 0, editor one cycle later    21     185.4 to 192.1 ns 184.8 to 193.6 ns
``make top-default.residence_busy``  quiet, lane 0, editor one cycle later    6      186.9 to 192.1 ns 184.8 to 193.6 ns
``make top-default.residence_busy``  quiet, lane 4, editor one cycle later    2      194.7 to 197.8 ns 191.2 to 200.0 ns
``make top-default.residence_idle``  quiet, lane 0, editor one cycle later    1      188.9 ns          184.8 to 193.6 ns
``make top-default.residence_idle``  quiet, lane 4, editor one cycle later    3      193.2 to 196.9 ns 191.2 to 200.0 ns
``make top-default.mm_cut_edge``     every 64-byte express frame              173    185.4 ns or more  184.8 ns or more
``make top-default.mm_mixed``        every 64-byte express frame, none quiet  56     191.2 ns or more  182.6 ns or more
==================================== ======================================== ====== ================= =================

The quiet frames of ``mm_cut_edge`` are its express frames placed against
the 1,000-byte preemptable frame. No quiet frame with a lane-4 start and an
unchanged word count was met in these runs, so that row of the bounds is
derived only.

3.5.5 Hold and release
^^^^^^^^^^^^^^^^^^^^^^

``sch_mac_hold`` crosses into the port domain through ``arn_sync`` with two
stages. While it is high, a preemptable frame started with SMD-S is cut at
its next permitted point (section 3.5.4), and no preemptable frame is started
or resumed, whether preemption is active or not. A frame that was started
with SMD-E is not cut by hold. Express frames and verify and respond
mPackets are not affected. When hold falls, which is the release, the
suspended frame resumes, or the next preemptable frame may start, at the
next mPacket boundary. The transmit stop of section 3.6 acts on preemptable
frames in the same way and holds back express frames as well.

3.5.6 Progress report to the scheduler
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The port domain keeps three values for the preemptable channel, whatever the
form of its frames. They are updated three XGMII cycles after the sequencer
takes a slice, which is two cycles after the slice is on the pins, or one
cycle after for the upper half of a lane 4 start. ``busy`` rises with the
frame's first slice so counted and falls with its last data slice, or three
cycles after the frame is abandoned. ``sent`` is the number of data bytes of
the frame counted so far, and is 0 while ``busy`` is low. ``ended`` counts
the frames whose ``busy`` has fallen, modulo 16. The three values and the
``ADD_FRAG_SIZE`` in use in the port domain cross into the core together,
as one snapshot, through a request and acknowledge handshake. A frame that
ends between two snapshots is therefore still counted, and the scheduler can
attribute ``sent`` to the right frame however many frames ended in between.

``mac_sch_pmac_sent`` is therefore a lower bound of the bytes on the pins.
Its lag is at most 10 XGMII cycles (64 ns, 80 byte times): at every core edge,
``mac_sch_pmac_busy``, ``mac_sch_pmac_sent`` and ``mac_sch_pmac_ended`` equal
the port values of some XGMII cycle that ended at most 64 ns earlier.
``mac_sch_preempt_active`` crosses through ``arn_sync`` with two stages and
lags by at most 3 core cycles.

The report, its handshake and ``ended`` are reset on both sides by the joint
reset of the preemptable transmit FIFO (section 5), so the count restarts
from 0 together with the frames that the FIFO held. ``mac_sch_pmac_flush``
tells the scheduler that this reset is in progress. The signals to and from
the scheduler are listed in the following table. All are in the core domain.

=========================== ===== ====== ===================================================
Signal                      Dir   Width  Description
=========================== ===== ====== ===================================================
``sch_mac_hold``            in    1      Hold and release (section 3.5.5)
``mac_sch_preempt_active``  out   1      Preemption active (section 3.5.2)
``mac_sch_pmac_busy``       out   1      ``busy`` of the snapshot, also to the buffer manager
                                         (``mac_bm_pmac_busy``)
``mac_sch_pmac_sent``       out   14     ``sent`` of the snapshot, bytes
``mac_sch_pmac_ended``      out   4      ``ended`` of the snapshot, wraps
``mac_sch_add_frag_size``   out   2      ``ADD_FRAG_SIZE`` in use in the port domain, from
                                         the snapshot
``mac_sch_pmac_flush``      out   1      High while the core side of the report is in the
                                         joint reset of the preemptable transmit FIFO, and
                                         for three core cycles after, which cover its reset
                                         synchronizer
=========================== ===== ====== ===================================================

3.5.7 Verification
^^^^^^^^^^^^^^^^^^

The verify process runs in the port domain and follows IEEE 802.3 clause 99.
Its state is the verify status of IEEE 802.3 clause 30, given in the
following table with the code read in ``MM_STATUS``.

=========== ==== ==================================================================
Status      Code Meaning
=========== ==== ==================================================================
UNKNOWN     0    Not reported by this MAC.
INITIAL     1    ``PREEMPT_ENABLE`` is clear, or verification has been (re)started
                 and its first verify mPacket has not been sent yet.
VERIFYING   2    A verify mPacket has been sent and no respond has arrived yet.
SUCCEEDED   3    A respond arrived while a verify was waiting for it.
FAILED      4    ``VERIFY_LIMIT`` verify mPackets went without a respond.
DISABLED    5    ``DISABLE_VERIFY`` is set.
=========== ==== ==================================================================

The transitions are as follows.

* A port reset, a clear ``PREEMPT_ENABLE`` or a clear ``DISABLE_VERIFY``
  that was set before returns the status to INITIAL and clears the verify
  count and the timer. A set ``DISABLE_VERIFY`` gives DISABLED in every
  state. A core reset clears ``PREEMPT_ENABLE`` and so restarts verification
  too.
* In INITIAL with ``PREEMPT_ENABLE`` set, one verify mPacket is made pending,
  the verify count becomes 1 and the status VERIFYING.
* The verify timer starts when the sequencer takes the last slice of a
  verify mPacket, one or two XGMII cycles before its mCRC is on the pins,
  and expires ``VERIFY_TIME`` milliseconds later. It counts 156,250
  XGMII cycles to the millisecond.
* A respond mPacket that the receive side reports (``rx_tx_respond_seen``)
  while the timer runs gives SUCCEEDED. A respond at any other time is
  ignored.
* When the timer expires and the verify count is below ``VERIFY_LIMIT``,
  another verify mPacket is made pending and the count advances. When it
  expires and the count has reached ``VERIFY_LIMIT``, the status becomes
  FAILED.
* SUCCEEDED and FAILED are kept until one of the events of the first item.

A verify mPacket that the receive side reports as received correctly
(``rx_tx_verify_seen``) makes one respond mPacket pending, in every verify
state and whether ``PREEMPT_ENABLE`` is set or not. A further verify that
arrives before the respond has been sent is answered by the same respond. A
port reset clears a pending respond. The status crosses into the core through
``arn_sync`` and is taken into ``MM_STATUS`` once it has been stable for two
core cycles.

3.5.8 Counters
^^^^^^^^^^^^^^

The MAC merge counters of IEEE 802.3 clause 30 are given in the following
table. Every counter is 32 bits wide and wraps.

============================== ================ ======== ===========================================
Attribute                      Register         Domain   Counts
============================== ================ ======== ===========================================
aMACMergeFragCountTx           MM_FRAG_TX       port     continuation fragments sent (SMD-C mPackets)
aMACMergeHoldCount             MM_HOLD          core     rising edges of ``sch_mac_hold``
aMACMergeFrameAssErrorCount    MM_ASS_ERROR     port     receive, section 2
aMACMergeFrameSmdErrorCount    MM_SMD_ERROR     port     receive, section 2
aMACMergeFrameAssOkCount       MM_ASS_OK        port     receive, section 2
aMACMergeFragCountRx           MM_FRAG_RX       port     receive, section 2
============================== ================ ======== ===========================================

A counter of the port domain is reset only by the port reset, is kept as a
Gray code there and crosses into the core through ``arn_sync``. The hold
counter is reset by the core reset.

3.6 Transmit stop
-----------------

The buffer manager's reader can stop the transmit side of a port. It does so
to take a port whose line cannot drain out of its frame start limit, and to
park a preemptable frame when another frame must start (Arnhem-TSN Buffer
Manager, section 5.1). The stop and its acknowledgement form a four-phase
handshake. The signals are listed in the following table. All are in the
core domain.

====================== ===== ====== ===================================================
Signal                 Dir   Width  Description
====================== ===== ====== ===================================================
``bm_mac_stop``        in    1      Transmit stop, from a flop of the reader
``mac_bm_stopped``     out   1      Stop acknowledged: nothing from the transmit FIFOs
                                    is on the line and nothing can be started
``mac_bm_tx_enable``   out   1      ``TX_ENABLE`` of ``CONTROL`` as held in the core
                                    registers (section 4)
====================== ===== ====== ===================================================

``bm_mac_stop`` crosses into the port domain through ``arn_sync`` with two
stages. While the synchronized stop is high, no express or preemptable frame
is started and no suspended frame is resumed (section 3.5.3), and a cut of
the preemptable frame on the line is requested as by hold (section 3.5.4).
A frame that cannot be cut, because it was started with SMD-E or its rest is
too short, is sent to its end, and so is an express frame that is on the
line. Verify and respond mPackets are sent as usual. Once the stop has taken
effect, at most ``2M + 3`` data bytes of a frame started with SMD-S follow
on the line, with ``M`` the minimum fragment of section 3.5.4 and the
delivery condition of section 3.1. An express frame or a frame started with
SMD-E may still send up to ``MAX_FRAME`` bytes.

The report is a port-domain flop. It is set at an edge at which the
synchronized stop is high, the sequencer holds no mPacket from a transmit
FIFO, and the terminate of the last such mPacket has reached the pins. The
terminate reaches the pins one XGMII cycle after the sequencer ends its
mPacket, one cycle more when it spills into the next word, and one more in a
lane-4 start when it lies in the upper half of its word. The flop is cleared
at the first edge at which the synchronized stop is low. That is also the
first edge at which a frame may be started, and its start character reaches
the pins one cycle later. While the report is high, the line therefore
carries no byte of a frame or fragment from a transmit FIFO. The report
crosses into the core through ``arn_sync`` with two stages as
``mac_bm_stopped``. The port reset clears both flops, and the core reset
clears the core copy, so the report falls during either reset and rises
again after it while the stop stays high.

A low of ``bm_mac_stop`` shorter than two XGMII cycles can be missed by the
synchronizer, and the report then stays high. The reader must therefore keep
the stop low until it has seen ``mac_bm_stopped`` low, because a stop raised
again before that is never acknowledged by a new rise. ``arn_port_mac_checker``,
bound into every port MAC, asserts this rule in simulation.

The latencies of the handshake are given in the following table, in core
cycles from the core edge that changes ``bm_mac_stop`` to the first core
edge that samples the changed ``mac_bm_stopped``. The bounds follow from the
design at 450 MHz and 156.25 MHz. The stop takes effect at the latest at
the third XGMII edge after the core edge that raised it (19.2 ns), and a
frame may still be started at the second. The crossing back takes up to
three core edges. On a busy line the bound is given as the data bytes that
may follow once the stop has taken effect, and the latency adds those bytes
and their check at 8 bytes a cycle, the tail to the pins and the crossing.
The measured figures are the worst of each case of ``make unit-mac_tx``
(section 6), and a case that sweeps the stop over a frame gives the worst of
its steps.

============================================== ================= ===================================
Stop, case of ``make unit-mac_tx``             Bound             Measured
============================================== ================= ===================================
Idle line (``stop_idle``, 41 stops)            12                9 to 11
Release to the report low (every release)      12                11
Release to the start character at the pins     19.2 to 25.6 ns   19.2 to 25.3 ns
of an eligible frame (``stop_idle``, 40)
Last character at the pins to the report       3                 2
(``stop_tail``, 73 of 140 stops)
9,212-byte express frame (``stop_express``)    rest of the frame 3,320
Preemptable frame cut, ``ADD_FRAG_SIZE`` 0     ``2M + 3`` bytes  25 (400-byte frames, 37 steps)
and 3 (``stop_pmac``)                                            94 (1,000-byte frames, 87 steps)
Preemptable frame whose rest cannot be cut,    ``2M + 3`` bytes  40 (21 steps), 111 (46 steps)
``ADD_FRAG_SIZE`` 0 and 3 (``stop_pmac``)
Frame of ``2M + 3`` = 507 bytes from its start ``2M + 3`` bytes  183
(``stop_uncut``)
9,212-byte SMD-E frame (``stop_uncut``)        rest of the frame 3,320
Hold, then stop (``stop_hold``)                12                8
Stop, then hold, and both at once              ``2M + 3`` bytes  25, 25
(``stop_hold``)
``TX_ENABLE`` clear (``stop_tx_disabled``)     12                10
Again after a core reset (``stop_core_reset``) 3                 2
Again after a port reset (``stop_port_reset``) not derived       14
============================================== ================= ===================================

The acknowledgement after a port reset also waits for the reset
synchronizer of the port domain and for the stop to cross again.

4 Registers
===========

Offsets are byte addresses inside the MAC block of the port. Every register
is 32 bits wide. Bits not listed read as 0 and ignore writes. A read or write
of an offset not in the table answers with ``error`` set and reads 0. Writes
to read-only registers are ignored without error. A request is taken in the
cycle it arrives and answered with ``ready`` in the next cycle. The registers
are listed in the following table.

====== ================= ====== ========== ==============================================================
Offset Name              Access Reset      Description
====== ================= ====== ========== ==============================================================
0x00   CONTROL           RW     0x00000003 Bit 0 RX_ENABLE, bit 1 TX_ENABLE.
0x04   MAX_FRAME         RW     0x00002400 Bits 13:0, longest good frame in bytes, FCS included (9,216).
0x08   TX_THRESHOLD      RW     0x00000004 Bits 4:0, words in the FIFO that start a frame. 0 to 3 act as
                                           4, and values above 12 as 12 (section 3.2).
0x0C   STATUS            RO     0x00000000 Bit 0 a receive FIFO in the joint reset, bit 1 express transmit
                                           FIFO in the joint reset, bit 2 preemptable transmit FIFO in
                                           the joint reset.
0x10   RX_PORT_DROPS     RO     0x00000000 Bits 15:0, frames dropped at their SFD or SMD-S because
                                           receive was disabled, the FIFO was in the joint reset or
                                           the core's initialisation sweep had not ended (section 5).
                                           Wraps.
0x14   TX_STAMP_LOST     RO     0x00000000 Bits 15:0, transmit timestamps lost to a full queue. Wraps.
0x18   MM_CONTROL        RW     0x00000000 Bit 0 PREEMPT_ENABLE, bit 1 DISABLE_VERIFY, bits 3:2
                                           ADD_FRAG_SIZE (section 3.5).
0x1C   MM_VERIFY         RW     0x0000030A Bits 7:0 VERIFY_TIME in milliseconds, 1 to 128, bits 11:8
                                           VERIFY_LIMIT, 1 to 15.
0x20   MM_STATUS         RO     0x00000001 Bits 2:0 verify status (section 3.5.7), bit 4 preemption
                                           active, bit 5 preemptable frame busy.
0x24   MM_FRAG_TX        RO     0x00000000 aMACMergeFragCountTx.
0x28   MM_HOLD           RO     0x00000000 aMACMergeHoldCount.
0x2C   MM_ASS_ERROR      RO     0x00000000 aMACMergeFrameAssErrorCount.
0x30   MM_SMD_ERROR      RO     0x00000000 aMACMergeFrameSmdErrorCount.
0x34   MM_ASS_OK         RO     0x00000000 aMACMergeFrameAssOkCount.
0x38   MM_FRAG_RX        RO     0x00000000 aMACMergeFragCountRx.
0x3C   TX_UNDERRUNS      RO     0x00000000 Bits 15:0, transmit frames and fragments ended with an error
                                           character because their FIFO ran empty (section 3.2).
                                           Wraps.
====== ================= ====== ========== ==============================================================

``MAX_FRAME`` must lie between 64 and 9,216. The limits of ``TX_THRESHOLD``
come from the reader (Buffer Manager, section 5). It ranks a frame's next
words as a start until four have been issued, and the crossing of the write
pointer alone takes most of the time that one to three words give the line,
so its service bound (Buffer Manager, section 5.1) needs four words in hand
at the start. It may also leave three words of a 16-word transmit FIFO free,
so the head of a frame longer than the FIFO is only sure to reach 13 words,
and the upper limit keeps one word below that. The register reads back the
value written. A clear ``RX_ENABLE`` refuses new frames at their SFD and lets
a frame in progress finish. A clear
``TX_ENABLE`` starts no new frame, lets a frame in progress finish, and leaves
queued frames in their FIFOs. The core copy of ``TX_ENABLE`` is given to the
buffer manager as ``mac_bm_tx_enable`` (section 3.6).

The enables cross into the port domain through ``arn_sync`` with four stages,
and ``MAX_FRAME`` and ``TX_THRESHOLD`` through ``arn_sync`` with two stages,
bit by bit. The port domain takes a new ``MAX_FRAME`` only while it sees
``RX_ENABLE`` clear, and a new ``TX_THRESHOLD`` only while it sees
``TX_ENABLE`` clear. Software changes ``MAX_FRAME`` by clearing ``RX_ENABLE``,
writing the length and setting ``RX_ENABLE`` again, and ``TX_THRESHOLD`` the
same way with ``TX_ENABLE``. A value written while its enable is set takes
effect at the next such sequence. Because the enables cross with two more
stages than the values, the three writes may follow each other directly.
The port copies of every register value, the enables included, are reset by
the port reset and by the joint reset of the transmit FIFOs that a core reset
causes (section 5). The enable copies then start clear, so each value copy
takes the core's value, which crosses two stages ahead of its enable, before
its enable copy rises. After a port reset the port therefore uses the values
held in the core registers, and after a core reset their reset values.

``RX_PORT_DROPS`` and ``TX_UNDERRUNS`` count in the port domain and are reset
only by the port reset. They cross into the core as Gray codes through
``arn_sync``.

``PREEMPT_ENABLE`` and ``DISABLE_VERIFY`` cross into the port domain with
``TX_ENABLE`` through ``arn_sync`` with four stages, and ``ADD_FRAG_SIZE``,
``VERIFY_TIME`` and ``VERIFY_LIMIT`` with two stages. The port domain takes
the three values only while it sees ``PREEMPT_ENABLE`` clear, so software
writes them before it sets ``PREEMPT_ENABLE``. A ``VERIFY_TIME`` of 0 acts as
1 and values above 128 act as 128. A ``VERIFY_LIMIT`` of 0 acts as 1. The
reset values are a verify time of 10 ms and a verify limit of 3, the defaults
of IEEE 802.3. Preemption is off after reset.

``MM_STATUS`` bit 4 reads ``mac_sch_preempt_active`` and bit 5
``mac_sch_pmac_busy``. The counters are described in section 3.5.8.

5 Resets
========

The port domain is reset by ``xgmii_rst_n`` through ``arn_reset_sync``. The
core side uses ``core_rst_n`` as given. ``init_done`` is high once the core's
initialisation sweep after a core reset is done. The MAC registers it in the
core domain and passes it to the port domain through a two-stage
``arn_sync``, and receive refuses frames at their start while the port domain
sees it low. Each of the four FIFOs resets both its
sides together through its own handshake. The toggles, counters and queues
that must stay in step with a FIFO (receive start and refused toggles with
the timestamp FIFO, transmit stamp toggle with the tag FIFO and the
complete-frame count) are reset on both sides by that FIFO's joint reset,
through a reset synchronizer fed by the domain reset and the FIFO's
``wr_in_reset`` or ``rd_in_reset``.

The effect of a reset of one domain alone is given in the following table.

============ =====================================================================================
Reset        Effect
============ =====================================================================================
Port reset   The port logic clears and the transmit output goes to idle at once, which cuts a
             frame on the line. All four FIFOs and their timestamp and tag FIFOs are emptied.
             If the core has taken the start word of a receive frame and not its last word, its
             channel presents one extra last word coded ``RX_ABORT`` (1 byte, data 0).
             While a transmit FIFO is in the joint reset its writes are taken and discarded and
             ``mac_bm_tx_free`` reads the full depth. After the reset the channel discards words
             up to the next start word, so no frame tail is sent. Frames still queued in the core
             are sent after the reset.
Core reset   Registers and all core state return to reset values. The FIFOs reset as above, and
             the joint reset of the transmit FIFOs resets the port copies of the registers, so
             the port uses the reset values after it. A transmit frame in progress is ended
             with an error character (0xFE) and a terminate in the next lanes, then idle. A
             receive frame in progress when the receive FIFOs enter the joint reset is lost
             with the FIFO contents. Every frame whose SFD or SMD-S arrives from then until the
             port sees ``init_done`` high is dropped whole and counted in ``RX_PORT_DROPS``.
============ =====================================================================================

A reset in the middle of a preempted frame ends it on the transmit side in
the following way, so that no fragment ever continues a frame whose earlier
fragments the partner did not receive in order.

============ =====================================================================================
Reset        Effect on an open preemptable frame
============ =====================================================================================
Port reset   A fragment on the line is cut at once by idle, which the partner receives as an
             errored mPacket. The frame is abandoned, the frame count returns to 0, a pending
             respond is dropped and verification restarts from INITIAL (DISABLED while
             ``DISABLE_VERIFY`` is set). The words of the frame are
             flushed with the FIFO, so no continuation fragment of it is ever sent. The next
             preemptable frame starts with SMD-S once preemption is active again.
Core reset   A fragment on the line is ended with an error character and a terminate, like an
             express frame. A suspended frame is abandoned without any further mPacket.
             ``PREEMPT_ENABLE`` returns to 0, so preemptable frames are sent whole with SMD-E
             and verification restarts when software enables preemption again. The first
             frame started with SMD-S after that makes the partner discard the open
             reassembly.
============ =====================================================================================

Buffer accounting stays exact in both cases, because the core counts a
transmit FIFO's words only through ``mac_bm_tx_free``, which reads the full
depth during the joint reset, and an abandoned frame's words are discarded
in the port domain as for a frame cut without preemption.

The transmit stamp toggle is the exception in the port domain. It is not
reset by the port reset, because the core side would see its fall as a frame
start before it enters the joint reset. It is cleared only while
``rd_in_reset`` is high and the port domain sees ``wr_in_reset`` high through
``arn_sync``, when both sides of the FIFO are held. The core side leaves the
joint reset after that, and no frame can start before the core has written
one, so the core never sees an edge without a frame. Nothing in either domain
relies on initial values.

6 Verification
==============

The unit testbench (``make unit-mac``, top ``tb_mac``) drives XGMII with
frames of every length from 64 to 9,216 bytes on the express channel,
checked word by word at the core against an independent bitwise CRC-32, and
with both start lanes and gaps of 5 to 12 bytes. It covers bad FCS, runts,
oversized frames, an error character and a new start inside a frame, a
maximum length of 1,518 bytes, and a stalled core. Refused frames are
counted against the overflow pulses, and cut frames must end with
``RX_OVERFLOW``. On transmit it checks preamble, SFD, data, FCS, start lanes
and gaps, the average gap of 12 bytes under full load, the start threshold
(also at 14, 15, 16, 17 and 31 with the writer leaving three words of each
FIFO free, for single frames of 1,000 bytes and for mixed sizes at full load,
and at 0 to 3 with the first four words of every frame written 40 core cycles
apart, where no frame may start on fewer than four written words unless its
last word was written)
and the transmit timestamps, each matched to the start word that it left the
FIFO with. A stamp for a frame whose start word never left a FIFO fails the
test, and so does any change of a stamp toggle other than for such a start
word or while the core side is held in the joint reset. Port and core resets in mid-frame in both directions are checked for
phantom, replayed or truncated frames, and receive timestamps are checked
against the SFD time of their own frame. After a core reset alone the MAC
must use the reset values of ``MAX_FRAME`` and ``TX_THRESHOLD`` again. With
frames arriving across a core reset and a sweep of 3,000 core cycles, no
frame that started before the end of the sweep may reach the core, every
frame that starts more than 40 ns after it must, and ``RX_PORT_DROPS`` must
count the frames refused in between. The core runs at 450 MHz, and XGMII
at 156.25 MHz and 100 ppm fast. The testbench drives the port times with the
time of the previous core edge in picoseconds, which gives the latencies of
sections 2.5 and 3.4 and checks every stamp against them.

In ``make unit-mac`` the gap under full load averaged 12.0 bytes (3,950 bytes
over 329 gaps), and the shortest gap was 9 bytes.

The MAC merge transmit testbench (``make unit-mac_tx``, top ``tb_mac_tx``)
decodes every mPacket at the pins from section 3.5.1 and reassembles
preemptable frames with its own bitwise CRC-32. It checks the delimiters, the
frame and fragment counts, the mCRC of every non-final fragment and of every
verify and respond mPacket, the FCS of every frame, the order of every frame
in its class, the cut rule of section 3.5.4 on every cut, a gap of at least
9 bytes after every mPacket and a lane 0 start after every gap of 16 bytes or
more. Throughout, it fails every mPacket from a transmit FIFO that is on the
pins while the port-domain stopped report is high or that starts more than
32 ns after the stop rose, a report that falls under the stop outside a
reset, and a report still high 12 core cycles after the release. After every
write of ``CONTROL``, ``mac_bm_tx_enable`` must equal ``TX_ENABLE``. Its
cases are listed in the following table.

=========================== ===================================================================
Case                        Stimulus and check
=========================== ===================================================================
``merge_registers``         Reset values of the merge registers.
``inactive_whole``          Preemption off, mixed traffic: every frame whole with SMD-E.
``verify_fail``             ``VERIFY_TIME`` 1 ms, limit 3, no respond: three verify mPackets
                            1 ms apart, FAILED, preemptable frames whole, no preemption.
``verify_succeed``          One respond mPacket on XGMII receive after the first verify gives
                            SUCCEEDED and preemption active. A respond while no verify waits
                            is ignored.
``respond``                 Two verify mPackets driven on XGMII receive while ``TX_ENABLE``
                            is clear give one respond when it is set again, and a later verify
                            another.
``verify_disabled``         ``DISABLE_VERIFY`` gives DISABLED, preemption active, no verify.
``cut_boundary``            Hold from the start of a frame of ``2M + 4`` bytes cuts it once
                            after byte ``M + 3``, the last permitted point, and a frame of
                            ``2M + 3`` bytes is sent whole, for ``ADD_FRAG_SIZE`` 0 and 1.
``resume_starved``          Five words of a 1,000-byte frame written, hold from its start
                            cuts it after byte 63 and is released at once: no continuation
                            on the three words in hand for 200 core cycles, and the frame
                            whole once its sixth word is written.
``hold_release``            Under hold, express frames pass and no preemptable frame starts,
                            and all start after the release.
``mixed``                   Four rounds of 40 preemptable frames of 60 to 9,212 bytes with
                            up to three express frames each, random hold pulses, every
                            ``ADD_FRAG_SIZE``. ``MM_FRAG_TX`` and ``MM_HOLD`` against the
                            counts seen.
``report``                  Throughout ``mixed``, ``mac_sch_pmac_busy`` and
                            ``mac_sch_pmac_sent`` against the pins (section 3.5.6).
``report_ended``            300 back-to-back preemptable frames of 64 bytes, then 60 frames
                            of 64 to 1,500 bytes with express frames and hold pulses
                            for each ``ADD_FRAG_SIZE``: ``mac_sch_pmac_ended`` at every core edge
                            no higher than the frames ended at the pins and no lower than
                            those of 64 ns before, equal to the frames sent after each run,
                            and ``mac_sch_add_frag_size`` equal to the value set.
``port_reset_suspended``    Port reset while a frame is suspended: no continuation, the next
                            SMD-S carries frame count 0, later frames intact and none aborted.
``port_reset_on_line``      Port reset while a fragment is on the line: the fragment is cut,
                            the frame abandoned, later frames intact and none aborted.
``core_reset_on_line``      Core reset while a fragment is on the line: the fragment ends with
                            an error character, the frame is abandoned, later frames intact
                            and none aborted.
``core_reset_suspended``    Core reset while a frame is suspended and an express frame is on
                            the line: the express frame ends with an error character, no
                            continuation follows, status INITIAL, later frames intact and the
                            next SMD-S frame whole.
``stop_idle``               41 stops on an idle line at varied clock phases, each acknowledged
                            within its bound (section 3.6). Frames queued under the stop wait
                            for the release, and a verify from the partner is answered while
                            stopped. 40 releases are timed to the start character of an
                            eligible 64-byte express frame.
``stop_express``            Stop after the start of a 9,212-byte express frame: the frame ends
                            whole before the acknowledgement, and the frames behind it wait.
``stop_pmac``               Stop raised one slice later at each step over a preemptable frame,
                            400 bytes at ``ADD_FRAG_SIZE`` 0 and 1,000 bytes at 3. The first
                            step cuts at the first permitted point, the cut never moves back
                            and lies at most 64 bytes after the byte on the pins at the stop,
                            and once the rest cannot be cut the frame is sent whole. No
                            continuation is sent before the release.
``stop_uncut``              A frame of ``2M + 3`` bytes at ``ADD_FRAG_SIZE`` 3 and a 9,212-byte
                            SMD-E frame with preemption off, each stopped from its start, are
                            sent whole before the acknowledgement.
``stop_tail``               Short stops at random times over back-to-back frames of random
                            lengths on both channels. A stop that waited for an mPacket is
                            acknowledged within three core cycles of its last character.
``stop_hold``               Hold then stop, stop then hold, and both at once: one resume, only
                            after both are low, and an express frame passes the hold once the
                            stop is released.
``stop_release``            A cut by the stop that leaves three words in hand is not resumed
                            for 200 core cycles after the release, and frames whose first
                            three words were written under the stop do not start at the
                            release. All are whole after their fourth word.
``stop_tx_disabled``        ``TX_ENABLE`` clear: ``mac_bm_tx_enable`` low, the stop is
                            acknowledged, a suspended frame resumes only after the release and
                            the queued frames only once ``TX_ENABLE`` is set.
``stop_core_reset``,        Core reset and port reset while a frame is parked by the stop: the
``stop_port_reset``         frame is abandoned, the report falls with the reset and rises again
                            under the stop, and nothing is sent until the release.
=========================== ===================================================================

The link testbench (``make unit-mac_link``, top ``tb_mac_link``) connects two
port MACs back to back. Both verify each other with ``VERIFY_TIME`` 1 ms and
must reach SUCCEEDED, and one then sends 60 preemptable frames of 60 to 9,212
bytes and about 110 express frames under random hold. Every frame must leave
the partner's receive channel of its class intact, in order and coded
``RX_OK``, and ``MM_FRAG_RX`` of the receiver must equal ``MM_FRAG_TX`` of the
sender.

In ``make unit-mac_tx`` the largest lag of ``mac_sch_pmac_sent`` behind the
pins was 43.8 ns over 86,545 checks, against the limit of 64 ns.

The MAC merge receive testbench (``make unit-mac_rx``, top ``tb_mac_rx``)
drives ``arn_mac_rx`` with mPackets built from sections 2.6 to 2.10, in both
start lanes and with gaps of 5 to 12 bytes. A reference model of section 2.8
judges every check value with its own bitwise CRC-32. Every frame on both
channels is compared with the model, byte by byte when it is good and by its
code otherwise, and its timestamp is checked against the time of its SFD or
SMD-S with the latency of section 2.5. After each phase the four merge
counters, ``RX_PORT_DROPS`` and the verify and respond pulses are compared
with the model. The core takes a word in 90 % of its cycles unless a phase
says otherwise. The phases are listed in the following table.

=========================== ===================================================================
Phase                       Stimulus and expected result
=========================== ===================================================================
``mixed``                   160 express frames and preemptable frames of 64 to 1,518 bytes in 1
                            to 9 fragments, up to two express frames between fragments, two
                            frames of 9,216 bytes, fragments of one byte and gaps of 5 bytes.
                            Every frame intact and in order per channel.
``verify``                  Good verify and respond, bad mCRC, an FCS in place of the mCRC,
                            59 and 61 data bytes, non-zero data, an error character, and a
                            verify and a respond between two fragments of an open frame.
``MM-A``                    Continuations with fragment counts 0 to 3 lost, the next one
                            carries the expected count. ``RX_FRAGMENT``.
``MM-B``                    Partner reset while a frame is suspended and the next SMD-S lost,
                            so its continuation matches the open frame. ``RX_FRAGMENT``.
``port reset``              Port reset while a frame is suspended. ``RX_ABORT``, counters
                            cleared, the frame's continuations find no frame open.
``core reset``              Core reset while a frame is suspended. The continuations find no
                            frame open and later frames are intact.
``MM-C``                    3,000 idle cycles and five express frames while a frame is
                            suspended. The frame is delivered whole.
``MM-D``                    Final fragment lost, express frames, then a new SMD-S. The open
                            frame ends with ``RX_FRAGMENT`` and the new frame is intact.
``errors``                  Bad mCRC in a continuation and in the SMD-S fragment, SMD-C with
                            no frame open, a skipped fragment count, wrong fragment and frame
                            counts, bad final CRC with and without fragments, an error
                            character in a continuation, unknown SMD and fragment count codes
                            between fragments, runts and an empty continuation.
``length``                  ``MAX_FRAME`` of 1,518 with frames of 1,518 and 1,519 bytes in
                            fragments, 2,004 bytes in four fragments and 3,004 bytes whole.
``disabled``                ``RX_ENABLE`` clear while a frame is open. Its continuation is
                            taken, and two SMD-S mPackets and four express frames are refused. A
                            refused SMD-S ends another open frame with ``RX_FRAGMENT``.
``stall``                   Preemptable channel not read, then read in 5 % of cycles, with
                            whole frames and then with frames in 1 to 5 fragments. Frames
                            refused whole against the overflow pulses, cut frames end with
                            ``RX_OVERFLOW``, the rest intact, and the continuations of a
                            refused frame counted in aMACMergeFrameSmdErrorCount.
``final``                   40 preemptable frames with express frames after all errors.
=========================== ===================================================================

In ``make unit-mac_rx`` 757 express and 254 preemptable frames were checked,
with 1,006 timestamps. In ``stall`` 47 frames were refused whole, and 5
fragmented frames were cut by the full FIFO during their reassembly.

6.1 Fragment order proofs
--------------------------

Two SymbiYosys harnesses check the order of fragments, one on each side of
the merge sublayer. Each task is run with ``make formal-<unit>.<file>.<task>``
and stops after 10 minutes, which fails it.

The receive harness (``dv/unit/mac_rx/formal``, ``mm_rx.sby``) runs the
reassembly and leaves headers, slices and check values free within the
decode's timing. The decode starts every mPacket with a header word that
carries no slice, so the harness allows a header only after a cycle without
a slice since the last header. It keeps this rule as two flags, which hold
for mPackets of any length. The CRC is held at its start value, as in the
transmit harness, and the check values stay free, so every outcome of every
check remains reachable. The harness asserts that a continuation is appended
only to an open frame with the expected fragment and frame counts, that no
frame is opened over an open one, that the output queue never overflows,
and that the reassembly's open flag and counts agree with a shadow model
and its queue pointers with its queue count.

An earlier form of the harness counted cycles and slices since the last
header, up to 15 and 14, and dropped the rule once the counts stopped. The
unbounded proof then found an overflow of the output queue after an
mPacket of 15 slices followed at once by a header, which the decode cannot
produce. The tasks are listed in the following table, with the CPU time of
one run of each make target on a machine shared with other jobs.

================================== ====== =========== ==================================
Make target                        Depth  Engine      Result
================================== ====== =========== ==================================
``make formal-mac_rx.mm_rx.prove`` none   abc pdr     PASS, all 10 assertions, 1.6 CPU s
``make formal-mac_rx.mm_rx.bmc``   12     smtbmc      PASS, 1.2 CPU s
                                          yices
``make formal-mac_rx.mm_rx.cover`` 16     smtbmc      PASS, both points reached, in steps
                                          yices       5 and 10, 1.2 CPU s
================================== ====== =========== ==================================

The transmit harness (``dv/unit/mac_tx/formal``, ``mm_tx.sby``) runs
``arn_mac_tx`` with its preemptable queue and line register. Frames arrive
freely on both channels. Once a frame's start word is taken every further
word is ready at once, as from a FIFO that holds the whole frame. Hold and
the transmit stop are free in every cycle, ADD_FRAG_SIZE is free and
constant, preemption is
active, ``TX_ENABLE`` is set, and no verify or respond mPacket is pending.
Every data byte is 0 except the last byte of each frame, which names its
channel, so the decode finds the end of every frame without counting bytes.
The CRC module is replaced by one that keeps its initial value, so every FCS
reads 0x00000000 and every mCRC 0x0000FFFF on the line. The harness decodes
XGMII lane by lane, in both start lanes, and asserts the following.

* Every preemptable frame starts with SMD-S of the next frame count, and
  no SMD-S appears while a preemptable frame is open.
* A continuation follows only a suspended frame, with the SMD-C of that
  frame's count and the fragment counts 0, 1, 2, 3, 0 and so on, without a
  gap or a repeat.
* Only express frames and idle appear between two fragments of one frame.
* A fragment that ends before the last byte of its frame ends with the
  mCRC, and the fragment that holds the last byte with the FCS, and no byte
  follows the last byte of a frame in its mPacket.
* An express frame holds its whole frame and ends with the FCS.
* No error character, unknown delimiter or other control character appears.
* No start character reaches the pins if the stop was high at the edge
  that decided the start, two edges before.
* The pins carry only idle while the stopped report is high.

The tasks are listed in the following table, with the CPU time of one run
of each make target on a machine shared with other jobs.

====================================== ====== =========== =================================
Make target                            Depth  Engine      Result
====================================== ====== =========== =================================
``make formal-mac_tx.mm_tx.bmc``       18     abc bmc3    PASS, 54 CPU s
``make formal-mac_tx.mm_tx.cover``     20     btor        PASS, reached in step 14,
                                              btormc      28 CPU s
``make formal-mac_tx.mm_tx.cover_two`` 48     btor        PASS, reached in step 47,
                                              btormc      17 CPU s
====================================== ====== =========== =================================

The bounded task and the first cover use the short frames, express frames
of 60 to 64 bytes and preemptable frames of 60 to 128 bytes, so that a frame
of 124 to 128 bytes may be cut once with ADD_FRAG_SIZE 0. The first cover
shows that a fragment is cut and ended with the mCRC within its depth. The
second cover (``cover_two``) sends preemptable frames of 124 bytes back to
back with hold high exactly while a preemptable fragment is sent and the
stop low, and counts
preemptable frames that end in a continuation. Two such frames are complete
on XGMII in step 47, so a bound that covers two whole fragmented frames is
47 cycles. The bounded task stops at 18 cycles, which covers the first
fragment of a frame and the mPackets around it, because its run time grows
steeply with depth. It therefore does not meet the bound of 47 cycles, and
no k-induction or PDR proof of the transmit harness has finished (known-issues
list). The second cover checks reachability only from step 44 on
(``skip 44``), to keep its run time short.

The CRC values themselves, the cut rule of section 3.5.4, port and joint
resets, a cleared ``TX_ENABLE``, changes of preemption and verify and
respond mPackets are outside this proof. They are checked by
``make unit-mac_tx`` (section 6). The order properties are also asserted in
every simulation by ``arn_mm_tx_checker``, which is bound into every
``arn_mac_tx``. It judges the mPackets where the sequencer hands them to the
line register, from their delimiters, ends and check kinds, and adds that a
preemptable frame starts only while no frame is open, with SMD-S while
preemption is active. The rules of the transmit stop (section 3.6) are
asserted by ``arn_mac_tx_stop_checker``, bound into every ``arn_mac_tx`` as
well: no start or resume under the synchronized stop, the report high only
once the last FIFO mPacket has left the pins, raised only under the stop and
kept while it lasts, and both low in the port reset. ``arn_port_mac_checker``
adds the reader's rule of section 3.6 and a low ``mac_bm_stopped`` in the
core reset. The checks on
characters and on bytes after the last
byte of a frame are made only by the proof, because a reset in simulation
legally ends an mPacket with an error character.

