Coverage
========

We measure line and branch coverage of the RTL, and the test plan's cover points, with Verilator,
because the simulator that runs ``make test`` does not report code coverage. ``make coverage``
builds one Verilator model for each configuration that the top-level tests use (the default build
and the BINS 2, BINS 6, LANES 4 and LANES 16 builds) with ``dv/top/pmd_cover.sv`` bound into ``pmd_top``. It then
runs the top-level tests of ``dv/top/tests.mk`` and of every ``dv/top/tests_*.mk`` but
``tests_macros.mk`` on the model of its build, with the same cocotb testbench, test filter and
seed as the simulator runs, and merges the counts of all runs. The unit tests, the ``macros.*``
runs and the ``small.images`` run are not part of the figure, because their defines and extra
files have no form in the coverage build.

By default ``make coverage`` measures the short list, as CI runs it, and the first line of its
report says so. The short list is the CI list less the runs named in ``dv/coverage_skip.txt``.
Every line, branch and cover point that one of those runs reaches is also reached by a run that
stays, so the short list hits exactly the points that the whole CI list hits. The skipped runs
still run in ``make test`` on the simulator, but CI no longer runs them on Verilator.
``make coverage COVERAGE_LIST=ci`` measures the whole CI list, and ``make coverage-select`` then
rewrites ``dv/coverage_skip.txt`` from its run folders: it keeps the runs that hit the most points
for their cost until every point is hit, and drops any kept run that the later ones make
redundant. A run that is not named in the file is measured, so new runs join the short list as
they are added. The file names only runs of the CI list. A skipped run that moves to the full list
is taken out of it by hand, and the short list stays as it was. A change of the RTL
or the tests can leave a point that only a skipped run reaches, and the report then fails on it,
so the selection is made again after such a change. ``make coverage COVERAGE_LIST=full`` measures the CI list and
the full list together, as ``make regression`` runs them. The runs start longest first, by the
coverage column of ``dv/run_costs.txt``.

Run it as ``make -j$(nproc) coverage`` so that the runs share the machine's cores. The report is
written to ``build/coverage/report``:

* ``summary.txt`` holds the table below, the cover points and the test results,
* ``uncovered.txt`` lists every missed line and branch with its source text,
* ``excluded.txt`` lists every excluded line with its reason,
* ``annotated/`` and ``merged.info`` hold the annotated sources and an lcov file.

Target
------

The target is 90 % of the RTL's lines and 90 % of its branches, counted over every file under
``rtl/`` once the exclusions are applied, and every cover point hit. The report also fails on a run
with no coverage file, a cover point missing from the data, an exclusion that matches no line or
whose lines were reached, and a failed test that is not a known issue.

Line and branch counts are per module, so a line counts as covered when any instance of its module
reached it. The cover points are counted per instance, so each lane and each loop index of
``pmd_cover`` has its own point.

Results
-------

The figures below were measured on commit 988f2e5 by ``make -j8 coverage`` over the short list
of 73 runs, the 23 runs of compression included, in 584 s on eight cores shared with other jobs.
``soak.compress.default`` failed in that measurement, because the soak drew no view with
ROW_PIXELS above ROW_MAX and a row mode on, which it requires of itself, and
``make run-soak.compress.default`` fails in the same way on the simulator. The report therefore
ended with a failure, but the run wrote its coverage file and is counted.

Before compression, on commit 1c46f21, the short list of 50 runs gave 3,095 of 3,103 lines, 1,445
of 1,452 branches and 379 of 379 cover points. ``make coverage COVERAGE_LIST=full`` on that
commit, over the 192 runs of the CI and full lists, gave the same figures and the same missed
lines, so the full list reached nothing that the short list missed. It took 667 s with the models
already built, beside the last proofs of ``make formal-long``, after a first run was stopped by
mistake part way. The full list has not been measured since compression.

.. list-table::
   :header-rows: 1
   :widths: 34 16 10 16 10

   * - file
     - lines hit
     - %
     - branches hit
     - %
   * - rtl/pmd_air_drift.sv
     - 45/45
     - 100.0
     - 27/27
     - 100.0
   * - rtl/pmd_badpix.sv
     - 49/49
     - 100.0
     - 23/23
     - 100.0
   * - rtl/pmd_binning.sv
     - 359/359
     - 100.0
     - 181/181
     - 100.0
   * - rtl/pmd_cal_fetch.sv
     - 50/50
     - 100.0
     - 57/57
     - 100.0
   * - rtl/pmd_cal_groups.sv
     - 32/32
     - 100.0
     - 19/19
     - 100.0
   * - rtl/pmd_cal_loader.sv
     - 288/288
     - 100.0
     - 84/84
     - 100.0
   * - rtl/pmd_cal_sink.sv
     - 82/82
     - 100.0
     - 94/94
     - 100.0
   * - rtl/pmd_coef_store.sv
     - 36/36
     - 100.0
     - 11/11
     - 100.0
   * - rtl/pmd_compress.sv
     - 204/204
     - 100.0
     - 90/91
     - 98.9
   * - rtl/pmd_crc32.sv
     - 10/10
     - 100.0
     - 3/3
     - 100.0
   * - rtl/pmd_distrib.sv
     - 83/83
     - 100.0
     - 34/34
     - 100.0
   * - rtl/pmd_fifo.sv
     - 17/17
     - 100.0
     - 26/26
     - 100.0
   * - rtl/pmd_horner_array.sv
     - 16/16
     - 100.0
     - 5/5
     - 100.0
   * - rtl/pmd_horner_lane.sv
     - 148/149
     - 99.3
     - 180/182
     - 98.9
   * - rtl/pmd_ingress.sv
     - 193/193
     - 100.0
     - 80/81
     - 98.8
   * - rtl/pmd_log_norm.sv
     - 211/212
     - 99.5
     - 110/114
     - 96.5
   * - rtl/pmd_log_table.sv
     - 298/298
     - 100.0
     - 0/0
     - 100.0
   * - rtl/pmd_log_unit.sv
     - 66/66
     - 100.0
     - 21/21
     - 100.0
   * - rtl/pmd_neighbour.sv
     - 315/315
     - 100.0
     - 126/126
     - 100.0
   * - rtl/pmd_out_pack.sv
     - 92/92
     - 100.0
     - 35/35
     - 100.0
   * - rtl/pmd_pkg.sv
     - 14/14
     - 100.0
     - 1/1
     - 100.0
   * - rtl/pmd_progress_check.sv
     - 30/30
     - 100.0
     - 39/39
     - 100.0
   * - rtl/pmd_ram_1p.sv
     - 6/6
     - 100.0
     - 8/8
     - 100.0
   * - rtl/pmd_ram_1r1w.sv
     - 6/6
     - 100.0
     - 8/8
     - 100.0
   * - rtl/pmd_rate_corr.sv
     - 199/199
     - 100.0
     - 99/99
     - 100.0
   * - rtl/pmd_regs.sv
     - 224/224
     - 100.0
     - 52/52
     - 100.0
   * - rtl/pmd_reset_sync.sv
     - 5/5
     - 100.0
     - 2/2
     - 100.0
   * - rtl/pmd_rotator.sv
     - 13/13
     - 100.0
     - 16/16
     - 100.0
   * - rtl/pmd_stats.sv
     - 47/47
     - 100.0
     - 20/20
     - 100.0
   * - rtl/pmd_top.sv
     - 135/141
     - 95.7
     - 77/78
     - 98.7
   * - rtl/pmd_view_seq.sv
     - 83/83
     - 100.0
     - 33/33
     - 100.0
   * - total
     - 3,356/3,364
     - 99.8
     - 1,561/1,570
     - 99.4

Cover points
------------

The cover points are ``cover property`` statements in ``dv/top/pmd_cover.sv`` and are listed with
their meaning in ``dv/cover_points.txt``. On commit 988f2e5 the short list hit all 415, counting
each lane and phase of every build, the 24 binning points, the 20 air-drift points and the 36
compression points included.
Only the binning runs of ``dv/top/tests_binning.mk`` hit the binning points, and every one of them
is in the short list.

.. list-table::
   :header-rows: 1
   :widths: 40 10 10

   * - group
     - points
     - hit
   * - pad, cut, orphan, gap, idle close, two-beat header abort
     - 7
     - 7
   * - commit at a header and between views, held header, quiesced hold
     - 4
     - 4
   * - output stall longer than a rotation, and one that reaches the input
     - 2
     - 2
   * - pixel flags on output beats
     - 7
     - 7
   * - trailer summary bits, ROW_WIDE and COMPRESSED included
     - 8
     - 8
   * - loader errors, MODE_TABLE included
     - 12
     - 12
   * - charge sharing: a release by the lower-right neighbour and by the flush of a view, the
       next view entering during a flush, an entry stall, a pixel with the mode off behind a
       flush, a bad and a padded neighbour replaced, negative edge and corner gains
     - 9
     - 9
   * - pile-up: the clamps at the top and at the bottom, each also as the only cause of its
       flag, spills of each sign, a mode switch each way in the rate corrector with and without
       a wait, both modes on, a write to each PILEUP copy, and a loaded bit (any table and
       PILEUP) left clear by an aborted list
     - 15
     - 15
   * - 2x2 binning: formed blocks with 0 to 4 good members and one only past the view, each
       cause of a missing member, binned views of one row, odd width and odd height, a binning
       switch each way with and without beats of the view before in the unit, the three refused
       lists, ROW_WIDE with binning, and a bad block replaced and one left unreplaceable
     - 24
     - 24
   * - air drift: a reference pixel that updates in a left, a right and a shared column, and a
       reference block that updates, each cause that leaves a reference pixel out (bad, padded,
       saturated, a block short of a member, a bad block, a starved bin beside bins that
       update), updates at DRIFT.SHIFT 0 and 15, the clear with and without drift, the copy,
       the first pixel's wait, and a drift switch each way with and without pixels of the view
       before in the log unit
     - 20
     - 20
   * - sinogram compression: every k from 0 to 15 in a material code, an escape in each
       material, a flags code with a flag set, the view field with the last code and in a beat
       of its own, a last code that leaves 0, 31, 32 and 33 bits free, a row of one pixel after
       the first row, a view of one pixel, a compression switch each way with and without the
       trailer before still on the output, a compressed ROW_WIDE view between binned views, a
       full beat held under an output stall, and codes of the next view held behind a
       compressed trailer
     - 35
     - 35
   * - lane starts, and each lane's fetch at each phase, at LANES 4, 8 and 16
     - 272
     - 272

The two-beat header abort can only occur below BINS 4, so it is hit by the
BINS 2 runs.

The charge-sharing points watch signals inside the neighbour unit and the log stage. The
substitution points look at the right neighbour of the pixel that leaves the window, whose
payload the unit keeps, so a bad or padded neighbour in another place of the window is not a
point of its own. The entry stall is hit by ``neighbour.truncated_tail``, the two throughput runs
with charge sharing and the charge-sharing soaks, and ROW_WIDE by ``neighbour.row_wide`` and the
soaks.

The pile-up points watch the rate corrector. A clamp is counted when its bin is loaded into the
multiplier with pile-up on, and a spill when it is written. A mode switch is a handshake whose pile-
up mode differs from that of the newest pixel in the stage, and it waits when the pixel before has
not loaded its last product. A pixel that turns pile-up on behind a pixel that is still running
waits at BINS 2, 4 and 6. One that turns it off waits only below BINS 4, because from four bins on
the pixel before reaches its release age by the next handshake, so
``pileup.bins2.mode_toggle_backpressure`` is the run that hits it. A loaded bit is counted as
cleared by an aborted list when it was set before the list began and is clear when the list ends
with an error.

The binning points watch the block formation, the replacer's output and the loader. The good
members of a block are counted on the block formation's output beat, and the block only past the
view is a PADDED beat whose in-flight change is +1. A bad or padded member is counted when it enters
the unit. A member past the view is counted on a block whose lower row lies in a short last row of
odd index, which is the block of the view's last pixel when that pixel sits in an even column short of the
row end, and every block flushed after it. A position past the row end is counted on the issue of the last block of a
block row with odd ROW_PIXELS, and one below the last row on a flushed block that has an upper row,
after a last row of even index. A view of odd height has three or more rows, so that a view of one
row is a point of its own. A binning switch compares the BINNING bit of the epoch of a view's first
pixel with that of the view before, and it counts as behind the view before when a beat of that
view is still in the sum stage, the block register, the skid or the output register. A refused
list is a MODE_TABLE error with the loader's binning fault set, split by the AIR and MAP tables
that the list loaded. A bad block is a beat of a view with binning in effect that the block
formation marked bad, as it leaves the replacer.

The air-drift points watch the log unit. A beat is classified when the log unit takes it and
judged when its last bin leaves the offset-subtract stage, where the updates are made, and a
reference pixel counts as updating when at least one of its bins updates an estimate. Its column
is counted in the output geometry from the row ends of the beats. The checker holds the rule it
derives from that column to the beat's own reference flag, except in ROW_WIDE views, whose row
length the beat does not carry. There a reference beat that DRIFT.LEFT does not name is taken as
a right one, because such a row is longer than both rules together.

Each cause that leaves a reference pixel out is counted only where it is the sole cause:

* a bad pixel that is neither padded nor saturated, and a pad that is neither bad nor saturated,
  each of a view without binning,
* a saturated pixel, or a saturated block of four good members, that is neither bad nor padded,
* a block of one to three good members that is neither bad, padded nor saturated.

A bad block (no good member and not padded) is also short of members, so it is a point of its
own. A starved bin is counted on a pixel that updated at least one other bin.

A view's start goes in the cycle after its flux-reference slot unless an earlier bin delays it.
Only a delayed start is still pending when the first bin reaches the offset-subtract stage, so
every cycle of that hold counts as a wait. From reading the log unit, both delays need charge
sharing in the pixel ahead: the start waits for a corner bin that re-enters behind the slot to
leave the stage, or for the update of one that re-enters just ahead of it.

``drift.first_pixel_wait`` is aimed at the point. It sends views of 64 pixels back to back with
charge sharing and drift on, in rows of 16 and of ROW_MAX + 16 in turn, so that every ROW_WIDE
view follows a charge-sharing view whose last pixel is a right reference pixel. Its first round
runs with the output always ready and its second under backpressure. A coverage run of that test
alone (``make coverage-run-drift.first_pixel_wait``) hit the point in 16 cycles, which are two
cycles at each of the 8 ROW_WIDE views. Two cycles match a start that waits for the corner bin
and then for its update. The test also counts the wait on the log unit's hold signal and fails
when a round has fewer waits than ROW_WIDE views. The binning soaks hit the point too.

A drift switch compares the DRIFT bit of the epoch of a view's first pixel, in the cycle it
arrives at the log unit's input, with that of the view before. It counts as behind the view
before when a pixel of that view has not yet left the offset-subtract stage. The log unit takes
a pixel only at its last step, by which time the pixel ahead has mostly left, so the switch is
looked for on arrival and not at the handshake.

Switching binning on behind beats of the view before is rare. In
``binning.mode_toggle_backpressure`` the unit is empty when the binned view's first pixel arrives.
We expect, from reading the test and without a trace, that the withheld tail of 16 unbinned pixels
fits in the stages after the block formation while the output is stalled. A tail longer than that
buffering should make the run hit the point, which only ``soak.binning.lanes16`` hits now.

The compression points watch the compressor. A k is counted when a material code, escapes
included, leaves the predict stage with that k, and an escape is counted by the material of its
code within the pixel. A flags code counts when one of flag bits 0 to 6 is set. The view field and
the free bits are read when the coder closes a view. The field goes with the last code when the
packer holds code bits and the field fits, and into a beat of its own when the packer is empty. A
field that does not fit makes the coder close the view twice, first for the beat of the last code
and then for the field, so the free bits are counted only at the first close. The free bits are W
less the packer's fill, and 0 free bits is a last code that ends on a beat boundary.

A row of one pixel is a compressed pixel that both starts and ends its row. The view's first
pixel is left out, so that a view of one pixel, a point of its own, does not count as a row of
one. A compression switch compares the mode of a view's first beat at the compressor's input with
that of the view before, and it counts as behind the view before when that view's trailer is
still in the output register. Binned means BINNING in the epoch of the view's first beat and no
ROW_WIDE in its trailer, and the ROW_WIDE point is a binned view whose trailer is taken behind a
compressed ROW_WIDE view that itself followed a binned view. The stall point is a cycle in which
the packer holds a full beat that the output register cannot take. The last point is a cycle in
which a compressed trailer waits on the output while codes of the next view wait in the coder.

On commit c93964b the short list of 72 runs missed only the row of one pixel. The view of one
pixel in ``compress.short_views`` was then the only compressed row of one pixel, and the point
leaves it out. ``compress.one_pixel_rows`` (in ``dv/top/test_compress.py``) was added for it. It
sends views of 17 pixels in rows of 16, 12 pixels in rows of 1 and 33 pixels in rows of 4 under
backpressure, first compressed and then plain, and every compressed view must decode to its plain
twin. ``make coverage-run-compress.one_pixel_rows`` alone hit the point 13 times, once for each
such row. On 988f2e5 ``soak.compress.bins2`` hits it too.

The rare points are hit by few runs:

================================== =============================================================
point                              runs that hit it
================================== =============================================================
switch to pile-up off, with a wait ``pileup.bins2.mode_toggle_backpressure``
switch to pile-up on, with a wait  both ``mode_toggle_backpressure`` runs, ``soak.pileup`` and
                                   ``soak.pileup.bins6``
MODE_TABLE                         ``pileup.refused_list``, ``pileup.loaded_copies`` and
                                   ``soak.pileup``
PILEUP loaded bit left clear       ``pileup.loaded_copies`` and ``pileup.reload_under_traffic``
negative spill                     ``pileup.spill_clamps``, ``pileup.reload_under_traffic`` and
                                   ``soak.pileup``
binning on behind the view before  ``soak.binning.lanes16``
binning off behind the view before ``binning.mode_toggle_backpressure`` and ``soak.binning.bins2``
refused list with AIR alone        ``binning.refused_list``
bad block left UNREPLACEABLE       ``binning.bad_blocks``
binned view of odd height          ``binning.view_4000``, ``binning.view_ends`` and
                                   ``binning.view_shapes``
member past the view               ``binning.view_shapes``, ``soak.binning`` and
                                   ``soak.binning.bins2``
first pixel's drift wait           ``drift.first_pixel_wait``, ``soak.binning``,
                                   ``soak.binning.bins2`` and ``soak.binning.bins6``
drift update at DRIFT.SHIFT 15     ``drift.columns`` and ``soak.binning.bins2``
drift update at DRIFT.SHIFT 0      ``drift.columns``, ``soak.binning.bins2`` and
                                   ``soak.binning.lanes16``
update in a shared column          ``drift.columns``, ``soak.binning``, ``soak.binning.bins6`` and
                                   ``soak.binning.lanes16``
drift on behind the view before    ``drift.mode_toggle_backpressure``, ``soak.binning`` and
                                   ``soak.binning.bins6``
drift off behind the view before   ``drift.mode_toggle_backpressure``, ``soak.binning.bins2`` and
                                   ``soak.binning.bins6``
bad reference block left out       ``drift.all_modes`` and ``drift.with_binning``
compressed row of one pixel        ``compress.one_pixel_rows`` and ``soak.compress.bins2``
compressed view of one pixel       ``compress.short_views``
compressed ROW_WIDE between binned ``compress.row_pixels_rewrite``
compression on behind a trailer    ``compress.mode_toggle_backpressure``
last code on a beat boundary       ``compress.free_bits``, ``compress.long_backpressure``,
                                   ``compress.short_views``, ``soak.compress.bins2`` and
                                   ``soak.compress.default``
31 bits free after the last code   ``compress.free_bits``, ``compress.with_pileup`` and
                                   ``soak.compress.bins2``
32 bits free after the last code   ``compress.free_bits``, ``compress.register_reads`` and
                                   ``compress.with_drift``
k = 0                              ``compress.row_pixels_rewrite``, ``compress.short_views`` and
                                   ``soak.compress.lanes16``
k = 15                             ``compress.with_pileup``, ``soak.compress.bins2``,
                                   ``soak.compress.bins6`` and ``soak.compress.lanes16``
================================== =============================================================

The drift rows were read from the run folders of the short list on commit e27ee54, and the row
of the first pixel's wait also from the coverage run of ``drift.first_pixel_wait`` alone. The
compression rows were read from the run folders of the short list on commit 988f2e5.

Exclusions
----------

Each exclusion is listed in ``dv/coverage_exclusions.txt`` with its reason. There are two kinds:

* constant functions in the package, the CRC, the RAM wrappers, the Horner lane, the loader and
  the rate corrector (its product schedules), which Verilator instruments although they run only
  while the design elaborates,
* the default branch of the loader's list state machine, whose state register only takes the
  eleven named states.

The 23 exclusions remove 268 instrumented lines on the text with drift. The report fails if an
excluded line is ever reached.

Missed lines
------------

The lines and branches still missed by ``make coverage`` are listed in ``uncovered.txt``:

* Horner lane: saturation of the 32-bit accumulator (one line, two branches). One rounded product
  is at most 2^23 in size and a stack entry has at most BINS children, so a stack entry stays
  below 6 * 2^23 at every supported build. No input reaches this line, and we keep the saturation
  because the specification requires it.
* ingress: the idle counter at its ceiling, which takes 2^24 idle cycles.
* log stage: the top clamp of the charge-sharing step (one line, four branches, one of them the
  choice between the block and pixel limits). A corrected count stays below 2^19 because the rate
  gain is below 8, so no top-level input reaches it. The unit
  test ``unit.log_norm`` reaches it (``test_charge_sharing``), but the unit tests are not part of
  the figure.
* top level: the body of ``select_of`` (six lines), a function that only the table ownership
  assertions call. The coverage build counts none of its lines, although the runs make table
  writes on which those assertions call it.
* top level: the else branch of the compressor checker's beat queue (one branch), taken only by
  a plain beat or trailer that leaves with no expected beat queued, which only a fault gives.
* compressor: the limit of k at 15 in ``rice_k`` (one branch). The running sum has 20 bits, so
  A >> 4 has at most 16 and its leading one is never above bit 15. We keep the limit because the
  specification states it.

No line or branch of the rate corrector or the loader is missed. The lines of the rate corrector
that no run reaches are those of its schedule functions, which are excluded.

Differences from the simulator
------------------------------

Two kinds of run differ from the simulator.

``top.random_start`` needs two steps at time 0 on Verilator, which the test takes on both
simulators. Verilator draws random values for the ports and for each instance's copy of them, so
the test drives the clock low and the reset high before the first evaluation, or an instance's
clock can rise at time 0 and clock the random state. When the reset synchronizer's output flop
starts low, the flops behind it see no falling reset edge and would keep their random values
until the first clock, so the test gives that output a zero-width pulse at time 0 and restores
the drawn value. Without the two steps, seeds 1, 2, 4, 7 and 8 failed on Verilator; with them,
seeds 1 to 12 pass. The coverage run uses seed 7 as the simulator run does.

17 runs stopped on Verilator at ``a_active_copy_kept`` of the loader, always for PILEUP copy 0
(``g_loaded[0].g_table[5]``). We traced one of them, ``errors.crc_errors``: it never loads PILEUP,
so the ``$past(loaded)`` term of that assertion should always be 0, and it stopped one cycle after a
list had set the loaded bit of RATE copy 0. The run passes on the simulator. The assertion now
reads the registered ``loaded_q1`` of its own block in place of ``$past(loaded)``, as its
neighbours do, and a copy of the loader with that change passed every one of the runs on
Verilator. The runs were:
``axi.axi_error_mid_table``, ``errors.crc_errors``, ``errors.lost_at_second_pass``,
``errors.lost_during_hold``, ``loader.live_after_lost``, ``loader.partner_group_under_traffic``,
``loader.second_full_load_under_traffic``, ``loader.staging_writes_before_first_read``,
``protocol.start_merge_at_capture``, ``protocol.start_merge_while_held``,
``reset.all_ports_mid_traffic``, ``reset.bins2.all_ports_mid_traffic``, ``reset.lanes4.pulses``,
``soak.default_1``, ``soak.lanes4``, ``soak.neighbour.bins6`` and ``soak.pileup.bins2``.

