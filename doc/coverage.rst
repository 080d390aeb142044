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

By default ``make coverage`` measures the CI list, as CI runs it, and the first line of its
report says so. ``make coverage COVERAGE_LIST=full`` measures the CI list and the full list
together, as ``make regression`` runs them. The runs start longest first, by the coverage column
of ``dv/run_costs.txt``.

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

Measured by ``make coverage`` over the 97 top-level test runs of the CI list, and by ``make
coverage COVERAGE_LIST=full`` over all 107 runs, at the default build and the BINS 2, BINS 6,
LANES 4 and LANES 16 builds. Both give the table below, line for line. The ten runs of the full
list reach no line, branch or cover point that the CI list misses.

.. list-table::
   :header-rows: 1
   :widths: 34 16 10 16 10

   * - file
     - lines hit
     - %
     - branches hit
     - %
   * - rtl/pmd_badpix.sv
     - 53/53
     - 100.0
     - 27/27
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
     - 246/246
     - 100.0
     - 75/75
     - 100.0
   * - rtl/pmd_cal_sink.sv
     - 59/59
     - 100.0
     - 68/68
     - 100.0
   * - rtl/pmd_coef_store.sv
     - 36/36
     - 100.0
     - 11/11
     - 100.0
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
     - 16/16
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
     - 158/158
     - 100.0
     - 63/64
     - 98.4
   * - rtl/pmd_log_norm.sv
     - 72/72
     - 100.0
     - 37/37
     - 100.0
   * - rtl/pmd_log_table.sv
     - 292/292
     - 100.0
     - 0/0
     - 100.0
   * - rtl/pmd_log_unit.sv
     - 47/47
     - 100.0
     - 19/19
     - 100.0
   * - rtl/pmd_out_pack.sv
     - 89/89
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
     - 142/142
     - 100.0
     - 68/68
     - 100.0
   * - rtl/pmd_regs.sv
     - 170/170
     - 100.0
     - 31/31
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
     - 42/42
     - 100.0
     - 18/18
     - 100.0
   * - rtl/pmd_top.sv
     - 36/36
     - 100.0
     - 20/20
     - 100.0
   * - rtl/pmd_view_seq.sv
     - 57/57
     - 100.0
     - 27/27
     - 100.0
   * - total
     - 1,929/1,930
     - 99.9
     - 887/890
     - 99.7

With all five models rebuilt, ``make -j2 coverage COVERAGE_LIST=full`` took 19 minutes on two
cores (``taskset -c 0,1``) of a machine that was shared with other jobs. The time of the CI list
under ``.ci/run`` is in the README.

Cover points
------------

The cover points are ``cover property`` statements in ``dv/top/pmd_cover.sv`` and are listed with
their meaning in ``dv/cover_points.txt``. ``make coverage`` hit all 309, counting each lane and phase of every build.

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
   * - trailer summary bits
     - 6
     - 6
   * - loader errors
     - 11
     - 11
   * - lane starts, and each lane's fetch at each phase, at LANES 4, 8 and 16
     - 272
     - 272

The two-beat header abort can only occur below BINS 4, so it is hit by the
BINS 2 runs.

Exclusions
----------

Each exclusion is listed in ``dv/coverage_exclusions.txt`` with its reason. There are two kinds:

* constant functions in the package, the CRC, the RAM wrappers, the Horner lane and the loader,
  which Verilator instruments although they run only while the design elaborates,
* the default branch of the loader's list state machine, whose state register only takes the
  eleven named states.

The 20 exclusions remove 144 instrumented lines. The report fails if an excluded line is ever
reached.

Missed lines
------------

The lines and branches still missed by ``make coverage`` are listed in ``uncovered.txt``:

* Horner lane: saturation of the 32-bit accumulator (one line, two branches). One rounded product
  is at most 2^23 in size and a stack entry has at most BINS children, so a stack entry stays
  below 6 * 2^23 at every supported build. No input reaches this line, and we keep the saturation
  because the specification requires it.
* ingress: the idle counter at its ceiling, which takes 2^24 idle cycles.

Differences from the simulator
------------------------------

``top.random_start`` fails on Verilator and is the one run that differs from the simulator. When
the reset synchronizer's output flop starts low, the flops behind it see no falling reset edge and
keep their random values until the first clock edge, so the testbench sees ``s_axis_tready`` or
``m_axis_tvalid`` high in the first cycle. The outcome depends on the seed of the random start
state (seeds 1, 2 and 4 fail, seed 3 passes), and the coverage run uses seed 7 as the simulator
run does.
