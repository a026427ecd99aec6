=====================================
Arnhem-TSN Synthesis and Timing
=====================================

1 Flow
======

Each unit is synthesized on its own with Yosys and timed with OpenSTA at the
slow corner of ASAP7 (SS, 0.63 V, 100 C, RVT cells). The run finds the paths
that cannot meet the 450 MHz core clock or the 156.25 MHz XGMII clock before
the layout flow is set up, so they can be pipelined in the RTL. ``make synth``
runs the default build, ``make synth-small`` the small build of the
Makefile (4 ports, 256 KiB of buffer, 256 streams) and ``make synth-large``
the large build (12 ports, 4 MiB, 4,096 streams). A single unit is run with
``syn/synth.sh -b default arn_forward``. Every result is written to
``build/syn/<build>/<unit>/``, in the files of the following table.

=============================== ================================================
File                            Contents
=============================== ================================================
``summary.txt``                 Cells, RAMs and worst slack per clock and kind
``paths.txt``                   Worst paths grouped by start and end signal
``crossings.txt``               Every path between the two clocks, grouped by
                                start and end signal
``worst_register_paths.txt``    Full reports of the three worst register paths
``worst_paths.txt``             Full reports of the three worst paths of each
                                clock
``stat.txt``, ``netlist.v``     Cell statistics and the mapped netlist
``rams.txt``, ``memories.txt``  RAM black boxes, and arrays left in flops
``abc_script.txt``              Mapping script used
=============================== ================================================

The synthesis steps follow the layout flow, and are listed in the following
table.

==== ===================================== =================================================
Step Command                               Setting
==== ===================================== =================================================
1    ``read_slang --top <unit>``           RAM wrappers ``arn_ram_1rw``, ``arn_ram_1r1w``
                                           and ``arn_ram_2clk`` read as black boxes,
                                           ``PORT=0`` where the unit has that parameter
2    ``synth -flatten -noabc``             No full-adder extraction and no adder map
3    ``dfflibmap``                         SEQ library
4    ``abc -D 2222``                       ``abc_speed.script`` of the flow, with the
                                           single-pass ``abc`` script above 80,000 cells
5    ``hilomap``, ``insbuf``               Tie cells and buffers as in the flow
6    ``sta``                               ``syn/constraints.sdc``, worst paths per clock
==== ===================================== =================================================

The cell libraries are the AO, INVBUF, OA, SIMPLE and SEQ libraries of the
platform at the SS corner. The cells that the platform excludes are excluded
here too (``*x1p*``, ``*xp*``, ``SDF*`` and ``ICG*``).

``syn/breakdown.sh UNIT`` keeps the module hierarchy through ``read_slang``
and ``synth`` and writes the cells, flops and inferred arrays of every
module to ``build/syn/breakdown/<build>/<unit>/modules.txt``. Such a run is
used for no other figure.

A unit above 80,000 cells before mapping is mapped with the single-pass
``abc`` script instead of the speed script, because the speed script takes
hours at that size on the shared machine (section 4.1). The single-pass
script gives slower paths (section 4). The limit is set with
``ARN_ABC_SPEED_LIMIT``, and ``abc_script.txt`` in the result folder records
which script was used. A unit that runs past ``SYNTH_TIMEOUT`` seconds
(7,200 by default) is reported as ``synthesis-failed``, and the run fails.
The units are started longest first, two at a time.

1.1 RAM models
--------------

Every RAM sits behind ``arn_ram_1rw``, ``arn_ram_1r1w`` or ``arn_ram_2clk``
and becomes a PDK macro in layout, so each RAM size is given its own
black-box cell (``arn_ram_1rw_271x8192`` for example). ``syn/ram_models.tcl``
writes a Liberty model for each of them, in which the RAM is timed as a
register on ``clk``, or on ``wr_clk`` for the write pins and ``rd_clk`` for
the read pins of ``arn_ram_2clk``. The figures are listed in the following table.

==================== ========= =================================================
Arc                  Value     Note
==================== ========= =================================================
``clk`` to read data 300 ps    fakeram7 models of the platform give 218 ps
Setup of inputs      100 ps    fakeram7 models of the platform give 50 ps
Hold of inputs       0 ps      hold is not checked in this run
==================== ========= =================================================

Small arrays that the ASAP7 build of ``arn_ram_1rw`` keeps in flops (4,096
bits or less) are timed as macros here, so their read multiplexer is not
timed. ``rams.txt`` in the result folder lists every RAM with its size.

2 Constraints
=============

The clocks are ideal, with no skew, uncertainty or wire load, because the run
comes before placement. They are listed in the following table.

============= ============= ======= ====================
Clock         Port          Period  Units
============= ============= ======= ====================
``core_clk``  ``core_clk``  2222 ps every unit
``xgmii_clk`` ``xgmii_clk`` 6400 ps ``arn_port_mac``
============= ============= ======= ====================

A unit port leaves 30% of the period to the unit on the far side. Every
input has a maximum input delay of 30% of its clock period and every output a
maximum output delay of the same amount, with a minimum of 0. Ports named
``xgmii_*`` belong to ``xgmii_clk`` and all others to ``core_clk``. Inputs are
driven by ``BUFx2_ASAP7_75t_R`` and outputs load 3.9 fF. A path with logic in
two units is only fully timed at the top level, so a failing port path is a
budget to be settled between the two units, and a failing register path is a
fault of the unit.

The timing exceptions are listed in the following table, with their reasons.

=============================================== ================================================
Exception                                       Reason
=============================================== ================================================
False path from ``*rst_n`` ports                Reset nets are buffered only at placement
Recovery and removal checks off                 Same reason, for the synchronized resets
Max delay of 2,222 ps between ``core_clk`` and  The clocks are unrelated, and every crossing
``xgmii_clk``, both ways, clock latency ignored relies on its data path being shorter than the
                                                synchronized signal that guards it
False hold path between the two clocks, both    No hold relation exists between unrelated
ways                                            clocks
=============================================== ================================================

The bound of one core period keeps every bit of a Gray-coded FIFO pointer or
counter within one period of the receiving clock. It also lets the values
that cross with a handshake, the configuration values of
``arn_mac_cfg_sync`` and the progress snapshot of ``arn_mm_tx_report``,
settle before their enable or request toggle has passed its synchronizer.
OpenSTA has neither ``-datapath_only`` nor a bus skew check, so the bound is
a max delay from clock to clock with ``-ignore_clock_latency``. The clocks
are not declared as asynchronous groups, because OpenSTA would then drop the
crossings before the max delay applies. The read of a clock-crossing FIFO's
storage is the one crossing not timed, because the ``arn_ram_2clk`` black
box has no arc from write to read. ``syn/sta.tcl`` writes every crossing to
``crossings.txt`` and stops with an error when a direction has no crossing
or a crossing is timed without the max delay. Only ``arn_port_mac`` has both
clocks.

3 Results
=========

A register path starts at a flop or RAM clock and ends at a flop or RAM
input. A port path starts or ends at a unit port. Slack is the worst slack in
ps, followed by the number of failing endpoints in parentheses. At most
2,000 endpoints are counted per clock and kind of path, so 2,000 means at
least 2,000. The cell count includes the RAM black boxes, and the area is
that of the standard cells alone. Every figure of this section comes from
the present RTL.

3.1 Default build
-----------------

The figures of the default build are given in the following table. Every
unit was run with ``syn/synth.sh -b default UNIT``, the script and settings
of ``make synth``, on a copy of this revision's tree, with at most three
units at a time. The last column gives the mapping script (section 4). A
unit marked ``not finished`` was still being synthesized when the figures
were taken, and one marked ``not started`` was waiting for its turn (section
6). The buffer manager, port MAC and queue manager rows were taken again,
one unit per run with at most two runs at a time (``syn/synth.sh -b default
-j 1 UNIT``), on the RTL with the reader's transmit stop and parking, the
port MAC's transmit stop and the queue manager's turns between express and
preemptable reserved copies. The queue manager has 91,813 cells before
mapping, above the limit of the speed script (section 4). Every unit meets
both clocks.

======================== ======= ======== ====== ==== ======== ========= ========= ========== ======
Unit                       Cells Area um2  Flops RAMs Core reg Core port XGMII reg XGMII port Script
======================== ======= ======== ====== ==== ======== ========= ========= ========== ======
``arn_buffer_manager``   208,656   26,807 18,701   16 33       112       -         -          single
``arn_egress_scheduler`` 145,910   19,828 17,139    4 102      58        -         -          single
``arn_psfp``              76,889   10,739 12,068    8 132      435       -         -          single
``arn_forward``           98,851   14,152 16,233   12 377      48        -         -          single
``arn_port_mac``          69,832    9,319  9,995    4 735      474       2031      1512       speed
``arn_queue_manager``     99,582   14,017 17,592    4 909      280       -         -          single
``arn_mgmt``              62,607    8,584 10,045   21 941      375       -         -          speed
``arn_egress_editor``     40,947    5,569  6,139    0 826      1067      -         -          speed
``arn_frer``              13,550    1,746  1,620    3 726      56        -         -          speed
``arn_time_base``         15,119    2,200  2,567    0 796      738       -         -          speed
======================== ======= ======== ====== ==== ======== ========= ========= ========== ======

The egress scheduler figures come from the scheduler RTL of this revision,
before the changes to its gate engine that section 3.4 describes. The port
MAC row comes from the port MAC RTL of this revision, timed with the
crossing bounds of section 2, so its XGMII columns are crossing paths
(section 3.7). The forwarding unit (95,183 cells before mapping) now takes
the single-pass script (section 4.1). Its synthesis took 35 minutes and its
timing run 24 minutes on the shared machine.

3.2 Small build
---------------

The figures of the small build are given in the following table, from one
run of the command of ``make synth-small`` (``syn/synth.sh -b small``, two
units at a time), which took 92 minutes of wall time and 2,760 CPU seconds
on the shared machine. Every unit meets the
core clock, and the port MAC meets the XGMII clock. The buffer manager and
the egress scheduler are above 100,000 cells before mapping, so they take
the single-pass ``abc`` script (section 4). The forwarding unit, at 81,220
cells before mapping, finished with the speed script.

======================== ======= ======== ===== ========= ========= ========= ==========
Unit                       Cells Area um2  RAMs Core reg  Core port XGMII reg XGMII port
======================== ======= ======== ===== ========= ========= ========= ==========
``arn_buffer_manager``    113617    14632    16 203       239       -         -
``arn_port_mac``           70408     9365     4 735       474       3056      4084
``arn_forward``            85545    11884    12 736       221       -         -
``arn_queue_manager``      41225     5776     4 1404      382       -         -
``arn_mgmt``               53653     7440    21 1076      573       -         -
``arn_egress_editor``      26594     3538     0 927       1030      -         -
``arn_time_base``          10582     1519     0 877       814       -         -
``arn_egress_scheduler``  145910    19828     4 102       58        -         -
``arn_psfp``               70328     9879     8 273       288       -         -
``arn_frer``               13235     1701     3 768       99        -         -
======================== ======= ======== ===== ========= ========= ========= ==========

The port MAC and the egress scheduler are synthesized with ``PORT=0`` and
are placed four times in the small switch. The egress scheduler has the
least slack. Its worst register path (102 ps) runs from ``write_ptr_q`` to
``remain_q`` in ``arn_sch_hold``, and its worst port path (58 ps) from
``tb_ptp_time`` to ``step_raw_q`` in ``arn_sch_gate_open``. The netlists of
this run are tested in section 8. The run predates three RTL changes: the
meter stages of section 4.2 (PSFP), the gate engine of section 3.4 (egress
scheduler) and the reset of the CPU port's last flag (management, whose
netlist was made again for section 8.1 with 54,441 cells). It also predates
the crossing bounds of section 2, so the port MAC's XGMII columns here leave
every crossing out. Nor does it contain the reader's transmit stop and
parking, the port MAC's transmit stop or the queue manager's turns (section
3.1).

3.3 Large build
---------------

The figures of the large build are given in the following table, from
``syn/synth.sh -b large UNIT``, the script and settings of ``make
synth-large``, run in the same way as the default build. Every unit that
finished meets the core clock on register paths except the buffer manager
(below). The forwarding unit misses its port budget
by 251 ps on 362 endpoints, from ``mac_fwd_word`` through the twelve-way
ingress arbiter (``fwd_mac_ready``, ``arb_word_s1`` and ``arb_ts_s1``).

======================== ======= ======== ====== ==== =========== ========== ========= ========== ============
Unit                       Cells Area um2  Flops RAMs Core reg    Core port  XGMII reg XGMII port Script
======================== ======= ======== ====== ==== =========== ========== ========= ========== ============
``arn_buffer_manager``   323,475   41,389 27,519   16 -116 (435)  -1 (2)     -         -          single
``arn_egress_scheduler`` 145,910   19,828 17,139    4 102         58         -         -          single
``arn_psfp``             100,531   13,871 15,286    8 85          399        -         -          single
``arn_forward``          116,445   16,813 19,571   12 361         -251 (362) -         -          single
``arn_port_mac``               -        -      -    - -           -          -         -          not finished
``arn_queue_manager``    153,532   21,470 26,081    4 668         163        -         -          single
``arn_mgmt``              73,010    9,872 11,286   21 954         307        -         -          speed
``arn_egress_editor``     55,421    7,582  8,547    0 733         982        -         -          speed
``arn_frer``              13,940    1,790  1,658    3 712         92         -         -          speed
``arn_time_base``         20,475    2,965  3,423    0 957         810        -         -          speed
======================== ======= ======== ====== ==== =========== ========== ========= ========== ============

The buffer manager (436,703 cells before mapping, about 30 minutes on the
shared machine) was run on the reader with the transmit stop and parking. It
misses the core clock by 116 ps on 435 register endpoints, all in
admission's per-queue counter update (``ref_adm_uncharge`` and
``class_hot_s1`` to ``count_q``, ``admit_s2`` to ``space_minus_q``), and
its port budget by 1 ps on 2 endpoints, from the input ``mgmt_bm_req`` to
``pool_q`` of ``arn_bm_regs``. The reader before that change gave 321,842
cells in the same run and missed by 95 ps on 351 register endpoints on the
same admission paths, and met the port budget by 14 ps. The change touches
neither admission nor the register block, so it adds no failing path of its
own. The larger miss and the port miss are put down to the single-pass
script, which maps the larger unit differently. The reader's worst path,
from the read pointer of a job FIFO to the data RAM address, keeps 97 ps
(189 ps before the change), and every path into a reader flop keeps 168 ps
(234 ps before). These reader figures were read from the netlists of both
runs with an OpenSTA query of the paths that start or end at a flop of
``u_reader``, which ``syn/sta.tcl`` does not write. The loss is the same on
every end of the read's port choice, which now also takes the parked and
stopped ports into account. A second run, on the revision that takes victims in turn,
gave 323,375 cells, -96 ps on 352 register endpoints and -19 ps on 3 port
endpoints (``qm_bm_job`` to ``spare_s2`` and ``count_q`` of admission), with
no failing path in the reader.

The queue manager (145,147 cells before mapping) has its worst register
paths from the read pointer of the expansion (``rd_ptr_q``) to
``copy_mask_q`` (668 ps) and to ``choice_q`` (685 ps), which also carries
the count of preemptable reserved picks and the crowding test. The egress
scheduler differs from the default build only in the reset values of five
flops.

The stream filters of the large build were earlier 262 ps short of the core
clock on 691 endpoints, all in the meter's bucket update. The meter now
picks the buckets of an older update at P4, updates them at P5 with
carry-select sums and writes the state, the history and the
MarkAllFramesRed flags at P6 (Stream Filtering and Policing, section 3.2).
The unit now meets the core clock with 85 ps, worst from the refill
products into the refill sums at P3. The colour of the bucket update reaches
the record register (``psfp_bm_rec``) with 147 ps, and the 4,096-flop
blocked state its register write with 399 ps. The meter's steps are
compared in section 4.2.

3.4 Egress scheduler breakdown
------------------------------

The egress scheduler is placed once per port, so every cell of it counts
eight times in the default build. The flat run of the unit on its own gives
115,861 cells and 15,947 um2, and meets the core clock by 36 ps on register
paths and by 73 ps on port paths (``syn/synth.sh -b default
arn_egress_scheduler``). Its cells, flops and arrays are broken down by
module in the following table, from ``syn/breakdown.sh
arn_egress_scheduler``. That run keeps the hierarchy and maps each module on
its own with the single-pass ``abc`` script, so its sum (120,134 cells and
14,089 flops) differs from the flat run and serves only to split it. Arrays
are those that Yosys infers, given as width x depth.

========================== =================================== ======= ======= ========
Module                     Function                            Cells   Flops   Arrays
========================== =================================== ======= ======= ========
``arn_egress_scheduler``   Registers, list windows, counters     8,295   1,581 -
``arn_sch_gate``           List RAM ports, commit control        7,241   1,445 -
``arn_sch_gate_cycle``     Cycle planner                         4,944     893 -
``arn_sch_gate_entry``     Entry prefetch and close pipeline    20,975   3,719 -
``arn_sch_gate_queue``     Queue of prepared gate events        16,123   2,290 -
``arn_sch_gate_open``      Gate states and open times           17,040     706 -
``arn_sch_commit``         Copy and open-time sweep              3,729     532 -
``arn_sch_search``         Cycle start search                    4,670     687 -
``arn_sch_hold``           Guard hold                            8,181     798 34 x 16
``arn_sch_select``         Line model, fit, selection, DWRR     21,568     710 -
``arn_sch_credit`` (8)     Eight credit-based shapers            7,368     728 -
All                                                            120,134  14,089
========================== =================================== ======= ======= ========

The unit also holds four list RAMs as black boxes (two operational banks of
256 x 288 bits, the administrative gate states of 256 x 10 bits and the
intervals of 256 x 30 bits). The only array in flops is the guard hold's
FIFO of preemptable picks.

The gate engine (``arn_sch_gate`` and the modules below it) takes 74,722
cells, or 62% of the unit. Each event carries the close of every class as a
32-bit offset from the event, formed in the entry pipeline by one subtract
and carried through five stages, together with the event's start and hold
times as PTP times of 78 bits. The queue holds three prepared events and the
one that fired last, each with the time since the event, which is formed by
one difference of PTP times as the event is written and then advanced by the
step of the time base. Every cycle it compares each of the 32 closes with
the offset of a pending change, and the open-time stage subtracts the time
since the event and the step from all 32 closes. The selection forms an 18
by 20 bit fit product for each of the eight classes, and the guard hold two
more.

3.5 Port MAC breakdown
----------------------

The port MAC is broken down in the same way by ``syn/breakdown.sh
arn_port_mac``, which gives 57,542 cells and 10,053 flops in all. Its parts
are listed in the following table. The four RAMs are the ``arn_ram_2clk``
black boxes of the clock-crossing FIFOs, and each CRC-32 holds a constant
table that Yosys folds into logic.

================================================ ====== ====== ==============================
Part                                             Cells  Flops  Arrays
================================================ ====== ====== ==============================
Preemptable transmit queue (``u_tx.u_queue``)    11315  2469   -
Receive timestamp FIFOs (two ``u_ts_fifo``)      12878  3150   78 x 20 each
CRC-32 over 64 bits (three ``arn_crc32_64``)     12990  0      3072 x 16 constant each
Receive reassembly (``u_rx.u_reasm``)            2829   421    73 x 4
Transmit control (``u_tx``)                      2455   422    -
Receive decode (``u_rx.u_decode``)               2098   427    -
Receive gearboxes (two)                          2212   544    -
Transmit stamps (``u_tx_stamp``)                 1746   367    86 x 4
Transmit line (``u_tx.u_line``)                  1387   233    -
Transmit cores with tag FIFOs (two)              1936   496    8 x 16 each
Registers and their synchronizers (``u_regs``)   1717   660    -
Receive merge counters (``u_rx.u_counters``)     1198   252    -
Clock-crossing FIFOs (four ``arn_async_fifo``)   960    212    RAMs
Other                                            1821   400    -
================================================ ====== ====== ==============================

The three largest parts hold about two thirds of the unit. The transmit queue
(nine words of 273 bits, written in place) and the timestamp FIFOs keep their
words in flops with a read multiplexer of the full depth, and each CRC-32 is
a 64-bit parallel tree. The flat run of ``make synth`` maps the unit with
the flow's speed script to 70,409 cells.

3.6 Buffer manager paths
------------------------

The buffer manager is mapped with the single-pass ``abc`` script (section
4). It meets the core clock with 33 ps of slack on register paths and 112 ps
on port paths (``syn/synth.sh -b default -j 1 arn_buffer_manager``, section
3.1). Its worst paths are listed in the following table, with their start
and end named as in the RTL and their slack in ps. The admission paths do
not change with the reader, yet they moved by up to 37 ps between the runs
on the two last versions of the reader, which is the spread of the
single-pass script on this unit.

================================================ ============================================ =======
Start                                            End                                          Slack
================================================ ============================================ =======
``arn_bm_refcount`` ``ref_adm_uncharge``         ``arn_bm_admission`` ``spare_s2``            33
``arn_bm_refcount`` ``ref_adm_uncharge``         ``arn_bm_admission`` ``count_q``             44
``arn_bm_refcount`` ``ref_adm_uncharge``         ``arn_bm_admission`` ``shared_used_q``       50
``arn_bm_admission`` ``class_hot_s1``            ``arn_bm_admission`` ``count_q``             62
``arn_bm_admission`` ``admit_s2``                ``arn_bm_admission`` ``space_minus_q``       114
``arn_fifo`` ``u_reader`` job FIFO ``rd_ptr_q``  data RAM address                             274
port ``mgmt_bm_req``                             ``arn_bm_regs`` ``pool_q``                   112
port ``qm_bm_job``                               ``arn_bm_admission`` ``desc_shared_used_q``  148
port ``qm_bm_job``                               ``arn_bm_admission`` ``count_q``             156
================================================ ============================================ =======

3.7 Port MAC clock crossings
----------------------------

The default port MAC has 81 crossing endpoints from ``core_clk`` to
``xgmii_clk`` and 256 from ``xgmii_clk`` to ``core_clk``, all under the max
delay of section 2, and every one meets it (``syn/synth.sh -b default -j 1
arn_port_mac``, ``crossings.txt``, 69,832 cells). They are grouped in the
following table, with the worst slack of each group in ps against the
2,222 ps bound. The transmit stop of the reader and its stopped report cross
through two-stage synchronizers of their own and take the same max delay as
the other crossings, so the constraints did not change for them.

================================================================= ========== ==== =====
Crossing                                                          Into       Ends Slack
================================================================= ========== ==== =====
Port ``sch_mac_hold`` to ``u_hold_sync``, after its 667 ps budget XGMII         1  1512
Port ``bm_mac_stop`` to ``u_stop_sync``, after its 667 ps budget  XGMII         1  1520
Joint reset handshake bits of the transmit and receive FIFOs      XGMII         8  2048
Gray pointers of the four FIFOs                                   XGMII        20  2051
Configuration values to ``u_cfg_sync.u_value_sync``               XGMII        33  2065
Configuration enables to ``u_cfg_sync.u_enable_sync``             XGMII         4  2031
Transmit frame counts to ``u_frames_sync``                        XGMII        12  2066
Progress acknowledge of ``arn_mm_tx_report``                      XGMII         1  2079
Sweep done to ``u_cfg_sync.u_init_done_sync``                     XGMII         1  2093
Gray pointers of the four FIFOs                                   core         20  2012
Verify status to ``u_regs.u_status_sync``                         core          3  2028
Progress snapshot of ``arn_mm_tx_report`` to ``mac_sch_*``        core         21  2034
Joint reset handshake bits of the transmit and receive FIFOs      core          6  2070
Preemption active to ``u_active_sync``                            core          1  2033
Gray event counters to the register synchronizers                 core        192  2067
Progress request toggle of ``arn_mm_tx_report``                   core          1  2069
Timestamp and drop toggles                                        core         10  2078
Merge queue reserve to ``u_reserve_sync``                         core          1  2093
Stopped report ``u_tx.stopped_q`` to ``u_stopped_sync``           core          1  2093
================================================================= ========== ==== =====

The FIFO storage read does not appear, because the storage is a black box
(section 2).

4 Mapping script
================

The single-pass ``abc`` script was compared with the speed script on the
small buffer manager, from the same RTL. The single-pass run is forced with
``ARN_ABC_SPEED_LIMIT=0 syn/synth.sh -b small arn_buffer_manager``. The
worst slack of both runs is given in the following table, in ps.

=================== ========= =========
Script              Core reg  Core port
=================== ========= =========
``abc_speed``       -147      -295
Single-pass ``abc`` -347      -510
=================== ========= =========

The single-pass script lost about 200 ps on both kinds of path in that
comparison, which was made on an earlier buffer manager. The comparison was
not repeated on the present one, so the default buffer manager figures of
section 3 are expected, not shown, to be pessimistic by about that much.

4.1 Run time of the speed script
--------------------------------

The speed script computes structural choices six times (``&dch`` once and
``&synch2`` in each of its five rounds). The forwarding unit of the default
build hands ABC 78,940 generic gates (179,273 AIG nodes with 23,388 inputs,
17,801 outputs and 77 levels). Its ABC input was mapped on its own with the
steps of the speed script timed, on the shared machine at a load of about
50, where the process had about 8% of a core. The times in wall seconds are
given in the following table.

============================================================== =======
Step                                                           Wall s
============================================================== =======
Read, ``&get -n``, ``&st``                                     17
``&dch``                                                       1,355
``&nf``                                                        96
Round 1 (``&st``, ``&syn2``, ``&if -g``, ``&synch2``, ``&nf``) 841
Round 2 up to ``&synch2``, where the run was stopped           132
============================================================== =======

At about 840 s a round the mapping alone takes about 1.6 hours, after about
13 minutes of generic synthesis, of which the two ``check`` passes inside
``synth`` took 230 s. This is why the unit ran past the one-hour time-out of
the earlier run. It is below the former limit of 100,000 cells, so it took
the speed script. The limit is now 80,000 cells, and the unit takes the
single-pass script, which computes choices once.

4.2 Area recovery of the single-pass script
-------------------------------------------

The single-pass script maps against ``-D 2222`` with no allowance for the
clock-to-output of a flop (about 90 ps), its setup or the 300 ps
clock-to-output of a RAM model, and it trades delay for area on every path
that it believes to have slack. A wide adder then comes out as a chain of
``MAJx2`` cells (47 ps a bit, so about 2,070 ps for 44 bits). The flow's
Kogge-Stone map for ``$lcu`` (``lcu_kogge_stone.v``, which the layout flow
passes to ``synth``) is not used here.

The meter of the stream filters was run on its own in the large build with
the single-pass script (``ARN_ABC_SPEED_LIMIT=0 syn/synth.sh -b large
arn_psfp_meter``) at each step of its rework. The results are given in the
following table, as worst slack in ps and failing endpoints. Its port paths
carry the 30% budget of section 2, and its one port path that fails is the
colour output, which is timed into the verdict in the full unit.

============================================ ====== ======= ============ ==========
Meter RTL                                    abc -D Cells   Core reg     Core port
============================================ ====== ======= ============ ==========
Bucket update, writes and flags in one stage 2222   24,109  -177 (636)   -622 (2)
Bucket pick at P4, writes at P6              2222   24,634  -104 (51)    -514 (2)
Same                                         2072   24,634  -104 (26)    -483 (2)
P1 split, refill products in bytes           2222   25,148  -59 (25)     -557 (2)
Carry-select sums (present RTL)              2222   25,499  215          -227 (2)
============================================ ====== ======= ============ ==========

In the second row the bucket update itself missed by 32 ps, in ripple
chains, and passed with 10 ps when the script was given 150 ps less (third
row). The worst path of both was the elapsed time after the state RAM, a
40-bit ripple subtract. The present meter keeps every carry chain of the
bucket update to 22 bits and the subtract after the RAM to 26 bits, which
meet the clock even as ripple chains.

5 Arrays outside the RAM wrappers
=================================

The flow refuses a memory of more than 4,096 bits. The arrays that Yosys
infers as memories outside the RAM wrappers are listed in
``memories.txt``. The storage of ``arn_async_fifo`` sits in ``arn_ram_2clk``
(Common Wrappers, section 2.3), so the port MAC's receive FIFOs (267 x 16)
and transmit FIFOs (273 x 16) are black boxes here and register file macros
in layout. Its transmit FIFO depth is set by the port MAC from the reader's
service bound (Buffer Manager, section 5.1). The egress editor keeps the
carry bytes of each channel in a register of its own (Egress Editor, section
3), and its run lists no array in ``memories.txt``.

The ASAP7 build of ``arn_ram_1r1w`` tiles every instance above 4,096 bits
onto register file macros (Common Wrappers, section 2.2), so no instance of
either wrapper is refused. Synthesis reads the RAM wrappers as black boxes,
so the tiling itself is not part of this run.

6 Not run
=========

The following checks are not part of these runs:

- ``make synth`` and ``make synth-large`` were not run as single runs on
  this revision. Their units were run one by one with the same script
  (sections 3.1 and 3.3) on a machine shared at a load of about 50, and the
  units marked ``not finished``, ``not started`` or ``stopped`` there have no
  figure.
- ``make synth-small`` was run as its command (``syn/synth.sh -b small``),
  in one run of 92 minutes, not through make (section 3.2).
- The whole switch (``arn_switch``) is not synthesized in one piece, so
  paths between units are covered only by the port budgets of section 2.
- Hold, the fast corner, clock skew, wire delay and placement are left to the
  layout flow (section 7).
- The read of a clock-crossing FIFO's storage, from its write on one clock
  to its read register on the other, is not timed. Neither the black box of
  this run nor the register file macro of layout has an arc from write to
  read (section 2).
- The crossing bounds of section 2 were timed on the default port MAC only.
  The port MAC of the small and large builds was not run again with them,
  nor with the transmit stop.
- The buffer manager, port MAC and queue manager rows of sections 3.1 and
  3.3 come from runs of one unit each, on the RTL of each change before the
  three were joined. The three changes touch separate units, but no run was
  made on the joined tree.
- The read multiplexer of a RAM that stays in flops is not timed (section
  1.1).

7 Layout
========

``make pnr`` takes every unit listed in ``pnr/units.txt`` through the stock
OpenROAD flow of ``$FLOW_HOME`` on ASAP7, one unit at a time, each on its
own copy of the tree in ``build/pnr/<unit>.<build>``, and then runs ``make
pnr-report``. Every unit shares ``pnr/config.mk`` and
``pnr/constraints.sdc``. The settings that differ from the flow's defaults
are listed in the following table.

======================================== =======================================================
Setting                                  Value
======================================== =======================================================
``SYNTH_HDL_FRONTEND``                   ``slang``, with ``ARN_ASAP7`` defined
``SYNTH_ARGS``                           ``-noabc``
``ADDER_MAP_FILE``                       empty
``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS`` the fakeram7 and fakeregfile macros of the RAM wrappers
``CORNER``, ``CORNERS``                  ``WC``, and ``WC BC``
``WC_LIB_FILES``, ``BC_LIB_FILES``       the corner's cell libraries and the macros
``MACRO_PLACE_HALO``                     2 2
``GDS_ALLOW_EMPTY``                      ``fake.*``
``CORE_UTILIZATION``                     40%
``PLACE_DENSITY_LB_ADDON``               0.20
``HOLD_SLACK_MARGIN``                    20 ps
``SKIP_LAST_GASP``                       1
======================================== =======================================================

The constraints are given in the following table. The clocks are propagated
after clock tree synthesis.

=========================== ==================================================
Constraint                  Value
=========================== ==================================================
``core_clk``                2,222 ps (450 MHz), 50 ps uncertainty
``xgmii_clk``               6,400 ps (156.25 MHz), 50 ps uncertainty, on a
                            unit with that port
Clock crossings             max delay of 2,222 ps both ways with clock
                            latency ignored, and no hold check, as in
                            section 2
Input delay                 maximum 30% and minimum 5% of the port's clock
                            period, on every input other than a clock
Output delay                maximum 30% and minimum 0 of the port's clock
                            period, on every output
Input drive, output load    ``BUFx2_ASAP7_75t_R``, 3.9 fF
=========================== ==================================================

``pnr/corners.tcl`` runs after the flow's final report and writes the worst
setup and hold slack of each corner to ``6_corners.rpt``, from the
extracted parasitics of the routed layout. ``pnr/report.py`` prints one
line per line of ``pnr/units.txt``, with the elapsed time of all flow steps
and their peak memory, and fails on a missing folder, report or value, a
router DRC violation, an unrouted layout or a negative slack at either
corner. ``pnr/run.sh`` renews the copy of the tree on every call and takes
the flow's ``do-`` targets, so a stopped run can be resumed from its last
finished stage.

7.1 Units laid out
------------------

The units of ``pnr/units.txt`` are listed in the following table, with the
furthest stage each layout reached. The runs were made with ``pnr/run.sh``,
the script that ``make pnr`` calls, and not with ``make pnr`` itself, and
the time base and FRER ran at the same time. No unit was routed to the end,
so ``make pnr-report`` fails for want of a final report, and the slack is
the flow's own figure at that stage (``logs/asap7/<unit>/<build>/*.json``),
not the per-corner figure of ``6_corners.rpt``. Elapsed time and peak
memory cover the steps run so far.

===================== ======= ======== ================= ======== ======= ======== ======== ==========
Unit                  Build   Attempts Furthest stage    Cells    Setup   Hold     Elapsed  Peak
                                                                  ps      ps       minutes  memory
===================== ======= ======== ================= ======== ======= ======== ======== ==========
``arn_time_base``     default 2        detailed routing  22,055   484     20       204      6.0 GB
``arn_frer``          default 1        clock tree, fails 29,409   0.8     -74      94       0.7 GB
``arn_egress_editor`` small   0        synthesis         26,158   -       -        -        -
===================== ======= ======== ================= ======== ======= ======== ======== ==========

The time base is 15,119 cells in ``make synth`` and 22,055 after global
routing, with 1,871 hold buffers, on a die of 79 x 79 um at 48% cell
utilization. Its second attempt was resumed from its global route with
``pnr/run.sh arn_time_base do-5_2_route do-5_3_fillcell do-5_route
do-5_route.sdc do-finish``. The first iteration of detailed routing ended
with 4,330 violations after 77 minutes (45 minutes of CPU time on three
threads) and the second with 319 after 33 minutes, and the run was still in
the third iteration when these figures were taken. The setup and hold slack of the table are from the global route.

FRER of the default build is 16,452 cells in the flow's synthesis, 22 of
them register file macros (``fakeregfile_128x64``), on a die of 148 x 148
um. Clock tree synthesis repaired setup to 0.8 ps, but hold repair stopped
at -74 ps at the BC corner, and detailed placement then failed to place 26
hold buffers of the 29,409 cells (``DPL-0036``). The worst hold path runs
from the input ``bm_frer_frame`` to the output register ``frer_qm_frame``.
At the BC corner the clock reaches that register 265 ps after the clock
port, while the minimum input delay of 111 ps is taken from the ideal edge,
so every short path from an input to a register needs about 214 ps of
buffers. At the start of hold repair 3,463 endpoints failed. A second
attempt was not made.

7.2 Run time
------------

The global route of the time base uses 15.6% of the routing resources of M2
to M7 with no overflow, so neither the cell density nor the routing layers
slow its router. The pin access step runs twice, once before global routing
and again at the start of detailed routing, and took 11.9 minutes of CPU
time and 28.9 minutes of elapsed time in the resumed run. The steps of both
units received between 9% and 60% of one core (CPU time over elapsed time),
whatever their thread count, on a machine shared at a load of 20 to 50, and
this sets the elapsed time. ``pnr/run.sh`` now runs four threads unless
``NUM_CORES`` is set.

7.3 Units not laid out
----------------------

The egress editor of the small build is 26,158 cells in the flow's
synthesis (``pnr/run.sh -b small arn_egress_editor synth``) and is listed
in ``pnr/units.txt``, but its layout was not run. The other units are above
40,000 cells in ``make synth``, and no reduced size or submodule of them
was laid out.

8 Netlist tests
===============

``make netlist-test`` (``pnr/netlist_test.sh``) runs the netlists of ``make
synth-small`` at gate level. The small switch is not synthesized in one
piece, so its netlist is hierarchical: the RTL of ``arn_switch`` and of its
core reset synchronizer, with every unit replaced by its synthesized
netlist. ``pnr/netlist_top.py`` renames each unit netlist and wraps it in a
module of the unit's own name and parameters, so ``arn_switch`` is used
unchanged. The port MAC writes its ``PORT`` into every transmit timestamp,
so the script maps it again with ``PORT`` set to 1, 2 and 3 (``syn/synth.tcl``
without the timing run), and every port takes its own netlist. The egress
scheduler does not use ``PORT``, and its netlist is placed four times. The
RAM black boxes run on the flop model of their wrapper (``ram_sim.v`` of
each unit, over the RTL of the three RAM wrappers).

The tests are listed in the following table.

=============================== ========= ======================================== ==============================
Test                            Simulator Cells                                    Passes when
=============================== ========= ======================================== ==============================
Reset of the switch netlist     Icarus    RVT Verilog models of the platform,      every control output bit of
                                          timing checks off (``-gno-specify``)     ``arn_switch`` is known
Reset of each unit netlist      Icarus    as above                                 every control output bit of
                                                                                   the unit is known
Top-level test (``smoke``)      Verilator netlists flattened through the           the test passes and its pcap
                                          platform's combinational models          files match
=============================== ========= ======================================== ==============================

In a reset test every flop and RAM word starts unknown, every input other
than a clock or reset is held at zero, the resets are held low for 20 core
cycles and the outputs are read 200 core cycles after release. A control
output is one bit wide, or named for a handshake or status (``*_valid``,
``*_ready``, ``*_last``, ``*_done`` and the like), or is the XGMII control
lane ``xgmii_txc``. The unknown bits of the other outputs are counted and
printed.

The top-level test runs the testbench of the RTL with three parts left out,
because they read signals inside the units: the checkers bound into the
units, the latency probes of ``dv/tb/arn_tb_probe_bind.sv`` and the cover
points of ``arn_tb_cover``, whose place is taken by the empty module of
``pnr/netlist_cover.sv``. Its test is chosen with ``NETLIST_TEST``
(``smoke`` by default). Verilator took 207 CPU seconds to convert the port
MAC netlist alone to C++ (1.8 GB), about half of it inlining the 70,404
cell instances, so every unit netlist is first flattened by Yosys through
the platform's AO, INVBUF, OA and SIMPLE models, with their specify blocks
removed by ``pnr/netlist_cells.py``. Flattened, the port MAC took 69 CPU
seconds (0.8 GB). The platform models its flops with user-defined
primitives, which Yosys does not read, so the two flop cells of the
netlists (``DFFHQx4`` and ``DFFASRHQNx1``) are modeled after those
primitives in ``pnr/netlist_flops.v``. Verilator has no unknown state, so
flops and RAM words start at random values, as in the RTL models. Each run
of the whole switch is limited to ``NETLIST_MEMORY_GB`` of memory (12 by
default), and a run stopped by the limit fails.

8.1 Results
-----------

The reset test of each unit netlist was run with ``pnr/netlist_reset.py``
as ``make netlist-test`` runs it, on the netlists of section 3.2. Its
results are listed in the following table, with the wall time of each run
on the shared machine. Every unit passes.

========================== ============= ============= ====== ======
Unit netlist               Control bits  Data bits     Result Wall s
                           unknown       unknown
========================== ============= ============= ====== ======
``arn_buffer_manager``     0 of 13       639 of 697    pass      172
``arn_port_mac``           0 of 14       776 of 910    pass       97
``arn_forward``            0 of 12       642 of 813    pass      177
``arn_queue_manager``      0 of 48       173 of 775    pass       47
``arn_mgmt``               0 of 15       1145 of 1239  pass       83
``arn_egress_editor``      0 of 9        273 of 337    pass       34
``arn_time_base``          0 of 1        0 of 816      pass       47
``arn_egress_scheduler``   0 of 4        0 of 45       pass      479
``arn_psfp``               0 of 1        313 of 355    pass      180
``arn_frer``               0 of 3        284 of 610    pass       25
========================== ============= ============= ====== ======

Management first failed with ``m_axis_cpu_tlast`` unknown, because
``out_last_q`` of ``arn_cpu_tx`` sat with the data flops of the CPU port,
which have no reset. The flag is now reset with the valid flag, and the
row above is from the netlist of ``syn/synth.sh -b small arn_mgmt`` on that
RTL (54,441 cells, meeting the core clock by 1,091 ps on register paths
and 566 ps on port paths). The unknown data bits are the fields of their
data outputs, held in flops without reset and qualified by their valid
bits.

Neither test of the whole switch has finished. The following runs were
made, and both were stopped to keep memory for other jobs on the machine.

- Reset of the switch netlist in Icarus, with the ``PORT=0`` netlist of the
  port MAC in all four ports: the compiler (``ivl``) had used 13.7 GB after
  six minutes and had not finished elaborating.
- Top-level model in Verilator over seven flattened unit netlists (all but
  the egress scheduler, PSFP and FRER, which stayed RTL), with the
  ``PORT=0`` netlist of the port MAC in all four ports: Verilator had used
  7.2 GB and 6.5 CPU minutes (25 minutes of wall time) and had not written
  its C++.

The port MAC netlists of ports 1 and 2 were mapped (70,408 cells each, as
for ``PORT=0``, 23 minutes each), and that of port 3 was stopped. No
top-level test has run on a netlist, and ``make netlist-test`` has not been
run as a whole. No routed netlist was found under ``build/pnr``, so the
reset test of routed netlists has not run either.
