Mutants
=======

The mutants are deliberate test bugs. Each one changes exactly one line of the RTL, in a copy of
the tree under the build folder, and runs the test named in its row against that copy. The
RTL in ``rtl/`` is never changed. A mutant is killed when the test reports a failure, the
simulator logs a failed assertion or ``$error``, or the testbench watchdog fires. A build error
or a wall-clock time-out is not a kill.

The table is ``dv/mutants.tsv``. ``scripts/mutants.py draw`` wrote its first 30 rows,
``scripts/mutants.py draw-feature`` adds the rows of a feature, and ``make mutants`` runs them all.
A single row runs with ``make mutant-<id>`` (for example ``make mutant-M07``).

Drawing
-------

The candidate lines are those of every unit in ``rtl/pmd_*.sv`` except the package, the generated
log table and the top. The script leaves out comments, blank lines, declarations, parameters,
loop headers, generate conditions, lines under a preprocessor condition, the assertion section at
the end of each module and lint pragmas. It also leaves out the assignments in a reset branch,
because they set constants rather than logic.

Each candidate is classed as control (conditions, pure boolean handshakes and enables, and
assignments to state, counters and flags) or data (arithmetic, shifts and payload muxing). We
shuffle each class with ``shuf`` and a fixed byte stream made from SHA-256 over a seed, and take
15 control and 15 data lines, one a unit on the first pass so that the draw spreads across the
units. The first draw used the seed ``pmd_mutants_1``. A row leaves the table only when it does
not build or its line is gone, and a later draw (seed ``pmd_mutants_2`` and on) only adds rows.

The fault of each line comes from a fixed list of operators, tried in this order from a start
fixed by a hash of the file name and line text, and the first that applies is taken:

* relational: ``==`` and ``!=`` swapped, ``<`` to ``>=``, ``>`` to ``<=`` and back
* logical: ``&&`` and ``||`` swapped
* bitwise: ``&`` and ``|`` swapped
* arithmetic: ``+`` and ``-`` swapped
* ternary: the arms of ``?:`` swapped
* negation: an ``if`` condition inverted, or a ``!`` dropped
* constant: ``1'b0`` and ``1'b1``, or ``'0`` and ``'1``, swapped
* drop term: the last term of an ``&&`` or ``||`` chain, or a ``+ 1``, dropped
* shift: ``<<`` and ``>>`` swapped

Each row is checked by the unit test of its unit where the Makefile has one, and by a top-level
test otherwise. Before the mutants run, every test also runs on an unchanged copy, so that a test
that already fails is never counted as a kill.

Feature draws
~~~~~~~~~~~~~

A feature that adds or changes units adds ten rows of its own, drawn from those units only. The
draw uses the same candidate lines, classes, ``shuf`` stream and operators as the first draw, and
takes five control and five data lines, one a unit on the first pass. Its rows are committed
before any of them runs. The features, their units, seeds and first ids are listed in
``FEATURE_DRAWS`` in the script, and ``scripts/mutants.py draw-feature <feature>`` draws the
rows that are still missing, so a second run adds nothing. The rules of the first draw hold for
these rows as well: a row leaves the table only when it does not build or its line is gone, its
replacement is drawn with the next seed (``--seed``), and at most two rows of the whole table
are waived. The id of a feature's replacement row goes into the ``replacements`` of its entry.
Every row outside the ids of the features belongs to the first draw, so the first draw can
replace one of its own rows after a feature has drawn.

Charge-sharing compensation drew M34 to M43 with the seed ``pmd_charge_sharing_1`` from
``pmd_neighbour``, ``pmd_log_norm``, ``pmd_log_unit``, ``pmd_badpix`` and ``pmd_ingress``, the
units that it added or changed. Pile-up correction drew M44 to M53 with the seed
``pmd_pileup_1`` from ``pmd_rate_corr``, ``pmd_cal_loader``, ``pmd_cal_sink``, ``pmd_regs`` and
``pmd_view_seq``, the units that it changed. A later feature adds its entry to ``FEATURE_DRAWS``
with its own seed and the next free id, and draws in the same way.

The map of unit tests was kept for the pile-up rows. The rate corrector's rows run
``unit.rate_corr`` and the loader's and sink's rows run ``unit.cal_loader``, both of which test
pile-up correction. The rows of ``pmd_regs`` and ``pmd_view_seq`` run ``top.flux_normalization``
and ``top.malformed_views``, which leave pile-up correction off. None of the four lines drawn in
those units (the interrupt output, PRDATA, the drained check of the shadow epoch and the
in-flight count) belongs to pile-up correction.

2x2 binning drew M56 to M65 with the seed ``pmd_binning_1``. Its entry in ``FEATURE_DRAWS``
names the commit before the feature (``since``, 09eb127), and only the lines that ``git diff -w``
shows as added or rewritten since then are candidates. A line that binning only realigned, such
as a reset assignment of the loader or the neighbour unit's ``bypass_d = '0;``, is not a change
of its logic and is not drawn. The units are ``pmd_binning``, which binning added, and
``pmd_neighbour``, ``pmd_log_norm``, ``pmd_log_unit``, ``pmd_view_seq``, ``pmd_cal_loader``,
``pmd_ingress`` and ``pmd_rate_corr``, which it changed. The usual candidate rules still hold,
so some changed lines cannot be drawn:

* ``pmd_top`` and the generated ``pmd_log_table`` stay out, as in every draw. The only changed
  logic line of the top is the OR of the two row modes (``header_row_modes``), and the log
  table gained the member terms, a constant table.
* The neighbour unit's changes and that of the rate corrector only carry ROW_PIXELS with the
  payload, and no operator applies to those lines. The neighbour unit has no candidate line.
* ``pmd_fifo`` changed only in its assertion section.
* The bad-pixel replacer (``pmd_badpix``) and the output packer (``pmd_out_pack``) did not
  change, so the draw has no line in either. The replacement of a bad block lies in
  ``pmd_binning`` and ``pmd_log_norm``.

The rows of ``pmd_binning`` run ``unit.binning``, a self-checking testbench. Two units take a
test of their own for this draw (``tests`` in the entry), because their usual test leaves the
changed lines idle. ``unit.ingress`` ties the row-mode input low, so the ingress rows run
``neighbour.row_wide``, which sends a wide view with a row mode on and another with every mode
off. ``top.malformed_views`` leaves binning off, so the view sequencer's rows run
``binning.alone``. Every test of the draw is in the CI list.

Air-drift tracking drew M67 to M76 with the seed ``pmd_drift_1``. Its entry also names e00705b as
``since``, but the in-flight change of binning (d738794 and 296bea9 in ``rtl/``) landed after that
commit too. The entry therefore lists those commits under ``skip_commits``, and a changed line that
``git blame -w`` gives to one of them is not drawn. Five lines of ``pmd_binning`` left the draw
this way: the two flags of an owed block, the owed flag, the in-flight delta of a beat and the
delta of a past beat. The units are ``pmd_air_drift``, which drift added, and ``pmd_log_norm``,
``pmd_view_seq``, ``pmd_ingress``, ``pmd_regs``, ``pmd_binning``, ``pmd_neighbour`` and
``pmd_rate_corr``, which it changed. Some changed units have no candidate line:

* The neighbour unit and the rate corrector only carry ``air_reference`` and ``drift_clear`` with
  the payload, and the neighbour unit's other new lines are assertions.
* ``pmd_cal_loader`` did not change with drift, because the AIR table it loads was already there.
  It is not in the entry.
* ``pmd_top`` (the header drift fields and the register reads of the offsets and estimates), the
  package and the payload fields stay out, as in every draw.

The rows of ``pmd_air_drift`` run ``unit.air_drift``, which joined the script's map of unit tests
with this draw. ``unit.log_norm``, ``unit.ingress`` and ``unit.binning`` drive the drift fields,
so those units keep their tests. ``top.flux_normalization`` and ``top.malformed_views`` leave
drift off, so the register rows run ``drift.register_reads`` and the view sequencer's rows run
``drift.air_reload_under_traffic``. Both are in the CI list.

Sinogram compression drew M78 to M87 with the seed ``pmd_compress_1``. Its entry names c877eac,
the last commit before the compressor, as ``since``. The units are ``pmd_compress``, which
compression added, and ``pmd_out_pack``, ``pmd_stats`` and ``pmd_regs``, which it changed. The
changed lines give these candidates:

* ``pmd_compress``: 83 control and 24 data lines,
* ``pmd_out_pack``: 4 control lines (the handshake with the compressor and the row end),
* ``pmd_stats``: 2 control lines (the PIXEL_COUNT step by the pixels sent),
* ``pmd_regs``: none, because the new read cases carry no operator and the other new lines are
  assertions.

Every data line therefore comes from the compressor. The compressor's rows run
``unit.compress``, which joined the script's map of unit tests with this draw. The usual tests of
the packer, the statistics and the registers leave compression off, so the entry gives the
packer's rows ``compress.mode_toggle_backpressure`` and the rows of the statistics and the
registers ``compress.register_reads``. Both are in the CI list.

Results
-------

On commit 1c46f21, ``make mutants-full MUTANTS_JOBS=2`` ran every row of the table (70 rows) in
one run in 1,269 seconds, side by side with the full regression, the full-list coverage and the
layout: 65 killed, 4 proved equivalent, 1 waived (M30) and none survived, each with the outcome
that the table below gives. ``make mutants`` in CI (the 30 rows of the first draw) gave 27
killed, 2 proved and 1 waived under ``.ci/run`` on the same commit.

``make mutants MUTANTS_JOBS=3`` ran all 50 rows in 928 seconds with three runs at a time, on 8
cores shared with other jobs (a one-minute load average of 9 to 10 when sampled), and gave each
of them the outcome in the table below. The longest rows were M48 (345 seconds, until the
testbench's watchdog of ``unit.rate_corr`` fired) and the miter of M41 (248 seconds). The miter
of M52 took 8 seconds. Before the rows of pile-up correction, the 40 rows took 743 seconds with
three runs at a time, and before those of charge-sharing compensation, the 30 rows took 124
seconds with six runs at a time and 521 seconds with two.

The ten rows of binning were committed in d4eead0 before any of them ran, and then ran on that
commit with the arguments of ``make mutants-full`` and their ids
(``scripts/mutants.py run --build build/mutants-full --wall-limit 600 --known
dv/known_issues.txt --jobs 3 M56 ... M65``). The six baselines and ten rows took 293 seconds
with three runs at a time, at a one-minute load average of 13 to 14 from other jobs. The
longest row was M58 (199 seconds).

The ten rows of drift were committed in b4a27ef, and the replacement M77 in 64da623, before any
of them ran. Each row then ran by its own target (``make mutant-M67`` to ``make mutant-M77``), one
target at a time with the row and its baseline side by side. Every drift row was killed by its
first test. The longest were M69 (49 seconds, until the watchdog of ``unit.log_norm`` fired),
M70 (32 seconds) and M75 (25 seconds), and the rows of ``unit.air_drift``, ``unit.ingress`` and
``unit.binning`` took 1 to 4 seconds each. M77 survived ``top.flux_normalization`` in 11 seconds,
and after its new test ``make mutant-M77`` killed it in 9 seconds. All 70 rows have not been run
together since.

The ten rows of compression were committed in 10172c1 before any of them ran. They then ran in
one call with the arguments of ``make mutant-<id>`` and three runs at a time
(``scripts/mutants.py run --build build/mutants --wall-limit 600 --known dv/known_issues.txt
--jobs 3 M78 ... M87``), which took 68 seconds. M79 and M82 were killed by
``compress.mode_toggle_backpressure`` (a mismatch of an offered beat) and M80 by
``compress.register_reads`` (a PIXEL_COUNT read of 0 where the model gives 64). The baseline of
``unit.compress`` failed in that call, so the seven rows of the compressor were not judged. All
ten of its cases passed, but ``a_quiet_in_reset`` of ``pmd_compress`` failed at time 0, because
the testbench's clock rose before the reset had been sampled, and the simulator exited with
status 1. Once the testbench started its clock low, the seven rows ran again in one call with two
runs at a time. The baseline passed in 103 seconds, and each row was killed by
``test_random_views`` with a mismatch of a data beat, within 5 seconds. Before that fix the seven
rows had also run against ``compress.alone`` on a copy of the tree whose table named that run, and
all seven were killed there too.

The first run of all rows after pile-up correction failed. M06 and M21 had lost their lines, and
``unit.neighbour`` failed on the unchanged copy, because its testbench still packed the modes of
the two epochs one bit apart after MODES grew to two bits. M36 and M40 were therefore not
judged. With the testbench fixed and the two rows replaced, the run above passed.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Line
     - Old
     - New
     - Test
     - Outcome
   * - M01
     - ingress
     - 289
     - ``flux_fault_q <= 1'b0;``
     - ``flux_fault_q <= 1'b1;``
     - miter
     - equivalent
   * - M02
     - cal_loader
     - 580
     - ``tables_q <= '0;``
     - ``tables_q <= '1;``
     - unit.cal_loader
     - killed
   * - M03
     - cal_sink
     - 58
     - ``entry_error = 1'b1;``
     - ``entry_error = 1'b0;``
     - unit.cal_loader
     - killed
   * - M04
     - horner_lane
     - 366
     - ``range_q[set_index] <= 1'b0;``
     - ``range_q[set_index] <= 1'b1;``
     - unit.horner_lane
     - killed
   * - M05
     - cal_groups
     - 73
     - ``valid_q <= valid_q | range_q;``
     - ``valid_q <= valid_q & range_q;``
     - unit.cal_loader
     - killed
   * - M07
     - view_seq
     - 114
     - ``pending_q <= 1'b0;``
     - ``pending_q <= 1'b1;``
     - top.malformed_views
     - killed
   * - M08
     - distrib
     - 151
     - ``end else if (!issue_fire && credit_return_i) begin``
     - ``end else if (!(!issue_fire && credit_return_i)) begin``
     - unit.horner_lane
     - killed
   * - M10
     - coef_store
     - 195
     - ``map_req_valid_i && (map_req_copy_i == copy[0])``
     - ``map_req_valid_i || (map_req_copy_i == copy[0])``
     - unit.coef_store
     - killed
   * - M11
     - badpix
     - 112
     - ``(!center_replace || center_q.tag.row_end || look_valid_q)``
     - ``(!center_replace || center_q.tag.row_end)``
     - unit.log_norm
     - killed
   * - M12
     - cal_fetch
     - 60
     - ``to_boundary < (OFFSET_W + 1)'(BURST_MAX)``
     - ``to_boundary < (OFFSET_W - 1)'(BURST_MAX)``
     - eqy
     - equivalent
   * - M13
     - crc32
     - 74
     - ``end else if (clear_i) begin``
     - ``end else if (!(clear_i)) begin``
     - unit.cal_loader
     - killed
   * - M14
     - out_pack
     - 190
     - ``out_valid_q <= 1'b1;``
     - ``out_valid_q <= 1'b0;``
     - top.output_backpressure
     - killed
   * - M15
     - ram_1p
     - 74
     - ``if (cost < best_cost) begin``
     - ``if (!(cost < best_cost)) begin``
     - mutants.ram_tiling
     - killed (new test)
   * - M17
     - regs
     - 197
     - ``writable = 1'b1;``
     - ``writable = 1'b0;``
     - top.flux_normalization
     - killed
   * - M18
     - ingress
     - 297
     - ``? row_last_q : column_q - 1'b1;``
     - ``? row_last_q : column_q;``
     - unit.ingress
     - killed
   * - M19
     - cal_groups
     - 44
     - ``assign ones = '1;``
     - ``assign ones = '0;``
     - unit.cal_loader
     - killed
   * - M20
     - ram_1r1w
     - 68
     - ``words << 1, width``
     - ``words >> 1, width``
     - unit.ram_wrappers.macros
     - killed
   * - M22
     - cal_fetch
     - 63
     - ``{1'b0, offset_q} + (OFFSET_W + 1)'(length)``
     - ``{1'b1, offset_q} + (OFFSET_W + 1)'(length)``
     - unit.cal_loader
     - killed
   * - M23
     - horner_lane
     - 271
     - ``walk_root ? pre_sum : SUM_W'($signed(pre_operand))``
     - ``walk_root ? SUM_W'($signed(pre_operand)) : pre_sum``
     - unit.horner_lane
     - killed
   * - M25
     - reset_sync
     - 19
     - ``sync_q <= {sync_q[STAGES-2:0], 1'b1};``
     - ``sync_q <= {sync_q[STAGES-2:0], 1'b0};``
     - top.random_start
     - killed
   * - M27
     - rotator
     - 27
     - ``{1'b0, row & low_mask}``
     - ``{1'b0, row | low_mask}``
     - unit.coef_store
     - killed
   * - M28
     - log_unit
     - 61
     - ``in_value_i << (~leading_one)``
     - ``in_value_i >> (~leading_one)``
     - unit.log_unit
     - killed
   * - M29
     - out_pack
     - 92
     - ``$signed(value) >>> shift``
     - ``$signed(value) <<< shift``
     - top.output_backpressure
     - killed
   * - M30
     - cal_loader
     - 242
     - ``coef_length = '0;``
     - ``coef_length = '1;``
     - unit.cal_loader
     - waived
   * - M31
     - ram_1p
     - 70
     - ``best_cost = '1;``
     - ``best_cost = '0;``
     - mutants.ram_tiling
     - killed (new test)
   * - M32
     - ram_1r1w
     - 31
     - ``(kind == 0) ? 46 : 64``
     - ``(kind != 0) ? 46 : 64``
     - unit.ram_wrappers.macros
     - killed
   * - M33
     - ingress
     - 164
     - ``admit_i && s_axis_tvalid_i``
     - ``admit_i || s_axis_tvalid_i``
     - unit.ingress
     - killed
   * - M66
     - cal_loader
     - 108
     - ``TABLE_AIR:    result.air = 1'b1;``
     - ``TABLE_AIR:    result.air = 1'b0;``
     - unit.cal_loader
     - killed
   * - M34
     - ingress
     - 277
     - ``view_open_q       <= 1'b1;``
     - ``view_open_q       <= 1'b0;``
     - unit.ingress
     - killed
   * - M35
     - badpix
     - 84
     - ``if (look_move) begin``
     - ``if (!(look_move)) begin``
     - unit.log_norm
     - killed
   * - M36
     - neighbour
     - 290
     - ``!write_cycle_q && !flush_ready``
     - ``write_cycle_q && !flush_ready``
     - unit.neighbour
     - killed
   * - M37
     - log_norm
     - 305
     - ``next_slot.kind == SLOT_BIN``
     - ``next_slot.kind != SLOT_BIN``
     - unit.log_norm
     - killed
   * - M38
     - log_unit
     - 136
     - ``if (advance_i) begin``
     - ``if (!(advance_i)) begin``
     - unit.log_unit
     - killed
   * - M39
     - ingress
     - 67
     - ``? header_word[FLUX_W-1:0] : header_word[VIEW_W+:FLUX_W]``
     - ``? header_word[VIEW_W+:FLUX_W] : header_word[FLUX_W-1:0]``
     - unit.ingress
     - killed
   * - M40
     - neighbour
     - 438
     - ``write_cycle_q ? step_q.address : issue_step.address``
     - ``write_cycle_q ? issue_step.address : step_q.address``
     - unit.neighbour
     - killed
   * - M41
     - log_unit
     - 64
     - ``leading_one = '0;``
     - ``leading_one = '1;``
     - miter
     - equivalent
   * - M42
     - badpix
     - 121
     - ``{1'b0, left_q[b]}``
     - ``{1'b1, left_q[b]}``
     - unit.log_norm
     - killed
   * - M43
     - log_norm
     - 367
     - ``x = '0;``
     - ``x = '1;``
     - unit.log_norm
     - killed
   * - M44
     - cal_loader
     - 323
     - ``state_q == S_CHECK``
     - ``state_q != S_CHECK``
     - unit.cal_loader
     - killed
   * - M45
     - regs
     - 454
     - ``|(irq_status_next & irq_enable_next)``
     - ``&(irq_status_next & irq_enable_next)``
     - top.flux_normalization
     - killed
   * - M46
     - cal_sink
     - 93
     - ``end else if (beat_i) begin``
     - ``end else if (!(beat_i)) begin``
     - unit.cal_loader
     - killed
   * - M47
     - view_seq
     - 92
     - ``in_flight_q[shadow] == '0``
     - ``in_flight_q[shadow] != '0``
     - top.malformed_views
     - killed
   * - M48
     - rate_corr
     - 260
     - ``assign target = !newest_q;``
     - ``assign target = newest_q;``
     - unit.rate_corr
     - killed
   * - M49
     - regs
     - 338
     - ``(first && !pwrite_i)``
     - ``(first || !pwrite_i)``
     - top.flux_normalization
     - killed
   * - M50
     - rate_corr
     - 559
     - ``{1'b0, operand_b_q}``
     - ``{1'b1, operand_b_q}``
     - unit.rate_corr
     - killed
   * - M51
     - cal_loader
     - 103
     - ``result = '0;``
     - ``result = '1;``
     - unit.cal_loader
     - killed
   * - M52
     - cal_sink
     - 141
     - ``copy  = 1'b0;``
     - ``copy  = 1'b1;``
     - miter
     - equivalent
   * - M77
     - regs
     - 187
     - ``writable = 1'b0;``
     - ``writable = 1'b1;``
     - mutants.read_only_writes
     - killed (new test)
   * - M54
     - regs
     - 446
     - ``? merged[IRQ_W-1:0] : irq_enable_q``
     - ``? irq_enable_q : merged[IRQ_W-1:0]``
     - top.flux_normalization
     - killed
   * - M55
     - cal_loader
     - 86
     - ``result = result + (value << i);``
     - ``result = result - (value << i);``
     - unit.cal_loader
     - killed
   * - M56
     - binning
     - 254
     - ``if (flush_end) begin``
     - ``if (!(flush_end)) begin``
     - unit.binning
     - killed
   * - M57
     - log_norm
     - 223
     - ``share_total[SHARE_W-2:GAIN_FRACTION_W+BLOCK_COUNT_W] != '0``
     - ``share_total[SHARE_W-2:GAIN_FRACTION_W+BLOCK_COUNT_W] == '0``
     - unit.log_norm
     - killed
   * - M58
     - view_seq
     - 171
     - ``pixel_out_i && pixel_out_epoch_i == e[0]``
     - ``pixel_out_i || pixel_out_epoch_i == e[0]``
     - binning.alone
     - killed
   * - M59
     - cal_loader
     - 368
     - ``(pileup_q && !pileup_ready)``
     - ``(pileup_q && pileup_ready)``
     - unit.cal_loader
     - killed
   * - M60
     - ingress
     - 287
     - ``row_wide_q <= wide && header_row_modes_i;``
     - ``row_wide_q <= wide;``
     - neighbour.row_wide
     - killed
   * - M61
     - binning
     - 77
     - ``result.starved = '1;``
     - ``result.starved = '0;``
     - unit.binning
     - killed
   * - M62
     - log_unit
     - 197
     - ``lookup_exponent_term_q + LOG_W'(lookup_base_q)``
     - ``lookup_exponent_term_q - LOG_W'(lookup_base_q)``
     - unit.log_unit
     - killed
   * - M63
     - view_seq
     - 183
     - ``in_flight_q[e] + FLIGHT_W'(flight_step[e])``
     - ``in_flight_q[e] - FLIGHT_W'(flight_step[e])``
     - binning.alone
     - killed
   * - M64
     - binning
     - 242
     - ``in_row_odd ? in_pair + 1'b1 : '0``
     - ``in_row_odd ? in_pair - 1'b1 : '0``
     - unit.binning
     - killed
   * - M65
     - binning
     - 90
     - ``first.count[b] + second.count[b]``
     - ``first.count[b] - second.count[b]``
     - unit.binning
     - killed
   * - M67
     - air_drift
     - 91
     - ``if (start && start_clear_i) begin``
     - ``if (!(start && start_clear_i)) begin``
     - unit.air_drift
     - killed
   * - M68
     - ingress
     - 193
     - ``left_column_q < drift_left_q``
     - ``left_column_q >= drift_left_q``
     - unit.ingress
     - killed
   * - M69
     - log_norm
     - 459
     - ``subtract_valid_q && subtract_first && start_pending_q``
     - ``subtract_valid_q && subtract_first``
     - unit.log_norm
     - killed
   * - M70
     - view_seq
     - 152
     - ``end else if (header_accept_i) begin``
     - ``end else if (!(header_accept_i)) begin``
     - drift.air_reload_under_traffic
     - killed
   * - M71
     - binning
     - 238
     - ``(state_q == STATE_FLUSH) ? flush_pair_q : in_pair``
     - ``(state_q != STATE_FLUSH) ? flush_pair_q : in_pair``
     - unit.binning
     - killed
   * - M72
     - air_drift
     - 48
     - ``DIFFERENCE_W'(scaled_value) - DIFFERENCE_W'(update_estimate)``
     - ``DIFFERENCE_W'(scaled_value) + DIFFERENCE_W'(update_estimate)``
     - unit.air_drift
     - killed
   * - M73
     - regs
     - 324
     - ``mapped  = 1'b1;``
     - ``mapped  = 1'b0;``
     - drift.register_reads
     - killed
   * - M74
     - ingress
     - 341
     - ``left_column_q + 1'b1``
     - ``left_column_q + 1'b0``
     - unit.ingress
     - killed
   * - M75
     - log_norm
     - 501
     - ``LINE_W'(subtract_level_q) - LINE_W'(offset)``
     - ``LINE_W'(subtract_level_q) + LINE_W'(offset)``
     - unit.log_norm
     - killed
   * - M76
     - air_drift
     - 98
     - ``start_clear_i ? '0 : estimate_q[b][DRIFT_ESTIMATE_W-1-:DRIFT_VALUE_W]``
     - ``start_clear_i ? estimate_q[b][DRIFT_ESTIMATE_W-1-:DRIFT_VALUE_W] : '0``
     - unit.air_drift
     - killed
   * - M78
     - compress
     - 351
     - ``end else if (advance) begin``
     - ``end else if (!(advance)) begin``
     - unit.compress
     - killed
   * - M79
     - out_pack
     - 222
     - ``out_valid_q && out_ready_i && !out_last_q``
     - ``out_valid_q && out_ready_i``
     - compress.mode_toggle_backpressure
     - killed
   * - M80
     - stats
     - 83
     - ``end else if (pixels_sent_i != '0) begin``
     - ``end else if (!(pixels_sent_i != '0)) begin``
     - compress.register_reads
     - killed
   * - M81
     - compress
     - 324
     - ``end else if (escape) begin``
     - ``end else if (!(escape)) begin``
     - unit.compress
     - killed
   * - M82
     - out_pack
     - 200
     - ``end else if (out_ready_i) begin``
     - ``end else if (!(out_ready_i)) begin``
     - compress.mode_toggle_backpressure
     - killed
   * - M83
     - compress
     - 309
     - ``sum + RICE_SUM_W'(s1_value_q)``
     - ``sum - RICE_SUM_W'(s1_value_q)``
     - unit.compress
     - killed
   * - M84
     - compress
     - 321
     - ``{s1_value_q[FLAG_BITS-1:0], 1'b1}``
     - ``{s1_value_q[FLAG_BITS-1:0], 1'b0}``
     - unit.compress
     - killed
   * - M85
     - compress
     - 329
     - ``{(RICE_LIMIT - 1) {1'b1}}``
     - ``{(RICE_LIMIT + 1) {1'b1}}``
     - unit.compress
     - killed
   * - M86
     - compress
     - 68
     - ``scaled = sum >> RICE_SUM_SHIFT;``
     - ``scaled = sum << RICE_SUM_SHIFT;``
     - unit.compress
     - killed
   * - M87
     - compress
     - 345
     - ``sum_rotate ? sum_q[NEXT_SUM] : sum_q[0]``
     - ``sum_rotate ? sum_q[0] : sum_q[NEXT_SUM]``
     - unit.compress
     - killed

Line numbers are those at the draw, and the old and new text in the table is cut to the part
that changes. ``dv/mutants.tsv`` holds each whole line.

Of the first 30 rows, 24 were killed by their first test and 3 by a test added for them, 2 were
proved equivalent (M12 by eqy and M01 by a miter), 1 is waived and none survives. Of the ten
rows of charge-sharing compensation, 9 were killed by their first test and M41 was proved
equivalent by a miter. The first of those kills came from every test of the row's unit,
``test_charge_sharing`` of ``unit.log_norm`` and the release checks of ``unit.neighbour``
included. Of the ten rows of pile-up correction, 8 were killed by their first test, M77 by a test
added for it, and M52 was proved equivalent by a miter. Every one of the ten rows of binning was
killed by its first test.
M58 tripped the in-flight assertions of ``pmd_view_seq`` and ``pmd_top`` and then the
testbench's cycle limit (LOAD_STATUS still busy after 200,000 cycles), and M63 tripped the
in-flight assertion of ``pmd_top``. M57 was killed by ``test_charge_sharing`` of
``unit.log_norm``, because the inverted block test clamps the share level of every pixel,
blocks or not, and the first checks to fail were those of a charge-sharing pixel. M59 lies on the
mode-fault line that binning extended, but its fault falls on the pile-up term, and
``test_pileup_image`` of ``unit.cal_loader`` caught it. Every one of the ten rows of drift was
killed by its first test. M69 holds the first pixel of every view at the offset-subtract stage,
so the first case of ``unit.log_norm`` stopped on its watchdog. M73 was caught by the PSLVERR of a
DRIFT_OFFSET read and M70 by an output mismatch after the AIR reload. Every one of the ten rows of
compression was killed by its first test. M78 moves the valid bit of the code stage only while the
coder stalls, M81 swaps escapes and Rice codes, M83 breaks the running sum and M86 the k taken from
it, M84 clears the first bit of a flags code with a flag set, M85 adds two ones to the unary
prefix, and M87 takes k from the sum of the wrong material. The table holds 80 rows. Of the 70 rows
before compression, 65 were killed, 4 proved equivalent and 1 waived. Seven rows left the table:

* M26 (ram_1p, line 20, ``result = result + (longint'(a) << i);`` to
  ``result = result - (longint'(a) << i);``). The simulator refused the wrapped size constant
  (``unsupported: a value this wide``). M31 was drawn in its place.
* M24 (log_norm, line 202, the air RAM address ``air_write_hit[c] ? air_write_addr :
  next_slot.pixel.index``). Its line is gone since the air entry is read again for every bin.
  M32 was drawn in its place with the seed ``pmd_mutants_2``.
* M09 (log_norm, line 85, the bin index of the issue step ``(step >= STEP_FIRST_BIN) ?`` to
  ``(step < STEP_FIRST_BIN) ?``). Its line is gone since the log stage schedules the
  charge-sharing products. M33 was drawn in its place with the seed ``pmd_mutants_3``, after the
  neighbour unit joined the script's map of unit tests.
* M06 (rate_corr, line 200, ``load_first_bin = 1'b0;`` to ``load_first_bin = 1'b1;``) and M21
  (rate_corr, line 199, ``load_bin = '0;`` to ``load_bin = '1;``). Their lines are gone since
  pile-up correction rewrote the rate corrector's schedule. M21 had survived unit.rate_corr and
  was proved equivalent by a miter at BINS 4 and 6, and M06 was the control of that miter. The
  miter left the tree with its row. M54 and M55 were drawn in their place with the seed
  ``pmd_mutants_4``, which the first draw's count of rows outside the feature draws made
  possible.
* M16 (view_seq, line 161, ``in_flight_q[e] <= in_flight_q[e] - 1'b1;`` to
  ``in_flight_q[e] <= in_flight_q[e];``). Its line is gone since the in-flight count of an epoch
  takes the change of each binned block in the same sum. It had been killed by the new test
  mutants.third_load. M66 (cal_loader, line 108, the loaded bit of an AIR descriptor) was drawn
  in its place with the seed ``pmd_mutants_5`` and is killed by unit.cal_loader.
* M53 (view_seq, line 164, ``in_flight_q[e] <= in_flight_q[e] + 1'b1;`` to
  ``in_flight_q[e] <= in_flight_q[e] + 1'b0;``). Its line is gone since the in-flight change of
  binning rewrote the count of an epoch as one sum of the steps of each cycle. It had been killed
  by top.malformed_views. M77 (regs, line 187, the default ``writable = 1'b0;`` of the register
  decode) was drawn in its place with the seed ``pmd_pileup_2`` and is in the ``replacements`` of
  the pile-up entry.

We looked up every row of the table with the script's locate rule on the text of 711d3b3, before
M53 was removed. M53 was the only row whose line was gone, and no other row's count of identical
lines had changed, so each of them still falls on the line it was drawn on.

Survivors
---------

* M12 survived unit.cal_loader. The cast keeps ``BURST_MAX`` (16) whole at either width, and eqy
  proves the mutated ``pmd_cal_fetch`` equal to the original at the default build. ``make
  mutants`` runs the proof again instead of the test.
* M15 and M31 survived unit.ram_wrappers.macros, because the wrong choice of macro still
  stores data correctly. They change only the area. The new test mutants.ram_tiling
  (``dv/unit/ram_tiling/tb_ram_tiling.sv``) checks, with macros mapped, that each memory uses
  the macro kind of least footprint, computed in the testbench from the macro sizes.
* M77 survived top.flux_normalization, which writes no read-only register. With ``writable`` set
  by default, a write to a read-only register ends without PSLVERR, which the register map
  forbids. The new test mutants.read_only_writes (``dv/top/test_mutants_extra.py``) sends two
  views, then writes three patterns to every offset that the register map gives as RO (one word a
  flag, material and bin) and reads each back. The testbench compares the PSLVERR of every write and
  the data of every read with the model. The test takes about 8 seconds and is in the CI list.
  Its list of RO offsets is written out from the register map, so a read-only register added
  later must join it by hand.
* M16, until its line was gone, survived top.malformed_views and also
  loader.second_full_load_under_traffic. An epoch whose in-flight count never falls only blocks
  the load after next, so the new test mutants.third_load (``dv/top/test_mutants_extra.py``) runs
  two reloads under traffic, and it stays in the CI list.
* M01 survived unit.ingress. At BINS 4 and up the line is not built, and at BINS 2 and 3 the
  value is dead. A two-beat header is always followed by a flux take or a flux abort, both of
  which rewrite ``flux_fault_q``, and the view record cannot be pushed before that. The miter of
  ``formal/mutants/m01/`` proves the mutated ``pmd_ingress`` equal to the original at BINS 2, 3
  and 4. Its correspondence leaves ``flux_fault_q`` free only while ``flux_wait_q`` is set, and
  pairs every other register, the ROW_PIXELS register that binning added included.
* M30 is waived. ``degree_q`` is captured from the DEGREE register, which resets to 1 and
  refuses 0 and values above MAX_DEGREE, so the default length is never read. We did not
  attempt a proof. At the level of ``pmd_cal_loader`` the mutant is not equivalent, because
  ``degree_i`` is a free input there and a degree of 0 would read the default. The rule that
  keeps 0 out lies in the register block, so a proof would need the whole top level.
* M41 survived unit.log_unit. The default exponent is taken only by a zero input, so the mutant
  gives a zero input the exponent 31 and a large log value where the original gives 0. The log
  stage reads no log value of a zero input, because FLUX_REF is never 0, the flux operand is
  forced to at least 1, and a bin whose log input is 0 is starved and leaves as 0xFFFF (the
  count-rate correction starves a corrected count of 0, and the log stage starves t = 0). The
  unit itself is not equivalent, so the miter of ``formal/mutants/m41/`` proves the log stage
  ``pmd_log_norm`` with the mutated log unit equal to the original, at BINS 2 and 4 with
  PIXELS_MAX 64. It assumes FLUX_REF above 0 and that a pixel without charge sharing has every
  bin of count 0 starved, which the register block and the count-rate correction provide. Its
  correspondence leaves the exponent and the log values behind it free while their stage holds
  an invalid slot, a product or a starved bin.
* M52 survived unit.cal_loader. The line is the default of the copy bit on the table write bus,
  and every table with two copies (RATE, AIR, BAD, MAP and PILEUP) sets its own copy bit, so the
  mutant changes only the copy bit of a COEF write. The coefficient store takes a COEF write by
  its address and data, and the loader's testbench does not compare that bit because a COEF
  write has no copy. eqy cannot elaborate ``pmd_cal_sink`` on its own (its write type defaults
  to ``logic``), and the sink is not equivalent at its outputs in any case. The miter of
  ``formal/mutants/m52/`` proves the mutated sink equal to the original at BINS 2, 4 and 6 on
  every output except the copy bit of a write to a table without copies, which it leaves free.
  The ``table_copy`` proof (``doc/formal.rst``) proves that no unit on the table write bus reads
  that bit: the rate corrector, the neighbour unit, the log stage and the coefficient store take
  the same next state and give the same outputs whether the bit is kept or cleared, in every
  state, at BINS 2 and at BINS 4 in ``make formal-long``. The two proofs
  together give the equivalence of the mutant at BINS 2 and 4. BINS 6, which the miter covers,
  is not covered by ``table_copy``. They read the flop
  model of the RAM wrappers, not the macro models of ``PMD_MACROS``. The only other readers of
  the bit are assertions of ``pmd_cal_loader`` and ``pmd_top``, which exclude COEF writes (read
  from the RTL, and without effect on the design).

Miter proofs
------------

Where eqy cannot close a proof, the row is proved with a miter of our own, and that proof stands
in for eqy. The runner builds a copy of ``rtl/`` with the fault applied to the row's file and
the module renamed with the suffix ``_mutant``. The harness in ``formal/mutants/<id>/`` holds the
original as ``gold`` and the copy as ``mutant``, drives both from the same free inputs and the
same reset, and asserts every output equal. The M52 miter is the one exception: it leaves the
copy bit of a write to a table without copies free, and the ``table_copy`` proof of ``make
formal-long`` covers that bit, as its survivor entry says.

Where the mutated unit can only be proved inside its parent (M41 in ``pmd_log_norm``), the runner
also writes a copy of the parent, renamed with the suffix ``_mutant``, that instantiates the
mutated unit.

To make the proof inductive, the harness also asserts that each register of the two copies holds
the same value, except for those that the fault can make differ where they are not read. For
each of these it asserts equality under the condition that its value is used. The first cycle
assumes the same correspondence, so the two copies may start from any pair of corresponding
states. That covers every start state they share, with the reset left free.

SymbiYosys proves each miter by k-induction with depth 1 (the ``smtbmc`` engine with Bitwuzla).
This is an unbounded proof, not a bounded check. Each register pair is an assertion of its own,
because a single conjunction kept the solver from using the equalities. The M41 miter maps the log table, a ROM, to logic
before the proof, because the words of a ROM are free state in the induction step and the two
copies could then read different table values.

Each miter also runs against a control row, which is a fault in the same file that a test kills
(M18 for M01, M28 for M41 and M46 for M52). The control must not be proved, so that a harness
that proves anything is caught. Every control ends with a failed induction step (status UNKNOWN),
not with a trace from reset, so the control shows only that the harness does not prove a killed
fault. The M52 harness was also run once by hand with the copy bit compared on every write, and
the mutant then gave UNKNOWN at all three builds, so the freed bit is exactly what the proof
needs.

The M41 miter runs at PIXELS_MAX 64, because its correspondence names every word of both air
tables, and the air table is the only part of the log stage whose size follows PIXELS_MAX. It
does not cover BINS 6. Its builds run in parallel, then those of its control, and the row is
the longest job of ``make mutants``.

Known issues
------------

A survivor that is neither proved nor waived fails ``make mutants``, unless
``dv/known_issues.txt`` lists it as ``mutants.<id>`` with a reason. A listed survivor is
reported with that reason and does not fail the run. No row is listed. A build error, a
time-out, an undecided proof or a failed baseline fails the run whether or not it is listed. The
run ends with one line giving the rows killed, proved, waived, listed as known issues and
surviving.
