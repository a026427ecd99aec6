=====================================
Common Wrappers
=====================================

1 Use
=====

The design reaches RAMs, synchronizers, reset synchronizers and FIFOs only
through the wrappers in ``rtl/common``. Each wrapper has a behavioural model
that is used in simulation and a fixed behaviour at its ports that a macro or
library cell must reproduce. None of them resets stored data. Control state
is reset, and nothing relies on initial values.

2 RAMs
======

2.1 arn_ram_1rw
---------------

``arn_ram_1rw`` is a one-port RAM with one access per cycle and no write
mask, as the one-port RAM macros provide. A read with ``en`` high and ``we``
low returns the word in ``rdata`` in the following cycle. ``rdata`` is
undefined after a write and holds its value after a cycle with ``en`` low.

In a build with ``ARN_ASAP7`` defined, an array of more than 4,096 bits is
built from ASAP7 fakeram7 macros, because the layout flow refuses larger
arrays in flops. The wrapper picks the macro that covers ``WIDTH`` by
``DEPTH`` in the least area, places the macros in rows of the address range
and columns of the word, and selects the read row with a register of the last
access. The macros it can use are listed in the following table.

===================== ======= ======= ===============
Macro                 Words   Bits    Area (um2)
===================== ======= ======= ===============
``fakeram7_256x256``  256     256     2793.0
``fakeram7_64x256``   64      256     1556.1
``fakeram7_2048x39``  2048    39      3387.0
``fakeram7_256x32``   256     32      351.1
``fakeram7_128x64``   128     64      361.2
===================== ======= ======= ===============

A buffer bank of 8,192 words of 256 bits, for example, takes 32
``fakeram7_256x256`` macros. The simulation models of the macros in
``rtl/common/asap7`` hold their read data while ``ce_in`` is low, which is
what the wrapper assumes of the macros. Without ``ARN_ASAP7`` the wrapper is
the behavioural array.

2.2 arn_ram_1r1w
----------------

``arn_ram_1r1w`` has one read port and one write port in the same clock. A
read returns the word in ``rd_data`` in the following cycle, and ``rd_data``
holds its value after a cycle with ``rd_en`` low. A read of the address
written in the same cycle returns the old contents, so a caller that needs
the new word forwards it itself.

In a build with ``ARN_ASAP7`` defined, an array of more than 4,096 bits is
built from the ASAP7 one-read one-write register file macros, and smaller
arrays stay in flops. The wrapper picks the macro kind whose tiling covers
``WIDTH`` by ``DEPTH`` in the least Liberty area, places the macros in rows
of the address range and columns of the word, and drives ``wmask_in`` with
all ones. Both macro clocks are ``clk``. The macros it can use are listed in
the following table.

======================== ======= ======= ===============
Macro                    Words   Bits    Area (um2)
======================== ======= ======= ===============
``fakeregfile_128x64``   128     64      275.188
``fakeregfile_64x64``    64      64      229.324
``fakeregfile_32x46``    32      46      82.413
======================== ======= ======= ===============

Only the addressed row is read, and a register of the read row selects the
read data. The Liberty file states no read data after a cycle with
``ren_in`` low, so the wrapper keeps the last word read in a register of
``WIDTH`` flops and shows it after a cycle without a read. This adds one
2-to-1 multiplexer after the macro's clock-to-output delay (218 ps). The
Liberty file does not state the result of a read and a write of one address
at the same edge. The wrapper assumes the old word, as the flop model gives,
and the simulation models in ``rtl/common/asap7`` behave so. A macro that
returned the new word or an undefined one would break this rule for every
caller. The simulation models were written from the LEF and Liberty pins,
because the platform's Verilog models do not match them.

The arrays of ``arn_ram_1r1w`` above 4,096 bits and their macros are given in
the following table. All of them map to ``fakeregfile_128x64``. The counts
follow from the wrapper's macro table and were not taken from a layout run.

=================================== ================ ================ ================
Array                               Default          Small            Large
=================================== ================ ================ ================
Stream identification, two ways     2 x 284 x 512,   2 x 276 x 128,   2 x 292 x 2048,
                                    40 macros        10 macros        160 macros
Stream filter                       62 x 2048, 16    54 x 512, 4      70 x 8192, 128
Stream gate view, operating,        171, 340, 212    as default       as default
pending (x 256)                     x 256, 26
Stream gate pools, two              2 x 35 x 1024,   as default       as default
                                    16
Meter settings and state            116 and 120      as default       as default
                                    x 512, 16
FRER state and settings             226 and 147      as default       as default
                                    x 256, 14
FRER generator                      16 x 1024, 8     in flops         16 x 4096, 32
Statistics counter banks            71               31               216
Total                               207 macros       117 macros       608 macros
=================================== ================ ================ ================

The statistics counter banks above 4,096 bits use ``arn_ram_1r1w`` directly.
Their macros per build are given in the following table, against the two
copies on one-port macros that they needed before.

================ ================================================= ========== ==========
Build            Banks on macros (width x depth, macros)           Macros     Before
================ ================================================= ========== ==========
Default          rx 64 x 144 (2), class and class bytes 64 x 72    71         114
                 (1 each), misc 64 x 288 (3), stream 384 x 1024
                 (48), FRER 512 x 256 (16)
Small            rx 64 x 80 (1), misc 64 x 160 (2), stream         31         34
                 384 x 256 (12), FRER 512 x 256 (16)
Large            rx 64 x 208 (2), class and class bytes 64 x 104   216        404
                 (1 each), misc 64 x 416 (4), stream 384 x 4096
                 (192), FRER 512 x 256 (16)
================ ================================================= ========== ==========

The macro area of the banks falls from 49,896 um2 to 19,538 um2 in the
default build and from 151,660 um2 to 59,441 um2 in the large build. The FRER
bank takes more macros than before (16 against 4) because the register
files are narrower than ``fakeram7_256x256``, but less area.

``make unit-ram`` runs every shape of the three RAM wrappers in the default,
small and large builds with the macros, against an array model with random
reads and writes, reads and writes of one address in the same cycle, and
idle cycles. ``dv/unit/ram/gen_shapes.py`` lists the shapes from the three
builds and writes the testbench's lane list. ``dv/unit/ram/tb_flops.f`` runs
the same testbench on the flop models.

2.3 arn_ram_2clk
----------------

``arn_ram_2clk`` is a two-port register file with a write port on
``wr_clk`` and a read port on ``rd_clk``, which may be unrelated clocks. It
holds the words of every clock-crossing FIFO. A read with ``rd_en`` high
returns the word in ``rd_data`` in the following read cycle. ``rd_data`` is
undefined after a read cycle with ``rd_en`` low, and a read of an address
at the same instant as its write returns an undefined word. A caller must
therefore leave a word unused until the write is known to have happened on
the read side, as a FIFO does through its synchronized write pointer.

In a build with ``ARN_ASAP7`` defined, an array of more than 1,024 bits and
at most 128 words is built from one row of the register file macros of
section 2.2, with ``rclk`` on ``rd_clk`` and ``wclk`` on ``wr_clk``. The
wrapper picks the macro kind whose row covers ``WIDTH`` in the least area
among the kinds that hold ``DEPTH`` words, and drives ``wmask_in`` with all
ones. No hold register is needed, because the read data is undefined after
a cycle without a read. Smaller or deeper arrays are built in flops by
``arn_flop_array`` (section 6), followed by a register of ``WIDTH`` flops on
``rd_clk``. The flop build is also the one used without ``ARN_ASAP7``. The
arrays of the port MAC's FIFOs in the default build are given in the
following table.

============ ================ ============================== =============
FIFO         Width x depth    Macros                         Per port MAC
============ ================ ============================== =============
Receive      267 x 16         6 ``fakeregfile_32x46``        2 FIFOs
Transmit     273 x 16         6 ``fakeregfile_32x46``        2 FIFOs
============ ================ ============================== =============

Each port MAC thus holds 17,280 FIFO bits in 24 macros of 82.4 um2 each
(1,978 um2) in place of 17,280 flops.

``make unit-ram`` also runs ``arn_ram_2clk`` with a read clock of 3.236 ns
against a write clock of 2 ns, on five shapes on which each macro kind and
both flop cases are chosen in turn, and checks every read that does not
meet a write of its address at the same instant. ``make unit-async_fifo``
runs the FIFO with ``ARN_ASAP7`` defined, so its lanes above 1,024 bits
(32 x 64, 273 x 32 and 266 x 16, close to the receive FIFO) use the macro
models and the 32-bit lanes of 4 and 16 words use flops.
``dv/unit/async_fifo/tb_flops.f`` runs the same testbench on the flop build.

3 Synchronizers
===============

``arn_sync`` passes each bit through ``STAGES`` flops (default 2) in the
receiving clock, and resets them to ``RESET_VALUE``. A change that meets the
first stage appears at the output after ``STAGES`` edges, or one edge later
when the first stage goes metastable. Each bit crosses on its own, so a bus
may only cross if it is Gray coded or held stable while it crosses. Every
input is driven straight from a flop of the sending clock, because the first
stage can capture a glitch of any logic placed in front of it.

``arn_reset_sync`` asserts its output asynchronously with its input and
releases it on the ``STAGES``-th rising edge after the input is released.

4 arn_fifo
==========

``arn_fifo`` is a synchronous show-ahead FIFO of ``DEPTH`` words in flops,
kept in an ``arn_flop_array`` (section 6) so that a wide FIFO stays under the
array limit of the layout flow.
``rd_data`` shows the oldest word while ``rd_valid`` is high. ``level`` is the
number of words held. ``wr_ready`` is low exactly when ``level`` equals
``DEPTH``, also in a cycle with a read, so a full FIFO takes no write until
the cycle after a read. A written word can be read from the cycle after the
write. Reset empties the FIFO.

5 arn_async_fifo
================

5.1 Ports
---------

``arn_async_fifo`` carries words between two clock domains. Its ports are
listed in the following table. ``CW`` is ``$clog2(DEPTH) + 1``.

================ ====== ============ ==========================================================
Port             Dir    Width        Description
================ ====== ============ ==========================================================
``wr_clk``       in     1            Write clock
``wr_rst_n``     in     1            Write reset, asserted asynchronously, released on ``wr_clk``
``wr_valid``     in     1            Write request
``wr_ready``     out    1            Word taken when high with ``wr_valid``
``wr_data``      in     ``WIDTH``    Word to write
``wr_free``      out    ``CW``       Free entries as seen by the write side, 0 in reset
``wr_in_reset``  out    1            Write side held in the joint reset
``rd_clk``       in     1            Read clock
``rd_rst_n``     in     1            Read reset, asserted asynchronously, released on ``rd_clk``
``rd_valid``     out    1            A word is shown on ``rd_data``
``rd_ready``     in     1            Word taken when high with ``rd_valid``
``rd_data``      out    ``WIDTH``    Oldest word (show-ahead)
``rd_level``     out    ``CW``       Words held as seen by the read side, 0 in reset
``rd_in_reset``  out    1            Read side held in the joint reset
================ ====== ============ ==========================================================

``DEPTH`` is a power of two from 4 to 64. The words are held in
``arn_ram_2clk`` (section 2.3). It is read at every read edge at the address
that the read pointer holds after that edge, so ``rd_data`` shows the oldest
word one edge after a read has moved the pointer. A word becomes visible
through the pointer synchronizer at least two read edges after its write,
so the read that shows it always follows the write.

5.2 Normal operation
--------------------

Each side keeps a binary pointer and a registered Gray copy, which crosses to
the other side through a two-stage ``arn_sync``. A written word becomes
visible to the read side after the synchronizer, 2 to 3 read edges after the
write. Room freed by a read becomes visible to the write side 2 to 3 write
edges after the read. ``wr_free`` and ``rd_level`` are therefore
conservative. ``wr_free`` never exceeds the true room, and ``rd_level``
never exceeds the words held. The clocks may have any ratio.

5.3 Joint reset
---------------

A reset of either side resets both sides. The write side leads every joint
reset in three steps, whichever side asked for it. In the hold step it raises
its request and waits for the read acknowledge. In the clear step it clears
its pointers for one cycle. In the release step it drops the request and
waits for the acknowledge to drop. The read side mirrors the request into its
acknowledge and clears its pointers while it sees the request. A read reset
raises a read request, which starts a joint reset on the write side, and it
is held until the read side has seen the write request.

A side clears its crossing pointer only while the other side is held, or
while the pointer is already zero, so a side that is running never samples a
pointer that jumps by more than one step. Every decision rests on one
crossing bit, because two bits that change together may be seen from
different moments. A write reset never withdraws a request. It returns the
write side to the hold step and raises the request at once. A read reset
keeps the acknowledge high, so an acknowledge is never dropped and raised
again for the same request. The read side follows the request again only two
edges after its reset ends, once its synchronizer holds sampled values, and
its own request is served, and its pointers cleared, only by a write request
that rises after the read reset. Both clocks must run for the handshake to
finish, and each reset must stay asserted for at least four edges of both
clocks. A shorter reset can leave the two sides with pointers that disagree,
because a request and its acknowledge may then both pass unseen through a
synchronizer.

While ``wr_in_reset`` is high, ``wr_ready`` is low and ``wr_free`` is 0.
While ``rd_in_reset`` is high, ``rd_valid`` is low and ``rd_level`` is 0.
The write side takes a write in the first cycle after ``wr_in_reset`` falls,
and the FIFO is then empty.

The latency of each step is given in the following table, in edges of the
clock that receives it. ``c`` is the synchronizer delay, 2 edges in
simulation and at most 3 in silicon.

==== ============================================== ====== ==========================================
Step Event                                          Clock  Edges
==== ============================================== ====== ==========================================
1    Write request rises                            write  At ``wr_rst_n`` falling, or ``c + 1``
                                                           after ``rd_rst_n`` falls
2    ``rd_in_reset`` rises, reads stop              read   ``c + 1`` after step 1, at once on
                                                           ``rd_rst_n``
3    Write pointers cleared                         write  ``c + 1`` after step 2, and ``c + 1``
                                                           after ``wr_rst_n`` rises
4    Write request falls                            write  1 after step 3
5    ``rd_in_reset`` falls                          read   ``c + 1`` after step 4
6    ``wr_in_reset`` falls                          write  ``c + 1`` after step 5
==== ============================================== ====== ==========================================

The read pointers are cleared at step 2. With equal clocks a reset of the
write side therefore ends about 10 cycles after its release on the write side
and 7 cycles on the read side. A read reset is often answered by two rounds,
because a round that began before the read reset cannot serve it. A reset
that lands during a handshake can also add a round, or hold the read side for
a few extra cycles after the write side has left.

5.4 Words around a reset
------------------------

Every word that was accepted before the write request rose, and that the
read side had not taken before ``rd_in_reset`` rose, is discarded. No such
word appears after the reset, and no word is delivered twice. Every word
accepted after ``wr_in_reset`` falls is delivered in order once
``rd_in_reset`` falls.

Because each side learns of the other's reset through a synchronizer, a side
keeps running for a few cycles after the other side's reset is asserted. The
read side can take words for up to ``c + 1`` read edges after ``wr_rst_n``
falls. These were written before the reset and are delivered in order. The
write side can accept words for up to ``c + 1`` write edges after
``rd_rst_n`` falls, and these words are discarded.

5.5 Assertions and proof
------------------------

The checker ``arn_async_fifo_checker`` is bound into every instance. It
checks, from the true pointers of both sides, that no write is accepted into
a full FIFO, that no read is taken from an empty one, that the FIFO never
holds more than ``DEPTH`` words, that the room and level seen by each side
outside its reset never exceed the true room and level, and that each Gray
pointer changes by at most one bit per edge outside reset. It also checks that a side clears nonzero
pointers only while the other side is held, that each side has seen the
other held before it leaves, that the read side holds within three edges of
the write request, and that a shown word stays stable until it is taken.
``arn_fifo_checker`` checks the level, flag and stability rules of
``arn_fifo``.

The reset handshake is also checked by SymbiYosys with free clocks, in which
every synchronizer may take one edge longer at random. A shadow count of
writes and reads per slot shows that a word is read at most once, only after
it was written since the last joint reset, and never overwritten before it
is read. The counts are kept modulo 2, because the first write into an
unread slot or read of a slot without a new word already breaks their
parity. The proof also shows that the room and level seen by each side never
exceed the true room and level. It is unbounded and assumes that each reset
lasts at least four edges of both clocks. With resets of one edge it finds
counterexamples.

The proof replaces ``arn_sync`` by a model in which a value that changed
since the last edge is captured as its old or its new value. Handshake bits
choose bit by bit. The two pointer synchronizers, which the harness marks
with the model parameter ``GRAY``, take the old or the new pointer as a
whole, because a two-flop synchronizer can only catch the last one-bit step
of a Gray pointer in its capture window. The model once chose by width and
took the two-bit pointer of ``DEPTH`` 2 for two handshake bits. A write side
that wrote two words between two read edges (Gray 00, 01, 11) could then
deliver Gray 10 to the read side, a pointer that was never sent, and the
read side showed a level of three words while two were held. The reset of
the write side that fell in the first such trace played no part. The old
model shows the same level with both resets kept released after the first,
and the FIFO and the property were correct.

The proof tasks are given in the following table, with the CPU time of one
run of each make target on a machine shared with other jobs. ``make formal``
runs the proof at ``DEPTH`` 2, which leaves out pointers of more than one
address bit and the wrap of a larger FIFO. The other two tasks take longer
than the five minutes allowed to a task there and run only by their own
targets, with ``FORMAL_TIMEOUT`` set above its default of 900 s.

====================================================== ====== ==============================================
Make target                                            Words  Result
====================================================== ====== ==============================================
``make formal-async_fifo.async_fifo.prove_depth_2``    2      PASS, all 7 assertions, 125 CPU s
``make formal-async_fifo.async_fifo.prove_pdr``        4      no answer, 1 of 7 assertions proved when
                                                              ``FORMAL_TIMEOUT=1800`` stopped it (about
                                                              14 CPU minutes)
``make formal-async_fifo.async_fifo.cover``            4      scene not reached by step 62 after 9 minutes
====================================================== ====== ==============================================

With the counts kept modulo 4 the proof at ``DEPTH`` 2 took 422 CPU s, and
an earlier run at ``DEPTH`` 4 passed in about 15 CPU minutes.

6 arn_flop_array
================

``arn_flop_array`` holds ``DEPTH`` words of ``WIDTH`` bits in flops, with one
write port on ``wr_clk`` and a read that is not clocked (``rd_data`` follows
``rd_addr``). The layout flow refuses an array of more than 4,096 bits outside
a RAM wrapper, so the words are split by columns into arrays of at most
``MAX_BITS`` (4,096) bits each, of ``floor(MAX_BITS / DEPTH)`` bits, and the
last array takes the remaining columns. The split changes neither the timing
nor the behaviour at the ports. It is the flop build of ``arn_ram_2clk``
(section 2.3).

A ``DEPTH`` above ``MAX_BITS`` leaves no column that fits and is an
elaboration error.
