=====================================
Arnhem-TSN Interface Specification
=====================================

1 Ports
=======

The switch is one module, ``arn_switch``. Its ports are listed in the
following table. Buses that repeat per port are packed arrays indexed by
port, and the build defines of the architecture description, section 2, set
``NUM_PORTS``.

========================= ===== ============ =========== ======================================
Signal                    Dir   Width        Clock       Description
========================= ===== ============ =========== ======================================
``core_clk``              in    1            core        Core clock, 450 MHz
``core_rst_n``            in    1            async       Core reset, active low
``xgmii_clk[p]``          in    1            port        XGMII clock of port p, 156.25 MHz
``xgmii_rst_n[p]``        in    1            async       Reset of port p, active low
``xgmii_rxd[p]``          in    64           port        XGMII receive data, lane 0 in bits 7:0
``xgmii_rxc[p]``          in    8            port        XGMII receive control, one bit per lane
``xgmii_txd[p]``          out   64           port        XGMII transmit data
``xgmii_txc[p]``          out   8            port        XGMII transmit control
``s_axil_*``              --    32-bit data  core        AXI4-Lite slave, 24-bit byte address
``s_axis_cpu_*``          in    64-bit data  core        AXI4-Stream from the CPU
``m_axis_cpu_*``          out   64-bit data  core        AXI4-Stream to the CPU
``irq``                   out   1            core        Interrupt, level, active high
========================= ===== ============ =========== ======================================

Every output is driven from a register in its own clock domain. Every input
is sampled on the rising edge of its clock.

1.1 XGMII
---------

Each port follows the 64-bit XGMII of IEEE 802.3 clause 46 at 156.25 MHz,
with two 32-bit columns in one clock. Lane 0 is the first byte on the wire.
A frame starts with the start character in lane 0 or lane 4, followed by six
preamble bytes and the SFD, and ends with the terminate character in any
lane. The transmit side keeps an average inter-packet gap of 12 bytes using
the deficit idle count and never less than 9 bytes.

1.2 AXI4-Lite
-------------

The configuration slave has independent address, write data and response
channels, and accepts one outstanding write and one outstanding read at a
time. A write is accepted when both its address and data have arrived, in
either order. Registers are 32 bits wide and word aligned. The responses are
as follows.

================================================ ===========================================
Access                                           Response
================================================ ===========================================
Any register or table window of a mapped block   OKAY
Address with bits 1:0 set                        As the word, bits 1:0 ignored
Write to a read-only register                    OKAY and no effect. SLVERR in the Time
                                                 Base, Buffer Manager, Queue Manager and
                                                 Egress Scheduler blocks.
Unknown offset inside a mapped block             SLVERR
Write with ``wstrb`` other than ``4'b1111``      SLVERR, no effect
Table access not answered in 256 core cycles     SLVERR
Address outside every block (section 5)          DECERR
================================================ ===========================================

``awprot`` and ``arprot`` are ignored.

1.3 CPU streams
---------------

Both CPU streams carry whole Ethernet frames without FCS, in the byte order
of AXI4-Stream (byte 0 of the frame in ``tdata[7:0]`` of the first beat).
``tkeep`` is all ones on every beat except the last, where it is a
contiguous run from bit 0. ``tuser`` is sampled on the first beat of a frame
and ignored on the others. A frame from the CPU shorter than 60 bytes is
dropped and counted. One longer than 9,212 bytes is cut, ends as oversize
and is dropped by forwarding. The fields of ``s_axis_cpu_tuser``
(``cpu_in_user_t``) are listed below.

=========== ===== ============================================================
Field       Bits  Meaning
=========== ===== ============================================================
directed    0     Send to ``port`` with class ``tclass``, bypassing the lookup
port        4:1   Egress port of a directed send
tclass      7:5   Traffic class of a directed send
ts_request  8     Report the egress timestamp of a directed send
tag         16:9  Tag returned with the egress timestamp
=========== ===== ============================================================

The fields of ``m_axis_cpu_tuser`` (``cpu_out_user_t``) are held for the
whole frame and are listed below.

============= ====== =========================================================
Field         Bits   Meaning
============= ====== =========================================================
ingress_port  3:0    Port on which the frame arrived
trap_reason   7:4    0 forwarded, 1 reserved multicast, 2 PTP EtherType
ns            39:8   Ingress timestamp, nanoseconds
sec           87:40  Ingress timestamp, seconds
============= ====== =========================================================

2 Forwarding
============

This section defines which copies of a frame leave on which ports. The
reference model follows it.

2.1 Classification
------------------

Byte offsets count from the first byte of the destination address. Every
frame is classified from its first 32 bytes as follows.

* The destination address is bytes 0 to 5 and the source address bytes 6
  to 11.
* If bytes 12 and 13 hold 0x8100 the frame is tagged. Its PCP, DEI and VID
  come from bytes 14 and 15, and the EtherType follows at byte 16. A VID of 0
  (a priority tag) is replaced by the ingress port's PVID.
* An untagged frame takes the ingress port's PVID and default priority, with
  DEI 0.
* If the EtherType is 0xF1C1 the frame carries an R-tag. Its sequence number
  is bytes 4 and 5 of the R-tag, and the EtherType follows the R-tag.
* The traffic class is the ingress port's priority-to-class table entry for
  the frame's priority.

A priority-tagged frame counts as tagged. The PTP trap rule checks the
EtherType that follows the VLAN tag and the R-tag, if present.

2.2 VLAN membership and lookup
------------------------------

The VLAN table holds, for each of the 4,096 VIDs, a member mask, an
untagged mask (both ``NUM_PORTS + 1`` bits, the CPU port included) and a
learning enable. A frame whose ingress port is not a member of its VLAN is
dropped and counted. The destination set of a member frame is found as
follows.

* The FDB is searched for {VID, destination address} as it stands when the
  frame's first word arrives. A hit gives one destination port.
* A miss, and every frame to a group address, is flooded to every member of
  the VLAN.
* The ingress port is always removed from the destination set, and so is
  every port that is not a member of the VLAN. A frame left with no
  destination is dropped and counted.

2.3 Learning and aging
----------------------

A frame updates the FDB only when it has been received whole without error
and was not dropped by the VLAN check, and only at the end of the frame. The
update happens if its source address is not a group address, the VLAN's
learning is enabled and the ingress port's learning is enabled. Frames from
the CPU port are never learned. An entry for {VID, source address} that does
not exist is created with the ingress port. An existing dynamic entry takes
the ingress port and is marked recently used. A static entry is never
changed by learning.

The decision is taken from the FDB as it stands when the frame's first word
is looked up, so a frame whose source entry is static, or already points to
its ingress port and is marked recently used at that time, does not update
the FDB. A delete or an aging step that falls between the frame's first and
last word is therefore not undone by that frame.

Each dynamic entry is removed after it has gone unused for between one and
two aging periods, and never earlier than one period. Static entries never
age.

2.4 Traps
---------

Two trap rules send frames to the CPU port. A trapped frame takes the CPU
port in addition to, or instead of, its forwarding result.

============================= =========================== =========================
Rule                          Match                       Reset action
============================= =========================== =========================
Reserved multicast            DA 01-80-C2-00-00-0x, the   Redirect, all 16 enabled
                              low nibble enabled in a
                              16-bit mask
PTP                           EtherType 0x88F7            Redirect
============================= =========================== =========================

A redirected frame goes to the CPU port alone, whatever its VLAN. A copied
frame is forwarded as usual and also goes to the CPU port. The reserved
multicast rule is checked first. Trapped frames are not learned, and frames
from the CPU port are never trapped. A copied frame that fails the VLAN check
still goes to the CPU port and is not counted as a VLAN drop.

2.5 Frames from the CPU
-----------------------

A directed frame goes to the one port and class given in its ``tuser``,
bypassing the VLAN check and the lookup, and leaves unedited. Other frames
from the CPU are forwarded as if they had arrived on port ``NUM_PORTS`` with
its PVID, and are never learned.

3 Queueing and editing
======================

Every egress port, the CPU port included, has eight class queues, and the
copies in one queue leave in the order in which their frames completed. A
write of PRIORITY_MASK or of the port's PMAC_MASK can move a queue to a frame
FIFO that is expanded earlier, and then copies that complete after the write
can overtake copies of the same queue that completed before it (Arnhem-TSN
Queue Manager, section 2).

Copies to the CPU port and directed frames leave unedited. Every other copy
is edited for its egress port as the following table states. The PCP written
into a tag is the egress port's remapping of the frame's priority.

============ ================================== ============================
Arrived      Egress port in the untagged mask   Egress port not in the mask
============ ================================== ============================
Untagged     Unchanged                          Tag added with the VID
Tagged       Tag removed                        Tag rewritten with the VID
============ ================================== ============================

A frame whose data would be shorter than 60 bytes after editing is padded
with zero bytes to 60 bytes before the FCS.

4 Clock domains and reset
=========================

The core and every port have their own clock and reset. A reset of one
domain alone has the effects listed below.

=========== ==================================================================
Reset       Effect
=========== ==================================================================
Port p      The MAC of port p clears. Both sides of its FIFOs and timestamp
            FIFOs are reset together. A frame that port p was receiving is
            dropped. A frame that it was sending is cut on the wire, and the
            core reads and discards the rest of it. Frames queued for port p
            stay queued and are sent after the reset. The MAC then uses the
            values held in its core registers.
Core        Every core register, table and counter returns to its reset
            value, every port MAC uses the reset values of its registers
            again, and every queued frame is lost. A frame that a port was
            sending ends with an error character. A frame that a port was
            receiving is lost. Every frame whose start arrives after that
            and before the end of the initialisation sweep is dropped whole
            and counted in the port's ``RX_PORT_DROPS`` (Port MAC, section
            4). A frame whose start arrives more than 40 ns after the end of
            the sweep is received. ``RX_PORT_DROPS`` and ``TX_UNDERRUNS``
            count in the port domain and keep their values.
=========== ==================================================================

A port reset keeps the frames in the port's queues, but a frame already
read into the port's transmit FIFO is lost whether or not it had started on
the wire. A frame whose start arrives while the joint reset of the port's
FIFOs is still in progress, which ends at most 200 ns after the port reset is
released, is dropped. Every later frame is received. A core reset in the
middle of a frame on ``m_axis_cpu`` cuts it without ``tlast``, and the next
frame starts cleanly after the sweep.

After the core reset ends, the initialisation sweep clears the tables and
fills the free lists. ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready`` and ``s_axis_cpu_tready`` stay low until it is done, so an
access in the first cycle after reset waits and then completes normally.

5 Address map
=============

The AXI4-Lite address space is divided into blocks of 64 KiB, one per unit,
as the following table shows. Each block's registers are listed in section 6.

=========================== ============================ ===================================
Block                       Base                         Contents
=========================== ============================ ===================================
Management                  0x00_0000                    Identification, interrupts, CPU
                                                         port, egress timestamp FIFO
Time base                   0x01_0000                    PTP clock and delay registers
Forwarding                  0x02_0000                    Port settings, VLAN table, FDB
Buffer manager              0x03_0000                    Reservations and thresholds
Queue manager               0x04_0000                    Queue settings and status
Egress editor               0x05_0000                    PCP remapping
Statistics                  0x06_0000                    Counters
Stream filtering            0x07_0000                    Stream gates, meters, blocked
                                                         filters
FRER                        0x08_0000                    Sequence generators, recovery
                                                         functions
Port MAC p                  0x10_0000 + p x 0x1_0000     Port MAC settings and status
Egress scheduler p          0x20_0000 + p x 0x1_0000     Scheduler settings and status
=========================== ============================ ===================================

6 Registers
===========

The registers, table windows and behaviour of each block are specified in
the block's own register document, as the following table lists. Each of
them gives every register's offset, access and reset value, the block's
table windows with their worst-case wait, and the outcome where two requests
meet on one resource.

=============================== ==========================================
Block                           Document
=============================== ==========================================
Management                      Management
Time base                       Time Base
Forwarding                      Forwarding
Buffer manager                  Buffer Manager
Queue manager                   Queue Manager
Egress editor                   Egress Editor
Statistics                      Statistics
Port MAC p                      Port MAC
Egress scheduler p              Egress Scheduler
=============================== ==========================================

The behaviour of the RAM and clock-crossing wrappers, including the latency
of the joint reset, is given in Common Wrappers.
