.. =============================================================================
.. timing.rst: synthesis timing at the ASAP7 slow corner
.. =============================================================================

====================================
Belfort-ATW Synthesis Timing
====================================

1. Method
=========

Each unit is synthesized on its own by ``make synth-unit UNIT=<unit>``, and
``bat_top`` by ``make synth``. Both run the synthesis step of the OpenROAD
flow for ASAP7 with the settings in ``syn/config.mk`` up to the netlist, and
then time the netlist with OpenSTA through ``syn/sta_unit.tcl``. The report is
written to ``sta_setup.log`` in the unit's work folder. The work folder is
``$(PNR_WORK)/<unit>``, and the flow uses at most ``NUM_CORES`` cores (4 by
default). The figures below were measured with
``PNR_WORK=/tmp/bat_pnr_synth``.

The script loads the slow-corner (SS) RVT cell libraries and the Liberty file
of every RAM macro listed in ``syn/config.mk``, links the netlist and applies
``syn/constraint.sdc``. That constraint sets a 2,222 ps clock (450 MHz) with
50 ps of uncertainty, and an input and an output delay of 30 percent of the
period on every data port. The reset port is a false path. The script also
runs ``check_setup`` for unconstrained endpoints, missing clocks and
combinational loops.

The figures come before placement. Clocks are ideal, nets carry no wire load
and no timing repair has been done. Slack is expected to shrink once wires
and the clock tree are in. The macros have a single Liberty file each, which
is read with the SS cells.

The requirement is no negative setup slack at 2,222 ps in any unit or in
``bat_top`` at the default size (PIX_PER_CLK 2, MAX_WIDTH 2,880,
OUTSTANDING 512, CACHE_LINES 8,192).

2. Memories
===========

The flow stops synthesis when an inferred memory holds more than 4,096 bits.
The RAM wrappers place such arrays on the fakeram7 and fakeregfile macros
listed in ``syn/config.mk``, so the units were run at the default size with
the default memory limit, except as noted in section 3. Arrays that are meant
to be flops (FIFO entries and pipeline delay lines) are written as packed
arrays so that synthesis does not infer a memory from them.

3. Unit Results
===============

The table below gives the worst setup path of each unit at the slow corner,
over all path groups. Cells are the instance count of the synthesis
statistics report, macros included, and area is that report's chip area in
square micrometres. Levels count the cells on the worst path, the start flop
included. Every figure was measured by ``make synth-unit UNIT=<unit>`` with
no other setting, unless noted below the table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Macros
     - Worst slack (ps)
     - Worst path start
     - Worst path end
     - Levels
   * - ``bat_regs``
     - 66,484
     - 9,211
     - None
     - 627.6
     - Input ``eye_regs_events[0]``
     - ``u_counters.counter_eye_words[241]``
     - 13
   * - ``bat_seq``
     - 8,906
     - 1,207
     - None
     - 254.4
     - Input ``regs_frame_cfg[167]``
     - ``u_step_mul.pp_low_high_s1[21]``
     - 28
   * - ``bat_homography``
     - 58,242
     - 7,590
     - None
     - 708.5
     - ``operand_b_s2[66]``
     - ``g_lane[2].u_mul.pp_high_low_s1[29]``
     - 31
   * - ``bat_recip``
     - 15,806
     - 2,014
     - None
     - 737.2
     - ``y1_delay_q[1][99]``
     - ``u_mul_y1_e2.pp_low_low_s1[33]``
     - 31
   * - ``bat_vxform``
     - 67,769
     - 8,844
     - None
     - 664.0
     - ``dir_y_s2[7]``
     - ``g_row_mul[1].u_mul_col1.pp_low_low_s1[32]``
     - 32
   * - ``bat_axi_rd``
     - 107,267
     - 17,457
     - 12 fakeram7_256x32
     - 544.4
     - Input ``mesh_axi_req_valid[0]``
     - Output ``mesh_axi_req_ready[0]``
     - 5
   * - ``bat_walk``
     - 126,642
     - 17,916
     - None
     - 97.2
     - Input ``rob_walk_abandon_band[0]``
     - Output ``walk_mesh_rd_en``
     - 19
   * - ``bat_mesh``
     - 10,365
     - 5,354
     - 56 fakeram7_64x28
     - 271.8
     - Input ``axi_mesh_beat_valid``
     - ``g_ring[1].u_bank_even.g_macros.g_row[0].g_column[0].u_tile.g_64x28.u_macro``
     - 5
   * - ``bat_rob``
     - 3,452
     - 40,707
     - 12 fakeram7_2048x39
     - 1,005.4
     - Input ``filter_rob_write[66]``
     - ``g_buffer[1].g_column[0].u_band_store.g_macros.g_row[0].g_column[0].u_tile.g_2048x39.u_macro``
     - 7
   * - ``bat_filter``
     - 65,237
     - 7,732
     - None
     - 280.7
     - Input ``tag_filter_req[214]``
     - Output ``filter_texstore_rd_slot[473]``
     - 14
   * - ``bat_filter``, PIX_PER_CLK 1
     - 32,841
     - 3,899
     - None
     - 367.3
     - Input ``tag_filter_req[26]``
     - Output ``filter_texstore_rd_slot[106]``
     - 11
   * - ``bat_filter``, PIX_PER_CLK 4
     - 127,899
     - 15,215
     - None
     - 280.4
     - Input ``tag_filter_req[64]``
     - Output ``filter_texstore_rd_slot[211]``
     - 13
   * - ``bat_texstore``
     - 78,106
     - 654,811
     - 192 fakeram7_2048x39
     - 792.5
     - ``queue_head_q[0]``
     - Output ``texstore_tag_fill_done_valid``
     - 17
   * - ``bat_texstore``, PIX_PER_CLK 1
     - 65,924
     - 331,377
     - 96 fakeram7_2048x39
     - 775.0
     - ``queue_head_q[1]``
     - Output ``texstore_tag_fill_done_valid``
     - 15
   * - ``bat_texstore``, PIX_PER_CLK 4
     - 134,253
     - 1,305,887
     - 384 fakeram7_2048x39
     - 798.4
     - ``queue_head_q[0]``
     - Output ``texstore_tag_fill_done_valid``
     - 14

``bat_regs``, ``bat_homography``, ``bat_recip`` and ``bat_vxform`` were
synthesized before the RAM wrapper, texel store and tag bank changes were
merged, and none of their sources changed in those merges. The other units
were synthesized on the final RTL. ``bat_texstore`` was run with
``BAT_PARAMS="CACHE_LINES 8192"``, the value ``bat_eye`` gives it, since the
unit's own default is 4,096. Its rows at one and four pixels per clock add
``PIX_PER_CLK 1`` or ``PIX_PER_CLK 4`` to the same setting, and those of
``bat_filter`` were run with ``BAT_PARAMS="PIX_PER_CLK 1"`` or
``BAT_PARAMS="PIX_PER_CLK 4"``.

The flow does not rebuild a netlist when only ``BAT_PARAMS`` changes, so the
unit's work folder must be removed before a run with other parameters.

The next table splits the worst slack by path group, in picoseconds. The
worst path of most units starts or ends at a port, where the 30 percent port
budgets leave 839 ps for a path from an input to an output.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register to register
     - Input to register
     - Register to output
     - Input to output
   * - ``bat_regs``
     - 1,146.3
     - 627.6
     - 1,238.7
     - 665.7
   * - ``bat_seq``
     - 803.0
     - 254.4
     - 1,209.6
     - No path
   * - ``bat_homography``
     - 708.5
     - 1,074.9
     - 1,366.7
     - No path
   * - ``bat_recip``
     - 737.2
     - 1,008.2
     - 1,406.2
     - No path
   * - ``bat_vxform``
     - 664.0
     - 1,274.7
     - 1,280.5
     - 697.9
   * - ``bat_axi_rd``
     - 900.4
     - 713.7
     - 1,112.1
     - 544.4
   * - ``bat_walk``
     - 580.9
     - 205.4
     - 657.5
     - 97.2
   * - ``bat_mesh``
     - 1,303.8
     - 271.8
     - 1,023.6
     - No path
   * - ``bat_rob``
     - 1,510.5
     - 1,005.4
     - 1,149.4
     - No path
   * - ``bat_filter``
     - 659.9
     - 1,191.5
     - 1,259.0
     - 280.7
   * - ``bat_filter``, PIX_PER_CLK 1
     - 650.6
     - 1,191.7
     - 1,210.1
     - 367.3
   * - ``bat_filter``, PIX_PER_CLK 4
     - 584.0
     - 1,149.6
     - 1,238.2
     - 280.4
   * - ``bat_texstore``
     - 1,316.2
     - 966.7
     - 792.5
     - No path
   * - ``bat_texstore``, PIX_PER_CLK 1
     - 1,325.0
     - 998.8
     - 775.0
     - No path
   * - ``bat_texstore``, PIX_PER_CLK 4
     - 1,297.4
     - 958.7
     - 798.4
     - No path

4. Timing Fixes
===============

The fixes below were made in the RTL. Each keeps the results bit-exact. After
them the runs ``walk_abandon``, ``walk_random_mixed``, ``walk_early_vsync``,
``walk_reset``, ``walk_random_c16``, ``walk_throughput_c16``,
``axi_rd_os512_s1``, ``axi_rd_os64_s4``, ``top_first_proof``,
``top_mem_random`` and ``top_reset`` pass. The other runs of those units were
not repeated.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Change
     - Slack before (ps)
     - Slack after (ps)
   * - ``bat_walk``
     - Input ``rob_walk_abandon_band`` through the abandon test to the
       outputs ``walk_rob_band_start`` and ``walk_mesh_rd_en``
     - The test of the front band against the abandoned band plus two is made
       as the front band less two against the abandoned band, so the adder
       works on a register and leaves the input path
     - -52.9
     - 97.2
   * - ``bat_walk``
     - The interpolator's coordinate delay line, inferred as a 4,608-bit
       memory, which stopped the run at the default memory limit
     - The delay line is a packed array, so it stays in flops
     - Run stopped
     - Runs at the default limit
   * - ``bat_axi_rd``
     - Output ``axi_rready``, driven from the reset and not timed
     - ``axi_rready`` is a register that is set in the first cycle after
       reset release
     - Unconstrained
     - 1,242.1

The ``bat_walk`` figure before the fix was measured with
``SYNTH_MEMORY_MAX_BITS=8192`` on the command line, because the coordinate
delay line was still inferred as a memory at that point.

5. Top Level
============

``bat_top`` at the default size has no netlist and no slack figure. The run
below was started on the final RTL.

.. code-block:: sh

   make synth PNR_WORK=/tmp/bat_pnr_synth/top SYNTH_HIERARCHICAL=1 \
     SYNTH_MOCK_LARGE_MEMORIES=1

The frontend elaborated the whole design at the default size in about three
minutes, and the run was then stopped after 18 minutes, still in the design
check that follows process conversion, before any optimization. The units it contains add up to more than 870,000
cells before the two tag units are counted, about seven times ``bat_walk``,
whose synthesis alone took 41 minutes on the same loaded machine, so the full
run could not finish in the time available. ``bat_eye`` was not run for the
same reason. The requirement of no negative setup slack at the top level is
therefore not measured.

The unit figures give every port a budget of 30 percent of the period. A path
between units with logic on both sides of the boundary meets timing at the
top level only if each side fits its budget, and no such path has been timed
as a whole.

6. Misses and Runs Not Made
===========================

No unit that was timed misses 450 MHz before placement. The list below gives
what was not measured.

.. list-table::
   :header-rows: 1

   * - Design
     - Status
   * - ``bat_top``
     - Not synthesized at the default size (section 5). The top-level
       requirement is not measured
   * - ``bat_eye``
     - Not run, for the same reason as ``bat_top``
   * - ``bat_tag_bank``
     - Not finished. ``make synth-unit UNIT=bat_tag_bank`` at 2,048 slots was
       still in technology mapping when it was stopped after 155 minutes, on
       a machine at a load average of about 22 on 8 cores. A version of the
       bank that decides from a registered copy of its set and updates every
       line's count with its own adder took about 100 minutes with
       ``BAT_PARAMS="PAIR_LANES 2"`` and gave 265,950 cells, 37,674 square
       micrometres and 508.0 ps of slack. It is not part of the design,
       because it slowed every simulation with tag banks five to ten times
   * - ``bat_tag``
     - Not finished. The synthesis at CACHE_LINES 8,192 was still in
       technology mapping after 60 minutes and was stopped. It was not run
       again after the tag bank change, for lack of time
   * - Every unit
     - Not placed or routed, so no figure includes wires, the clock tree or
       hold timing
