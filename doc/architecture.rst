=====================================
Arnhem-TSN Switch Architecture
=====================================

1 Overview
==========

Arnhem-TSN is a store-and-forward, shared-buffer Ethernet switch with eight
10 Gb/s ports in its default build. Every port MAC runs in its own XGMII clock
domain. Forwarding, buffering, queueing and scheduling run in one core domain
at 450 MHz on a 256-bit path, which carries exactly one 32-byte cell a cycle.

A frame is written to the shared buffer word by word while it arrives. Its
first word is parsed and looked up at once, and the result is held until the
last word arrives. The frame then enters the completion pipeline, where each
destination copy is admitted or dropped, and each admitted copy is linked to
an egress queue as a descriptor. Every egress port has a scheduler that picks
the next frame shortly before the line becomes free. The reader fetches the
frame's cells, the editor rewrites its tags, and the transmit MAC appends a
fresh FCS.

The block diagram shows the units and the main data flow.

.. code-block:: text

      XGMII rx/tx (per port)                          AXI4-Lite   AXI4-Stream CPU
            |                                              |        |      ^
   +--------v---------+                                +---v--------v------+--+
   |  arn_port_mac    |  (one per port, XGMII clock)   |      arn_mgmt         |
   |  rx MAC  tx MAC  |                                | registers, counters,  |
   +---+----------^---+                                | CPU port adapters     |
       | async    | async FIFOs                        +--+---------------^----+
       | FIFOs    |                                       | register bus  |
   +---v---------------------------+   +---------------+  | (every unit)  |
   | arn_forward                   |   | arn_time_base |  |               |
   | ingress arbiter, parser,      |<--| PTP clock,    |  |               |
   | VLAN, FDB, traps              |   | cycle counter |  |               |
   +---+-------------------+-------+   +---------------+  |               |
       | cell writes       | frame records                |               |
   +---v-------------------v-------+   +--------------------------------+ |
   | arn_buffer_manager            |-->| arn_queue_manager              | |
   | data banks, free stacks,      |   | frame FIFOs, descriptor lists, | |
   | admission, release, reader    |<--| per-queue head state           | |
   +---+---------------------------+   +--------^-----------------------+ |
       | cells                             deq  |  head state             |
   +---v-------------------+           +--------+----------------+        |
   | arn_egress_editor     |           | arn_egress_scheduler    |        |
   | tags, PCP remap       |           | (one per port)          |        |
   +---+-------------------+           +-------------------------+        |
       +--> transmit FIFOs of the MACs, and the CPU egress adapter --------+

2 Build parameters
==================

The build parameters are set for the whole design as preprocessor defines,
because every shared packed type depends on them. The package ``arn_pkg``
derives all widths from them.

====================== ========== =================== ==============================================
Define                 Default    Range               Derived in ``arn_pkg``
====================== ========== =================== ==============================================
``ARN_NUM_PORTS``      8          4 to 12             ``NUM_PORTS``, ``NUM_DEST``, ``NUM_CHANNELS``
``ARN_BUFFER_BYTES``   1048576    262144 to 4194304   ``NUM_CELLS``, ``CELL_AW``, ``NUM_DESC``
``ARN_NUM_STREAMS``    1024       256 to 4096         ``NUM_STREAMS``
====================== ========== =================== ==============================================

The CPU port has index ``NUM_PORTS`` in every port mask. Receive and transmit
channels are numbered alike: channel ``2p`` is the express channel of port
``p``, channel ``2p+1`` its preemptable channel, and channel ``2 x NUM_PORTS``
the CPU channel.

3 Conventions
=============

A core-path word holds frame byte ``i`` of the word in bits ``8i+7:8i``, so
the first byte on the wire is in the lowest byte lane, as on XGMII. Frame
lengths inside the core exclude the FCS, which the receive MAC removes and
the transmit MAC appends. A cell holds one word. A cell address keeps its bank
in the low bits.

Handshakes use ``valid`` and ``ready``, and a transfer happens in a cycle in
which both are high. A producer keeps ``valid`` and the data stable until the
transfer. Interfaces described below as pulses have no ``ready``, and the
consumer must take one transfer in every cycle in which ``valid`` is high. The
producer of such an interface obeys a credit or room signal, as stated.

Signals are named ``source_destination_meaning``. Core units are reset by the
core reset after ``arn_reset_sync``.

4 Unit boundaries
=================

4.1 Port MAC to forwarding
--------------------------

Each MAC presents two receive channels (index 0 express, 1 preemptable) as the
read side of its asynchronous FIFOs: ``mac_fwd_valid``, ``mac_fwd_word`` (a
``chan_word_t``) and ``fwd_mac_ready``. The start word also carries the
frame's receive timestamp in ``mac_fwd_ts``. A frame reaches the core whole,
and its last word carries the error code. A frame cut by a port reset ends
with an extra last word coded ``RX_ABORT``.

4.2 Forwarding to the buffer manager
------------------------------------

``arn_forward`` issues at most one word a cycle as a pulse on
``fwd_bm_wr_valid`` with its channel. The buffer manager writes every word it
is given, into the channel's pre-allocated cell. ``bm_fwd_wr_cell`` holds, one
cycle after a write, the cell address that write used, so forwarding records
the head cell of each frame. No two start words are issued in consecutive
cycles.

When a frame's last word has been written and its lookup is done, forwarding
issues one ``frame_record_t`` on ``fwd_bm_rec_valid`` (a pulse, at most one a
cycle). A frame that must be dropped carries ``drop`` and its reason, and the
buffer manager releases its cells.

4.3 Admission to the queue manager
----------------------------------

The buffer manager admits or refuses each destination copy and passes every
frame with at least one admitted copy to the queue manager through FRER
(``bm_frer_frame_valid``, then ``frer_qm_frame_valid``, each a pulse), with
``admit_mask`` filled in. The queue manager has three frame FIFOs, for
reserved, express and bulk copies. Admission places each copy in one of them
by the class maps ``qm_bm_reserved_map[d]`` and ``qm_bm_express_map[d]``,
which the queue manager drives per destination because the FIFO of a copy
depends on its egress port's PMAC_MASK. It refuses the copy while
``qm_bm_fifo_room`` of that FIFO is low, which the queue manager raises only
while the FIFO has at least four free entries, enough for every frame in the
admission pipeline. The record carries the choice in ``reserved_mask`` and
``express_mask`` (Arnhem-TSN Queue Manager, section 2).

4.4 Completion order
--------------------

A frame record passes through completion in the following order. Policing
comes first. Queue admission then charges every copy provisionally. The
recovery decision, the history write and the reset timeout of FRER follow in
one single-cycle stage, and an eliminated frame's charges are refunded in
full in the same cycle, forwarded to the admission of the next record.
Admitted frames then go to the queue manager. This
order replaces a recovery read ahead of admission and a history write after
it, because that order cannot judge a duplicate that arrives one cycle after
its first copy (Arnhem-TSN Protocol Models, section 3.5). The rules that the
FRER logic must follow are stated in section 4 of the same document.

The record leaves forwarding on ``fwd_psfp_rec`` together with its receive
statistics event, ``arn_psfp`` delays both by six cycles and hands the
record to admission on ``psfp_bm_rec``, and admission presents each decided
frame on ``bm_frer_frame`` exactly two cycles after it entered. ``arn_frer``
reads its state from ``psfp_bm_rec`` two cycles ahead, decides in the cycle
the frame is on ``bm_frer_frame``, and returns an eliminated frame on
``frer_bm_refund`` in that same cycle (Arnhem-TSN Buffer Manager, section
3.6, and Arnhem-TSN FRER, section 5).

4.5 Queue manager, schedulers and reader
----------------------------------------

For every egress port and class the queue manager presents
``qm_sch_head_valid`` and ``qm_sch_head_len``, which is the head frame's
length after its edit, FCS excluded. It is the stored length changed by the
copy's VLAN and R-tag actions and padded to at least 60 bytes, as the egress
editor sends it. The scheduler charges the line and checks the maximum SDU
with it, and the descriptor's ``length`` keeps the stored length. A
scheduler requests a dequeue with ``sch_qm_deq_valid``, the class, the
channel (``sch_qm_deq_pmac``) and ``sch_qm_deq_discard``, held until
``qm_sch_deq_ready``. The queue manager takes at most one dequeue a cycle.
Each scheduler also drives its PMAC_MASK on ``sch_qm_pmac_mask``. The queue
manager needs every port's mask to expand the express copies of a port that
preempts ahead of bulk copies, so that an express frame meets its residence
target behind a burst of broadcasts (Arnhem-TSN Queue Manager, section 2).
After a dequeue the queue's ``qm_sch_head_valid`` is low until its next head
is loaded.

Each dequeue produces one ``egress_job_t`` on ``qm_bm_job_valid`` (a pulse).
The reader keeps a job FIFO of two entries per channel. A scheduler keeps at
most two jobs outstanding per channel, counting a job as finished at its
``bm_sch_job_done`` pulse. A job with ``discard`` set frees the frame's copy
without reading it. The CPU port's queues are dequeued by ``arn_mgmt`` in the
same way.

4.6 Reader, editor and transmit FIFOs
-------------------------------------

The reader issues at most one cell a cycle to the editor on ``bm_edit_valid``
with its channel (a pulse), the descriptor travelling with the start word. A
channel's reads are limited by ``tx_free``, the free entries of its transmit
FIFO as seen from the core, less the words already in flight. The reader
ranks the channels whose frame is at the pins by the words they hold, and for
a preemptable channel it takes that state from the port's progress report to
the scheduler (``mac_bm_pmac_busy``), because the MAC merge queue takes words
from the FIFO before the frame starts. For the same reason the port reports
whether its preemptable FIFO and queue hold five words or more together
(``mac_bm_pmac_reserve``, high also while no preemptable frame is open), and
a preemptable line that does is never urgent, while one that does not is
taken to be at the pins before the progress report shows it. The
scheduler's hold to the MAC also goes to the reader (``sch_bm_hold``), and
each MAC reports its TX_ENABLE (``mac_bm_tx_enable``) and whether preemption
is active. While a frame start waits at the frame start limit, the reader
stops a busy port whose line cannot drain with ``bm_mac_stop``, and the port
leaves the count once its MAC answers with ``mac_bm_stopped``, which it
raises only while its line sends nothing from the transmit FIFOs. The same
stop cuts the preemptable frame of a victim when an express frame must start
at the limit.
The editor is a fixed-latency pipeline and writes each output word into the channel's FIFO
with ``edit_mac_valid`` (or ``edit_mgmt_cpu_valid``) on the shared
``edit_tx_word`` bus, and reports each write on ``edit_bm_tx_write``. An edit
can add one word at the end of a frame, and a frame that loses bytes without
losing a word leaves the editor one word late. The reader therefore leaves
its next cycle idle after the last cell of a frame whose edit adds a word, or
removes bytes without removing a word.

4.7 Register bus
----------------

``arn_mgmt`` decodes AXI4-Lite into one register bus request per unit block
(``reg_req_t``). A unit answers with one ``ready`` pulse, with read data and
an error flag, within ``REG_TIMEOUT`` cycles. The request stays valid in the
cycle of the ready pulse, so a unit takes a request only while ``valid`` is
high and its own ``ready`` is low. The configuration registers and
table windows of each unit are placed in that unit, next to the logic they
control, rather than in one central register file, so that hundreds of
configuration wires do not cross the die.

5 Clock domains and reset
=========================

There are ``NUM_PORTS + 1`` clock domains. Every crossing uses
``arn_async_fifo`` for data and ``arn_sync`` for levels and toggles. Each
domain has its own active-low asynchronous reset, released through
``arn_reset_sync``. Both sides of every asynchronous FIFO are reset together
by a two-way handshake, so neither side leaves reset before the other has
entered it.
