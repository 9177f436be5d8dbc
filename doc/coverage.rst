.. =============================================================================
.. coverage.rst: RTL line and branch coverage
.. =============================================================================

=========================
Belfort-ATW Code Coverage
=========================

1. Flow
=======

The command ``make coverage`` measures line and branch coverage of the RTL
over the runs of ``dv/tests.list``. It runs ``scripts/coverage.py``, which
builds each test named in the list again with Verilator coverage into
``build/cov/<test>/`` and leaves the normal ``build/<test>/`` folders alone.
The build uses the common Verilator flags of the Makefile and adds
``--coverage-line`` and ``--coverage-user``. Toggle coverage is off.

The benches do not write coverage data themselves, so the flow binds a small
writer module into the top module of each test. It writes the counters from
the ``final`` block and also every 4,096 cycles in a unit test and every
262,144 cycles in a top-level test, because the ``filter`` and ``rob`` benches
never call ``final()``. Cycles run after the last periodic write of those two
benches are not counted, which can only lower their figures. Benches and
checkers are built with coverage off, so only RTL files carry points.

Each run writes ``build/cov/data/<run>.dat``. The flow merges the files with
``verilator_coverage -write build/cov/merged.dat``, writes annotated sources to
``build/cov/annotated/`` and prints the table to the terminal and to
``build/cov/report.txt``. The lines and branches not reached are listed per
file in ``build/cov/missed.txt``.

2. Counting Rules
=================

A point is counted once per source position. Hits are summed over every
instance and every run, so a line reached by one eye in one test counts as
reached. The two figures are defined below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - Lines
     - Source lines inside the statement blocks of Verilator line points. A
       line counts as reached only when every block that holds it was
       entered at least once.
   * - Branches
     - Both arms of every ``if`` statement and every ``?:`` operator, each
       arm counted on its own. A missing ``else`` still counts as an arm.

Code that no build elaborates carries no points and is absent from both
counts. This applies to generate branches for parameter values that no
measured build uses.

The flow fails when a unit or the total is below 90% in either figure, when a
build or a run outside ``dv/known_issues.list`` fails, when a run writes no
coverage file, or when an RTL file carries no points at all.

3. Exclusions
=============

Every exclusion sits in ``dv/coverage_waivers`` with its reason. The files
left out of the table are given below.

.. list-table::
   :header-rows: 1

   * - File
     - Reason
   * - ``rtl/bat_pkg.sv``, ``rtl/bat_tag_pkg.sv``, ``rtl/bat_walk_pkg.sv``
     - Types, widths and constants only, with no statements to count
   * - ``rtl/bat_hom_seq_pkg.sv``, ``rtl/bat_recip_seed.sv``,
       ``rtl/bat_srgb_table.sv``
     - Generated constant tables, in which each entry is a case arm reached
       only by its own index, so a hit count measures the spread of the
       stimulus rather than hand-written logic

Compile time under coverage is several minutes per top-level build on a
loaded machine, so only test ``top`` at the default parameters is measured at
the top level. Test ``perf``, test ``perf4096`` and the eight parameter
variants ``top_c256``, ``top_c1024``, ``top_os64``, ``top_os256``,
``top_p1``, ``top_p4``, ``top_w1280`` and ``top_w4096`` are left out. Generate
branches that only those variants elaborate are therefore not counted.

Two line ranges are waived because Verilator folds the functions that hold
them at elaboration, so their bodies never run in the model. They are the
body of ``channel_of`` in ``rtl/bat_texstore.sv``, which is only called with
a genvar, and the body of ``region_bases`` in ``rtl/bat_rob.sv``, which
builds a constant table.

4. Measured Coverage
====================

The table below comes from the unit-test runs of one ``make coverage`` run.
The builds of test ``axi_rd`` and test ``top`` had not finished compiling
when the table was taken, so the files reached only through them
(``bat_axi_rd.sv``, ``bat_axi_tracker.sv``, ``bat_eye.sv``, ``bat_top.sv`` and
``bat_unpack.sv``) are shown as not measured, and the top-level runs add no
hits to the other files yet. The thirteen failing ``tag`` and ``tag_small``
runs of Section 6 are included up to the cycle at which they stopped.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines reached
     - Line %
     - Branches reached
     - Branch %
   * - ``bat_axi_rd.sv``
     - not measured
     - 
     - not measured
     - 
   * - ``bat_axi_tracker.sv``
     - not measured
     - 
     - not measured
     - 
   * - ``bat_counters.sv``
     - 132/132
     - 100.0
     - 9/10
     - 90.0
   * - ``bat_eye.sv``
     - not measured
     - 
     - not measured
     - 
   * - ``bat_fifo.sv``
     - 29/29
     - 100.0
     - 38/38
     - 100.0
   * - ``bat_filter.sv``
     - 36/36
     - 100.0
     - 42/42
     - 100.0
   * - ``bat_homography.sv``
     - 105/105
     - 100.0
     - 20/20
     - 100.0
   * - ``bat_mesh.sv``
     - 100/100
     - 100.0
     - 48/48
     - 100.0
   * - ``bat_mul.sv``
     - 3/3
     - 100.0
     - 6/6
     - 100.0
   * - ``bat_pose_queue.sv``
     - 21/21
     - 100.0
     - 18/18
     - 100.0
   * - ``bat_ram_1r1w.sv``
     - 3/3
     - 100.0
     - 4/4
     - 100.0
   * - ``bat_ram_1rw.sv``
     - 1/1
     - 100.0
     - 4/4
     - 100.0
   * - ``bat_recip.sv``
     - 10/10
     - 100.0
     - 20/20
     - 100.0
   * - ``bat_regs.sv``
     - 139/140
     - 99.3
     - 34/34
     - 100.0
   * - ``bat_reset_sync.sv``
     - 1/1
     - 100.0
     - 2/2
     - 100.0
   * - ``bat_rob.sv``
     - 67/67
     - 100.0
     - 39/40
     - 97.5
   * - ``bat_seq.sv``
     - 81/81
     - 100.0
     - 50/54
     - 92.6
   * - ``bat_sub_queue.sv``
     - 27/27
     - 100.0
     - 26/26
     - 100.0
   * - ``bat_tag.sv``
     - 72/72
     - 100.0
     - 18/18
     - 100.0
   * - ``bat_tag_bank.sv``
     - 80/80
     - 100.0
     - 56/56
     - 100.0
   * - ``bat_tag_frontier.sv``
     - 13/13
     - 100.0
     - 12/12
     - 100.0
   * - ``bat_tag_map.sv``
     - 107/107
     - 100.0
     - 26/26
     - 100.0
   * - ``bat_tag_miss.sv``
     - 17/17
     - 100.0
     - 16/16
     - 100.0
   * - ``bat_tag_queue.sv``
     - 12/12
     - 100.0
     - 4/4
     - 100.0
   * - ``bat_texstore.sv``
     - 1/1
     - 100.0
     - 0/0
     - 100.0
   * - ``bat_top.sv``
     - not measured
     - 
     - not measured
     - 
   * - ``bat_unpack.sv``
     - not measured
     - 
     - not measured
     - 
   * - ``bat_vxform.sv``
     - 57/61
     - 93.4
     - 46/48
     - 95.8
   * - ``bat_walk.sv``
     - 119/119
     - 100.0
     - 74/76
     - 97.4
   * - ``bat_walk_corner.sv``
     - 27/27
     - 100.0
     - 14/14
     - 100.0
   * - ``bat_walk_interp.sv``
     - 198/200
     - 99.0
     - 77/78
     - 98.7
   * - Total
     - 1458/1465
     - 99.5
     - 703/714
     - 98.5

5. Units Below Target
=====================

No measured unit is below 90% in either figure. The unit ``bat_counters.sv``
sits exactly at 90.0% of its branches. The points not reached are listed
below with the stimulus that would reach them.

.. list-table::
   :header-rows: 1

   * - Unit and line
     - Point not reached
     - Stimulus that reaches it
   * - ``bat_counters.sv`` 83
     - Saturation of a counter at all ones
     - A run of test ``regs`` long enough to fill a counter, or a counter
       preset near its top
   * - ``bat_regs.sv`` 750
     - Default arm of the setup read region decode
     - None. The arm sits under the mapped test, and the decode marks an
       address as mapped only in the four named regions.
   * - ``bat_rob.sv`` 289
     - Zero-beat line in the last-beat count
     - A run of test ``rob`` with a line width of zero beats
   * - ``bat_seq.sv`` 56, 134, 287, 388
     - Saturation of a counter, display line count and offset, and the
       wrap of the slice counter
     - A run of test ``seq`` that holds the display line count at all ones
       or runs the slice counter to its last value
   * - ``bat_vxform.sv`` 325 to 327, 421 to 423
     - Positive saturation of the rounded matrix entry and of the corner
       coordinate
     - A run of test ``vxform`` with poses large enough to overflow on the
       positive side
   * - ``bat_walk.sv`` 179, 335
     - A frame with no blocks to start, and one arm of the next-state
       selection at the end of a frame
     - A run of test ``walk`` with a zero-block frame, or with a frame or a
       skip pending when a frame ends
   * - ``bat_walk_interp.sv`` 493 to 495
     - Positive clamp of an interpolated coordinate
     - A run of test ``walk`` with a mesh that maps past the top limit

The cover point at line 57 of the vector transform checker is not hit by
any run.

6. Known Issues
===============

The table of Section 4 was taken before the full run finished, so the files
reached only through the ``axi_rd`` and ``top`` builds are not measured, and
``make coverage`` has not yet completed a run over every test. The target is
therefore not part of CI.

While the table was taken, thirteen ``tag`` and ``tag_small`` runs stopped on
assertion ``a_release_update`` in the coverage build only. The tag bank's
count update read the released slot of a channel that its combinational
loop had not yet assigned in that evaluation. The update now takes the slot
from the release input directly, and ``tag_error`` and ``tag_walk_s1`` pass
under coverage (``make coverage TESTS="tag_error tag_walk_s1"``).
