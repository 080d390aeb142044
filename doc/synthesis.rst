Synthesis
=========

We synthesize the default build (BINS 4, three materials, degree 3, eight lanes, 4,096 pixels a
view) at 425 MHz (2.35 ns) against the ASAP7 RVT slow-corner (SS) cell libraries. The RAM
wrappers are built with ``PMD_MACROS``, so that every memory is built from the ASAP7 fakeram or
fakeregfile macros of least footprint, or from flops where those take less area (see Memories).
The macros are black boxes taken from their Liberty files, and the simulation
models in ``rtl/macros/`` are never read by synthesis. ``tools/README.rst`` names the synthesis tool
and its version.

Targets
-------

======================= =============================================================
Target                  What it runs
======================= =============================================================
``make synth``          flat synthesis of the default build, netlist and reports in
                        ``build/synth/``
``make synth-units``    the same build with each unit built apart, reports in
                        ``build/synth/units/``, for the area and latest path of
                        each unit
``make multipliers``    Yosys ``prep`` of the default build and a count of its
                        ``$mul`` cells; fails above ten
======================= =============================================================

Timing comes from the synthesis tool's estimate of the layout (wires, clock tree and port
buffers), which is what it builds against, at high effort. Its plain path report times unbuffered
nets by fan-out alone, before any repair, and gives several nanoseconds of false negative slack on
the table write bus, so we do not use it. The synthesis tool trades all spare time for area, so a
slack of a few picoseconds is the expected result of a met clock, not a warning. No margin for
layout is added in the constraints, and the routed layout below decides timing.

Constraints
-----------

``syn/pmd_top.sdc`` holds one clock, ``clk`` on ``clk_i``, with a period of 2,350 ps.

=============================== ============= ============= =========================================
Ports                           Maximum delay Minimum delay Reason
=============================== ============= ============= =========================================
every data input                705 ps (30%)  118 ps (5%)   the neighbour keeps 30% of the cycle for
                                                            its own flop, logic and wire
every output                    705 ps (30%)  0 ps          the receiver's setup and logic; no hold
                                                            requirement on the far side
``rst_ni``                      705 ps        118 ps        given for completeness, then cut by a
                                                            false path
=============================== ============= ============= =========================================

Inputs are driven by a ``BUFx2`` cell and outputs carry 4 fF. A path from an input straight to an
output has both budgets against it, and "Port to port paths" under Layout gives the slack of each.

The only timing exception is ``set_false_path -from rst_ni``. The pin is asynchronous and clears
just the two flops of the reset synchronizer, which release the internal reset on the clock. The
internal reset is timed from the synchronizer as a recovery check.

Memories
--------

Every memory of the block is an instance of one of two RAM wrappers, and each wrapper decides at
elaboration whether its memory is built from flops or from macros of the ASAP7 platform, and from
which kind. ``pmd_ram_1p`` (one read or write a cycle) weighs every macro of the platform that
can be the cheapest, the register files included. ``pmd_ram_1r1w`` (a read and a write in the same
cycle) weighs the three register files only, because the single-port SRAMs take one access a
cycle. A one-port memory that gets a register file is handed to ``pmd_ram_1r1w``, with the read
and the write enable taken from its one port. The choice is made only with ``PMD_MACROS``, which
synthesis and the ``macros.*`` runs define. Without it every memory is a flop array.

The cost of a kind is the number of macros that the memory needs, times the macro's footprint,
its LEF size with the 2 um placement halo on every side. A single-port SRAM holds one word a row.
A register file has a bit-wise write mask, so words of up to half its width share a row, a power
of two of them, and the wrapper selects the word with the low address bits. The kind of least
cost wins, and the first in the wrapper's list wins a tie.

A memory is built from macros where the cheapest kind costs less than flops, which we take as 0.58
um2 a bit. Synthesis gives 0.45 um2 of cells a bit for flop arrays of 512 to 4,096 bits (864 um2 for
64 x 30), and the layout of the earlier text ran at 78% utilization. This rule replaces the earlier
one, which built arrays of 4,096 bits or fewer from flops. The smallest macro, ``fakeram_64x20``,
takes 141.7 um2 with its halo and is cheaper than flops from about 250 bits, so the old limit cost
area. At the default build it moves only the neighbour unit's payload store (64 x 30), from 864 um2
of flops to two ``fakeram_64x20``.

====================== ========= ======= ============== ================
Macro                  Words     Ports   LEF size (um)  Footprint (um2)
====================== ========= ======= ============== ================
``fakeram_32x46``      32 x 46   1       6.08 x 11.2    153.2
``fakeram_64x20``      64 x 20   1       5.32 x 11.2    141.7
``fakeram7_64x21``     64 x 21   1       5.51 x 11.2    144.6
``fakeram_64x22``      64 x 22   1       5.89 x 11.2    150.3
``fakeram7_64x25``     64 x 25   1       13.11 x 6.0    171.1
``fakeram7_64x28``     64 x 28   1       14.63 x 6.0    186.3
``fakeram7_256x32``    256 x 32  1       8.36 x 42.0    568.6
``fakeram7_256x34``    256 x 34  1       8.93 x 42.0    594.8
``fakeram_256x128``    256 x 128 1       16.72 x 84.0   1,823.4
``fakeram7_256x256``   256 x 256 1       33.25 x 84.0   3,278.0
``fakeram_512x8``      512 x 8   1       4.18 x 42.0    376.3
``fakeram7_2048x39``   2048 x 39 1       20.33 x 166.6  4,150.7
``fakeregfile_32x46``  32 x 46   1R1W    6.08 x 16.8    209.7
``fakeregfile_64x64``  64 x 64   1R1W    8.36 x 28.0    395.5
``fakeregfile_128x64`` 128 x 64  1R1W    8.36 x 33.6    464.7
====================== ========= ======= ============== ================

The single-port SRAMs have the ports ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in`` and
``rd_out``, and the register files ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``,
``wen_in``, ``waddr_in``, ``wdata_in`` and ``wmask_in``, in their Liberty files and LEFs alike.
Every one has all its signal pins on its left edge, on M4. Their Liberty files give the same
timing to all of them (218 ps from the clock to read data, 50 ps of setup and hold). The models
in ``rtl/macros/`` follow the Liberty function: a write stores the word, a read gives it one cycle
later, and a single-port SRAM gives no read data in a cycle that writes. The platform's own Verilog
models OR the written word into the old one, and two of its three register-file models have the
ports of a single-port SRAM, so they are not used.

The platform has three more macros, which the wrappers leave out: ``fakeram_256x64``,
``fakeram7_128x64`` and ``fakeram7_64x256``. ``fakeregfile_128x64`` holds their words in less
footprint in every shape. Two of them replace one ``fakeram_256x64`` (929.5 against 953.1 um2),
one replaces a ``fakeram7_128x64`` (464.7 against 530.4 um2) and four replace a
``fakeram7_64x256`` (1,859 against 1,892 um2). No memory could ever be built from them, so they
would only be dead branches of ``pmd_ram_1p``.

Choices
~~~~~~~

The choice for every memory of the default build, with the next best kind, both by the cost above.
The PILEUP table of the rate corrector is a ``pmd_ram_1r1w`` of 2 x 32 x 2^clog2(BINS - 1) words
of 48 bits. The row RAM of the binning unit is a ``pmd_ram_1p`` of ROW_MAX / 2 words, one for
each column pair of the even row, that hold the pair's partial sums (286 bits at BINS 4, 356 at
BINS 5). The figures of ``make synth`` and ``make pnr`` under "With the full macro catalogue" and
its layout were measured before the PILEUP table was added, those under "With pile-up correction"
include it, and those under "With 2x2 binning" include both.

===================== ========== ==== ========================== ========= =========================
Memory                Words      Port Choice                     Footprint Next best (um2)
                                                                 (um2)
===================== ========== ==== ========================== ========= =========================
air references x 2    4096 x 64  1p   64 ``fakeregfile_128x64``  29,743    32 ``fakeram_256x64``
                                                                           30,500
group map x 2         512 x 48   1p   8 ``fakeregfile_128x64``   3,718     4 ``fakeram_256x64``
                                                                           3,812
bad-pixel map         128 x 64   1r1w 1 ``fakeregfile_128x64``   465       2 ``fakeregfile_64x64``
                                                                           791
rate table            128 x 48   1r1w 1 ``fakeregfile_128x64``   465       2 ``fakeregfile_64x64``
                                                                           791
coefficient bank x 8  896 x 24   1r1w 32 ``fakeregfile_128x64``  14,872    56 ``fakeregfile_64x64``
                                                                           22,149
line buffer x 2       64 x 81    1p   6 ``fakeram7_64x28``       1,118     8 ``fakeram7_64x21``
                                                                           1,156
payload store         64 x 30    1p   2 ``fakeram_64x20``        283       2 ``fakeram7_64x21``, 289
                                                                           flops 1,114
pile-up table         256 x 48   1r1w 2 ``fakeregfile_128x64``   930       4 ``fakeregfile_64x64``
                                                                           1,582
binning row RAM       32 x 286   1p   7 ``fakeram_32x46``        1,073     7 ``fakeregfile_32x46``
                                                                           1,468
===================== ========== ==== ========================== ========= =========================

The two copies of the bad-pixel map and of the rate table share one RAM each, with the copy as the
top address bit. The coefficient banks pack two 24-bit words into each row of a register file. No
array of the default build is left in flops. The row RAM would take 5,308 um2 as flops. With the
pile-up table and the row RAM, the macros of the default build take 52,667 um2 of footprint.
Without either of them they take 50,664 um2, where those of the earlier text took 53,525 um2
besides 864 um2 of flops. The line buffers alone shrink from 3,411 um2 (six ``fakeram7_256x32``, three quarters of
each never addressed) to 1,118 um2.

The LANES 16 build (ROW_MAX 256, BINS 5, degree 4, 16,384 pixels) takes these:

===================== ========== ==== ========================== ========= =========================
Memory                Words      Port Choice                     Footprint Next best (um2)
                                                                 (um2)
===================== ========== ==== ========================== ========= =========================
air references x 2    16384 x 80 1p   48 ``fakeram7_2048x39``    199,234   384 ``fakeram7_256x32``
                                                                           218,327
group map x 2         2048 x 48  1p   32 ``fakeregfile_128x64``  14,872    16 ``fakeram_256x64``
                                                                           15,250
bad-pixel map         512 x 64   1r1w 4 ``fakeregfile_128x64``   1,859     8 ``fakeregfile_64x64``
                                                                           3,164
rate table            128 x 48   1r1w 1 ``fakeregfile_128x64``   465       2 ``fakeregfile_64x64``
                                                                           791
coefficient bank x 16 1536 x 24  1r1w 96 ``fakeregfile_128x64``  44,615    192 ``fakeregfile_64x64``
                                                                           75,939
line buffer x 2       256 x 101  1p   6 ``fakeram7_256x34``      3,569     2 ``fakeram_256x128``
                                                                           3,647
payload store         256 x 33   1p   1 ``fakeram7_256x34``      595       2 ``fakeregfile_128x64``
                                                                           930
pile-up table         256 x 48   1r1w 2 ``fakeregfile_128x64``   930       4 ``fakeregfile_64x64``
                                                                           1,582
binning row RAM       128 x 356  1p   6 ``fakeregfile_128x64``   2,788     6 ``fakeram7_128x64``
                                                                           3,183
===================== ========== ==== ========================== ========= =========================

The next best kind of the row RAM at ROW_MAX 256 is one that the wrappers leave out. Of the kinds
that they take, 12 ``fakeregfile_64x64`` (4,746 um2) come next. Because the row RAM takes register
files there, the one-port wrapper hands it to ``pmd_ram_1r1w``.

Only the default build is synthesized and laid out. The layout's column floorplan, not the
footprint, decides the core area. At the default build it bears out the footprint's choice, as
"Register files against RAMs" in the layout section shows.

Tests
~~~~~

``mutants.ram_tiling`` (``dv/unit/ram_tiling``) checks the choice of both wrappers, macros or
flops and which kind, on 48 shapes: the memories of the default, ROW_MAX 256 and swept builds and
of the ``macros.*`` unit builds, shapes in which each remaining kind wins, and shapes just either
side of the point where macros beat flops. The expected choices are the table
``ram_reference_pkg.sv``, which ``scripts/ram_tiling.py --write`` generates by trying every kind
and every packing of words into a row, with the sizes read from the platform's LEF files and the
shapes from an elaboration of each build. CI has no platform files, so it checks the wrappers
against the committed table, and ``scripts/ram_tiling.py --check`` compares the table with the LEF
files where they are installed. Every kind must be the choice of some shape.
``unit.ram_wrappers.macros`` and ``unit.ram_wrappers.read_x`` build the same 48 shapes through
both wrappers, write and read each against a reference array, and fail unless every kind was
built. The ``read_x`` run also checks that an idle macro's x reaches the wrapper output. The
``macros.*`` runs reach the kinds that the block's own builds take:

====================== =============================================================================
Macro                  Runs with the block's memories
====================== =============================================================================
``fakeregfile_128x64`` every ``macros.*`` run of the default build (air references, group map,
                       coefficient banks, bad-pixel map, rate table)
``fakeregfile_64x64``  ``macros.unit.neighbour.lanes4`` (line buffers, one port),
                       ``macros.unit.neighbour.bins6`` (payload store, one port, two words a row)
``fakeram7_64x28``     ``macros.unit.neighbour``, ``macros.neighbour.view_shapes`` (line buffers),
                       ``macros.unit.neighbour.bins2``, ``macros.soak.neighbour.bins2`` (payload
                       store)
``fakeram_64x20``      ``macros.unit.neighbour``, ``macros.neighbour.view_shapes`` (payload store)
``fakeram7_64x21``     ``macros.unit.neighbour.bins2``, ``macros.soak.neighbour.bins2`` (line
                       buffers)
``fakeram7_64x25``     ``macros.unit.neighbour.lanes4`` (payload store)
``fakeram_32x46``      ``macros.unit.binning`` (row RAM), ``macros.lanes4.views`` (group map),
                       ``macros.unit.neighbour.row8`` (line buffers)
``fakeram7_256x34``    ``macros.unit.neighbour.lanes16`` (line buffers, payload store)
``fakeram7_2048x39``   ``macros.bins6.table_bursts_readback``, ``macros.unit.log_norm.bins6`` (air
                       references)
====================== =============================================================================

``fakeregfile_32x46``, ``fakeram_64x22``, ``fakeram7_256x32``, ``fakeram_256x128``,
``fakeram7_256x256`` and ``fakeram_512x8`` hold no memory of any build and are reached by the
unit runs of the wrappers only. The neighbour unit uses its line buffers and payload store only
with charge-sharing compensation on, so the top-level ``macros.*`` runs with the mode off do not
reach them. The unit runs of the neighbour unit at BINS 6, LANES 4, LANES 16 and ROW_MAX 8 and
``macros.soak.neighbour.bins2`` are in the full list.

On this text ``scripts/ram_tiling.py --check`` fails, because the committed table predates the
binning unit and lacks the seven shapes of its row RAM (32 x 286 at the default build, 128 x 356
at ROW_MAX 256, and five of the swept and unit builds). The wrappers' choice for the row RAM is
therefore not compared in CI until the table is written again with ``--write``.

Results
-------

The figures of this section and of the layout below were measured on release 1.0. Those of the
neighbour unit's text are given under "With the neighbour unit", and those of the current text,
with the macro choices of "Memories" above, under "With the full macro catalogue" in each section.

Whole block, flat build:

=================================== =============== ========================
Figure                              Value           Measured by
=================================== =============== ========================
Worst slack (layout estimate)       +2 ps (met)     ``make synth``
Latest path                         lane depth      ``make synth``
                                    register to the
                                    lane's RANGE
                                    flag (pre-add
                                    saturation)
Cells                               50,035          ``make synth``
Total area                          41,112 um2      ``make synth``
Standard-cell area                  6,989 um2       ``make synth``
Macro area                          34,123 um2      ``make synth``
Flops                               10,919          ``make synth``
Multipliers (Yosys ``$mul``)        10 (limit 10)   ``make multipliers``
=================================== =============== ========================

The sequential cells take 3,437 um2 of the standard-cell area. By the synthesis tool's own guess
without loads, a build for speed would have some 660 ps to spare, so the small slack is area
traded for time. At medium effort the same text gave 52,156 cells and 41,199 um2 and missed the
estimate by 1 ps, which is why the script runs at high effort. The slack moves by some 15 ps
between builds of nearly the same text, because the synthesis tool draws the cells anew.

Macros (``make synth``):

======================== ======================== ====== ==========
Memory                   Macro                    Count  Area (um2)
======================== ======================== ====== ==========
air references, 2 copies ``fakeram_256x64``       32     22,015
bad-pixel map, 2 copies  ``fakeregfile_128x64``   1      275
rate table, 2 copies     ``fakeregfile_128x64``   1      275
group map, 2 copies      ``fakeram_256x64``       4      2,752
coefficient banks        ``fakeregfile_128x64``   32     8,806
======================== ======================== ====== ==========

The two copies of the bad-pixel map (64 x 64 bits each) share one ``fakeregfile_128x64`` with
the copy as the top address bit, because each copy alone is at the 4,096-bit limit and would be
built from flops. The rate table is built the same way. Each of its 32 segments takes two
48-bit words, ``{g1, g0}`` and ``g2``, one for each beat of the table write bus, so the two
copies make a 128 x 48 RAM that fits one ``fakeregfile_128x64``. A single 64 x 72 entry would
have needed two ``fakeregfile_64x64`` and a 48-bit staging register for the first beat.

Read data of a macro is used only in the cycle after the read, because the platform's models drive x
after every cycle in which the macro is not enabled. The wrappers keep the row and lane of a read
for that one cycle and hold no data, and a memory of one macro row or one word a row has no select
register at all. Every consumer therefore takes its data in the cycle after the read, and reads the
word again where it needs it later. Reading again costs a few gates of address select and no flops,
where holding an air entry past bin 0 would have cost 48 flops.

=================== ==========================================================================
Memory              Reads
=================== ==========================================================================
rate table          ``g2`` in the cycle before M1, ``{g1, g0}`` in the cycles before the
                    addends of phases 0 and 2, each repeated in every stalled cycle
air references      the whole entry once for each bin, in the cycle before the bin leaves the
                    log unit, repeated while the pipeline holds
bad-pixel map       at the input handshake, repeated in every cycle that the lookahead pixel
                    waits
group map           once a pixel, taken into the response register
coefficient banks   once a lane request, taken into the response register
=================== ==========================================================================

The models in ``rtl/macros/`` hold their read data until the next read. With ``PMD_MACRO_READ_X``
defined along with ``PMD_MACROS`` they drive x in every cycle but the one after a read, which is
stricter than the platform's models after a write. The ``macros.*`` runs of
``dv/top/tests_macros.mk`` repeat top-level and unit tests of every table in this mode, and
``unit.ram_wrappers.read_x`` checks that the x of an idle macro reaches the wrapper output. An x in
an output beat fails the testbench.

The ten multipliers are the eight lane multipliers, the one in the rate corrector and the one in
the log unit. Yosys reads the build without ``PMD_MACROS`` for this count, because the macros have
no Verilog model in synthesis. The wrappers hold no multiplier in either form.

With the neighbour unit
~~~~~~~~~~~~~~~~~~~~~~~

The neighbour unit is always compiled in and adds six ``fakeram7_256x32`` macros for its line
buffers. Its payload store (64 x 30 bits) is under the macro limit and is built from flops. Flat
build of that text:

=================================== ==================== ========================
Figure                              Value                Measured by
=================================== ==================== ========================
Worst slack (layout estimate)       +10 ps (met)         ``make synth``
Latest path                         lane ``depth_q`` to  ``make synth``
                                    ``s1_operand_q``
                                    (pre-add and its
                                    saturation)
Cells                               64,309               ``make synth``
Total area                          45,401 um2           ``make synth``
Standard-cell area                  9,213 um2            ``make synth``
Macro area                          36,187 um2           ``make synth``
Flops                               15,195               ``make synth``
Multipliers (Yosys ``$mul``)        10 (limit 10)        ``make multipliers``
=================================== ==================== ========================

The sequential cells take 4,724 um2 of the standard-cell area. The macros are those of release
1.0 and the line buffers:

======================== ======================== ====== ==========
Memory                   Macro                    Count  Area (um2)
======================== ======================== ====== ==========
neighbour line buffers   ``fakeram7_256x32``      6      2,064
======================== ======================== ====== ==========

With the full macro catalogue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The current text builds its memories as the tables under "Memories" give. Flat build:

=================================== ==================== ========================
Figure                              Value                Measured by
=================================== ==================== ========================
Worst slack (layout estimate)       +1 ps (met)          ``make synth``
Latest path                         lane multiply,       ``make synth``
                                    ``s1_operand_q`` to
                                    ``s2_value_q``
Cells                               61,456               ``make synth``
Total area                          38,369 um2           ``make synth``
Standard-cell area                  8,640 um2            ``make synth``
Macro area                          29,729 um2           ``make synth``
Flops                               13,594               ``make synth``
=================================== ==================== ========================

======================== ======================== ====== ==========
Memory                   Macro                    Count  Area (um2)
======================== ======================== ====== ==========
air references, 2 copies ``fakeregfile_128x64``   64     17,612
group map, 2 copies      ``fakeregfile_128x64``   8      2,202
bad-pixel map, 2 copies  ``fakeregfile_128x64``   1      275
rate table, 2 copies     ``fakeregfile_128x64``   1      275
coefficient banks        ``fakeregfile_128x64``   32     8,806
neighbour line buffers   ``fakeram7_64x28``       6      451
neighbour payload store  ``fakeram_64x20``        2      107
======================== ======================== ====== ==========

The sequential cells take 4,258 um2 of the standard-cell area. Against the neighbour unit's text
the block is 7,032 um2 (15.5%) smaller, 6,458 um2 of it macros and 573 um2 cells. The payload
store's 1,950 flops (864 um2 in a build of their own) are gone, and the read selects of the air
references and the group map, which now choose among twice as many macros, take part of that back.
The estimate meets the clock, and the latest path is the lane multiply, not a memory read.

With pile-up correction
~~~~~~~~~~~~~~~~~~~~~~~

Pile-up correction adds the PILEUP table (two ``fakeregfile_128x64``, 550 um2) and about 630 um2
of logic and flops to the rate corrector. The current text, flat build:

=================================== ==================== ========================
Figure                              Value                Measured by
=================================== ==================== ========================
Worst slack (layout estimate)       +11 ps (met)         ``make synth``
Cells                               61,617               ``make synth``
Total area                          38,972 um2           ``make synth``
Standard-cell area                  8,693 um2            ``make synth``
Macro area                          30,279 um2           ``make synth``
Flops                               13,714               ``make synth``
=================================== ==================== ========================

The macros are 108 ``fakeregfile_128x64``, six ``fakeram7_64x28`` and two ``fakeram_64x20``.

With 2x2 binning
~~~~~~~~~~~~~~~~

The binning unit adds its row RAM (seven ``fakeram_32x46``, 433 um2), the pair accumulator, the
block sums and a skid buffer of three 370-bit entries, which synthesis builds from flops. Flat
build of commit 1587913:

=================================== ==================== ========================
Figure                              Value                Measured by
=================================== ==================== ========================
Worst slack (layout estimate)       +8 ps (met)          ``make synth``
Latest path                         lane 0 ``depth_q``   ``make synth``
                                    to ``s1_operand_q``
                                    (pre-add and its
                                    saturation)
Cells                               71,177               ``make synth``
Total area                          40,745 um2           ``make synth``
Standard-cell area                  10,033 um2           ``make synth``
Macro area                          30,712 um2           ``make synth``
Flops                               16,248               ``make synth``
=================================== ==================== ========================

The macros are 108 ``fakeregfile_128x64``, seven ``fakeram_32x46``, six ``fakeram7_64x28`` and two
``fakeram_64x20``, 123 in all. The sequential cells take 5,040 um2. Against the text before binning
(62,106 cells and 38,997 um2 on commit 69b1fe5, see the README) the block has 9,071 more cells and
1,748 um2 more area, 433 um2 of it macros. Synthesis finds 119 register bits that hold a
constant (``u_binning.acc_q[222]`` among them) and removes them. ``make synth-units`` has not
been run on this text, so the unit table below is that of release 1.0.

With air-drift tracking
~~~~~~~~~~~~~~~~~~~~~~~

Air-drift tracking adds ``pmd_air_drift`` inside the log unit, with the estimates and offsets in
flops, and no macro. Flat build of the RTL of commit 1c46f21 (the same netlist as commits 944e691
and 711d3b3):

=================================== ==================== ========================
Figure                              Value                Measured by
=================================== ==================== ========================
Worst slack (layout estimate)       0 ps (met)           ``make synth``
Latest path                         lane 7 multiply,     ``make synth``
                                    ``s1_operand_q`` to
                                    ``s2_value_q``
Cells                               72,999               ``make synth``
Total area                          41,048 um2           ``make synth``
Standard-cell area                  10,336 um2           ``make synth``
Macro area                          30,712 um2           ``make synth``
Flops                               16,752               ``make synth``
=================================== ==================== ========================

The macros are the 123 of binning. The sequential cells take 5,216 um2. Against the binning text
(40,745 um2, commit 1587913) the block has 1,822 more cells, 504 more flops and 303 um2 (0.7%)
more area, all of it standard cells. That difference also holds the in-flight change of the
binning unit, which alone gave 40,728 um2 in 71,104 cells (see the README). The synthesis took
29 s on four threads.

Units
-----

Each unit is also built apart with its ports kept (``make synth-units``), so that the layout
estimate gives an area and a latest path for every unit. The cell area leaves out the unit's
macros, and the flops are its flip-flop cells. The estimate lists the four latest paths of each
kind (from a port or a register, to a port or a register) in every unit, and the table gives the
one with the least slack of those that end at a flop or macro data pin inside the unit. Paths that
start at a unit port begin in the unit before it. Paths from ``rst_ni`` to asynchronous set and
reset pins are recovery checks and are left out. The least slack among them is +19 ps
(``pmd_stats``).

================= ========== ========== ====== ================================================= =========
Unit              Cells      Macros     Flops  Latest path                                       Slack
                  (um2)      (um2)                                                               (ps)
================= ========== ========== ====== ================================================= =========
pmd_ingress       264        0          511    ``s_axis_tvalid_i`` to ``index_q``                +167
pmd_rate_corr     445        275        719    ``out_ready_i`` to ``out_q``                      +18
pmd_log_norm      518        22,015     545    air RAM ``read_row_q`` to ``out_data_q``          +40
pmd_badpix        173        275        345    ``table_write_i`` to bad-map macro data           +19
pmd_distrib       893        0          2,038  ``lane_ready_i`` to ``operand_o``                 +241
pmd_coef_store    308        11,558     322    ``table_write_i`` to group-map macro data         +22
pmd_horner_array  2,812      0          3,576  lane ``s2_depth_q`` to ``stack_q``                -3
pmd_out_pack      511        0          1,009  ``result_i`` to ``entry_q``                       +47
pmd_cal_loader    712        0          1,015  ``m_axi_arready_i`` to fetch ``page_q``           +186
pmd_view_seq      210        0          370    ``pixel_in_i`` to ``in_flight_q``                 +26
pmd_stats         361        0          622    ``beat_i`` to ``counters_q``                      +61
pmd_regs          210        0          277    ``paddr_i`` to ``irq_q``                          +123
================= ========== ========== ====== ================================================= =========

The build apart has 56,415 cells, 11,351 flops and 41,549 um2, of which 34,123 um2 are the same
macros as in the flat build. By the layout estimate it misses the 2,350 ps clock by 3 ps, on the
``pmd_horner_array`` path of the table. That is 0.1% of the period, well inside the 3% by which
routed layouts usually differ from the estimate. The flat build of ``make synth`` is the one that
is laid out, and it is the reference for area and timing (see Results). Against it, building the
units apart adds 6,380 cells, 432 flops and 437 um2, all of it standard cells and about 1% of the
total area.

A unit built apart gets a time budget at each of its ports. In six units the segments that end
at an output port fall a few picoseconds below zero, the least being -8.7 ps (``pmd_stats``
``stat_min_o``). The top level shows the same on the wires between units, down to -8.8 ps from
``pmd_out_pack`` ``m_axis_tvalid_o`` to ``pmd_stats`` ``beat_i``. These segments are shares of
paths that end in the next unit. The 3 ps miss of the whole build is the ``pmd_horner_array``
path, not one of them.

With air-drift tracking
~~~~~~~~~~~~~~~~~~~~~~~

``make synth-units`` now also builds ``pmd_binning`` and ``pmd_air_drift`` apart, so that the
drift unit's share is read off by itself. On the text with drift the build apart has 81,646 cells,
17,197 flops and 41,592 um2, 545 um2 (1.3%) more than the flat build, and it meets the clock by
2 ps. The units that binning and drift tracking added or changed, chosen as in the unit table
above:

================= ========== ========== ====== ================================================= =========
Unit              Cells      Macros     Flops  Latest path                                       Slack
                  (um2)      (um2)                                                               (ps)
================= ========== ========== ====== ================================================= =========
pmd_binning       1,304      433        2,497  ``out_ready_i`` to ``out_q[274]``                 +58
pmd_log_norm      947        17,612     996    ``u_log_unit.lookup_product_q`` to                +13
                                                 ``multiply_product_q[39]``
pmd_air_drift     226        0          331    ``update_bin_i[0]`` to ``difference_q[42]``       +6
================= ========== ========== ====== ================================================= =========

The cell area of ``pmd_log_norm`` leaves out ``pmd_air_drift``. The drift unit takes 226 um2
(0.5% of the block), about an eighth of the 1,737 um2 of the binning unit with its row RAM, and
121 um2 of it are its 331 flops. Its register-to-register path, the shift and add of an update
from ``apply_shift_q`` to ``estimate_q``, meets by +6.6 ps. The rest of the drift logic, the
update and offset steps of the log unit and the DRIFT registers, is part of ``pmd_log_norm`` and
``pmd_regs`` and cannot be told apart in these builds. The flat builds above (41,048 um2 with
drift, 40,728 um2 with the in-flight change alone) leave some 90 um2 for it, which is within the
area noise between builds. The run took 1 min 29 s on two threads.

Elaboration warnings
--------------------

``make elab`` reports reads that could pass the end of an array (SV-276). None of them can happen:

* ``pmd_ram_1r1w``, 896-entry coefficient bank, default build without macros. The bank address is
  ``{row, group}`` with the row below 14, and the wrapper asserts every read address in range.
* ``pmd_rate_corr`` (``context_q``, ``starved_raw_q``) and ``pmd_log_norm`` (``in_data_i``,
  ``air_entry``) at BINS 6. The bin index is three bits wide, and the schedule and step counter
  only produce bins 0 to 5.
* ``pmd_air_drift`` (``estimate_q``) and ``pmd_log_norm`` (``drift_offset``) at BINS 6. The bin of
  an update and of the offset subtract is that of a bin slot leaving the log datapath, which is 0
  to 5, and ``pmd_air_drift`` asserts every update's bin in range.

They are left as they are, because a guard would add logic for values that never occur.

Netlist checks
--------------

The netlist of ``make synth`` is checked in three ways outside CI. Each target runs the synthesis
first, so the checks always see the netlist of the current text. Gate-level simulation uses the
platform's RVT cell models with their timing left out (``-nospecify``) and the macro models of
``rtl/macros/``, in four states with no random fill. ``tools/README.rst`` names the tools.

========================= ============================================= =============== =========
Target                    What it runs                                  Result          Run time
========================= ============================================= =============== =========
``make xreset``           ``dv/gate/tb_xreset.sv``: inputs and state    pass            15 s
                          unknown for three clocks, reset for four,
                          then 500 clocks of idle inputs with the
                          eight control outputs checked on each
                          falling edge from the release of the
                          internal reset
``make equivalence``      netlist against the RTL, macros compared at   equivalent      3 min
                          their pins, budget 1,800 s                    (exit 0)
``make gatesim``          top-level test ``first_load_back_to_back``    pass            28 min
                          with the reference model as scoreboard
========================= ============================================= =============== =========

All three results are those of the 50,035-cell netlist of release 1.0, run in one make call
that synthesized once, with other jobs loading the machine. The gate-level run has a wall-clock limit
of 90 min instead of the 30 min of a test run, because on a loaded machine it came close to 30 min
and once passed it. The equivalence checker itself took under 2 min.

The equivalence proof holds under these conditions, which the checker names in its verdict:

* Both designs start from four clocks of ``rst_ni`` low, and registers are paired freely, not one
  to one.
* An x of the RTL may take any value (``golden_x: dont_care``). With x held to one value
  (``golden_x: free``) the checker gave no answer within a budget of 1,500 s (exit 2) on the
  64,816-cell build of an earlier text, when the RTL still held x where a read of the bad-pixel
  map could pass the end of its one-entry array. That read is gone, and the stricter setting
  has not been tried again.
* The control rule is off, so glitches on clocks and resets are not looked for. With it on, the
  checker found no partner in the RTL for the second flop of the reset synchronizer and gave no
  answer (exit 2), also with plain controls.

Unknown input ready
~~~~~~~~~~~~~~~~~~~

The first ``make gatesim`` run failed at the first view after the calibration load, because
``s_axis_tready`` was unknown while ``s_axis_tvalid`` was low. The stream source of the testbench
drives ``s_axis_tuser`` unknown until its first beat, and the ingress decoded TUSER for the ready
without TVALID. The RTL simulation hid this, because an unknown ``if`` condition takes its
``else`` branch. The ingress now holds the ready low while TVALID is low, and ``make gatesim``
passes (2,056 beats checked against the reference model, 52,428 cells).

With 2x2 binning
~~~~~~~~~~~~~~~~

The three checks ran on the 71,177-cell netlist of commit 1587913, each in its own make call on
the netlist of one ``make synth``, with other jobs loading the machine:

========================= ============================================= =============== ==========
Target                    What it runs                                  Result          Run time
========================= ============================================= =============== ==========
``make xreset``           as above                                      pass            2 s
``make equivalence``      as above, 123 macros compared at their pins   equivalent      5 min 5 s
                                                                        (exit 0)
``make gatesim``          ``first_load_back_to_back``, 2,056 output     pass            38 min 52 s
                          beats checked against the reference model
========================= ============================================= =============== ==========

The equivalence checker ran on one core. The test leaves MODES at its reset value, so binning is
off and the gate-level run forms no block. The netlist's binning logic is covered there by the
equivalence proof alone.

With air-drift tracking
~~~~~~~~~~~~~~~~~~~~~~~

``make gatesim`` now runs two tests, each in a simulation of its own, and judges them together.
``drift.all_modes`` has charge sharing, pile-up correction, binning and drift tracking on, with bad
pixels, input gaps and output backpressure, in views of 240 pixels (one in four sent short) in rows
of 15. It forms 64 blocks a view and checks all 512 pixel beats and 8 trailers of its eight views
against the reference model. It also checks that the estimates moved and that the views with drift
off differ from those with it on. At gate level it ran the same 38,649 cycles as in the RTL and read
the same four estimates (362703, 1358717, 836692 and 2987109). The checks ran on the 72,999-cell
netlist of the RTL of commit 944e691, on the netlist of one ``make synth``:

========================= ============================================= =============== ==========
Target                    What it runs                                  Result          Run time
========================= ============================================= =============== ==========
``make xreset``           as above                                      pass            4 s
``make equivalence``      as above, 123 macros compared at their pins   equivalent      1 min 29 s
                                                                        (exit 0)
``make gatesim``          ``first_load_back_to_back``, 2,056 output     pass            28 min 50 s
                          beats checked against the reference model
``make gatesim``          ``drift.all_modes``, every mode on, 520       pass            36 min 30 s
                          output beats checked against the reference
                          model
========================= ============================================= =============== ==========

The two gate-level runs ran side by side, beside the layout and other jobs (load average 12 to 16 on
eight cores), and the whole target took 36 min 39 s. ``drift.all_modes`` takes 12 s in the RTL, so
the netlist ran about 190 times slower. ``first_load_back_to_back`` ran about 56 times slower than
its 31 s in ``dv/run_costs.txt``. The all-modes test reads back the drift registers only with
nothing in flight, and its views are predicted by the model alone (see the README), so the
gate-level run holds the netlist to the model and not to the second reference of the drift tests.

On commit 1c46f21, whose netlist is the same file, ``make xreset``, ``make equivalence`` and
``make gatesim`` passed again (2 s, 51 s and 23 min 39 s for both gate-level tests side by side),
beside the full regression, the full-list coverage, the mutants and the layout.

Layout
------

We take the flat netlist of ``make synth`` whole through place and route with ``make pnr``, in the
stock OpenROAD flow on its ASAP7 platform. The design settings are in ``syn/config.mk`` and the
constraints are ``syn/pmd_top.sdc``, the file that synthesis reads, so every port keeps its
minimum and maximum delay and ``rst_ni`` keeps its false path. The target runs outside CI, and
``tools/README.rst`` names the router and how it is called.

=================== ==========================================================================
Setting             Value
=================== ==========================================================================
Floorplan           core of 207.3 x 262.4 um (``CORE_AREA``), 1.08 um inside the die, 79.3%
                    utilization
Macros              36 ``fakeram_256x64`` and 34 ``fakeregfile_128x64``, LEF and Liberty from the
                    platform, 2 um halo
Macro placement     ``syn/pnr_macros.tcl``, pairs of columns on a 0.432 um grid in x
Placement density   0.95 (``PLACE_DENSITY``)
Corners             WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), each with the macro
                    libraries, which have a single corner
Hold repair         the flow's own, with no margin of ours
Threads             4
=================== ==========================================================================

Macro placement
~~~~~~~~~~~~~~~

With the flow's macro placer, which packed the macros 2 um apart at arbitrary x positions, the
router could not close. ``make pnr`` stopped with 4,803 violations left, nearly all on M4 at the
pins of the register-file macros, where the pin stubs came too close to the macro's own M4 supply
straps. In a trial outside the repository with twelve of these macros in open space, every pin
wired to a flop, the violations came and went with the x position of the macro alone. Every
column whose position lay on a 0.432 um grid from the core edge routed clean. That grid is a
common multiple of the M3 and M5 track pitches and of the site width.

``syn/pnr_macros.tcl`` therefore places the macros in columns from the bottom core edge, 2 um
apart, at x positions on the 0.432 um grid from the left core edge. Both macros have all their
pins on one edge. The register files are mirrored (MY) so that their pins face right, and the RAMs
keep R0 with their pins to the left, the two orientations that routed clean.

* A register-file column and a RAM column face each other across one channel of cells.
* Each such pair stands back to back with the next, 2 um apart, inside the halos.
* The columns left over (here one RAM column) follow at the right, each behind a channel of its
  own.

The script takes the macros and their sizes from the design and fills each column as high as the
core allows. It then picks the widest channel on the grid for which every column fits, so the core
width alone sets the channels. The core height of 262.44 um holds six RAMs or seven register files
a column, which gives five pairs and one RAM column with six channels of 9.072 um. The cells fill
only these channels and the strip of about 15 um above the register files, so ``PLACE_DENSITY``
is set far above the platform's 0.60. The channel rows are shorter than the tap distance, and the
tap cells that the flow puts at both ends of every row are their only taps.

Floorplan size
~~~~~~~~~~~~~~

Area comes first for this block, so we shrank the core in steps and kept the smallest that meets
the sign-off below. Each step was a full ``make pnr``. The first row is the earlier result, and the
next three ran on the 52,156-cell netlist of the synthesis at medium effort. The next seven ran on
the 50,008-cell netlist of an earlier text, and the last three on the 50,035-cell netlist of
release 1.0, on which the earlier choice of 204.7 um no longer routes.

============= ========= ========== ===== ======= ========== ========= ============================
Core (um)     Columns   Channels   Util. Density WC setup   BC hold   Result
============= ========= ========== ===== ======= ========== ========= ============================
289.4 x 289.2 by kind   12 and 6   51.3% 0.60    +236.7 ps  +19.9 ps  passes
264.2 x 264.1 by kind   12 and 6   61.5% 0.60    +288.8 ps  +12.1 ps  passes
226.8 x 262.4 paired    12.096     72.6% 0.70    +180.7 ps  +14.4 ps  passes
220.2 x 262.4 paired    11.232     74.7% 0.75    +192.3 ps  +18.6 ps  routed, timed, proof stopped
215.0 x 262.4 paired    10.368     76.6% 0.80    +221.6 ps  +13.9 ps  passes
212.4 x 262.4 paired    9.936      77.3% 0.85    +92.2 ps   +8.8 ps   passes
209.8 x 262.4 paired    9.504      78.6% 0.90    +66.2 ps   +12.7 ps  passes
207.3 x 262.4 paired    9.072      79.3% 0.95    +75.9 ps   +4.2 ps   passes
204.7 x 262.4 paired    8.640      80.0% 0.97    +72.5 ps   +12.1 ps  passes
202.1 x 262.4 paired    8.208      80.1% 0.98    -14,571 ps -84.2 ps  fails, timing not repaired
                                                 (global    (global
                                                 route)     route)
202.1 x 262.4 paired,   9.072      81.2% 0.95    -88.3 ps   +5.1 ps   fails, 60 router violations
              0.56 um                            (global    (global
              apart                              route)     route)
209.8 x 262.4 paired    9.504      78.6% 0.90    +78.4 ps   +15.0 ps  passes
207.3 x 262.4 paired    9.072      79.3% 0.95    +59.7 ps   +7.1 ps   passes, chosen
204.7 x 262.4 paired    8.640      n/a   0.97    n/a        n/a       fails, global route
                                                                      congestion too high
============= ========= ========== ===== ======= ========== ========= ============================

Channels are in um. The first two rows are the placement of the previous script at a core
utilization of 50% and 60%, with the register files in columns from the left edge behind 12 um
channels and the RAMs in columns from the right edge behind 6 um channels. At 65% that square core
(about 254 um) holds only five RAMs a column, and its eight RAM columns and five register-file
columns with their channels would need at least 278 um of width, so we did not run it. Paired
columns need six channels for the eleven columns where that placement needs eleven. The run at
220.2 um was stopped during its proof, once the next step had passed.

The two failed sizes:

* At 8.208 um channels the hold repair after the clock tree found the rows full and left
  -216 ps of hold slack, and the repair after global route could not buffer the table write bus
  (-14,571 ps of WC setup slack from ``u_cal_loader`` to a coefficient-bank macro). We stopped
  the run in detailed route, since that cannot mend either.
* With the pairs 0.56 um apart instead of 2 um, the same core keeps channels of 9.072 um. The router
  then left 60 spacing violations on M4 at the pins of the second register-file column, and the
  flow stopped at the extraction of the final report. WC setup was already -88.3 ps after global
  route, on ``m_axis_tready`` to the view statistics counters.

The block is now bound by its channels. Of the 207.3 um of width, 142 um are macros, 8 um are
back-to-back gaps and 54 um are channels, of which 24 um are halos. Each 0.432 um taken off the
channels saves 2.6 um of width but also takes about 680 um2 of cell rows. At 8.64 um the earlier
netlist still routed with the free rows 86% full after global placement, and the current one
stops in global route. The step back costs 680 um2 of core area.

How the figures are measured
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Worst slack is the least slack that ``report_checks`` gives at one corner over the path groups
  ``clk`` and ``asynchronous`` (recovery and removal of the internal reset). It is taken after
  global route on the parasitics of the global routes (``syn/pnr_grt.tcl``), and after the final
  report on the parasitics extracted from the routed metal with the platform's rules
  (``syn/pnr_signoff.tcl``). Only the second counts for sign-off.
* A net is unrouted when it joins two or more pins and carries no wire. ``design_is_routed``
  checks in addition that every wire reaches its pins.
* The router violation count is that of the router's last iteration, from its log.
* Core area is the core rectangle. Macro and standard-cell areas are the outlines of the placed
  instances without fill, decap and tap cells, and utilization is their sum over the core area.

``scripts/pnr_report.py`` reads these figures from the reports, prints them and fails on a missing
section, a line that does not parse or a failed criterion. The sign-off needs every net routed,
no router violation and no negative setup or hold slack at either corner at 2,350 ps. The script
prints the figures after global route also when the flow stops before its final report.

Results
~~~~~~~

The default build at 50,035 cells meets the sign-off in the core of 207.3 x 262.4 um, and the
routed netlist is equivalent to the RTL.

=========================== ============= ============= ==============
Figure                      After global  Sign-off      Measured by
                            route
=========================== ============= ============= ==============
WC setup slack              +7.5 ps       +59.7 ps      ``make pnr``
WC hold slack               +0.3 ps       +53.9 ps      ``make pnr``
BC setup slack              +544.4 ps     +545.1 ps     ``make pnr``
BC hold slack               +2.4 ps       +7.1 ps       ``make pnr``
Unrouted nets                             0             ``make pnr``
Router violations                         0             ``make pnr``
Core area                   54,391 um2    54,391 um2    ``make pnr``
Macro area                  34,831 um2    34,831 um2    ``make pnr``
Standard-cell area          8,290 um2     8,290 um2     ``make pnr``
Utilization                 79.3%         79.3%         ``make pnr``
Routed equivalence                        equivalent    ``make pnr``
                                          (exit 0)
=========================== ============= ============= ==============

The worst paths at sign-off:

=========== ================================================================================
Check       Path
=========== ================================================================================
WC setup    ``u_horner_array`` lane 1, ``s1_x_q[2]`` to ``s2_value_q[39]`` (the multiply)
WC hold     ``m_axi_rdata[26]`` to ``u_cal_loader.beat_data_q[26]``
BC setup    ``s_axis_tvalid`` to ``s_axis_tready``, within the port budgets
BC hold     ``u_coef_store.read_addr_q[43]`` to the read address of a coefficient-bank macro
=========== ================================================================================

The reset recovery checks meet by 1,092 ps at WC and the removal checks by 78.5 ps at BC. The
flow's hold repair was enough at both corners, so ``HOLD_SLACK_MARGIN`` is left at its default.
The standard-cell area includes the buffers and resized cells of repair and the clock tree. Note
that the utilization leaves out the tap cells, which the flow's own ``report_design_area`` counts
(80%).

The routed netlist (``6_final.v``) is proved against the RTL with the job of
``make equivalence``, so the conditions listed under the netlist checks hold for it too. The
70 macros are compared at their pins.

Run times of one ``make pnr`` on four threads, with the netlist of ``make synth`` already built
and other jobs loading the machine:

====================================== =========
Step                                   Time
====================================== =========
Floorplan and macro placement          17 s
Placement and repair                   1 min 5 s
Clock tree and hold repair             1 min 19 s
Global route and repair                3 min 2 s
Detailed route                         1 min 34 s
Fill, GDS merge and final reports      59 s
Routed equivalence (reference and      4 min 49 s
proof)
Whole target, without synthesis        13 min 6 s
====================================== =========

The flat netlist goes through the flow in about eight minutes, so it is taken whole and not unit
by unit.

Not run, or not judged:

* The platform's KLayout DRC and LVS were not run on the GDS. "No router violation" is the
  router's own check.
* The flow's IR drop analysis runs in the final report, but its result is not read.
* Only the WC and BC corners are timed, without on-chip variation or crosstalk.
* No gate-level simulation runs on the routed netlist. ``make gatesim`` uses the netlist of
  ``make synth``.


With the neighbour unit
~~~~~~~~~~~~~~~~~~~~~~~

The neighbour unit's text adds its six ``fakeram7_256x32`` line buffers, which its ``syn/config.mk``
listed with the other macros. They are as tall as ``fakeram_256x64`` and have their pins on the left
edge as well, so its ``syn/pnr_macros.tcl`` treated them as RAMs. They kept R0 and stood in one
column at the right edge of the core, behind a channel of their own, after the ``fakeram_256x64``
column that is left over from the pairs. That gave twelve columns and seven channels.

The netlist has 64,309 cells where release 1.0 had 50,035, and its standard-cell area grew by
about 30%, so the channels had to grow as well as the core. Each step below was a full
``make pnr`` on that netlist, at the core height of release 1.0.

============= ========== ===== ======= ========== ========= ========================================
Core (um)     Channels   Util. Density WC setup   BC hold   Result
============= ========== ===== ======= ========== ========= ========================================
230.9 x 262.4 9.936      78.6% 0.95    -117.4 ps  +15.6 ps  fails, WC setup
233.9 x 262.4 10.368     77.8% 0.90    +142.2 ps  +18.6 ps  fails, 38 router violations
                                       (global    (global
                                       route)     route)
233.9 x 262.4 10.368     77.7% 0.85    +208.8 ps  +16.9 ps  passes
236.9 x 262.4 10.800     76.4% 0.85    +155.8 ps  +6.0 ps   passes
230.9 x 262.4 9.936      78.4% 0.90    +193.0 ps  +10.9 ps  passes, chosen
============= ========== ===== ======= ========== ========= ========================================

The two failed runs:

* At 9.936 um channels the layout routed with no violation and the routed netlist was proved
  equivalent, but WC setup missed by 117.4 ps on lane 3 of ``u_horner_array``, from
  ``depth_q[2]`` to ``s1_operand_q[22]``. The path has 41 logic cells and one buffer, 22 of
  them full adders, most of them the pre-add's ripple carry, and takes 2,425 ps from the clock pin. It
  is the latest path of synthesis (+10 ps by its estimate), the stack select by ``depth_q``, the
  pre-add and its saturation in one cycle. The RTL of the lane has not changed since
  release 1.0, whose routed layout met WC setup by 59.7 ps. At global route the worst path was a
  different one, the CRC of ``u_cal_loader`` at -325.5 ps, whose full adders drove long wires
  in the crowded channels.
* At 10.368 um and a density of 0.90 the router left 38 violations on M4 (spacing, end of line,
  one short) at x = 85.42 um. That is the pin edge of the third register-file column, where the
  pin stubs meet the ends of the macro's own supply pins. The other four register-file columns
  stand on the same offset from the 0.432 um grid and routed clean. With the density lowered to
  0.85 on the same floorplan the router closed. The grid alone does not guarantee a clean route
  at these pins.

Results of the chosen floorplan, from ``make pnr`` on ``syn/config.mk`` as committed:

=========================== ============= ============= ==============
Figure                      After global  Sign-off      Measured by
                            route
=========================== ============= ============= ==============
WC setup slack              +158.5 ps     +193.0 ps     ``make pnr``
WC hold slack               +43.2 ps      +41.5 ps      ``make pnr``
BC setup slack              +584.0 ps     +591.4 ps     ``make pnr``
BC hold slack               +12.6 ps      +10.9 ps      ``make pnr``
Unrouted nets                             0             ``make pnr``
Router violations                         0             ``make pnr``
Core area                   60,584 um2    60,584 um2    ``make pnr``
Macro area                  36,938 um2    36,938 um2    ``make pnr``
Standard-cell area          10,577 um2    10,577 um2    ``make pnr``
Utilization                 78.4%         78.4%         ``make pnr``
Routed equivalence                        equivalent    ``make pnr``
                                          (exit 0)
=========================== ============= ============= ==============

The core is 230.9 x 262.4 um, 11% larger than that of release 1.0. The worst paths at sign-off:

=========== ================================================================================
Check       Path
=========== ================================================================================
WC setup    ``u_horner_array`` lane 4, ``depth_q[0]`` to ``s1_operand_q[0]`` (the pre-add)
WC hold     ``u_coef_store.read_addr_q[66]`` to the lane select of coefficient bank 6
BC setup    ``s_axis_tvalid`` to ``s_axis_tready``, within the port budgets
BC hold     ``u_coef_store.read_addr_q[33]`` to the read address of a coefficient-bank macro
=========== ================================================================================

The reset recovery checks meet by 975.5 ps at WC and the removal checks by 79.1 ps at BC. The
routed netlist was proved against the RTL as for release 1.0, with the 76 macros compared at
their pins. The flow took 2 min 43 s on six threads. The first run of these settings, with
another layout running beside it, gave the same figures.

The margins are thin. The worst WC path of the chosen run is the lane's pre-add, the path that
missed by 117.4 ps in the same core at a density of 0.95, and the BC hold slack is 10.9 ps. Any growth of the lane's pre-add or of the cell count can bring the lane path
back, and the fix for it then belongs in the RTL of the lane, not in the clock.

The gate-level runs (``make gatesim``, ``make xreset``) and ``make equivalence`` have not been
run on that text. The items under "Not run, or not judged" above hold for this layout as well.

With the full macro catalogue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The current text has no single-port RAM column left: 106 ``fakeregfile_128x64``, six
``fakeram7_64x28`` and two ``fakeram_64x20`` (``syn/config.mk`` lists their LEF and Liberty
files). ``syn/pnr_macros.tcl`` now works for any set of macros:

* Masters are taken tallest first, and each fills whole columns from the bottom core edge. The
  macros left over from all masters share the last columns, each going into the first one with
  room.
* Two columns face each other across a channel, the left one mirrored (MY). A column of register
  files alone takes the left place and any other column the right, so that register files and
  RAMs pair as before. Columns left over pair among themselves, and a last single column faces
  left behind a channel of its own.
* The widest channel on the 0.432 um grid that fits the core is taken, as before.

The core is 282.96 um high, which holds eight register files a column. That gives 13 columns of
register files and one shared column (two register files, the two ``fakeram_64x20`` and the six
``fakeram7_64x28``, 146 um of its height), so 14 columns in seven pairs and seven channels. At the
old height of 262.44 um, seven register files a column need 16 columns and eight channels.

Register files now face left (R0) as well, in every second column. On the 0.432 um grid, as the
mirrored ones stand, they did not route: the first run stopped with 10,522 violations after five
rounds, nearly all on M4 at the pins of the R0 columns and of three of the seven mirrored ones,
where the router's wires ran into the ends of the macro's supply straps. In a trial outside the
repository with two pairs of facing register-file columns, three macros each, the R0 columns left 90
to 140 violations a macro on the grid and 312 a macro 0.128 um off it, and none 0.152 um off it,
while the mirrored columns facing them routed clean in every case. 0.152 um is the register file's
width (8.36 um) modulo the grid, so a macro set there has its pins on the tracks exactly as a
mirrored one on the grid. The script sets every R0 register file off the grid by that amount. The
RAMs and the small SRAMs keep R0 on the grid, where they routed clean.

Each step below was a full ``make pnr`` on the netlist of ``make synth`` (61,456 cells):

============= ========== ======= ===== ========== ========= ========================================
Core (um)     Channels   Density Util. WC setup   BC hold   Result
============= ========== ======= ===== ========== ========= ========================================
198.0 x 283.0 8.640      0.90    72.6% +217.5 ps  +12.4 ps  fails, R0 register files on the grid,
                                       (global    (global   10,522 router violations, stopped
                                       route)     route)
200.3 x 283.0 8.640      0.90    72.0% +145.0 ps  +19.1 ps  fails, 113 router violations
                                       (global    (global
                                       route)     route)
200.3 x 283.0 8.640      0.85    71.9% +256.9 ps  +12.2 ps  passes
194.3 x 283.0 7.776      0.85    74.0% +31.5 ps   +0.7 ps   passes, chosen
191.3 x 283.0 7.344      0.85    74.1% -3,783 ps  -187.0 ps fails, no room in the rows for hold
                                       (global    (global   buffers, stopped
                                       route)     route)
============= ========== ======= ===== ========== ========= ========================================

The second run left 113 violations on M4 to M6, mostly at the write-data pins of the air
reference register files. Each write-data bit of an air copy goes to 32 macros in four columns,
and the router crossed the columns over the macros at the same height. At a density of 0.85 the
cells spread out further and the same floorplan routed clean.

Results of the chosen floorplan, from ``make pnr`` on ``syn/config.mk`` as committed:

=========================== ============= ============= ==============
Figure                      After global  Sign-off      Measured by
                            route
=========================== ============= ============= ==============
WC setup slack              -11.3 ps      +31.5 ps      ``make pnr``
WC hold slack               +1.1 ps       +41.0 ps      ``make pnr``
BC setup slack              +561.9 ps     +554.6 ps     ``make pnr``
BC hold slack               +0.4 ps       +0.7 ps       ``make pnr``
Unrouted nets                             0             ``make pnr``
Router violations                         0             ``make pnr``
Core area                   54,977 um2    54,977 um2    ``make pnr``
Macro area                  30,421 um2    30,421 um2    ``make pnr``
Standard-cell area          10,246 um2    10,246 um2    ``make pnr``
Utilization                 74.0%         74.0%         ``make pnr``
Routed equivalence                        equivalent    ``make pnr``
                                          (exit 0)
=========================== ============= ============= ==============

The core is 194.3 x 283.0 um, 9.3% smaller than the 60,584 um2 of the neighbour unit's text, and
the macros take 6,517 um2 less. Only the figures after detailed route count for sign-off. The
worst paths at sign-off:

=========== ================================================================================
Check       Path
=========== ================================================================================
WC setup    ``u_log_norm.u_log_unit``, ``lookup_product_q`` to ``multiply_product_q[39]``
WC hold     ``s_axis_tdata[8]`` to ``u_ingress.view_q[8]``
BC setup    ``s_axis_tvalid`` to ``s_axis_tready``, within the port budgets
BC hold     ``u_coef_store.read_addr_q[33]`` to the read address of a coefficient-bank macro
=========== ================================================================================

The reset recovery checks meet by 1,088.7 ps at WC and the removal checks by 56.1 ps at BC. The
routed netlist was proved against the RTL as before, with the 114 macros compared at their pins.
The flow took 10 min 13 s on four threads and the proof under a minute. The first run of these
settings gave the same figures and the same layout at every step.

The margins are thin. BC hold meets by 0.7 ps on a coefficient-bank read address, and WC setup
by 31.5 ps on the log unit's multiply. The run of the same netlist at 8.640 um channels met them
by 12.2 ps and 256.9 ps, so a larger netlist may need that core back.

The items under "Not run, or not judged" above hold for this layout as well.

With pile-up correction
~~~~~~~~~~~~~~~~~~~~~~~

The two PILEUP register files join the shared macro column, which then holds four register
files. At 7.776 um channels the rows had no room left for hold buffers, and global route ended at
-3,257 ps WC setup with hold unrepaired. 8.208 um channels still missed by 1,098 ps at global
route. The core is therefore 200.3 x 283.0 um with 8.640 um channels and a density of 0.85, as in
the passing run of the table above. ``make pnr`` of the current text (61,617 cells):

=========================== ============= ============= ==============
Figure                      After global  Sign-off      Measured by
                            route
=========================== ============= ============= ==============
WC setup slack              +141.4 ps     +179.3 ps     ``make pnr``
WC hold slack               +1.6 ps       +57.4 ps      ``make pnr``
BC setup slack              +578.3 ps     +601.7 ps     ``make pnr``
BC hold slack               +4.8 ps       +13.9 ps      ``make pnr``
Unrouted nets                             0             ``make pnr``
Router violations           0             0             ``make pnr``
Core area                   56,688 um2    56,688 um2    ``make pnr``
Macro area                  30,983 um2    30,983 um2    ``make pnr``
Standard-cell area          10,430 um2    10,430 um2    ``make pnr``
Utilization                 73.1%         73.1%         ``make pnr``
Routed equivalence                        equivalent    ``make pnr``
                                          (exit 0)
=========================== ============= ============= ==============

The worst sign-off paths are a lane multiply (WC setup, ``s1_x_q`` to ``s2_value_q``), an
``m_axi_rdata`` input to the loader's beat register (WC hold) and a coefficient-bank read
address (BC hold). The core is 6.4% smaller than the 60,584 um2 of the neighbour unit's text.
``make gatesim``, ``make xreset`` and ``make equivalence`` pass on the same text (see the README).

With 2x2 binning
~~~~~~~~~~~~~~~~

The row RAM of the binning unit adds seven ``fakeram_32x46`` (6.08 x 11.2 um), so the layout has
108 register files and 15 small RAMs. At the old core height of 282.96 um the four register files
left over from full columns of eight fill the shared column together with the seven new RAMs and
the two ``fakeram_64x20``, and four of the six ``fakeram7_64x28`` spill into a second shared column.
By the rules of ``syn/pnr_macros.tcl`` that gives 15 columns and eight channels, and a core about
225.8 um wide at 8.640 um channels (some 63,900 um2). We did not run that floorplan. Instead the
core is 318.6 um high, which holds nine register files a column. The register files then fill
12 columns exactly, and every small RAM goes into one shared column (166.8 um of its height), which
gives 13 columns and seven channels of 8.640 um in a core of 191.7 x 318.6 um. The script is
unchanged, and ``syn/config.mk`` lists the LEF and Liberty files of ``fakeram_32x46``. Density stays
at 0.85.

``make pnr`` passed at the first try of these settings. The figures are those of commit 6bcd7dd,
whose RTL is that of 1587913, on the netlist of ``make synth`` (71,177 cells). An earlier run of the
same settings gave the same layout at every step and the same figures:

=========================== ============= ============= ==============
Figure                      After global  Sign-off      Measured by
                            route
=========================== ============= ============= ==============
WC setup slack              +200.5 ps     +214.8 ps     ``make pnr``
WC hold slack               +0.4 ps       +40.8 ps      ``make pnr``
BC setup slack              +592.8 ps     +602.8 ps     ``make pnr``
BC hold slack               +4.9 ps       +16.3 ps      ``make pnr``
Unrouted nets                             0             ``make pnr``
Router violations                         0             ``make pnr``
Core area                   61,076 um2    61,076 um2    ``make pnr``
Macro area                  31,459 um2    31,459 um2    ``make pnr``
Standard-cell area          11,947 um2    11,947 um2    ``make pnr``
Utilization                 71.1%         71.1%         ``make pnr``
Routed equivalence                        equivalent    ``make pnr``
                                          (exit 0)
=========================== ============= ============= ==============

The core is 4,388 um2 (7.7%) larger than the 56,688 um2 at 73.1% of the text before binning. The
worst paths at sign-off:

=========== ================================================================================
Check       Path
=========== ================================================================================
WC setup    ``u_horner_array`` lane 2, ``s1_x_q[4]`` to ``s2_value_q[39]`` (the multiply)
WC hold     ``s_axis_tvalid`` to ``u_ingress.idle_count_q[21]``
BC setup    ``s_axis_tvalid`` to ``s_axis_tready``, within the port budgets
BC hold     ``u_neighbour.step_cell_q[65]`` to a line-buffer macro of ``u_neighbour``
=========== ================================================================================

The reset recovery checks meet by 1,253.8 ps at WC and the removal checks by 91.0 ps at BC. The
routed netlist was proved against the RTL with the 123 macros compared at their pins. The flow took
13 min 4 s on three threads (8 min 27 s of it detailed route), and the whole target 15 min 17 s,
with other jobs loading the machine. The router started from 14,167 violations and, five iterations
in, still had 1,772, of which 946 lay on M4 at the pins of the mirrored register-file column at x =
91.368 um, about 105 at each of its nine macros. The R0 register-file columns had 50 to 90 each on
M4 and the other mirrored columns five or fewer. The router then cleared them all. The other
mirrored columns stand on the same grid, so we do not know why that column was slow to clear, and
its pins may be the first to fail in a more crowded layout. The items under "Not run, or not judged"
above hold for this layout as well.

With air-drift tracking
~~~~~~~~~~~~~~~~~~~~~~~

Air-drift tracking adds no macro, so the floorplan of binning is kept (191.7 x 318.6 um, 123
macros, 8.640 um channels). The netlist of ``make synth`` has 72,999 cells where that of binning
had 71,177.

At the density of 0.85 the router stopped after four rounds with 226 violations left, and the flow
ended on unrouted nets. Most of them lay in one spot of the channel left of the last register-file
column (x = 175 to 182 um, y = 36 to 44 um), where the router found more nets than tracks. The
cells there are the calibration loader's table write logic (``beat_data_q``,
``u_sink.map_mask_q``, ``u_sink.write_q`` and their selects), not the drift unit. After global
route that run had +140.6 ps of WC setup and -0.4 ps of BC hold slack. ``PLACE_DENSITY`` is now
0.80, and the same floorplan routed clean at the first try. From ``make pnr`` on commit 497029a,
and again on commit 1c46f21 with the same figures:

=========================== ============= ============= ==============
Figure                      After global  Sign-off      Measured by
                            route
=========================== ============= ============= ==============
WC setup slack              +221.5 ps     +190.9 ps     ``make pnr``
WC hold slack               +21.1 ps      +46.3 ps      ``make pnr``
BC setup slack              +610.1 ps     +618.8 ps     ``make pnr``
BC hold slack               +16.9 ps      +12.7 ps      ``make pnr``
Unrouted nets                             0             ``make pnr``
Router violations                         0             ``make pnr``
Core area                   61,076 um2    61,076 um2    ``make pnr``
Macro area                  31,459 um2    31,459 um2    ``make pnr``
Standard-cell area          12,239 um2    12,239 um2    ``make pnr``
Utilization                 71.5%         71.5%         ``make pnr``
Routed equivalence                        equivalent    ``make pnr``
                                          (exit 0)
=========================== ============= ============= ==============

The core is the same as with binning, and the placed cells take 292 um2 more (11,947 um2 at
71.1% before). The worst paths at sign-off:

=========== ================================================================================
Check       Path
=========== ================================================================================
WC setup    ``s_axis_tuser`` to ``u_stats.counters_q[95]``
WC hold     ``u_log_norm.u_log_unit.shift_tag_q[20]`` to ``lookup_tag_q[20]``
BC setup    ``s_axis_tuser`` to ``s_axis_tready``, within the port budgets
BC hold     ``u_cal_loader.u_sink.write_q[65]`` to the bad-pixel map macro of ``u_neighbour``
=========== ================================================================================

The latest lane path (lane 0, ``s1_x_q[2]`` to ``s2_value_q[39]``) was the worst WC setup path
after global route, at +221.5 ps. The reset recovery checks meet by 1,082.7 ps at WC and the
removal checks by 120.5 ps at BC. The routed netlist was proved against the RTL with the 123
macros compared at their pins.

The router started from 13,998 violations and was down to 4 to 15 after five iterations. Most of
those sat on M4 at x = 99.73 um, the pin edge of the mirrored register-file column at x =
91.368 um, the column that was slow to clear with binning as well. They were gone after seven
iterations. The flow took 17 min 22 s on two threads (12 min 33 s of it detailed route) and the
whole target 19 min 35 s, of which the reference and the proof took about 2 min, with other jobs
loading the machine (load average 12 to 16 on eight cores). A second run on four threads gave the
same layout at every step (the same checksums of every stage) and the same figures, in 9 min 4 s
for the flow (7 min 1 s of it detailed route) and 10 min 30 s for the whole target. The run at
0.85 took 11 min 9 s to its stop. The density of 0.80 has not been run on the text with binning
alone.

Port to port paths
~~~~~~~~~~~~~~~~~~

``syn/pnr_signoff.tcl`` reports the worst path of every pair of an input and an output port
at both corners, and ``scripts/pnr_report.py`` prints them. In this text only two inputs reach an
output through logic alone, both to ``s_axis_tready``. Every other input, ``m_axis_tready``
included, ends at registers. A port-to-port path has the period less the maximum input and output
delays (2,350 - 705 - 705 = 940 ps) for setup, and the minimum input delay of 117.5 ps against an
output minimum delay of 0 ps for hold. The constraints that the flow writes with the routed layout
give each of the 195 input and 152 output bits other than ``clk_i`` its own minimum and maximum
delay. From ``make pnr`` at sign-off:

================================= ========== ========== ========== ==========
Path                              WC setup   WC hold    BC setup   BC hold
================================= ========== ========== ========== ==========
``s_axis_tvalid`` to              +222.6 ps  +714.0 ps  +602.8 ps  +409.5 ps
``s_axis_tready``
``s_axis_tuser`` to               +374.7 ps  +584.4 ps  +673.2 ps  +340.7 ps
``s_axis_tready``
================================= ========== ========== ========== ==========

The ``s_axis_tvalid`` path takes 717.4 ps of its 940 ps at WC. Eleven of its 21 cells are hold
buffers (357 ps), four on the input net and seven after the second gate. The hold repair added them
for paths from the port to registers (the worst WC hold path starts at ``s_axis_tvalid`` as well),
and the path to the ready shares those nets. Its five logic gates take 182 ps, and the port
buffers, rebuffers and wires the rest.

Register files against RAMs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The footprint puts the air references and the group map on register files, 2.5% below the
``fakeram_256x64`` that they used before. In the core the register files cost more than their
footprint suggests, because a column of register files holds fewer bits than a column of RAMs, so a
memory needs more columns, and every column needs half a channel. We kept the footprint's choice,
because the column count works out in its favour here. Laid out as above, the register files need 14
columns and seven channels. With the air references on 32 ``fakeram_256x64`` (and the group map
still on register files), the old core height of 262.44 um holds six pairs: six columns of seven
register files, five of six RAMs and one shared column. For the same free area as the chosen core
(17,400 um2 in the channels and the shared column), its six channels must be 9.5 um wide, which
gives a core of about 220 x 262.4 um, or 57,700 um2, 5% more than the chosen one. With every
one-port memory on RAMs, as in the earlier text, the estimate is 58,100 um2 if the small macros face
a mirrored RAM column across a channel, an orientation that has not been routed, and 58,600 um2 if
they take a seventh channel. These are estimates by the same column arithmetic, not layouts. Neither
floorplan was run through ``make pnr``.
