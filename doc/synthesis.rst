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
                                           single-pass ``abc`` script above 100,000 cells
5    ``hilomap``, ``insbuf``               Tie cells and buffers as in the flow
6    ``sta``                               ``syn/constraints.sdc``, worst paths per clock
==== ===================================== =================================================

The cell libraries are the AO, INVBUF, OA, SIMPLE and SEQ libraries of the
platform at the SS corner. The cells that the platform excludes are excluded
here too (``*x1p*``, ``*xp*``, ``SDF*`` and ``ICG*``).

``ARN_KEEP_HIERARCHY=1`` keeps the module hierarchy through ``read_slang``
and ``synth``, for a cell count per module. Such a run is used for no other
figure.

The flow's speed script did not finish within 15 minutes on the default
buffer manager (about 149,000 cells before mapping, 262,500 now), so a unit
above 100,000 cells is mapped with the single-pass ``abc`` script, which gives slower paths
(section 4). The limit is set with ``ARN_ABC_SPEED_LIMIT``, and
``abc_script.txt`` in the result folder records which script was used.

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
``core_clk`` and ``xgmii_clk`` asynchronous     They meet only in synchronizers and Gray-coded
                                                FIFO pointers
=============================================== ================================================

3 Results
=========

A register path starts at a flop or RAM clock and ends at a flop or RAM
input. A port path starts or ends at a unit port. Slack is the worst slack in
ps, followed by the number of failing endpoints in parentheses. At most
2,000 endpoints are counted per clock and kind of path, so 2,000 means at
least 2,000. The cell count includes the RAM black boxes, and the area is
that of the standard cells alone.

The figures of the default build are given in the following table. A unit
marked ``present`` was run on the present RTL with ``syn/synth.sh -b default
UNIT``. A unit marked ``earlier`` was not run again (section 6), and its
figures are those of its last run on an earlier RTL. The port MAC was
mapped with the single-pass ``abc`` script (``ARN_ABC_SPEED_LIMIT=0``), as
in its run before the FIFO change, so the two counts compare.

======================== ======= ======== ===== ============ ============ ========== ========== =======
Unit                     Cells   Area um2 RAMs  Core reg     Core port    XGMII reg  XGMII port Run
======================== ======= ======== ===== ============ ============ ========== ========== =======
``arn_buffer_manager``    203105    26150    16 28           31           -          -          earlier
``arn_port_mac``           61846     8814     4 519          435          3056       4150       present
``arn_forward``           105594    14565    12 721          166          -          -          earlier
``arn_queue_manager``      75628    10293     4 1200         161          -          -          earlier
``arn_mgmt``               62607     8584    21 941          375          -          -          earlier
``arn_egress_editor``      40947     5569     0 826          1067         -          -          present
``arn_time_base``          15119     2200     0 796          738          -          -          present
``arn_egress_scheduler``  145910    19828     4 102          58           -          -          present
``arn_psfp``               73547    10433     8 52           209          -          -          earlier
``arn_frer``               13550     1746     3 726          56           -          -          present
======================== ======= ======== ===== ============ ============ ========== ========== =======

The port MAC fell from 138,556 cells (20,543 um2) to 61,846 cells
(8,814 um2) when the words of its four clock-crossing FIFOs moved from flops
into ``arn_ram_2clk`` (Common Wrappers, section 2.3), which the run counts
as four RAMs and the layout builds from 24 ``fakeregfile_32x46`` macros.
The FIFO read path, from the read data through the pointer to the read
address of the storage, has 1,478 ps of slack at the core clock. The
XGMII port slack rose from 4,102 ps to 4,150 ps.

The port MAC's XGMII register slack fell from 4,638 ps to 3,056 ps with the
falling-edge copies of the start toggles (Time Base, section 6), which are
half-cycle paths. The statistics banks gained a second RAM each for window
reads, so ``arn_mgmt`` has 21 RAMs. The forwarding unit grew by the learn
queue of the FDB (32 entries with their bucket hints).
The scheduler grew by about 37,000 cells with the pipelined gate engine (a
cycle planner, an entry prefetch one entry a cycle, a queue of upcoming
events and an output stage). Its worst register path runs in the guard
hold, from ``write_ptr_q`` to ``remain_q``, and the gate engine's path from
``near_part_q`` to the open time of the output stage (``gate_sel_open_ns``)
has 142 ps (``syn/synth.sh -b default arn_egress_scheduler``).

The small build (``make synth-small``) was last run in full on an earlier
RTL, before the ended count of the port MAC's progress report, the pipelined
gate engine of the scheduler and the FIFO change of the port MAC, and was not
run again (section 6). Every unit met the core clock and the XGMII clock in
that run. Its figures are given in the following table, all from the earlier
RTL.

======================== ======= ======== ===== ============ ============ ========== ==========
Unit                     Cells   Area um2 RAMs  Core reg     Core port    XGMII reg  XGMII port
======================== ======= ======== ===== ============ ============ ========== ==========
``arn_buffer_manager``    113308    14616    16 180          190          -          -
``arn_port_mac``          138562    20522     0 519          435          3056       4046
``arn_forward``            85122    11877    12 698          183          -          -
``arn_queue_manager``      40948     5765     4 1363         379          -          -
``arn_mgmt``               53653     7440    21 1076         573          -          -
``arn_egress_editor``      26594     3538     0 927          1030         -          -
``arn_time_base``          10582     1519     0 877          814          -          -
``arn_egress_scheduler``  107767    14681     4 59           81           -          -
``arn_psfp``               69072     9716     8 133          260          -          -
``arn_frer``               13235     1701     3 768          99           -          -
======================== ======= ======== ===== ============ ============ ========== ==========

The large build (``make synth-large``) has not been run (section 6).

3.1 Egress scheduler breakdown
------------------------------

The egress scheduler is placed once per port, so every cell of it counts
eight times in the default build. Its cells are broken down by module in the
following table. The cell counts come from a run that keeps the hierarchy
(``ARN_KEEP_HIERARCHY=1``, section 1), in which each module is mapped on its
own, so their sum (165,407) lies above the 145,910 cells of the flat run of
section 3 and serves only to split it. The flops are counted in the flat run by the source
file of each register (``registers.txt``).

========================== =================================== ======= =======
Module                     Function                            Cells   Flops
========================== =================================== ======= =======
``arn_egress_scheduler``   Registers, list windows, counters     9,083   1,581
``arn_sch_gate``           List RAM ports, commit control        7,840   1,449
``arn_sch_gate_cycle``     Cycle planner                         5,276     785
``arn_sch_gate_entry``     Entry prefetch and close pipeline    28,559   4,047
``arn_sch_gate_queue``     Queue of prepared gate events        39,165   5,228
``arn_sch_gate_open``      Gate states and open times           26,615     600
``arn_sch_commit``         Copy and open-time sweep              4,187     532
``arn_sch_search``         Cycle start search                    5,105     687
``arn_sch_hold``           Guard hold                            8,914     796
``arn_sch_select``         Line model, fit, selection, DWRR     22,727     710
``arn_sch_credit``         Eight credit-based shapers            7,936     728
All                                                            165,407  17,143
========================== =================================== ======= =======

The unit holds four list RAMs as black boxes (two operational banks of 256 x
288 bits, the administrative gate states of 256 x 10 bits and intervals of
256 x 30 bits) and one array in flops, the guard hold's FIFO of preemptable
picks (16 x 35 bits).

The gate engine (``arn_sch_gate`` and the modules below it) takes 71% of the
cells. Each of its events carries the close of every class as a PTP time of
78 bits, formed in the entry pipeline by its own add, carry fold and seconds
add. The queue keeps 32 such closes with their open-time terms, and every
cycle it compares each close with a pending change while the open-time stage
compares the seconds of all 32 closes with the time and subtracts their
nanoseconds. The selection forms an 18 by 20 bit fit product for each of the
eight classes, and the guard hold two more.

A version that kept each close as a 32-bit offset from its event, with the
time since each event formed in the queue from the time base input, came to
119,019 cells in the flat run (queue 24,436, entry 22,801 and open-time stage
16,114 cells in a run that keeps the hierarchy). Its time-since terms missed
the core clock by 89 ps on register paths and by 607 ps on the time base
input, so it is not part of the RTL. Its figures come from runs with the settings
of ``syn/synth.sh -b default arn_egress_scheduler``.

3.2 Port MAC breakdown
----------------------

The port MAC was also mapped with its hierarchy kept, by
``syn/breakdown.tcl`` (the steps of section 1 without flattening, and the
single-pass ``abc`` script per module), which gives 57,542 cells and
10,053 flops in all against 61,846 cells of the flat run. Its parts are
listed in the following table, in cells and flops of that run. Arrays are
those that Yosys infers, given as width x depth, and the four RAMs are the
``arn_ram_2clk`` black boxes of the clock-crossing FIFOs.

================================================ ====== ====== ==============================
Part                                             Cells  Flops  Arrays
================================================ ====== ====== ==============================
Preemptable transmit queue (``u_tx.u_queue``)    11315  2469   273 x 9 in flops
Receive timestamp FIFOs (two ``u_ts_fifo``)      12878  3150   78 x 20 each, in flops
CRC-32 over 64 bits (three ``arn_crc32_64``)     12990  0      -
Receive reassembly (``u_rx.u_reasm``)            2829   421    73 x 4 in flops
Transmit control (``u_tx``)                      2455   422    -
Receive decode (``u_rx.u_decode``)               2098   427    -
Receive gearboxes (two)                          2212   544    -
Transmit stamps (``u_tx_stamp``)                 1746   367    86 x 4 in flops
Transmit line (``u_tx.u_line``)                  1387   233    -
Transmit cores with tag FIFOs (two)              1936   496    8 x 16 each, in flops
Registers and their synchronizers (``u_regs``)   1717   660    -
Receive merge counters (``u_rx.u_counters``)     1198   252    -
Clock-crossing FIFOs (four ``arn_async_fifo``)   960    212    267 x 16 (two) and 273 x 16
                                                               (two), RAMs
Other                                            1821   400    -
================================================ ====== ====== ==============================

The three largest parts hold about two thirds of the unit. The transmit queue
and the timestamp FIFOs keep their words in flops with a read multiplexer
of the full depth, and each CRC-32 is a 64-bit parallel tree. Before the
FIFO change, the four clock-crossing FIFOs held 17,280 bits in flops, with
their write enables and read multiplexers (138,556 cells in the flat run).

3.3 Buffer manager paths
------------------------

The buffer manager has about 262,500 cells before mapping, so it is mapped
with the single-pass ``abc`` script (section 4). Its run meets the core
clock with 28 ps of slack on register paths and 31 ps on port paths
(``syn/synth.sh -b default arn_buffer_manager``). The paths that failed in
the run before and the worst paths of this run are listed in the following
table, with their start and end named as in the RTL and their slack in ps.

================================================ ================================== ======== =======
Start                                            End                                Before   Now
================================================ ================================== ======== =======
``arn_bm_write`` ``write_ram_cell_s1``           ``arn_bm_free_stack`` ``cache_q``  -15      no path
``arn_bm_write`` ``write_ram_cell_s1``           ``arn_bm_release``                 -        222
                                                 ``slot_remaining_q``
port ``psfp_bm_rec``                             ``arn_bm_admission`` ``bound_s1``  -68      332
``arn_bm_admission`` ``class_hot_s1``            ``arn_bm_admission`` ``count_q``   48       28
port ``mgmt_bm_req``                             ``arn_bm_regs`` ``pool_q``         -        31
================================================ ================================== ======== =======

The two failing paths were changed at their cause as follows:

- ``write_ram_cell_s1`` to ``cache_q``. The bank of the write decides which
  chains the release engine may pick, and the picks chose the cells pushed
  onto the free stacks in the same cycle. The release frees are now
  registered, and the reader's frees with them because the two share a stack
  port, so the picks end at flops and the stacks start from flops.
- ``psfp_bm_rec`` to ``bound_s1``. The product of cells and copies waited for
  the full destination count and then added one shifted term per bit of it.
  The product is now summed over groups of four destinations, each selecting
  0 to 4 times the cells by its own count.

The admission counters (``class_hot_s1`` to ``count_q``) and the register
writes to ``SHARED_POOL`` were not changed, so their slack moved within the
spread of the single-pass mapping.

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

The following checks are not part of this run:

- The whole switch (``arn_switch``) is not synthesized in one piece, so
  paths between units are covered only by the port budgets of section 2.
- ``make synth``, ``make synth-small`` and ``make synth-large`` were not run
  to the end on the present RTL. On a machine shared by eight engineers at a
  load of about 35, the buffer manager of the default build did not finish
  within ``SYNTH_TIMEOUT`` (3,600 s), and the full runs were stopped in
  favour of the units of section 3. The large build, with its 4,096-flop
  blocked state of the stream filters and its multiplexer in
  ``arn_forward``, has not been synthesized.
- A run that exceeds ``SYNTH_TIMEOUT`` reports ``synthesis-failed``.
- Hold, the fast corner, clock skew, wire delay and placement are left to the
  layout flow (``make pnr``).
- Paths between the core and XGMII domains are not timed (section 2).
- The read multiplexer of a RAM that stays in flops is not timed (section
  1.1).
