.. =============================================================================
.. coverage.rst: RTL line and branch coverage and cover points
.. =============================================================================

=========================
Belfort-ATW Code Coverage
=========================

1. Method
=========

Every test of ``dv/tests.list`` is built once, with Verilator line and user
coverage, by ``make test``. The build adds ``--coverage-line``,
``--coverage-user``, the exclusions of ``dv/coverage_waivers.vlt`` and a small
writer module that is bound into the top module of the test. The writer is
called from the ``final`` block and saves the counters to the file named by
``BAT_COV_FILE``, which ``scripts/run_tests.py`` sets to
``build/cov/data/<run>.dat`` for each run. A run that stops before
``final()`` writes no file. ``make test COVERAGE=0`` builds without coverage
and writes no data.

The ten top-level builds of ``COVERAGE_LEFT_OUT`` in the Makefile are built
without coverage, because their coverage builds would add compile time
without adding function. They are given below with their reasons, and their
runs are left out of the figures.

.. list-table::
   :header-rows: 1

   * - Tests
     - Reason
   * - ``perf``, ``perf4096``
     - Same RTL and parameters as test ``top``. Their runs measure rates and
       bytes on the default panel.
   * - ``top_c256``, ``top_c1024``, ``top_os64``, ``top_os256``, ``top_p1``,
       ``top_p4``, ``top_w1280``, ``top_w4096``
     - One parameter changed each. Tests ``tag_small`` (CACHE_LINES 256),
       ``axi_rd`` (OUTSTANDING 64 and 256), ``rob_p1`` and ``rob_p4``
       (PIX_PER_CLK 1 and 4) build their units at five of these values with
       coverage. CACHE_LINES 1,024 and MAX_WIDTH 1,280 and 4,096 have no
       coverage build, and generate branches that only a left-out build
       elaborates are not counted.

``make coverage`` does not run any test. It takes the data files of the runs
in the list and hands them to the standard tools in the order below.

.. list-table::
   :header-rows: 1

   * - Step
     - Tool
     - Output
   * - Hierarchy key removed
     - ``scripts/coverage.py``
     - ``build/cov/flat/<run>.dat``
   * - Merge
     - ``verilator_coverage --write``
     - ``build/cov/merged.dat``
   * - Tracefile
     - ``verilator_coverage --write-info``
     - ``build/cov/merged.info``
   * - RTL files only
     - ``lcov --extract 'rtl/*'``
     - ``build/cov/rtl.info``
   * - Per-file table
     - ``lcov --list``
     - Terminal
   * - Annotated sources
     - ``genhtml``
     - ``build/cov/html/index.html``

Each run already sums a point over the instances of its own model, but the
instance path differs from one test top to another (``TOP.bat_top.u_regs``
against ``TOP.bat_regs_tb.u_regs``). The hierarchy key is therefore removed
from every data file before the merge, so that a point is summed over every
run that holds it and appears once in the tracefile. The per-unit figures
are the LH/LF and BRH/BRF counts of the tracefile written by lcov.
``scripts/coverage.py`` only compares them with the target and reads the user
points of the merged data file.

2. Counting Rules
=================

The two figures are defined by the lcov tracefile that
``verilator_coverage`` writes.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - Lines
     - Source lines that hold a Verilator line point, each statement block
       spreading its point over the lines it spans. A line is reached when
       one of its points was hit in any instance and any run.
   * - Branches
     - The two arms of every ``?:`` operator, and every point of a line that
       holds more than one, such as an ``if`` and its ``else`` on one line.
       The arms of an ``if`` whose blocks sit on lines of their own are
       counted as lines.

Code that no build elaborates carries no points and is absent from both
counts, as are generate branches for parameter values that no test uses.

``make coverage`` fails on any of the events below. It prints the table
first, so that every shortfall is seen in one run.

* A run of the list has no data file, or a data file older than its test
  binary.
* ``verilator_coverage``, ``lcov`` or ``genhtml`` returns an error, or a line
  of the tracefile or of the merged data file cannot be parsed.
* An RTL file that is not excluded carries no points.
* A unit is below 90% of its lines or of its branches and is not listed in
  ``dv/coverage_known.list``.
* A cover point was never hit and is not listed in
  ``dv/coverage_known.list``.

A file or cover point listed in ``dv/coverage_known.list`` is printed as
KNOWN with its figure and reason and does not fail the target, in the same
way as a run listed in ``dv/known_issues.list`` does for ``make test``.

3. Exclusions
=============

Every exclusion is a ``coverage_off`` line of ``dv/coverage_waivers.vlt``
with its reason written above it. They are listed below.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - ``dv/*``
     - Testbenches, checkers and cover modules. A line point inside a checker
       function gives the assertion a side effect. The cover properties are
       user points and are not affected.
   * - ``rtl/bat_pkg.sv``, ``rtl/bat_tag_pkg.sv``, ``rtl/bat_walk_pkg.sv``
     - Types, widths and constants only, with no statements to count
   * - ``rtl/bat_hom_seq_pkg.sv``, ``rtl/bat_recip_seed.sv``,
       ``rtl/bat_srgb_table.sv``
     - Generated constant tables, in which each entry is a case arm reached
       only by its own index, so a hit count measures the spread of the
       stimulus rather than hand-written logic
   * - ``rtl/bat_texstore.sv`` lines 33 to 38
     - Function ``channel_of``, called with a genvar channel only and folded
       to a constant at elaboration
   * - ``rtl/bat_rob.sv`` lines 88 to 93
     - Function ``region_bases``, which builds a constant table at
       elaboration

The two line ranges follow the sources. They must be moved whenever the
lines above them change.

Verilator 5.052 places the line counter of a block that ends in a
``return`` after the return, so such a block never counts although it runs.
The half-float conversion of ``rtl/bat_unpack.sv`` (lines 67 to 76) is made
of such blocks and is excluded, and its six input classes are counted by the
cover points of ``bat_unpack_cov`` instead. The saturation blocks of
``sat_rounded`` and ``sat_corner`` in ``rtl/bat_vxform.sv`` and of
``round_coord`` in ``rtl/bat_walk_interp.sv`` have the same form. They are
not excluded and are reported as missed, because no cover point yet shows
whether they run.

4. Measured Coverage
====================

The figures below were measured by ``.ci/run`` in a fresh clone at commit
932f596, over the 247 runs of the tests built with coverage (every line of
``dv/tests.list`` outside ``COVERAGE_LEFT_OUT``). Every run passed except
those of ``dv/known_issues.list``, and ``make coverage`` passed. File
``rtl/bat_top.sv`` carries no points (section 7) and is absent from the
table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines reached
     - Line %
     - Branches reached
     - Branch %
   * - ``bat_axi_rd.sv``
     - 105/105
     - 100.0
     - 408/408
     - 100.0
   * - ``bat_axi_tracker.sv``
     - 69/69
     - 100.0
     - 229/229
     - 100.0
   * - ``bat_counters.sv``
     - 140/146
     - 95.9
     - 25/27
     - 92.6
   * - ``bat_eye.sv``
     - 12/12
     - 100.0
     - 24/24
     - 100.0
   * - ``bat_fifo.sv``
     - 64/64
     - 100.0
     - 1,248/1,260
     - 99.0
   * - ``bat_fifo_banks.sv``
     - 15/15
     - 100.0
     - 210/210
     - 100.0
   * - ``bat_filter.sv``
     - 127/127
     - 100.0
     - 330/332
     - 99.4
   * - ``bat_homography.sv``
     - 139/139
     - 100.0
     - 54/54
     - 100.0
   * - ``bat_mesh.sv``
     - 170/170
     - 100.0
     - 73/73
     - 100.0
   * - ``bat_mul.sv``
     - 13/13
     - 100.0
     - 298/304
     - 98.0
   * - ``bat_pose_queue.sv``
     - 44/44
     - 100.0
     - 24/24
     - 100.0
   * - ``bat_ram_1r1w.sv``
     - 20/20
     - 100.0
     - 61/61
     - 100.0
   * - ``bat_ram_1rw.sv``
     - 14/14
     - 100.0
     - 144/144
     - 100.0
   * - ``bat_recip.sv``
     - 37/37
     - 100.0
     - 26/26
     - 100.0
   * - ``bat_regs.sv``
     - 69/69
     - 100.0
     - 19/19
     - 100.0
   * - ``bat_regs_apb.sv``
     - 131/132
     - 99.2
     - 35/35
     - 100.0
   * - ``bat_reset_sync.sv``
     - 7/7
     - 100.0
     - 2/2
     - 100.0
   * - ``bat_rob.sv``
     - 177/179
     - 98.9
     - 70/71
     - 98.6
   * - ``bat_seq.sv``
     - 159/159
     - 100.0
     - 62/66
     - 93.9
   * - ``bat_sub_queue.sv``
     - 59/59
     - 100.0
     - 30/30
     - 100.0
   * - ``bat_tag.sv``
     - 97/97
     - 100.0
     - 52/52
     - 100.0
   * - ``bat_tag_bank.sv``
     - 171/171
     - 100.0
     - 657/657
     - 100.0
   * - ``bat_tag_frontier.sv``
     - 47/47
     - 100.0
     - 120/120
     - 100.0
   * - ``bat_tag_map.sv``
     - 147/147
     - 100.0
     - 513/527
     - 97.3
   * - ``bat_tag_miss.sv``
     - 39/39
     - 100.0
     - 22/22
     - 100.0
   * - ``bat_tag_queue.sv``
     - 58/58
     - 100.0
     - 292/292
     - 100.0
   * - ``bat_tag_release.sv``
     - 45/45
     - 100.0
     - 189/189
     - 100.0
   * - ``bat_texstore.sv``
     - 74/74
     - 100.0
     - 358/362
     - 98.9
   * - ``bat_texstore_lane.sv``
     - 29/29
     - 100.0
     - 111/111
     - 100.0
   * - ``bat_unpack.sv``
     - 30/30
     - 100.0
     - 7/7
     - 100.0
   * - ``bat_vxform.sv``
     - 117/123
     - 95.1
     - 78/80
     - 97.5
   * - ``bat_walk.sv``
     - 224/224
     - 100.0
     - 1,100/1,108
     - 99.3
   * - ``bat_walk_column_queue.sv``
     - 45/45
     - 100.0
     - 122/122
     - 100.0
   * - ``bat_walk_corner.sv``
     - 69/69
     - 100.0
     - 30/30
     - 100.0
   * - ``bat_walk_fade.sv``
     - 40/43
     - 93.0
     - 40/41
     - 97.6
   * - ``bat_walk_interp.sv``
     - 226/226
     - 100.0
     - 829/848
     - 97.8
   * - ``bat_walk_pair_queue.sv``
     - 35/35
     - 100.0
     - 25/25
     - 100.0

Every unit meets 90% of its lines and of its branches. The points that no
run reached in the measurement before the memory and cache changes are listed
below, with their line numbers of that time. Several of those files changed
since, so the lines may have moved, and the list was not checked again. The
current list is in ``build/cov/html/index.html``.

.. list-table::
   :header-rows: 1

   * - Unit and line
     - Point not reached
   * - ``bat_counters.sv`` 83
     - Saturation of an event counter
   * - ``bat_fifo.sv`` 182 to 184
     - A push that bypasses the RAM while a RAM read is in flight
   * - ``bat_mul.sv`` 73, 90, 102
     - A multiplier stage with its enable low
   * - ``bat_regs_apb.sv`` 538
     - Default arm of the set-up read region decode
   * - ``bat_rob.sv`` 289
     - A line of zero beats
   * - ``bat_seq.sv`` 56, 134, 287, 388
     - Saturation of a cycle counter, of the display line count and of the
       latch offset, and the last value of the slice counter
   * - ``bat_vxform.sv`` 325 to 328, 421 to 424
     - Saturation blocks that end in a return (section 3)
   * - ``bat_walk.sv`` 335, 340
     - A flush that ends with no frame pending, and a skip that waits for
       the front band
   * - ``bat_walk_interp.sv`` 493 to 496
     - Saturation block that ends in a return (section 3)

5. Cover Points
===============

The cover points and the events they mark are listed in the Belfort-ATW
Top-Level Test Plan, section 7. Their hit counts in the run of section 4,
summed over instances and runs, are given below.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hits
   * - ``bat_pose_queue_cov.c_push_in_latch``
     - 191
   * - ``bat_pose_queue_cov.c_push_in_latch_drop``
     - 1
   * - ``bat_pose_queue_cov.c_push_in_latch_full``
     - 22
   * - ``bat_regs_cov.c_mesh_swap_at_frame_start``
     - 34
   * - ``bat_regs_cov.c_mesh_swap_mid_frame``
     - 1,179
   * - ``bat_rob_cov.c_early_vsync_line_pending``
     - 0
   * - ``bat_rob_cov.c_early_vsync_mid_band``
     - 43
   * - ``bat_rob_cov.c_early_vsync_mid_line``
     - 12
   * - ``bat_tag_bank_cov.c_error_fill_hit_one_line``
     - 14
   * - ``bat_tag_bank_cov.c_error_fill_refs_waiting``
     - 1,537
   * - ``bat_tag_bank_cov.c_fill_alloc_one_set``
     - 446
   * - ``bat_tag_bank_cov.c_fill_hit_one_line``
     - 850
   * - ``bat_tag_bank_cov.c_fill_lookup_one_set``
     - 12,896
   * - ``bat_tag_bank_cov.c_release_hit_one_line``
     - 26,590
   * - ``bat_tag_bank_cov.c_release_then_alloc_one_line``
     - 3,317
   * - ``bat_tag_map_cov.c_bottom_edge``
     - 16,076
   * - ``bat_tag_map_cov.c_left_edge``
     - 7,227
   * - ``bat_tag_map_cov.c_outside_buffer``
     - 425,171
   * - ``bat_tag_map_cov.c_pair_split``
     - 96,982
   * - ``bat_tag_map_cov.c_right_edge``
     - 13,865
   * - ``bat_tag_map_cov.c_step_over_two_texels``
     - 282,632
   * - ``bat_tag_map_cov.c_top_edge``
     - 15,122
   * - ``bat_tag_map_cov.c_u_across_tiles``
     - 1,822,936
   * - ``bat_tag_map_cov.c_u_on_tile_edge``
     - 165,553
   * - ``bat_tag_map_cov.c_v_across_tiles``
     - 1,306,545
   * - ``bat_tag_map_cov.c_v_on_tile_edge``
     - 176,841
   * - ``bat_unpack_cov.c_half_infinite``
     - 15,507
   * - ``bat_unpack_cov.c_half_negative``
     - 81,821
   * - ``bat_unpack_cov.c_half_not_a_number``
     - 47,870
   * - ``bat_unpack_cov.c_half_saturated``
     - 81,612
   * - ``bat_unpack_cov.c_half_scaled_up``
     - 80,719
   * - ``bat_unpack_cov.c_half_shifted_down``
     - 81,777
   * - ``bat_vxform_chk.c_take_hbuf_invalid``
     - 0
   * - ``bat_walk_cov.c_abandon_walking``
     - 109
   * - ``bat_walk_cov.c_early_vsync_walking``
     - 494

Two points were not hit in that run. The runs below hit them, and neither
point is listed in ``dv/coverage_known.list``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Run that hits it
   * - ``bat_rob_cov.c_early_vsync_line_pending``
     - ``top_early_vsync_pending`` (Belfort-ATW Top-Level Test Plan,
       section 7)
   * - ``bat_vxform_chk.c_take_hbuf_invalid``
     - ``vxform_s1``, ``vxform_s2`` and ``vxform_s3``, 41 hits each. The
       vertex transform bench clears the valid flag of every homography
       buffer while both eyes keep sending requests, as the walkers do with
       their queued requests after a frame start, and checks every result
       against the matrices held. The figure was reported by
       ``make coverage TESTS="vxform_s1 vxform_s2 vxform_s3"`` from the data
       of these three runs alone.

6. Cost
=======

The machine has eight cores and was shared with other work at a load
average of 15 to 36 while these figures were taken, so wall-clock times are
long and vary. CPU times (user) vary less and are given where they were
measured. Every figure below comes from ``make test``, from
``make build/top/Vtb``, from a Verilator call with the flags of
``make build/top/Vtb COVERAGE=0``, or from one run of a test binary under
``/usr/bin/time``, on this branch.

.. list-table::
   :header-rows: 1

   * - Item
     - Without coverage
     - With coverage
   * - Build of test ``top``, same compiler flags, overlapping in time
     - 375 s wall, 217 s CPU
     - 571 s wall, 357 s CPU
   * - Build of test ``axi_rd``, start-up code at -O2
     - 522 s wall
     - Stopped after 38 minutes, one file still compiling
   * - Build of test ``axi_rd``, start-up code at -O0
     - Not measured
     - 254 s and 272 s wall in ``make test``
   * - Run ``top_smoke``
     - 4.3 s CPU
     - 7.3 s CPU
   * - Run ``top_edges``
     - 5.0 s CPU
     - 6.9 s CPU
   * - Runs ``filter_s3``, ``regs_random_1``, ``seq_random_1``,
       ``texstore_s1``, ``rob_s1``
     - 5.1, 7.4, 5.1, 4.8 and 0.4 s CPU
     - 2.7, 7.8, 5.1, 2.4 and 0.4 s CPU

The builds without coverage in this table used the earlier flags, with the
start-up code also compiled at -O2, except the ``top`` pair, which used the
flags of the Makefile for both. At the top level a coverage build costs
about 65% more CPU time and a run about 40% to 70% more, which includes the
cover modules. The unit runs differ in both directions by up to a factor of
two, more than any cost of coverage, so no cost can be read from them.

The 93 runs with coverage took 1,240 s for the unit tests (15 builds one at
a time, then the runs two at a time), 373 s for 28 top-level runs two at a
time, and 852 s to rebuild tests ``top``, ``axi_rd``, ``tag`` and
``tag_small`` and run their 53 runs again, two builds and four runs at a
time. A run of the whole list with coverage against one without was
started, and both were stopped, after 42 and 34 minutes at a load average
near 30, before either had finished its builds. The whole-list comparison was
therefore not measured, and the cost of CI with coverage on its own machine
is not known yet.

7. Known Shortfalls
===================

The shortfalls below are reported by ``make coverage`` as KNOWN or are
limits of the method. They are also in the known issues of the README.

* ``rtl/bat_top.sv`` holds only instances and continuous assignments, which
  Verilator line coverage does not count, so it has no line or branch
  figure.
* Code that only the builds of ``COVERAGE_LEFT_OUT`` elaborate is not
  counted, in particular CACHE_LINES 1,024 and MAX_WIDTH 1,280 and 4,096.
* Blocks that end in a ``return`` are never counted (section 3). The
  saturation blocks of ``bat_vxform.sv`` and ``bat_walk_interp.sv`` show as
  missed whether or not they ran.
* The hit counts of section 5 come from a run in which two points were
  missed. The runs that hit them are named there, and no full coverage run
  has been made since the vertex transform bench gained its frame-start
  step.
