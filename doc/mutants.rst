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
are waived.

Charge-sharing compensation drew M34 to M43 with the seed ``pmd_charge_sharing_1`` from
``pmd_neighbour``, ``pmd_log_norm``, ``pmd_log_unit``, ``pmd_badpix`` and ``pmd_ingress``, the
units that it added or changed. A later feature adds its entry to ``FEATURE_DRAWS`` with its own
seed and the next free id, and draws in the same way.

Results
-------

``make mutants MUTANTS_JOBS=3`` ran all 40 rows in 743 seconds with three runs at a time, on 8
cores shared with other jobs (a load average of 9 to 17), and gave every row the outcome in the
table below. The miters of M41 and M21 took 239 and 228 seconds of it. Before the rows of
charge-sharing compensation, the 30 rows took 124 seconds on 8 cores with six runs at a time and
521 seconds with two.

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
   * - M06
     - rate_corr
     - 200
     - ``load_first_bin = 1'b0;``
     - ``load_first_bin = 1'b1;``
     - unit.rate_corr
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
   * - M16
     - view_seq
     - 161
     - ``in_flight_q[e] <= in_flight_q[e] - 1'b1;``
     - ``in_flight_q[e] <= in_flight_q[e];``
     - mutants.third_load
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
   * - M21
     - rate_corr
     - 199
     - ``load_bin       = '0;``
     - ``load_bin       = '1;``
     - miter
     - equivalent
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

Line numbers are those at the draw, and the old and new text in the table is cut to the part
that changes. ``dv/mutants.tsv`` holds each whole line.

Of the first 30 rows, 23 were killed by their first test and 3 by a test added for them, 3 were
proved equivalent (M12 by eqy, M01 and M21 by a miter), 1 is waived and none survives. Of the ten
rows of charge-sharing compensation, 9 were killed by their first test and M41 was proved
equivalent by a miter, so the table holds 40 rows with 1 waived. The first of those kills came
from every test of the row's unit, ``test_charge_sharing`` of ``unit.log_norm`` and the release
checks of ``unit.neighbour`` included. Three rows left the table:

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

Survivors
---------

* M12 survived unit.cal_loader. The cast keeps ``BURST_MAX`` (16) whole at either width, and eqy
  proves the mutated ``pmd_cal_fetch`` equal to the original at the default build. ``make
  mutants`` runs the proof again instead of the test.
* M15 and M31 survived unit.ram_wrappers.macros, because the wrong choice of macro still
  stores data correctly. They change only the area. The new test mutants.ram_tiling
  (``dv/unit/ram_tiling/tb_ram_tiling.sv``) checks, with macros mapped, that each memory uses
  the macro kind of least footprint, computed in the testbench from the macro sizes.
* M16 survived top.malformed_views and also loader.second_full_load_under_traffic. An epoch
  whose in-flight count never falls only blocks the load after next, so the new test
  mutants.third_load (``dv/top/test_mutants_extra.py``) runs two reloads under traffic.
* M01 survived unit.ingress. At BINS 4 and up the line is not built, and at BINS 2 and 3 the
  value is dead. A two-beat header is always followed by a flux take or a flux abort, both of
  which rewrite ``flux_fault_q``, and the view record cannot be pushed before that. The miter of
  ``formal/mutants/m01/`` proves the mutated ``pmd_ingress`` equal to the original at BINS 2, 3
  and 4. Its correspondence leaves ``flux_fault_q`` free only while ``flux_wait_q`` is set.
* M30 is waived. ``degree_q`` is captured from the DEGREE register, which resets to 1 and
  refuses 0 and values above MAX_DEGREE, so the default length is never read. We did not
  attempt a proof. At the level of ``pmd_cal_loader`` the mutant is not equivalent, because
  ``degree_i`` is a free input there and a degree of 0 would read the default. The rule that
  keeps 0 out lies in the register block, so a proof would need the whole top level.
* M21 survived unit.rate_corr. The bin index chosen in a T1, T2 or idle slot is not used,
  because T1 and T2 replace the count operand and only bin products are written. eqy with the
  multiplier pipeline left unmatched did not prove it, because a stall can hold the pipeline
  registers indefinitely, so induction over a partition does not close. The miter of
  ``formal/mutants/m21/`` proves the mutated ``pmd_rate_corr`` equal to the original at BINS 4
  (the default build) and BINS 6. Its correspondence lets the bin index and the starved flag it
  picks differ unless their stage holds a bin product.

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

Miter proofs
------------

Where eqy cannot close a proof, the row is proved with a miter of our own, and that proof stands
in for eqy. The runner builds a copy of ``rtl/`` with the fault applied to the row's file and
the module renamed with the suffix ``_mutant``. The harness in ``formal/mutants/<id>/`` holds the
original as ``gold`` and the copy as ``mutant``, drives both from the same free inputs and the
same reset, and asserts every output equal.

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
because a single conjunction kept the solver from using the equalities and the multiplier
comparison did not finish in ten minutes. The M41 miter maps the log table, a ROM, to logic
before the proof, because the words of a ROM are free state in the induction step and the two
copies could then read different table values.

Each miter also runs against a control row, which is a fault in the same file that a test kills
(M18 for M01, M06 for M21 and M28 for M41). The control must not be proved, so that a harness
that proves anything is caught. Every control ends with a failed induction step (status UNKNOWN),
not with a trace from reset, so the control shows only that the harness does not prove a killed
fault.

The M21 miter does not cover BINS 2. There the slot after T2 is idle, so its count operand
differs as well, and the induction step fails with the correspondence as written. A proof at
BINS 2 would need that operand and the product to be free in idle slots, together with
invariants that tie the gain stages to the schedule.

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
