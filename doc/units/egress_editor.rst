=====================================
Egress Editor
=====================================

1 Design
========

``arn_egress_editor`` is one pipeline shared by every transmit channel. The
reader issues at most one cell a cycle on ``bm_edit_valid``, and the channels
are interleaved word by word. Each channel keeps its carry bytes, its byte
offset and its frame state in registers, so a word of any channel can follow a
word of any other. The editor writes each output word into the channel's
transmit FIFO on the shared ``edit_tx_word`` bus, with one strobe per channel
(``edit_mac_valid[p][0]`` express, ``edit_mac_valid[p][1]`` preemptable,
``edit_mgmt_cpu_valid`` for the CPU channel), and repeats the strobe on
``edit_bm_tx_write``.

The unit is built from the following modules.

===================== ======================================================
Module                Function
===================== ======================================================
``arn_edit_regs``     PCP remap registers on the register bus
``arn_edit_header``   Input register, tag decode and rewrite of the start word
``arn_edit_align``    Per-channel realignment, padding, tail word, statistics
``arn_edit_pkg``      Internal types
===================== ======================================================

2 Edits
=======

The edit comes from ``desc.edit`` on the start word, and the egress port is
``channel / 2``. Frames on the CPU channel pass unedited. Byte offsets count
from the first byte of the destination address. The VLAN actions are listed in
the following table. The TCI written is ``{remap[port][pcp], dei, vid}``.

================ ===================================================================
Action           Effect
================ ===================================================================
``VLAN_NONE``    Frame unchanged. A tag already at byte 12 (0x8100) is kept.
``VLAN_ADD``     TPID 0x8100 and the TCI inserted at byte 12
``VLAN_STRIP``   Bytes 12 to 15 removed
``VLAN_REWRITE`` Bytes 14 and 15 replaced by the TCI, bytes 12 and 13 kept
================ ===================================================================

The R-tag position in the arriving frame is byte 16 when the VLAN action is
``VLAN_STRIP`` or ``VLAN_REWRITE``, or ``VLAN_NONE`` on a frame with a tag at
byte 12, and byte 12 otherwise. The
R-tag actions are listed in the following table.

================ ===================================================================
Action           Effect
================ ===================================================================
``RTAG_KEEP``    Nothing
``RTAG_INSERT``  EtherType 0xF1C1, two zero bytes and ``rtag_seq`` (high byte first)
                 inserted after the output VLAN tag, or at byte 12 without one
``RTAG_STRIP``   The six bytes at the R-tag position removed if they start with
                 0xF1C1, otherwise nothing
================ ===================================================================

A frame therefore grows or shrinks by up to ten bytes. A frame shorter than 60
bytes after editing is padded with zero bytes to 60. Bytes of an input word
beyond its ``bytes`` count are never copied to the output.

3 Timing
========

The pipeline has three register stages. A word that completes an output word
is written into the transmit FIFO three cycles after it appears on
``bm_edit_valid``. Because a shrinking frame needs bytes of the next input word
to fill an output word, its output runs one input word behind, and a growing
frame needs one more output word than it has cells. In both cases the frame
needs a write slot after its last cell. The editor takes the cycle after the
last cell of such a frame, and the reader must leave that cycle idle. Let
``L`` be the frame length, ``d`` the length change of its edit, ``W(n)`` the
number of words of ``n`` bytes and ``L' = max(60, L + d)``. The cycle is
needed when either of the following holds.

* ``d > 0`` and ``W(L') > W(L)``
* ``d < 0`` and ``W(L') = W(L)``

A frame with ``RTAG_STRIP`` must carry an R-tag at the R-tag position,
because the reader computes ``d`` from the descriptor and takes the strip as
done. The queue manager gives ``RTAG_STRIP`` only to such frames, and the
per-port strip setting lives in the FRER block (FRER, section 6). The bound
checkers stop the simulation on a strip request without an R-tag and on a
word that arrives in a cycle owed to a frame tail.

Each channel's carry bytes, 32 per channel, are held in a register of that
channel alone, so synthesis forms no array from them. All channels together
hold 4,352 bits in the default build, above the 4,096-bit limit that the
layout flow sets for an array outside a RAM wrapper, while a single channel
holds 256. ``syn/synth.sh -b default arn_egress_editor`` lists no array in
its ``memories.txt``.

The statistics event ``edit_mgmt_tx_stat`` is given with the last output word
of each frame. Its ``bytes`` field is the output length plus 4 for the FCS,
and its ``port`` is the egress port (``NUM_PORTS`` for the CPU channel).

4 Register map
==============

Offsets are byte addresses inside the egress editor block. Every register is
32 bits wide. Bits not listed read as 0 and ignore writes. An unknown offset
is answered with the error flag. The registers are listed in the following
table.

============= ================= ====== ============ ==========================================================
Offset        Name              Access Reset        Description
============= ================= ====== ============ ==========================================================
0x000 + 4p    PCP_REMAP[p]      RW     0x00FAC688   Egress PCP of port p. Bits 3i+2:3i hold the PCP written
                                                    for frame priority i. The reset value is the identity.
============= ================= ====== ============ ==========================================================

There is one ``PCP_REMAP`` register for each port ``p`` below ``NUM_PORTS``.
The block answers every access one cycle after it takes the request, and a
remap write applies to start words entering the pipeline from the next cycle.
