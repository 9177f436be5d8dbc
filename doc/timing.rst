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
period on every data port. The port delays are taken from the clock at one
flop of the unit (section 6.1), which is the clock edge itself while the clock
is ideal, so the figures of this section do not depend on that reference. The
reset port is a false path. The script also runs ``check_setup`` for
unconstrained endpoints, missing clocks and combinational loops.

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
     - 46,086
     - 6,568
     - None
     - 672.8
     - Input ``apb_penable``
     - Output ``apb_prdata[10]``
     - 5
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
     - 74,476
     - 12,972
     - 12 fakeram7_256x32
     - 372.1
     - Input ``mesh_axi_req_valid[1]``
     - Output ``tag_axi_miss_ready[0]``
     - 12
   * - ``bat_walk``
     - 123,943
     - 17,523
     - None
     - 499.4
     - Input ``mesh_walk_ready_rows[0]``
     - Output ``walk_rob_band_start``
     - 8
   * - ``bat_mesh``
     - 10,365
     - 5,354
     - 56 fakeram7_64x28
     - 271.8
     - Input ``axi_mesh_beat_valid``
     - ``g_ring[1].u_bank_even.g_macros.g_row[0].g_column[0].u_tile.g_64x28.u_macro``
     - 5
   * - ``bat_rob``
     - 4,174
     - 40,815
     - 12 fakeram7_2048x39
     - 962.6
     - Input ``seq_rob_line[6]``
     - ``rob_walk_abandon_band[3]``
     - 12
   * - ``bat_rob``, PIX_PER_CLK 4
     - 15,852
     - 51,255
     - 144 fakeram7_256x32
     - 267.5
     - ``g_buffer[2].buffer_read``
     - ``g_buffer[2].g_column[0].u_band_store.g_macros.g_row[0].g_column[0].u_tile.g_256x32.u_macro``
     - 6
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
   * - ``bat_tag_bank``
     - 44,558
     - 10,240
     - 6 fakeram7_128x64, 8 fakeregfile_128x64
     - 499.6
     - ``u_use_ram`` macro output ``rdata_out[51]``
     - ``u_use_ram`` macro input ``wdata_in[10]``
     - 29
   * - ``bat_tag_bank``, PAIR_LANES 2
     - 49,904
     - 10,986
     - 6 fakeram7_128x64, 8 fakeregfile_128x64
     - 524.5
     - ``u_release.u_view_ram`` macro output ``rdata_out[29]``
     - ``u_use_ram`` macro input ``wdata_in[19]``
     - 28
   * - ``bat_tag``
     - 219,082
     - 69,690
     - 24 fakeram7_128x64, 8 fakeram7_256x256, 32 fakeregfile_128x64
     - 331.0
     - ``g_bank[2].u_bank.set_s1[1]``
     - ``g_bank[2].u_bank.u_tag_ram`` row select register
     - 33

``bat_homography``, ``bat_recip`` and ``bat_vxform`` were synthesized
before the RAM wrapper, texel store and tag bank changes were merged, and
none of their sources changed in those merges. The ``bat_tag`` and
``bat_tag_bank`` rows are from before the tag bank lost its stage-1 copies
and its bank number, and section 6.8 gives their figures after that change.
The ``bat_texstore`` rows are from before the lane copy of the queue head
(section 5.6). The other units were synthesized on the final RTL. The
``bat_regs`` row is of the register bank
with one flop per writable register bit and a submission queue that keeps
only its newest entry whole (section 6.8), measured at commit 0539af1 with
``NUM_CORES=2`` and ``PNR_WORK=/tmp/regscells_flat_after``.
``bat_texstore`` was run with ``BAT_PARAMS="CACHE_LINES 8192"``, the value
``bat_eye`` gives it, since the unit's own default is 4,096. Its rows at one
and four pixels per clock add
``PIX_PER_CLK 1`` or ``PIX_PER_CLK 4`` to the same setting, and those of
``bat_filter`` were run with ``BAT_PARAMS="PIX_PER_CLK 1"`` or
``BAT_PARAMS="PIX_PER_CLK 4"``.

The ``bat_walk`` rows are of the walker that tests an abandonment from
registers one clock after its pulse (Belfort-ATW Microarchitecture, section
3), so no band compare lies between the reorder buffer's ports and the
walker's outputs. The table below gives it at each pixel rate, each run in a
work folder of its own. The earlier figures are of the walker that made the
test in the pulse cycle, whose worst path at every rate ran from the input
``rob_walk_abandon_band`` through the test of the front band to an output.

.. list-table::
   :header-rows: 1

   * - Setting
     - Slack (ps)
     - Earlier (ps)
     - Cells
     - Levels
     - Worst path
   * - ``BAT_PARAMS="PIX_PER_CLK 1"``
     - 427.8
     - 170.4
     - 81,791
     - 10
     - Input ``mesh_walk_ready_rows[1]`` to output ``walk_rob_band_start``
   * - Default (PIX_PER_CLK 2)
     - 499.4
     - 89.0
     - 123,943
     - 8
     - Input ``mesh_walk_ready_rows[0]`` to output ``walk_rob_band_start``
   * - ``BAT_PARAMS="PIX_PER_CLK 4"``
     - 380.2
     - 14.1
     - 216,875
     - 38
     - ``u_column_fifo`` read pointer to ``u_interp.top_diff_s1[132]``

The runs used ``make synth-unit UNIT=bat_walk`` with ``NUM_CORES=2``. At one
and two pixels per clock the worst path is the test of the ready mesh rows
in front of the band start. At four pixels per clock it runs from the column
FIFO's read pointer through 30 buffers of its fan-out to the interpolator's
setup registers, and the worst paths from an input to an output and from a
register to an output have 384.4 ps and 435.9 ps. The same netlists, timed
with the settings of ``syn/sta_unit.tcl`` and a report of the paths that
start at the abandon inputs only, gave 590.9 ps, 596.6 ps and 587.3 ps at
one, two and four pixels per clock, each from ``rob_walk_abandon`` to
``walk_mesh_rd_en``.

The ``bat_rob`` rows were run on the unit that claims the lowest free band
buffer, frees the buffer of an ended band and tests an ignored start of a
band's last line, by ``make synth-unit UNIT=bat_rob`` and with
``BAT_PARAMS="PIX_PER_CLK 4"``. At two pixels per clock the worst path is now
that ignored-start test, from the input ``seq_rob_line`` through the band
compare to the abandon band register, and the register-to-register slack is
1,514.1 ps. The row at four pixels per clock is on the unit with three band
buffers, a write register in front of each buffer's RAMs, and the read of a
buffer's RAMs in every cycle of a line from a register of its own
(Belfort-ATW Microarchitecture, section 8.3). Before the write register the
run gave -379.1 ps, from the input ``filter_rob_write`` through the band
match to the address pins of every band-store macro. With the write register
and the read gated by the output credit it gave 72.5 ps (15,732 cells, 51,243
square micrometres), from the output queue count through the credit check
and the read select of the address multiplexer to the same pins, through 11
cells. That run was repeated at commit 8d17a99 with
``PNR_WORK=/tmp/axirob_rob4_base`` and gave the same figures. In that path
and in the one of the table, about 1,555 ps sit in the last gate, which
drives the address pins of a buffer's 48 macros and which synthesis leaves
unbuffered. The read register leaves only the fan-out buffers of the read
select in front of that gate. At one and two pixels per clock the read stays
gated by the credit. The default netlist, run with
``PNR_WORK=/tmp/axirob_rob2``, differs from the one before the change only
in its source-line attributes, and the row at four pixels per clock was run
with ``PNR_WORK=/tmp/axirob_rob4``, both with NUM_CORES 2.

The ``bat_axi_rd`` row is of the read tracker with one free flag per entry and
one beat record per ID (Belfort-ATW Microarchitecture, section 8.5), measured
by ``make synth-unit UNIT=bat_axi_rd`` at commit 8f2e048 with
``PNR_WORK=/tmp/axirob_a512_flat`` and NUM_CORES 2. The tracker with a free
list and a beat count per entry gave 107,267 cells, 17,457 square micrometres
and 544.4 ps, on the same kind of path from an input request valid to an
output ready through 5 cells. The path of the row passes a chain of 8 buffers
that synthesis built to carry one arbitration signal to 605 gates. Section 6.8
gives the cells by part.

The ``bat_tag_bank`` rows are of the bank at its default 2,048 slots with
the allocation registered ahead of the miss queue, the window test made one
cycle ahead and the tag RAM port chosen from registers (Microarchitecture,
sections 4 and 4.2), on the RTL of commit 5fa76d7. They were measured with
``make synth-unit UNIT=bat_tag_bank NUM_CORES=2`` and with
``BAT_PARAMS="PAIR_LANES 2"`` added, each in its own work folder, and
synthesis took about 6 and 10 minutes. Both worst paths run from a RAM word
of the set through the victim choice and the stage 1 decision to the use
word written back. No path of the decision reaches a port or a tag RAM pin
any more. Before that change the same runs on commit 8d17a99 gave 112.6 ps
and 105.9 ps, from the use RAM through the decision to the ``alloc``
output. ``bat_tag`` was
run with ``make synth-unit UNIT=bat_tag`` at its default CACHE_LINES 8,192
before that change and took 109 minutes. Its worst path ends where the
stage 1 decision selected the tag RAM's row, which the port choice from
registers removes, and it was not run again at that size.

``make synth-unit UNIT=bat_tag BAT_PARAMS="PIX_PER_CLK 1 CACHE_LINES 1024"
NUM_CORES=2`` on the RTL of commit 5fa76d7 gave 223,033 cells, 47,022 square
micrometres and a worst slack of 202.6 ps, which misses the 250 ps margin.
That path starts at the frontier register and runs through the request
queue's 16-bit frontier compare to the write enable of the queue's RAM
macros, and 646.3 ps of it sit in the last gate, which drives the macro pins
unbuffered. No path of the tag banks, the frontier's numbering or the miss
unit is on it. OpenSTA on the same netlist gives 445.9 ps for the worst
endpoint outside the request queue (``u_use_ram`` of bank 3) and 991.8 ps for
the worst tag RAM pin of the banks, where the same size gave 67.5 ps before
the port choice from registers.

The same command on the merged RTL, which also keeps the waiting samples in
the request queue's RAM (Microarchitecture, section 9.3), gave 208,566
cells, 43,264 square micrometres and a worst slack of 392.8 ps, which meets
the margin. Its worst path runs from the frontier register to the output
``tag_filter_req_valid``, and the worst path between registers, from the
registered set of stage 1 in bank 0 to the count of its job queue, has
465.5 ps.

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
     - 1,117.5
     - 689.5
     - 1,248.3
     - 672.8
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
     - 1,161.9
     - 717.8
     - 925.5
     - 372.1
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
     - 1,514.1
     - 962.6
     - 1,125.5
     - No path
   * - ``bat_rob``, PIX_PER_CLK 4
     - 267.5
     - 889.4
     - 1,097.7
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
   * - ``bat_tag_bank``
     - 499.6
     - 993.8
     - 1,139.4
     - 702.5
   * - ``bat_tag_bank``, PAIR_LANES 2
     - 524.5
     - 977.6
     - 1,120.9
     - 664.6
   * - ``bat_tag``
     - 331.0
     - 920.1
     - 566.7
     - 634.1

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
   * - ``bat_rob``, PIX_PER_CLK 4
     - Output queue count through the credit check and the read select to
       the address pins of a buffer's 48 band-store macros
     - A buffer's RAMs are read in every cycle of a line that reads it, from
       a register set with the line, so the read no longer waits for the
       credit
     - 72.5
     - 267.5

The ``bat_walk`` figure before the fix was measured with
``SYNTH_MEMORY_MAX_BITS=8192`` on the command line, because the coordinate
delay line was still inferred as a memory at that point.

After the ``bat_rob`` fix every ``rob`` run of ``dv/tests.list`` (five at each
pixel rate), ``top_smoke``, ``top_first_proof`` and every ``top_p4`` run (34)
pass. The fix and the tracker change of section 6.8 were run together, with
``COVERAGE=0``.

5. Top Level and Eye
====================

5.1 Runs
--------

The requirement is judged on ``bat_top``, which holds two ``bat_eye``
instances and the shared units, so ``bat_eye`` is run first. Runs 1 and 2
used ``PNR_WORK=/tmp/pnr_synth`` and ``NUM_CORES=3``, and runs 3 and 4 used
``PNR_WORK=/tmp/synth_eye`` or ``PNR_WORK=/tmp/synth_top`` and
``NUM_CORES=4`` on commit 326d8e9. Run 5 used ``PNR_WORK=/tmp/synth_eye2``
and ``NUM_CORES=2`` on commit 07cf7d8, beside other jobs. Run 6 used
``PNR_WORK=/tmp/pnr_alloc`` and ``NUM_CORES=2`` on commit b55fdd8, on a
machine loaded to a load average of about 30 on 8 cores for most of its
time. Run 7 used ``PNR_WORK=/tmp/bat_pnr_top`` and ``NUM_CORES=4`` on
commit 974e159, which has the frontier of runs 3 and 4, at the same load.
Every run was started under ``ulimit -v 14000000`` (run 5 under 10000000,
run 6 under 6000000, run 7 under 16000000) and measured with
``/usr/bin/time -v``.

.. list-table::
   :header-rows: 1

   * - Run
     - Design
     - Command
     - Tag bank
     - Outcome
     - Wall time
     - Peak memory
   * - 1
     - ``bat_eye``
     - ``make synth-unit UNIT=bat_eye``
     - Line state read straight from the line flops
     - Stopped in ABC mapping
     - 36 min 56 s
     - 5.4 GB
   * - 2
     - ``bat_eye``
     - ``make synth-unit UNIT=bat_eye ABC_AREA=1``
     - Line state decided from a registered copy of the set, a version not
       kept in the design (section 8)
     - ABC killed by the kernel when the machine ran out of memory
     - 69 min 49 s
     - 11.3 GB (ABC)
   * - 3
     - ``bat_eye``
     - ``make synth-unit UNIT=bat_eye SYNTH_KEEP=1000``
     - Counts, stamps and line state in RAM
     - Netlist and timing report, -62.4 ps of setup slack (section 5.3)
     - 51 min 50 s
     - 2.3 GB (largest process)
   * - 4
     - ``bat_top``
     - ``make synth SYNTH_KEEP=1000``
     - Counts, stamps and line state in RAM
     - Stopped in ABC mapping after 22 minutes (section 5.4)
     - Not finished
     - 4.7 GB (yosys) after 22 minutes
   * - 5
     - ``bat_eye``
     - ``make synth-unit UNIT=bat_eye SYNTH_KEEP=1000``
     - As run 3, with the frontier's sums formed ahead
     - Netlist and timing report, -68.7 ps of setup slack (section 5.3)
     - 59 min 54 s
     - 2.3 GB (largest process)
   * - 6
     - ``bat_eye``
     - ``make synth-unit UNIT=bat_eye SYNTH_KEEP=1000``
     - As run 3, with the allocation count registered ahead of the
       frontier's add
     - Netlist and timing report, 58.9 ps of setup slack (section 5.3)
     - 121 min 6 s
     - 2.3 GB (largest process)
   * - 7
     - ``bat_top``
     - ``make synth SYNTH_KEEP=1000``
     - As run 3
     - Netlist and timing report, -143.1 ps of setup slack on data pins
       (section 5.4)
     - 171 min 22 s, and 11 min 35 s of timing
     - 4.7 GB (yosys), 5.6 GB (OpenSTA)
   * - 8
     - ``bat_eye``
     - ``make synth-unit UNIT=bat_eye SYNTH_KEEP=1000``
     - Allocation registered in the banks, window test a cycle ahead
     - Netlist and timing report, -207.4 ps in ``bat_texstore`` (section 5.6)
     - 25 min
     - 2.0 GB
   * - 9
     - ``bat_top``
     - ``make synth SYNTH_KEEP=1000``
     - As run 8, with the texel store's lane copy of the queue head
     - Netlist and timing report, 425.3 ps of setup slack on data pins
       (section 5.7)
     - 78 min 56 s, and 3 min 14 s of timing
     - 5.2 GB (yosys), 4.9 GB (OpenSTA)

An earlier run of ``bat_top`` with ``SYNTH_HIERARCHICAL=1`` and
``SYNTH_MOCK_LARGE_MEMORIES=1`` was stopped after 18 minutes in the first
design check.

5.2 Where the Time Goes
-----------------------

The next table gives the steps of runs 1 and 2, timed from the log of the
flow's synthesis script.

.. list-table::
   :header-rows: 1

   * - Step
     - Run 1
     - Run 2
   * - Frontend (slang) and the canonical netlist
     - 15 s
     - 1.5 min
   * - Coarse synthesis up to memory collection
     - 16 min
     - 14 min
   * - Of which the design checks before and after flattening
     - 3.5 min and 5 min
     - 1.5 min and 1.5 min
   * - Fine synthesis and technology mapping
     - 12 min
     - 27 min
   * - Clean-up and flop mapping
     - 4.5 min
     - 9 min
   * - Gates handed to ABC
     - 1,306,031
     - 1,288,672
   * - ABC mapping
     - Speed script, stopped after 3.5 min
     - Area script, killed after 18.5 min

Before ABC the longest single passes of run 1 are the two design checks. The
check spends its time building its cell edge database, and the four tag banks
of run 1 hold the widest cells of the design (the 12,288-bit multiplexers
over the line state). A check of one such tag bank on its own took 53 s. The
restructured tag bank of run 2 cuts both checks to 1.5 minutes. The other
steps of run 2 took longer and held more memory (6.6 GB against 5.0 GB after
technology mapping), while several other synthesis runs loaded the machine.

ABC is the step that decides the run time. The speed script runs five rounds
of ``&syn2``, ``&if``, ``&synch2`` and ``&nf`` over the whole flattened eye,
and ``bat_walk``, whose netlist has 126,642 cells, took 41 minutes in all.
Run 1 was stopped there, because a mapping of that size with the speed script
was expected to take hours, and the machine was needed for the layout of
section 6. ``ABC_AREA=1`` selects the flow's area script, which maps once
after one ``dch`` pass. Both scripts map the same logic, so the netlist stays
correct and only its delay and area change. ``SYNTH_HIERARCHICAL=1`` was not
tried in runs 1 and 2, because it runs the coarse passes twice and keeps both
design checks.

In run 2 ABC held 11.3 GB after 18.5 minutes, beside 6.7 GB in yosys, and was
killed by the kernel when the shared machine ran out of memory. The run did
not reach the 14 GB address-space limit of its own shell.

Run 3 was made after the tag banks moved their counts, stamps and line state
into RAM. ``SYNTH_KEEP=1000`` turns on the hierarchical option of
``syn/config.mk``, which keeps every module estimated above 1,000 NAND2
equivalents as a module of its own, so ABC maps one module at a time. The
slang frontend gives every instance its own module, named by its instance
path (for example ``bat_tag_bank$bat_eye.u_tag.g_bank[0].u_bank``), even where
the parameters are equal. The four tag banks and the 48 texel store lanes are
therefore each mapped on their own. The netlist of run 3 holds 416 modules.
ABC took 40.7 minutes (2,441 s) over the 416 modules, about 29 minutes of
them on the four tag banks, as read from the progress of the log. The other
steps of the synthesis script took 6.7 minutes in all, and OpenSTA then took
about 4 minutes to time the netlist. Yosys peaked at 2.0 GB.

5.3 Eye Results
---------------

The figures of runs 3 and 6 are given in the table below. The cells are the
total of the statistics report over the whole hierarchy, macros included, and
the area is the report's chip area of ``bat_eye``, submodules included. Both
runs hold the same macros (204 fakeram7_2048x39, 56 fakeram7_64x28, 32
fakeregfile_128x64, 24 fakeram7_128x64 and 8 fakeram7_256x256).

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 3
     - Run 6
   * - Cells
     - 554,420
     - 553,038
   * - Area (um\ :sup:`2`)
     - 802,434
     - 802,389
   * - Worst setup slack (ps)
     - -62.4
     - 58.9
   * - Total negative slack (ps)
     - -89.4, on 2 endpoints
     - 0.0
   * - Worst path start
     - Read data of a use RAM macro of tag bank 0
       (``u_tag/g_bank[0].u_bank/u_use_ram``, ``rdata_out[23]``)
     - Registered set of stage 1 in tag bank 1
       (``u_tag/g_bank[1].u_bank/set_s1[0]``)
   * - Worst path end
     - ``u_tag/u_frontier/newest[15]``
     - Miss queue entry of tag bank 3
       (``u_tag/g_bank[3].u_bank/u_miss_fifo``, ``store_q[113]``)
   * - Levels
     - 41
     - 45
   * - Register to register (ps)
     - -62.4
     - 58.9
   * - Input to register (ps)
     - 271.8
     - 218.6
   * - Register to output (ps)
     - 509.0
     - 589.5
   * - Input to output (ps)
     - 817.4
     - 817.4

The next table splits the netlist of run 3 by unit. The cells are the leaf cells
below each unit's instance, macros included, and nine more cells sit at the
top of the eye. The slack is that of the worst path that ends in the unit,
from a register of any unit or from an input of the eye.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Worst slack (ps)
     - Worst endpoint
   * - ``bat_tag``
     - 254,604
     - 32 fakeregfile_128x64, 24 fakeram7_128x64, 8 fakeram7_256x256
     - -62.4
     - ``u_frontier/newest[15]``
   * - ``bat_walk``
     - 132,935
     - None
     - 773.4
     - ``u_interp`` fade multiplier, ``pp_low_low_s1[30]``
   * - ``bat_texstore``
     - 88,934
     - 192 fakeram7_2048x39
     - 457.5
     - Write data of a lane RAM macro (``g_lane[22]``)
   * - ``bat_filter``
     - 63,801
     - None
     - 620.5
     - ``prod_top_s5[28]``
   * - ``bat_mesh``
     - 10,347
     - 56 fakeram7_64x28
     - 271.8
     - Chip enable of a ring RAM macro, from the input ``axi_mesh_beat_valid``
   * - ``bat_rob``
     - 3,790
     - 12 fakeram7_2048x39
     - 884.6
     - ``buf_band_q[15]``

In run 3 ``bat_eye`` missed 450 MHz before placement. Both failing endpoints
were in the tag unit, ``newest[15]`` at -62.4 ps and ``newest[14]`` at -27.1 ps, and
the next endpoint, ``newest[13]``, has 14.6 ps. All three start at the use
RAM of tag bank 0. The path runs from the line counts through the bank's
victim choice and stage 1 decision to its ``alloc`` output, which it leaves
after 1,442.0 ps, and then through the
allocation count of ``bat_tag`` (the sum of the four banks' ``alloc`` bits)
into the 16-bit add of the frontier's ``newest`` count, which takes the
remaining 757.7 ps. On its own, ``bat_tag_bank`` met the 30 percent output
budget on ``alloc`` with 153.3 ps (section 3), but the count and the add take
more than the 666.6 ps that this budget leaves to the receiving side. In the
synthesis of ``bat_tag`` alone (section 3) the same decision ends at the tag
RAM's row select instead, because the frontier's add is not on its worst
path there.

A second run (run 5, the same command on a frontier that formed the sums of
``newest`` and each possible allocation count ahead of time, so that the late
count would only select one) gave -68.7 ps on the same endpoint, from the
registered set of stage 1 in tag bank 1, with 554 thousand cells, 2.3 GB and
60 minutes. Synthesis merged the sums back into one 16-bit add, so the
change did not shorten the path, and the frontier was returned to its plain
add.

Run 6 registers the allocation count ahead of the add (Microarchitecture,
section 4). The late ``alloc`` bits only load the 3-bit count and select one
of four candidate miss numbers, which are formed from registers. The select
is an AND-OR, because the indexed form was folded back into an add by
synthesis. ``bat_eye`` then meets 450 MHz before placement with 58.9 ps of
slack and no failing endpoint. The worst path now runs from the registered
set of stage 1 in tag bank 1 through the bank's victim choice to its
``alloc`` output, then through the candidate select of the frontier into the
miss queue of tag bank 3, whose entry stores the selected number. The next
table gives the worst path through each frontier output, measured by OpenSTA
on the netlist of run 6 with ``report_checks -through`` on the output pins of
``u_tag/u_frontier``.

.. list-table::
   :header-rows: 1

   * - Frontier output
     - Worst endpoint
     - Slack (ps)
   * - ``alloc_seq``
     - Miss queue entry of tag bank 3 (``store_q[113]``)
     - 58.9
   * - ``window_open``
     - Miss queue entry of tag bank 3 (``store_q[164]``), through the
       victim choice of tag bank 1
     - 187.2
   * - ``newest``
     - Request queue prefetch register (``u_queue``, ``prefetch_q[0][437]``)
     - 1,409.7

The candidate select is therefore the critical path of the eye, and it is
the first path to check once wires and the clock tree are in.

The unit figures of section 3 give every port a budget of 30 percent of the
period. A path between units with logic on both sides of the boundary meets
timing at the top level only if each side fits its budget. Runs 3 and 6 time
the paths between the units of the eye as a whole. The path into the
frontier's ``newest`` count was the only failure of run 3, and run 6 has
none. The paths between ``bat_eye`` and the shared units of ``bat_top`` have
not been timed as a whole.

5.4 Top Level
-------------

Run 7 synthesizes ``bat_top`` at the default size (PIX_PER_CLK 2, MAX_WIDTH
2,880, OUTSTANDING 512, CACHE_LINES 8,192) with the hierarchical option of
run 3, on the RTL of that run. Run 4, on the same RTL, was stopped after 22
minutes when the shell that ran it ended. ABC took 141 minutes of run 7, and
each of the eight tag banks took 8 to 10 minutes of it. The netlist and its
timing are given below, from the run's ``sta_setup.log``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,428,027
   * - Area (um\ :sup:`2`)
     - 1,650,198
   * - Macros
     - 408 fakeram7_2048x39, 112 fakeram7_64x28, 64 fakeregfile_128x64,
       48 fakeram7_128x64, 16 fakeram7_256x256, 12 fakeram7_256x32
   * - Worst setup slack on a data pin (ps)
     - -143.1, from ``frontier[4]`` to ``newest[15]`` of the frontier of eye 1
   * - Worst input to register (ps)
     - 398.7, from ``apb_penable`` to a counter of ``bat_regs``
   * - Worst register to output (ps)
     - 1,113.3, from the output FIFO of eye 0 to ``vid0_tdata``
   * - Worst input to output (ps)
     - 654.0, from ``apb_penable`` to ``apb_prdata``
   * - Worst recovery slack (ps)
     - -305,257.8, on the asynchronous reset pins
   * - ``check_setup``
     - No unconstrained endpoint, missing clock or loop

The only failing data path is the one that run 6 removes. It runs from the
frontier's count through the window test, a bank's allocation and the
allocation count into the 16-bit add of ``newest``. Run 7 was made on the
RTL from before that change, and ``bat_top`` has not been synthesized with
it. The worst path into ``newest[15]`` has 80.7 ps less slack here than in
run 3, so the 58.9 ps of run 6 is not certain to hold at the top level.

The recovery slack is that of the synchronized reset, which drives every
asynchronous reset pin of the design through one inverter before placement.
The resulting transition time is not a timing figure of the design, because
the flow buffers such a net in placement, and ``bat_top`` has not been laid
out. The requirement concerns setup slack on data pins, and the recovery
and removal checks of the run were not read further.

5.5 Hierarchical Synthesis
--------------------------

``make synth SYNTH_KEEP=<size>`` and ``make synth-unit UNIT=<unit>
SYNTH_KEEP=<size>`` run the flow's hierarchical synthesis. They set
``SYNTH_HIERARCHICAL`` and give the size, in NAND2 equivalents, as
``SYNTH_MINIMUM_KEEP_SIZE``, so every module above that size stays a module of
its own and ABC maps one module at a time. Without ``SYNTH_KEEP`` the netlist
is flat, as in the rest of this document.

The option was checked on ``bat_seq``, which holds two multipliers, with
``make synth-unit UNIT=bat_seq SYNTH_KEEP=1000 PNR_WORK=/tmp/synth_keep
NUM_CORES=2`` at commit 343f592. The synthesis log shows the keep step and
then three separate ABC runs, one for each multiplier
(``bat_mul$bat_seq.u_first_mul`` and ``bat_mul$bat_seq.u_step_mul``) and one
for ``bat_seq``, and the netlist holds those three modules. The table below
compares it with the flat netlist. The flat slack is that of section 3, and
the synthesis step of the ``bat_seq`` layout run of section 6.5 gave the flat
cell count, area and time.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Modules
     - Cells
     - Area (um\ :sup:`2`)
     - Worst slack (ps)
     - Synthesis time
   * - Flat
     - 1
     - 8,906
     - 1,207.3
     - 254.4
     - 33 s
   * - ``SYNTH_KEEP=1000``
     - 3
     - 9,756
     - 1,298.4
     - 437.9
     - 35 s

The frontend gives every instance a module of its own, named after the
instance's path, even where the parameters are the same. ``bat_homography``
read by ``read_slang`` with the flow's options, followed by ``hierarchy``,
gives four multiplier modules for its four lanes
(``bat_mul$bat_homography.g_lane[0].u_mul`` to ``g_lane[3].u_mul``). Kept
hierarchy therefore splits the ABC work into modules, but a unit that both
eyes instantiate with the same parameters is still mapped twice, once for each
eye. ``bat_eye`` and ``bat_top`` have not been run with the option.

5.6 Eye with the Registered Allocation
--------------------------------------

Run 8 is ``make synth-unit UNIT=bat_eye SYNTH_KEEP=1000 NUM_CORES=2
PNR_WORK=<folder>`` on an export of commit 438c008, whose tag banks register
their allocation and make the window test a cycle ahead (Microarchitecture,
section 4), with the walker, read tracker and request queue changes of
section 6.8. Synthesis took 25 minutes with a peak of 2.0 GB, beside a layout
and simulation builds. The netlist holds 507,233 cells and 795,458 square
micrometres, against 553,038 cells for run 6. OpenSTA on the same netlist
gave the figures below, with ``report_checks -through`` on the frontier's
output pins and ``-slack_max 250`` over every endpoint.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
   * - Through the frontier's ``alloc_seq``
     - 1,428.3
   * - Through the frontier's ``window_open``
     - 1,434.9
   * - Through the frontier's ``newest``
     - 1,228.8
   * - Worst of ``bat_mesh``, input ``axi_mesh_beat_valid`` to the chip
       enable of a ring macro (42 endpoints below 250 ps)
     - 218.6
   * - Worst of ``bat_texstore``, the queue head register to the write data
       of every lane's RAM macros (5,568 endpoints below 250 ps)
     - -207.4

The tag paths of run 6 now have more than 1,200 ps. No endpoint of the tag
unit, the walker, the filter or the reorder buffer is below 250 ps. The
``bat_mesh`` paths lie inside a unit that has passed ``make pnr`` at this
size (section 6.10). The ``bat_texstore`` paths miss 450 MHz. One AO21 gate
after the queue head register takes 1,283.5 ps, because it drives the write
data of all 16 lanes' macros unbuffered, and with the lanes kept as modules of
their own the mapping cannot split that load. Synthesized alone and flat, the
unit keeps 792.5 ps at this size (section 3), and run 6 gave 457.5 ps for the
same RTL, so the figure depends on how the lanes are kept.

The texel store was changed in two steps, each measured with ``make
synth-unit UNIT=bat_texstore SYNTH_KEEP=1000`` at the default size, which
keeps the lanes as modules as run 8 does. Each lane now keeps its own copy
of the queue head, loaded with the next head, and decodes from it which
entries lie after the head (commit 61d4b65). The worst path then moved to
the sub-bank decode of the queued slots, one NOR2 driving every lane, with
-176.9 ps. The queue now holds that decode in its entries, written with the
slot (commit 33767e2). The table below gives both runs.

.. list-table::
   :header-rows: 1

   * - Commit
     - Worst slack (ps)
     - Register to register (ps)
     - Lane copy of the head to a write data pin (ps)
   * - 61d4b65
     - -176.9
     - -176.9, entry slot to a write data pin through the decode
     - 1,368.1
   * - 33767e2
     - 872.0, input ``filter_texstore_rd_en`` to a pending bit
     - 1,141.3, held decode to a write data pin
     - Above 1,141.3

5.7 Top Level on the Current RTL
--------------------------------

Run 9 is ``make synth SYNTH_KEEP=1000`` of ``bat_top`` at the default size
(PIX_PER_CLK 2, MAX_WIDTH 2,880, OUTSTANDING 512, CACHE_LINES 8,192) on
commit 33767e2, alone on the machine apart from simulation builds. It holds
the registered allocation of the tag banks and the texel store change of
section 5.6. OpenSTA read the netlist with the slow-corner libraries and
``syn/constraint.sdc``, as ``syn/sta_unit.tcl`` does, and listed every
endpoint of the clock's path group with less than 250 ps. The table below
gives the figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,314,033
   * - Area (um\ :sup:`2`)
     - 1,632,333
   * - Macros
     - 408 fakeram7_2048x39, 112 fakeram7_64x28, 64 fakeregfile_128x64,
       48 fakeram7_128x64, 16 fakeram7_256x256, 12 fakeram7_256x32
   * - Worst setup slack on a data pin (ps)
     - 425.3, from ``apb_penable`` to a counter of ``bat_regs``
   * - Endpoints on data pins below 250 ps
     - None
   * - Worst register to register, macros included (ps)
     - 443.4, between two use RAM macros of a tag bank of eye 1
   * - Worst register to output (ps)
     - 1,113.3, from the output FIFO of eye 0 to ``vid0_tdata``
   * - Worst input to output (ps)
     - 641.8, from ``apb_penable`` to ``apb_prdata``
   * - Worst hold slack before placement (ps)
     - 5.0, at the write data of a tag RAM macro
   * - Worst recovery slack (ps)
     - -304,444.5, on the asynchronous reset pins (section 5.4)

Every data path of the engine now has at least 250 ps of setup slack before
placement. The frontier paths of run 7 and the texel store paths of run 8
are gone. The recovery figure is that of the unbuffered reset net, as in run
7.

The table below splits the netlist by unit, from the flow's hierarchical
statistics (``synth_stat.txt``), with every kept module counted in the unit
that holds it. The eye units are given per eye, and the two eyes differ by
less than 1.3 percent.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells per instance
     - Flops per instance
     - Cells in all
   * - ``bat_tag``
     - 2
     - 234,388 and 231,636
     - 36,766
     - 466,024
   * - ``bat_walk``
     - 2
     - 105,702 and 106,906
     - 14,882
     - 212,608
   * - ``bat_texstore``
     - 2
     - 96,960 and 96,934
     - 10,466
     - 193,894
   * - ``bat_filter``
     - 2
     - 64,721 and 64,401
     - 2,905
     - 129,122
   * - ``bat_axi_rd``
     - 1
     - 77,107
     - 5,629
     - 77,107
   * - ``bat_vxform``
     - 1
     - 70,588
     - 5,812
     - 70,588
   * - ``bat_regs``
     - 1
     - 66,926
     - 11,612
     - 66,926
   * - ``bat_homography``
     - 1
     - 59,117
     - 6,020
     - 59,117
   * - ``bat_mesh``
     - 2
     - 10,312
     - 736
     - 20,624
   * - ``bat_seq``
     - 1
     - 9,601
     - 962
     - 9,601
   * - ``bat_rob``
     - 2
     - 4,224 and 4,187
     - 660
     - 8,411
   * - ``bat_top`` own logic
     - 1
     - 11
     - 3
     - 11

The tag units hold 35 percent of the cells and 45 percent of the 162,868
flops. ``bat_regs`` was restructured after this run (section 6.8) and now
synthesizes alone to 46,086 cells and 8,654 flops.

6. Layout
=========

6.1 Flow
--------

``make pnr UNIT=<unit>`` runs the whole OpenROAD flow on one unit at its
default size, or at the top parameters given in ``BAT_PARAMS``, with the same
``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis. The flow reads the
SS libraries for the WC corner and the FF libraries for the BC corner, and
the one SDC applies the maximum and minimum port delays at both corners.

The port delays are referenced to the clock pin of one flop of the unit with
``-reference_pin``. The SDC picks the first flop by instance name whose cell
is a DFF, so no per-unit value is kept. While the clock is ideal that pin
sees the clock edge itself. Once the clock tree is built and the clock is
propagated, every port delay starts from the clock arrival at that pin at the
corner being timed, which is the insertion delay of the unit's own tree. A
neighbouring unit on the same clock launches and captures the paths of a port
at about that time, so this is the timing that the unit will see inside
``bat_eye``. The earlier runs of section 6.2 took the port delays from the
clock port. The insertion delay was then missing on the port side, and hold
repair at clock tree synthesis filled the input paths with buffers. A virtual
clock with a fixed latency was not used, because its one value would be the
slow-corner insertion delay at the fast corner too, where the tree has 55
to 62 percent of that delay (section 6.6), and the output hold checks at BC
would then need delay cells. The budgets are unchanged (30 percent of the period at most and 5
percent at least on every data port).

After the flow, ``make pnr-check`` runs ``syn/sta_corners.tcl`` on the
final database with its extracted parasitics and with recovery and removal
checks enabled, and ``syn/check_pnr.py`` then reads the timer's log, the final
SDC, the router's DRC report and the routing metrics. The limits are
constants of the script and are not read from the files under test. A report
or a line that is missing or cannot be parsed fails the check, as does any
error in the timer's log. The layout passes only when every condition in the
table below holds.

.. list-table::
   :header-rows: 1

   * - Condition
     - Read from
   * - Every signal net with more than one pin has a wire
     - Net list of the timer
   * - No router DRC violation
     - DRC report and routing metrics
   * - Clock ``clk`` at a period of 2,222 ps
     - Timer
   * - A timed path and no negative slack for setup, hold, recovery and
       removal at WC and BC
     - Worst path of each check and corner
   * - Maximum delay of 666.6 ps and minimum delay of 111.1 ps set on every
       port
     - Final SDC
   * - Both delays read back with those values at WC and BC on every input
       with a load and every output not driven by a tie cell
     - Worst path of each port, check and corner
   * - No error
     - Log of the timer

The reset input is timed like the data inputs, so recovery and removal are
timed from it to the asynchronous reset pins of the unit's flops. An input
without a load and an output driven by a tie cell have no path to time. The
check lists them by name with their count and does not fail on them, but
their delays must still be set in the SDC.

``syn/check_pnr_faults.sh <unit> <work folder>`` shows that the check can
fail. It copies a checked work folder once per fault, plants one fault in
each copy and checks the copy. The last three faults in the table below are
planted in the flow's results, so ``make pnr-check`` runs the timer again on
them. The script was run on copies of the ``bat_seq`` and ``bat_recip``
layouts made from commit 8d17a99, which both pass ``make pnr-check``, and
every fault failed the check on both. The table below gives the first
message of each ``bat_seq`` copy.

.. list-table::
   :header-rows: 1

   * - Fault
     - First message of the check
   * - Router DRC count of 3 in the routing metrics
     - Router DRC count 3
   * - Final SDC removed
     - Missing report
   * - Slack line of the timer's log garbled
     - Unparsed line
   * - Error line added to the timer's log
     - Timer error
   * - Wire of one net removed from the final database
     - 1 of 11,375 nets unrouted
   * - Setup uncertainty of 2,500 ps added to the final SDC
     - Setup at WC with a slack of -2,363.9 ps
   * - Minimum delay of one input removed from the final SDC
     - Input min delay not 111.1 ps in the SDC on 1 ports

The floorplan and repair settings of ``syn/config.mk`` that matter for the
layout are listed in the table below. The halo, the aspect ratio and the hold
margin were changed after the first runs of section 6.2, for the reasons
given in section 6.4.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - First runs
   * - ``CORE_UTILIZATION``
     - 40 percent
     - 40 percent
   * - ``CORE_ASPECT_RATIO``
     - 0.5 (height over width)
     - 1
   * - ``MACRO_PLACE_HALO``
     - 6 um by 2 um
     - 2 um by 2 um
   * - ``PLACE_DENSITY``
     - 0.55
     - 0.55
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - 0 ps

``bat_mesh`` is the one unit with settings of its own. Its macros have a halo
of 2 um beside them and 3 um above and below, and its core is filled to 30
percent, for the reasons given in section 6.7.

The layout is done unit by unit, because the whole design is far larger than
what routes in this machine's memory. ``bat_rob`` (the smallest unit with RAM
macros) and ``bat_seq`` (a small unit of logic only) were chosen.

A unit that is still above about 70,000 cells at its smallest swept size
(``bat_tag`` and ``bat_walk``) is laid out hierarchically. Its large
submodules are named in ``BLOCKS``, for example ``make pnr UNIT=bat_walk
BAT_PARAMS="PIX_PER_CLK 1" BLOCKS="bat_walk_interp"
bat_walk_interp_PARAMS="PIX_PER_CLK 1"``. Each block first runs the whole flow
from the same ``syn/config.mk`` and ``syn/constraint.sdc``, in the unit's work
folder under the name ``<unit>_<block>``, so its ports are timed against the
budgets of the unit SDC. The flow then writes the block's abstract LEF and one
Liberty timing model per corner. The unit is synthesized with each block as a
black box and laid out around the block macros, with each block's WC and BC
models read at the matching corner. ``make pnr-check`` checks every block and
then the unit, and fails if any of them fails. The flow's own ``BLOCKS``
option is not used, because it reads one typical Liberty file per block, and
``make pnr`` clears it on the flow's command line, where it would otherwise
be inherited from the ``BLOCKS`` of ``make pnr``.

The slang frontend keeps the source name of a black-boxed module and puts the
parameters of each instance on the black box, localparams included. The
OpenROAD Verilog reader stops with a syntax error on an instance with
parameters, and the Yosys hierarchy check stops on a parameter that the
block's Liberty cell does not have. The block is therefore black-boxed in the
frontend (``SYNTH_BLACKBOXES``) rather than through its Liberty model, and
``syn/synth_blocks.tcl`` removes the parameters of its instances after
elaboration. ``SYNTH_HIERARCHICAL`` is not needed, because flattening leaves
black boxes in place.

Every instance of a block is thus the one macro built at the parameters of
``<block>_PARAMS``. Before any block is built, ``syn/block_params.py``
elaborates the unit with its blocks as black boxes, beside one instance of
each block at its given parameters, and fails if any instance differs from it
in any parameter. A module whose instances differ, such as ``bat_mul`` in
``bat_seq``, cannot be a block. The tag banks of ``bat_tag`` number their
lines within the bank, so the four banks have had the same parameters and
form one block since commit 187a312 (section 6.8). The unit SDC creates the
clock on the port ``clk`` and refers the port delays to the clock pin of a
flop, so a block must have both, and the combinational ``bat_recip_seed``
cannot be a block.

The power grid of a block and that of a unit around blocks are built by
``syn/pdn_grid.tcl``. A block has the straps of the platform's block grid,
with its power pins on M5 inside a ring on M4 and M5. A unit around blocks
has the straps of the platform's unit grid, M5 and M6 inside a ring on M5
and M6. Each macro is then given a grid by the layer of its master's power
pins. The M4 pins of a RAM macro are joined to the M5 straps that cross it,
as in the platform's default grid, and the M5 pins of a block are joined to
the M6 straps. The platform's own unit grid joins every macro on M5 and M6
and leaves the RAM macros of such a unit unpowered. A master with power pins
on any other layer, and a block that holds a block, stop the flow. A unit
without blocks keeps the platform's default grid.

After the grid is built, ``syn/check_pdn.tcl`` runs in every layout and
stops the flow when a power or ground pin of a macro has no via of its net
on the pin's layer, or when the connectivity check of the power grid
analyser (``check_power_grid``) finds a supply shape that does not reach the
grid. The script can also be run alone on a database, and the table below
gives its results on the tap-cell floorplan of the ``bat_tag`` trial
described below, with each of the two unit grids.

.. list-table::
   :header-rows: 1

   * - Grid
     - Supply pins with a via
     - Connectivity check
     - Result
   * - Platform unit grid
     - 8 of 80 (the 4 blocks)
     - Fails on VDD and VSS
     - Fails
   * - ``syn/pdn_grid.tcl``
     - 80 of 80
     - Passes on VDD and VSS
     - Passes

``PNR_STAGE=<target>`` stops the unit after that target of the flow and
leaves out ``make pnr-check``. The target ``floorplan`` ends with the power
grid and its check. ``BLOCK_ABSTRACT=<stage>`` writes each block's abstract
from that stage of the block instead of its finished layout, for example
``3_2_place_iop``, the first stage with the block's pins placed. Such an
abstract serves floorplan trials of the unit only, because its timing model
has no clock tree and no routed parasitics.

The hierarchical flow was tried on ``bat_walk`` at PIX_PER_CLK 1 and
MAX_WIDTH 1,280 with ``bat_walk_corner`` as its one block, by the flow steps
of ``make pnr`` run one at a time with ``NUM_CORES=2``. The block (6,663 cells
from synthesis) was laid out up to global routing, and its abstract was
written from the global-routed database (``ABSTRACT_SOURCE=5_1_grt``) to save
time. The unit then synthesized to 73,755 cells and the block macro, its
floorplan placed the macro and built the power grid, and the timer at the
floorplan timed setup and hold on the block's pins at both corners. No block
has been routed to the end, and the unit was not placed, routed or checked,
because the machine did not have the memory free for it in the time
available.

``bat_tag`` at PIX_PER_CLK 1 and CACHE_LINES 256 is laid out around its four
tag banks by the command below.

.. code-block:: none

   make pnr UNIT=bat_tag BAT_PARAMS="PIX_PER_CLK 1 CACHE_LINES 256" \
     BLOCKS=bat_tag_bank bat_tag_bank_PARAMS="PAIR_LANES 1 SLOTS 64" NUM_CORES=2

It was run at commit ee95a83 up to the unit's power grid, with
``PNR_STAGE=floorplan`` and ``BLOCK_ABSTRACT=3_2_place_iop`` added, so the
block was placed but not routed. The block's cells and slack are those of
``make synth-unit UNIT=bat_tag_bank BAT_PARAMS="PAIR_LANES 1 SLOTS 64"``,
which gives the same netlist as the block's own synthesis. The table below
gives the figures of that run.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Block cells and flops
     - 25,421 and 4,532, no RAM macro
   * - Block cell area
     - 3,615.3 um\ :sup:`2`
   * - Block worst setup slack at WC before placement
     - 652.9 ps
   * - Block macro
     - 138.4 um by 71.2 um
   * - Unit cells around the blocks
     - 31,758, with 16 fakeram7_128x64 and 20 fakeram7_256x32
   * - Unit die
     - 535.2 um by 269.6 um
   * - Macro supply pins with a via
     - 80 of 80, connectivity check passed on VDD and VSS
   * - Largest memory of any step
     - 1.1 GB (unit power grid and its check)
   * - Run time
     - 7.7 minutes

The bank holds no RAM macro at this size, because each of its arrays is
under 4,096 bits. The block grid has been built around RAM macros only on a
``bat_rob`` floorplan, by ``syn/pdn_grid.tcl`` and ``syn/check_pdn.tcl`` run
alone, where all 24 supply pins of its 12 macros had vias. The four blocks
hold 101,684 cells and the unit 133,442 in all, against 133,223 cells in the
flat netlist of the same RTL at commit 072cbe0 (section 6.8). No block has
been laid out to the end, and the unit has not been placed, routed or
checked.

6.2 Runs
--------

The runs of this section and the next two took the port delays from the
clock port, before the reference of section 6.1. Section 6.5 gives the runs
with that reference. Each run was made on a clone of the repository at the
commit given below, outside the work tree, in a shell limited to 12 GB of
virtual memory. The machine was shared with other jobs and ran at a load
average of 20 to 35 on its 8 cores, so the run times are long. The RTL of
``bat_rob`` and ``bat_seq`` is the same at every commit in the table, and
their synthesized netlists are the same in both runs of a unit. The
``bat_rob`` runs predate the third band buffer and the registered band-store
write of section 3. The second ``bat_rob`` run took its
synthesis and floorplan up to tap-cell insertion from a run of the flow to
that step with the same settings given on the command line, and ``make pnr``
continued from there.

.. list-table::
   :header-rows: 1

   * - Run
     - Commit
     - Command
   * - ``bat_seq`` 1
     - 8245c32, first settings
     - ``make pnr UNIT=bat_seq PNR_WORK=/tmp/pnr_s17 NUM_CORES=2``
   * - ``bat_rob`` 1
     - 8245c32, first settings
     - ``make pnr UNIT=bat_rob PNR_WORK=/tmp/pnr_s17 NUM_CORES=3``
   * - ``bat_rob`` 2
     - a8c3b11, halo and aspect ratio changed, no hold margin
     - ``make pnr UNIT=bat_rob PNR_WORK=/tmp/pnr_s17b NUM_CORES=3``
   * - ``bat_seq`` 2
     - 43d6a05, the settings of section 6.1
     - ``make pnr UNIT=bat_seq PNR_WORK=/tmp/pnr_s17b NUM_CORES=3``

6.3 Results
-----------

The table below gives the figures of each run. Run time and peak memory come
from the flow's stage logs, the counts, area and utilisation from its
metrics, the router DRC count from its detailed-route metrics, and the slack
and unrouted nets from ``make pnr-check``, all written by the ``make pnr``
command of the run. The slack of the second ``bat_rob`` run was read from
its global-route database by ``make pnr-check UNIT=bat_rob
PNR_WORK=/tmp/pnr_s17b PNR_STAGE=5_1_grt``, with parasitics estimated from
the global routes, because that run was stopped in detailed routing.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_seq`` 1
     - ``bat_rob`` 1
     - ``bat_rob`` 2
     - ``bat_seq`` 2
   * - Stage reached
     - Finished
     - Detailed placement, failed
     - Detailed routing, stopped in the first pass
     - Finished
   * - Run time
     - 41 min
     - 9 min
     - 74 min, 44 of them in detailed routing
     - 92 min, 43 of them in detailed routing
   * - Peak memory
     - 3.4 GB (detailed routing)
     - 0.9 GB (global placement)
     - 9.7 GB (detailed routing)
     - 3.9 GB (detailed routing)
   * - Cells from synthesis
     - 8,906
     - 3,253
     - 3,253
     - 8,906
   * - Instances
     - 10,455
     - 11,207 after global placement
     - 27,664 after global routing
     - 11,728
   * - Hold buffers inserted at clock tree synthesis
     - 405
     - Not reached
     - 4,446
     - 1,783
   * - Instance area (um\ :sup:`2`)
     - 1,307.6
     - 41,334 (40,644 in macros)
     - 42,044 (40,644 in macros)
     - 1,401.7
   * - Utilisation
     - 43.7 percent
     - 40.3 percent
     - 41.0 percent
     - 46.8 percent
   * - Macros
     - None
     - 12 fakeram7_2048x39
     - 12 fakeram7_2048x39
     - None
   * - WC setup slack (ps)
     - 199.6
     - Not reached
     - 0.1 (global routes)
     - 178.0
   * - WC hold slack (ps)
     - 24.6
     - Not reached
     - 55.9 (global routes)
     - 49.8
   * - BC setup slack (ps)
     - 914.6
     - Not reached
     - 846.2 (global routes)
     - 904.1
   * - BC hold slack (ps)
     - -7.6
     - Not reached
     - 0.5 (global routes)
     - 12.2
   * - Router DRC violations
     - 0 (1,626, 107, 32 and 0 after the four passes)
     - Not reached
     - Not finished
     - 0 (1,599, 99, 44, 1, 1 and 0 after the six passes)
   * - Unrouted nets
     - 0 of 10,060
     - Not reached
     - Not routed
     - 0 of 11,446
   * - ``make pnr``
     - Fail, BC hold
     - Fail, flow error
     - Fail, stopped
     - Pass

An earlier layout of both units, on the ``bat_rob`` RTL from before the flag
fix of section 7, reached global routing with 3.7 ps of WC setup slack in
``bat_rob`` and 157.6 ps in ``bat_seq`` and was stopped in detailed routing.

6.4 Findings
------------

The first ``bat_rob`` run stopped in detailed placement (DPL-0036), with 116
cells that could not be legalized. The macro placer put the twelve
band-store macros (20.3 um by 166.6 um) in one row along the bottom edge
with 4 um between neighbours, and rows start 2 um from a macro, so there
were no rows between them. Global placement and the buffering that follows
it left 311 cells on top of the macros, and the legalizer searches only 500
sites and 100 rows (27 um) around a cell. The wider core and the 6 um halo
give gaps of at least 12 um, with 8 um of rows in each, and the second run
legalized every cell.

The first ``bat_seq`` run routed with no DRC violation and no unrouted net,
and met setup at both corners, but had -7.6 ps of hold slack at BC on 61
endpoints (-72.1 ps in total, from OpenSTA on the routed database). The
worst path runs from
``u_first_mul.pp_low_low_s1[0]`` through one hold buffer to
``u_first_mul.pair_low_s2[0]``, and the 50 ps clock uncertainty of the SDC
applies to hold. Hold is last repaired with global-route parasitics, where
the flow's metrics give 0.4 ps of hold slack, and the routed parasitics moved
it below zero. The 20 ps hold margin of section 6.1 was added for this. In the
second run the hold slack was 20.1 ps after global routing and 12.2 ps at BC
after detailed routing, and ``bat_seq`` passed ``make pnr``. That run
also had the new floorplan settings. Its hold buffers inserted at clock tree
synthesis rose from 405 to 1,783, and its WC setup slack fell from 199.6 ps
to 178.0 ps.

The second ``bat_rob`` run had 0.1 ps of WC setup slack after global
routing. The clock reaches the macros up to 456 ps after the clock port at
WC, while the minimum input delay is 111 ps, so hold repair at clock tree
synthesis inserted 4,446 buffers (971 in the earlier layout). The worst WC
setup path, from ``filter_rob_write[74]`` to the write enable of a
band-store macro, passes 39 of them. The port delays do not account for the
clock tree latency, which a unit inside ``bat_eye`` would share with its
neighbours. The 20 ps hold margin was set after this run had started, and
it would lengthen the same chains. The detailed routing of this run grew to
9.7 GB within its first pass and was stopped after 44 minutes, when the
machine had no free memory left.

6.5 Runs with the Port Reference
--------------------------------

The runs below were made with the port reference of section 6.1, each by
``make pnr UNIT=<unit> PNR_WORK=/tmp/pnr_<unit> NUM_CORES=4`` on a clone of the
repository at the commit given, outside the work tree, in a shell limited to
14 GB of virtual memory. One layout ran at a time, on a machine shared with
other jobs at a load average of about 13 to 18. Every unit was run at its
default size, with no ``BAT_PARAMS``. Every run was checked again by ``make
pnr-check UNIT=<unit> PNR_WORK=/tmp/pnr_<unit>`` at commit 04b55a9, whose
check also reads back the clock latency of the port delays and the delays of
every data port, and passed.

The table below gives the figures. Run time is the wall time of ``make pnr``,
and peak memory the largest peak in the flow's stage logs, which is that of
detailed routing in every run. Instances are counted after filling, and hold
buffers are those inserted at clock tree synthesis and after global routing.
The slack, the latencies and the unrouted nets come from ``make pnr-check``.
The reference latency is the clock arrival at the reference pin for the
maximum delays, and the flop latency is the range over the unit's flops and
macros.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_seq``
     - ``bat_rob``
     - ``bat_recip``
   * - Commit
     - deae793
     - c8c6b5c
     - c8c6b5c
   * - Cells from synthesis
     - 8,906
     - 3,830
     - 15,806
   * - Instances
     - 11,656
     - 25,122
     - 17,321
   * - Instance area (um\ :sup:`2`)
     - 1,396.4
     - 41,898.6 (40,643.7 in macros)
     - 2,121.2
   * - Utilisation
     - 46.6 percent
     - 40.8 percent
     - 42.3 percent
   * - Macros
     - None
     - 12 fakeram7_2048x39
     - None
   * - Hold buffers
     - 1,716 (1,711 and 5)
     - 1,283 (1,120 and 163)
     - 1,361 (1,352 and 9)
   * - WC setup slack (ps)
     - 56.4
     - 794.5
     - 528.5
   * - WC hold slack (ps)
     - 53.1
     - 66.1
     - 83.3
   * - BC setup slack (ps)
     - 829.3
     - 1,157.4
     - 1,160.8
   * - BC hold slack (ps)
     - 14.2
     - 6.9
     - 15.8
   * - Port reference pin
     - ``beat_line_q[0]``
     - ``abandon_second_q``
     - ``e1_s5[0]``
   * - Data ports with both delays in the final SDC
     - 359
     - 558
     - 55
   * - Reference latency, WC and BC (ps)
     - 138.6 and 76.9
     - 338.6 and 211.0
     - 146.8 and 85.3
   * - Flop latency, WC (ps)
     - 115.1 to 142.5
     - 278.6 to 384.7
     - 134.7 to 156.9
   * - Flop latency, BC (ps)
     - 63.3 to 80.4
     - 180.0 to 246.3
     - 77.8 to 94.3
   * - Router DRC violations
     - 0 (1,598, 79, 31, 2, 2 and 0 after the six passes)
     - 0 (952, 46, 21, 5, 5 and 0 after the six passes)
     - 0 (2,745, 178, 110, 8 and 0 after the five passes)
   * - Unrouted nets
     - 0 of 11,374
     - 0 of 6,648
     - 0 of 16,554
   * - Run time
     - 27 min, 18 of them in detailed routing
     - 83 min, 56 of them in detailed routing
     - 40 min, 21 of them in detailed routing
   * - Peak memory
     - 4.0 GB
     - 12.5 GB
     - 5.5 GB
   * - ``make pnr``
     - Pass
     - Pass
     - Pass

6.6 Findings
------------

In every unit the reference latency lies inside the flop latency range at
each corner, and at BC it is 55 percent (``bat_seq``), 58 percent
(``bat_recip``) and 62 percent (``bat_rob``) of its WC value. A fixed latency at the WC value would have
added that difference to every output hold check at BC.

``bat_rob`` now passes ``make pnr`` on the current RTL. Hold repair inserted
1,283 buffers against 4,446 in its second run of section 6.3, and its worst
WC setup slack is 794.5 ps against 0.1 ps after global routing then. The
remaining hold buffers sit on the paths from the band-store write
register to the data pins of the macros and on the entries of the output
FIFO, which are the endpoints that the repair log names. Detailed routing held
12.5 GB, against 9.7 GB in the first pass of the earlier run. That is close
to the 14 GB limit of the shell, and the machine had 2 to 5 GB available
while it ran.

``bat_seq`` passes with less WC setup slack than before (56.4 ps against
178.0 ps), because its input paths no longer gain the insertion delay of the
capturing flops. After global routing its worst path ran from the input
``regs_frame_cfg[207]`` through 27 cells into
``u_first_mul.pp_low_low_s1[30]`` with 10.2 ps of slack, and the routed worst
path ends at the same register. Its hold buffers at clock tree synthesis hardly
changed (1,711 against 1,783). The endpoints that the repair log names are the
pair and product registers of the two multipliers, which are register to
register paths that the port reference does not touch.

``bat_recip`` passed on its first run. The endpoints that its hold repair
log names are again multiplier registers.

``bat_mesh`` stopped in macro placement on its first run, ``make pnr
UNIT=bat_mesh PNR_WORK=/tmp/pnr_bat_mesh NUM_CORES=4`` at commit 04b55a9,
with MPL-0065 (the movable cells do not fit in the macro placement area). Its
56 macros (fakeram7_64x28, 14.63 um by 6.0 um) take 4,915.7 um\ :sup:`2`, but
with the halo of section 6.1 (6 um on each side and 2 um above and below) each
needs 266 um\ :sup:`2`, 14,913 um\ :sup:`2` in all, against a core of
15,074.9 um\ :sup:`2` at 40 percent utilisation. That halo was chosen for the
tall band-store macros of ``bat_rob``, so ``bat_mesh`` was given a halo of its
own for the runs of section 6.7.

6.7 ``bat_mesh`` Runs
---------------------

The second and third ``bat_mesh`` runs were each made by ``make pnr
UNIT=bat_mesh PNR_WORK=<folder> NUM_CORES=3`` on a clone of the repository at
the commit given below, outside the work tree, one layout at a time, on a
machine shared with other jobs at a load average of about 20 to 35. The
second run was made in a shell limited to 14 GB of virtual memory and the
third in one limited to 12 GB. Both synthesized the same netlist of 10,184
cells (the two files differ only in the source paths of their attributes).

.. list-table::
   :header-rows: 1

   * - Run
     - Commit
     - ``bat_mesh`` settings
     - Work folder
   * - 2
     - 974e159
     - Halo 2 um by 2 um, 30 percent utilisation
     - ``/tmp/pnr_bat_mesh2``
   * - 3
     - bab00aa
     - Halo 2 um beside and 3 um above and below, 30 percent utilisation
     - ``/tmp/pnr_bat_mesh3``

The second run placed its macros and stopped in clock tree synthesis after 532
s, with DPL-0036 on one cell. The macro placer stacked the macros in columns
with 4 um between neighbours, which is twice the halo, and the platform ends
every row 2 um from a macro, so no row was left between two stacked macros.
Clock tree synthesis put the leaf buffer of a group of macro clock pins
(``clkbuf_leaf_11_clk``, a BUFx24) at the centre of those pins, on the upper
edge of a macro at 157.9 um by 10.2 um, and the legalizer found no free site
within its reach of 500 sites and 100 rows (27 um). The 3 um halo above and
below places stacked macros 6 um apart, which leaves 2 um of rows between
them, and the macro positions in the third run's database after tap-cell
insertion have that spacing.

The third run passed ``make pnr`` (rc 0 after 8,180 s). The table below
gives its figures, taken as in section 6.5.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_mesh``, run 3
   * - Cells from synthesis
     - 10,184
   * - Instances
     - 15,463
   * - Instance area (um\ :sup:`2`)
     - 6,393.4 (4,915.7 in macros)
   * - Utilisation
     - 31.9 percent
   * - Macros
     - 56 fakeram7_64x28
   * - Hold buffers
     - 1,431 (1,430 and 1)
   * - WC setup slack (ps)
     - 529.6
   * - WC hold slack (ps)
     - 67.1
   * - BC setup slack (ps)
     - 1,027.2
   * - BC hold slack (ps)
     - 16.3
   * - Port reference pin
     - ``base_q[0]``
   * - Data ports with both delays in the final SDC
     - 1,322
   * - Reference latency, WC and BC (ps)
     - 241.6 and 147.2
   * - Flop latency, WC (ps)
     - 181.3 to 252.6
   * - Flop latency, BC (ps)
     - 112.0 to 165.7
   * - Router DRC violations
     - 0 (4,686, 493, 296, 6 and 0 after the five passes)
   * - Unrouted nets
     - 0 of 16,186
   * - Run time
     - 136 min, 84 of them in detailed routing
   * - Peak memory
     - 8.4 GB
   * - ``make pnr``
     - Pass

6.8 Routing Memory of the Next Units
------------------------------------

Detailed routing has set the peak memory of every layout that reached it. The
table below gives those peaks from the stage logs of the runs of sections 6.5
and 6.7, with the instances after filling. The core area of ``bat_mesh`` comes
from the flow's metrics, and that of the other units is their instance area
over their utilisation in section 6.5.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Core area (um\ :sup:`2`)
     - Threads
     - Peak memory
   * - ``bat_seq``
     - 11,656
     - 2,997
     - 4
     - 4.0 GB
   * - ``bat_recip``
     - 17,321
     - 5,015
     - 4
     - 5.5 GB
   * - ``bat_rob``
     - 25,122
     - 102,693
     - 4
     - 12.5 GB
   * - ``bat_mesh``, run 3
     - 15,463
     - 20,025
     - 3
     - 8.4 GB

The two units without macros lie on a line of about 0.26 GB per 1,000
instances above 0.9 GB. Those two units have 1.10 (``bat_recip``) and 1.31
(``bat_seq``) instances per synthesized cell, so ``bat_homography``,
``bat_filter`` and ``bat_vxform`` (58,242 to 67,769 cells) can
be expected to have 64,000 to 89,000 instances, and the line gives 18 to 24
GB for them with 4 threads. That is above the 12 GB limit of the layout
shell now in use. The runs of section 6.5 had 14 GB, and the 12.5 GB of
``bat_rob`` would not fit in 12 GB. ``bat_filter`` at PIX_PER_CLK 1 (32,841
cells) gives 10.4 to 12.3 GB on the same line. The line rests on two runs of
at most 17,321 instances, so these figures are an estimate and no
measurement of the units themselves. ``bat_rob`` and ``bat_mesh`` lie above
the line, because macros and a larger core add to the memory.
``bat_texstore`` holds 192 fakeram7_2048x39 macros at its default size and 96
at PIX_PER_CLK 1, against 12 in ``bat_rob``.

On that line 12 GB is reached at about 41,900 instances, which is 32,000
synthesized cells at the higher ratio and 38,200 at the lower. A unit whose
default size is above that is laid out at the largest swept size of
Interface Specification, section 2, whose estimate fits. The four units with
the largest cell counts of section 3 were synthesized alone at their smallest
swept sizes to find whether any of their sizes fits. Each ran with ``make
synth-unit UNIT=<unit> BAT_PARAMS="<parameters>" PNR_WORK=/tmp/lp_synth_<unit>
NUM_CORES=2`` at commits ba25b7c (``bat_axi_rd``), b04240b (``bat_texstore``
and ``bat_tag`` at 256 lines), c13e393 (``bat_walk``) and 26b7305 (``bat_tag``
at 1,024 lines), whose RTL is that of ad938d5. Slack is the worst setup slack
before placement at the slow corner, as in section 3.
The table below gives the results.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Worst slack (ps)
     - Worst path
   * - ``bat_axi_rd``
     - OUTSTANDING 64
     - 59,097
     - 7,177
     - 6 fakeram7_64x28
     - 511.8
     - Input ``mesh_axi_req_valid[0]`` to output ``tag_axi_miss_ready[1]``,
       8 levels
   * - ``bat_texstore``
     - PIX_PER_CLK 1, CACHE_LINES 1,024
     - 63,560
     - 42,157
     - 96 fakeram7_256x32
     - 838.5
     - ``queue_head_q[1]`` to output ``texstore_tag_fill_done_valid``, 15
       levels
   * - ``bat_tag``
     - PIX_PER_CLK 1, CACHE_LINES 256
     - 155,981
     - 36,353
     - 40 fakeram7_256x34
     - 258.1
     - ``u_frontier.frontier[0]`` to an address pin of a request-queue
       macro, 27 levels, 649.0 ps of them in the last gate
   * - ``bat_tag``
     - PIX_PER_CLK 1, CACHE_LINES 1,024
     - 222,482
     - 47,060
     - 40 fakeram7_256x34, 36 fakeram7_64x21
     - 67.5
     - ``g_bank[0].u_bank.set_s1[1]`` to a tag RAM macro of the same bank
   * - ``bat_walk``
     - PIX_PER_CLK 1, MAX_WIDTH 1,280
     - 80,779
     - 11,432
     - None
     - 438.9
     - Input ``mesh_walk_ready_rows[0]`` to output ``walk_rob_band_start``,
       10 levels

The ``bat_tag`` row at 1,024 lines predates the registered allocation. On the
RTL of commit 5fa76d7 the same run gives 223,033 cells and 202.6 ps, on a
path of the request queue, and with the request queue's samples in RAM as
well it gives 208,566 cells and 392.8 ps (section 3).

The size of each unit follows the top parameters as below, read from its
RTL.

* ``bat_axi_rd``: OUTSTANDING sets the read tracker, which holds a state
  entry for every read in flight, one free flag per entry and one beat
  record per ID. The texel unpacking and the rest of the unit take no
  parameter. The row above is of that tracker, run with
  ``PNR_WORK=/tmp/axirob_a64_flat`` at commit 8f2e048. The earlier tracker,
  with a free list and a beat count and error flag per entry, gave 61,254
  cells, 7,424 square micrometres and 640.7 ps at the commit given above, of
  which 4,141 cells were flops. The unit at 64 reads now has 3,759 flops.
* ``bat_texstore``: PIX_PER_CLK sets the number of read lanes (24 at one
  pixel per clock, 48 at two and 96 at four), and each lane has four RAMs.
  CACHE_LINES sets their depth, a quarter of the lines. From 1,024 lines up
  the RAMs are macros and the cell count hardly changes (63,560 cells at
  1,024 lines and 65,924 at 8,192, both at one pixel per clock). At 512 and
  256 lines each RAM holds at most 4,096 bits, which the RAM wrapper builds
  from flops, so those sizes add 393,216 or 196,608 flop bits and are larger.
* ``bat_tag``: CACHE_LINES sets the slots of each of the four banks and the
  frontier's window (the number of lines, at most 1,024), and REQ_DEPTH, left
  at its default of 1,024, sets the request queue. At 256 lines every bank
  RAM holds at most 4,096 bits and is built from flops, and the unit has
  26,783 flops. It still holds 155,981 cells, against 219,082 at 8,192 lines
  in section 3. At 1,024 lines (run in ``/tmp/lp_synth_bat_tag_c1024``) it
  has 222,482 cells, more than at 256. The split of that build over its
  parts and the count at 512 lines were not measured. The split at 256
  lines is given at the end of this section.
* ``bat_walk``: MAX_WIDTH sets only a constant that the active width is
  compared with, so PIX_PER_CLK sets the size. One and two pixels per clock
  share the pair lanes, the band buffers and the depth of the column queues,
  and the interpolator makes one pixel per clock instead of two. The unit
  has 80,779 cells at one pixel per clock, against 123,943 at two in
  section 3.

The cells of ``bat_axi_rd`` by part are listed below, for the tracker with a
free list and per-entry beat counts (before) and for the present one
(after). They were measured by ``make synth-unit UNIT=bat_axi_rd
SYNTH_KEEP=1000`` at OUTSTANDING 512 and with ``BAT_PARAMS="OUTSTANDING
64"``, in work folders under ``/tmp/axirob_``. That option keeps every module
above 1,000 NAND2 equivalents as a module of its own, and these runs count 2
to 4 percent more cells than the flat runs above and in section 3.

.. list-table::
   :header-rows: 1

   * - Part
     - 512, before
     - 512, after
     - 64, before
     - 64, after
   * - 48 ``bat_srgb_table`` instances
     - 36,976
     - 36,976
     - 37,121
     - 37,068
   * - Rest of ``bat_unpack``
     - 10,002
     - 9,964
     - 9,908
     - 9,930
   * - ``bat_axi_tracker`` without its free list
     - 27,564
     - 20,014
     - 3,143
     - 2,970
   * - Free list (``bat_fifo`` and its two banks)
     - 26,003
     - None
     - 2,442
     - None
   * - Entry store macros
     - 12
     - 12
     - 6
     - 6
   * - ``bat_axi_rd`` itself
     - 10,364
     - 10,364
     - 10,344
     - 10,344
   * - Total
     - 110,921
     - 77,330
     - 62,964
     - 60,318

In the earlier tracker the free list held 512 entry numbers of 9 bits. Its
two banks of 256 x 9 stay under the 4,096-bit limit of the RAM wrapper, so
each was built from flops with a 256-to-1 read multiplexer, and the ASAP7
library has no flop with an enable, so every stored bit also took a
multiplexer. The beat count and error flag were kept per entry, each with
its own incrementer, and read through a 512-to-1 multiplexer. The tracker
now keeps one free flag per entry with a tree that picks the lowest free one,
and one beat record per ID with one shared incrementer (Belfort-ATW
Microarchitecture, section 8.5). At 512 reads its 3,102 flops are the 512
free flags, the 512 copy bits of the entry store, the order count and head
bit of each of the 256 IDs and the 256 records of 5 bits. The parts inside
the tracker were not measured one by one.

The sRGB tables now take 61 percent of the unit at 64 reads. The read data
port takes a beat in every cycle, so all 16 texels of a beat are converted in
one cycle, three components each, and each of the 48 conversions is a
256-entry table of 16-bit values of about 770 cells. The
rest of ``bat_unpack`` holds the 24 half-float conversions that the two
halves of a tile share and the format multiplexer of 768 bits. ``bat_axi_rd``
itself holds the beat pipeline (two 512-bit beat registers and the fill and
mesh output registers) and the address queue, 2,527 flops, most of them
with an enable and so with a multiplexer. None of these was changed, so the
unit still holds 59,097 cells at 64 reads.

With the changed tracker a read can still be issued in every cycle while an
entry is free, and an entry freed by a last beat in stage 2 can be issued in
the next cycle. An issue now takes the lowest free entry, so the ARIDs differ
from the first reuse of an entry on. After the change the five ``axi_rd``
runs, the five ``bat_axi_tracker`` proof tasks, mutant M013, ``top_smoke``,
``top_first_proof``, ``top_reset``, ``top_mem_random``, ``top_mem_random_s5``,
``top_fill_error_16f``, the smoke and first-proof runs of ``top_os64``,
``top_os256`` and ``top_p4``, ``perf_throughput``, ``perf_both_stalls``,
``perf_both_s8_combined`` and ``perf_p4_throughput`` pass. ``make gate-reset
UNIT=bat_axi_rd`` on the netlist of section 3 passes. The gate-level reset
testbench of ``bat_rob`` fixes PIX_PER_CLK, so the netlist at four pixels per
clock was not checked that way.

The cells of ``bat_regs`` by part are listed below, before and after the
changes described next. The parts were measured by ``make synth-unit
UNIT=bat_regs SYNTH_KEEP=1000 NUM_CORES=2`` at commits 33767e2 (before,
``PNR_WORK=/tmp/regscells_a``) and 0539af1 (after,
``PNR_WORK=/tmp/regscells_after``), and the flat totals by the same command
without ``SYNTH_KEEP`` in ``/tmp/regscells_flat_a`` and
``/tmp/regscells_flat_after``. Flops are counted from the synthesis
statistics report.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells before
     - Flops before
     - Cells after
     - Flops after
   * - ``bat_regs`` itself
     - 36,150
     - 5,848
     - 21,537
     - 3,960
   * - ``bat_pose_queue``
     - 13,695
     - 2,543
     - 12,932
     - 2,543
   * - ``bat_sub_queue``
     - 10,867
     - 2,032
     - 5,065
     - 962
   * - ``bat_counters``
     - 6,869
     - 1,189
     - 7,146
     - 1,189
   * - Total, kept modules
     - 67,581
     - 11,612
     - 46,680
     - 8,654
   * - Total, flat
     - 66,484
     - 11,612
     - 46,086
     - 8,654

The worst setup slack of the runs with kept modules was 370.3 ps before and
401.0 ps after, on paths from the APB inputs through the queues to a
counter, and that of the flat runs 627.6 ps and 672.8 ps (section 3).

Each register word used to be written through an index by the access
address, with its field mask looked up by the same index. Synthesis could
not tell that the mask is constant for every word, so it kept a reset flop,
a write multiplexer and a read input for each of the 4,096 bits of the 64
global and 64 eye words, where the register map has 2,208 writable bits.
Every word is now built on its own with its constant mask, and bits outside
it hold no flop. The submission queue kept four whole entries of 378 bits.
A frame start takes only the newest entry and retires the older ones by ID,
and a drop retires the oldest by ID, so the queue now keeps the newest entry
whole and a 16-bit ID for each pending entry. The pose queue sets the due
flag of a stored entry when its timestamp equals the next time base value
and clears it when the time base wraps to zero, which gives the flag of the
magnitude compare with one equality per entry. A counter now adds its
increment into its low bits and selects its upper bits or their increment
by the carry. That adds about 480 cells to ``bat_counters``, and it took the
worst path of the run with kept modules, from ``apb_penable`` to the
RETIRE_LOST counter, from 248.9 ps (commit 611b902,
``PNR_WORK=/tmp/regscells_b``) to 442.0 ps (commit edd7354,
``PNR_WORK=/tmp/regscells_c``).

Every part still has 5 to 6 cells per flop, because ASAP7 has no flop with
an enable, so every stored bit has a multiplexer and every reset flop an
inverter. The 8,654 flops are those the register map needs: 2,208 register
bits, 1,531 frame, slice and mesh shadow bits, the 2,304 bits of the eight
pose entries, the latched pose, the newest and the current submission, the
retire FIFO, the counters and the time base. The unit is therefore
estimated at 14.3 to 16.9 GB in the table below, which is still above
12 GB.

After the change the four ``regs`` runs, mutants M021, M022 (its miter
proof) and M023, ``make lint`` and ``make gate-reset UNIT=bat_regs`` on the
flat netlist pass. So do ``top_smoke``, ``top_first_proof``,
``top_multi_frame``, ``top_reset``, ``top_mesh_swap``, ``top_early_vsync``,
``top_pose_in_latch``, ``top_mesh_error``, ``top_line_overrun``,
``top_pose_drop``, ``top_sub_queue``, ``top_fill_error_16f``,
``top_early_vsync_pending``, ``top_latch_back_to_back``,
``top_shadow_registers``, ``top_late_latch``, ``top_counter_clear``,
``top_gap_apb_rules``, the three ``top_gap_retire_pop`` runs, both
``top_gap_byte_boundary`` runs, the two submit and two mesh-swap runs at the
frame start, the three ``top_w1c`` runs and ``top_random_config_s1``, the
smoke, first-proof, shadow-register, counter-clear and late-latch runs of
``top_p1`` and the last three of ``top_p4``, all without coverage.

The table below gives the estimate of the line above for every unit not yet
laid out, at the size it would be laid out at. The cells of
``bat_regs`` and ``bat_vxform`` are those of section 3, those of
``bat_filter`` and ``bat_homography`` come from the synthesis of their layout
runs at commit ad938d5, and those of ``bat_walk`` from the flat run at
commit 81eb8d7 below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Instances, estimated
     - Routing memory, estimated
     - Fits 12 GB
   * - ``bat_filter``
     - PIX_PER_CLK 1, the smallest
     - 32,841
     - 36,000 to 43,000
     - 10.4 to 12.3 GB
     - At the lower ratio only
   * - ``bat_homography``
     - No size parameter
     - 58,581
     - 64,200 to 76,700
     - 17.9 to 21.2 GB
     - No
   * - ``bat_regs``
     - No size parameter
     - 46,086
     - 50,500 to 60,300
     - 14.3 to 16.9 GB
     - No
   * - ``bat_vxform``
     - No size parameter
     - 67,769
     - 74,300 to 88,700
     - 20.6 to 24.4 GB
     - No
   * - ``bat_axi_rd``
     - OUTSTANDING 64, the smallest
     - 59,097
     - 64,800 to 77,300
     - 18.1 to 21.4 GB
     - No
   * - ``bat_texstore``
     - PIX_PER_CLK 1 and CACHE_LINES 1,024, the fewest cells
     - 63,560
     - 69,700 to 83,200
     - 19.4 to 22.9 GB, and more for its 96 macros
     - No
   * - ``bat_tag``
     - PIX_PER_CLK 1 and CACHE_LINES 256, the fewest cells measured
     - 155,981
     - 170,900 to 204,100
     - 46.2 to 55.0 GB
     - No
   * - ``bat_walk``
     - PIX_PER_CLK 1 and MAX_WIDTH 1,280, the smallest
     - 64,247
     - 70,400 to 84,100
     - 19.6 to 23.2 GB
     - No

``bat_filter`` at PIX_PER_CLK 1 is the one unit whose estimate reaches below
12 GB, so it is laid out at that size. For every other unit not yet laid out
the estimate is above 12 GB at each swept size that was measured, so no size
of theirs meets that limit and none is chosen. The line rests on two runs of
at most 17,321 instances and is extended here to several times that, so only
a layout run can show whether a size fits.

The split of ``bat_tag`` at 256 lines over its parts was measured with
``make synth-unit UNIT=bat_tag BAT_PARAMS="PIX_PER_CLK 1 CACHE_LINES 256"
SYNTH_KEEP=1000 PNR_WORK=<folder> NUM_CORES=2`` at commit 8d17a99, and again
at commit 1994a95, which keeps the samples of the requests waiting for their
lookups in the request queue's RAM instead of flops (Belfort-ATW
Microarchitecture, section 9.3). Kept modules stop constants and unused bits
at their boundaries, so this netlist is larger than the flat one (177,021
cells against 155,981 at 8d17a99). The table below gives the cells and flops
of each part, with the four banks added together.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells, 8d17a99
     - Flops, 8d17a99
     - Cells, 1994a95
     - Flops, 1994a95
   * - Bank stage logic and line state, 4 banks
     - 49,140
     - 7,292
     - 49,416
     - 7,292
   * - Bank job queues (``u_job_fifo``), 4
     - 28,308
     - 5,768
     - 28,308
     - 5,768
   * - Bank tag RAMs in flops (``u_tag_ram``), 4
     - 27,047
     - 6,336
     - 27,036
     - 6,336
   * - Bank release pipelines (``u_release``), 4
     - 16,369
     - 2,616
     - 16,533
     - 2,616
   * - Bank result queues (``u_result_fifo``), 4
     - 12,504
     - 2,536
     - 12,504
     - 2,536
   * - Pending queue (``u_pending_fifo``)
     - 15,531
     - 2,957
     - 5,940
     - 1,133
   * - Request queue FIFOs, without macros
     - 9,225
     - 1,076
     - 9,201
     - 885
   * - Miss address pipeline (``u_miss``)
     - 6,511
     - 999
     - 6,511
     - 999
   * - Mapper (``u_map``)
     - 5,383
     - 915
     - 5,445
     - 927
   * - Run logic, assembly and release registers
     - 4,008
     - 884
     - 1,788
     - 338
   * - Frontier (``u_frontier``)
     - 2,955
     - 291
     - 2,955
     - 291
   * - RAM macros
     - 40 fakeram7_256x34
     - None
     - 16 fakeram7_128x64, 20 fakeram7_256x32
     - None
   * - Total
     - 177,021
     - 31,670
     - 165,673
     - 29,121

Most cells of the unit store a bit. The library has no flop with an enable,
so a stored bit takes a flop, an enable multiplexer and its share of the
read multiplexer. The bank parts have from 4.3 (tag RAMs) to 6.8 (stage
logic) cells per flop. The state that grows with the cache (tags, counts,
stamps and line flags) comes to about 10,500 bits at 256 lines, held in
flops because each bank array is under 4,096 bits. The remainder is queues
and stage registers of a fixed size. Each bank queues 8 jobs of 179 bits, sized for two pair lanes in
every build, and 8 results of 78 bits, and its stage 1 keeps copies of the
RAM words it read. Before 1994a95 the unit also kept 16 waiting requests of
184 bits in flops, of which 114 were samples.

Commit 1994a95 removes 11,348 cells and 2,549 flops, 6.4% of the unit, and
replaces the 40 macros of the request queue by 36 smaller ones. The worst
setup slack before placement went from 240.2 ps to 319.1 ps. The bank parts,
which hold 71% of the cells, were not changed. The flat netlist of the same
build, by the same command without ``SYNTH_KEEP``, went from 155,981 cells
and 26,783 flops at 8d17a99 to 139,276 cells and 23,562 flops at 1994a95,
with a worst slack of 461.2 ps against 258.1 ps. It loses more than the kept
netlist, because the bits of the banks' result slots above the slot within
the bank are no longer read and are removed (672 flops, 7 bits of 3 slots in
8 entries of 4 banks). On the line of this section 139,276 cells
give about 152,600 to 182,200 instances and 41 to 49 GB, so the unit still
does not fit 12 GB at this size. The ``bat_tag`` row of section 3, at the
default size, predates 1994a95 and was not run again.

The four tag banks were then made one module with one set of parameters, as
a layout with the bank as a block requires (section 6.1). A bank numbers its
lines within the bank, and ``bat_tag`` puts the bank number on a miss as it
leaves the unit (commit 187a312). The bank's result queue holds only the
slot within the bank of its own pair lanes (a85a389), its job queue holds
only the lookups of its own pair lanes (1944e23), and stage 1 keeps no copy
of the RAM words it read but reads a waiting lookup's set again (072cbe0,
Belfort-ATW Microarchitecture, sections 4.2 and 4.4). The table below gives
the kept netlist of ``bat_tag`` before these changes, at commit 33767e2, and
after them, at 072cbe0, by the command above with a work folder of its own
for each run. The bank's result queue is now below the SYNTH_KEEP size and
is counted with the stage logic in both columns.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells, 33767e2
     - Flops, 33767e2
     - Cells, 072cbe0
     - Flops, 072cbe0
   * - Bank stage logic, line state and result queues, 4 banks
     - 62,129
     - 9,936
     - 45,522
     - 6,672
   * - Bank job queues (``u_job_fifo``), 4
     - 28,308
     - 5,768
     - 13,312
     - 2,696
   * - Bank tag RAMs in flops (``u_tag_ram``), 4
     - 26,846
     - 6,336
     - 27,201
     - 6,336
   * - Bank release pipelines (``u_release``), 4
     - 16,521
     - 2,616
     - 16,402
     - 2,616
   * - Pending queue (``u_pending_fifo``)
     - 5,940
     - 1,133
     - 5,940
     - 1,133
   * - Request queue FIFOs, without macros
     - 9,201
     - 885
     - 9,950
     - 885
   * - Miss address pipeline (``u_miss``)
     - 6,511
     - 999
     - 6,511
     - 999
   * - Mapper (``u_map``)
     - 5,445
     - 927
     - 5,716
     - 927
   * - Run logic, assembly and release registers
     - 1,788
     - 338
     - 1,788
     - 338
   * - Frontier (``u_frontier``)
     - 2,691
     - 289
     - 2,691
     - 289
   * - RAM macros
     - 36
     - None
     - 36
     - None
   * - Total
     - 165,416
     - 29,227
     - 135,069
     - 22,891

The kept netlist loses 30,347 cells (18.3%) and 6,336 flops. The job queues
drop 96 of their 179 bits per entry, the result queues 60 of their 78, and
each bank's stage 1 drops 312 flops of copies (176 of the tag row, 88 of the
use word and 48 of the release word). The request queue FIFOs and the
mapper, whose RTL did not change, differ by 749 and 271 cells between the
two runs. The worst setup slack of the kept netlist went from 447.2 ps to
445.3 ps. The flat netlist, by the same command without ``SYNTH_KEEP``, went
from 138,540 cells, 23,668 flops and 31,769 square micrometres to 133,223
cells, 22,420 flops and 30,906 square micrometres, and its worst slack from
424.0 ps to 556.0 ps. It loses less, because it already removed the
constant bits of the job and result queues, so its gain is the stage 1
copies. On the line of this section 133,223 cells give about 146,000 to
174,300 instances and 39 to 47 GB, so the unit still does not fit 12 GB as
one layout.

The bank alone at the same size was measured by ``make synth-unit
UNIT=bat_tag_bank BAT_PARAMS="SLOTS 64 PAIR_LANES 1" SYNTH_KEEP=1000
PNR_WORK=<folder> NUM_CORES=2`` and by the same command without
``SYNTH_KEEP``, before and after the changes, as given below. Its job port
keeps the width of every build, so its unused lookups are inputs that no
cell reads.

.. list-table::
   :header-rows: 1

   * - Part of ``bat_tag_bank``
     - Cells, 33767e2
     - Flops, 33767e2
     - Cells, 072cbe0
     - Flops, 072cbe0
   * - Stage logic, line state and result queue
     - 15,116
     - 2,484
     - 11,499
     - 1,668
   * - Job queue (``u_job_fifo``)
     - 7,076
     - 1,442
     - 3,328
     - 674
   * - Tag RAM in flops (``u_tag_ram``)
     - 7,052
     - 1,584
     - 7,222
     - 1,584
   * - Release pipeline (``u_release``)
     - 4,089
     - 654
     - 4,199
     - 654
   * - Total, kept
     - 33,333
     - 6,164
     - 26,248
     - 4,580
   * - Total, flat
     - 31,325
     - 5,660
     - 25,421
     - 4,532

The worst slack of the bank alone went from 518.6 ps to 564.8 ps kept and
from 614.4 ps to 652.9 ps flat.

The setup margin was checked on the same RTL by ``make synth-unit
UNIT=bat_tag_bank NUM_CORES=2``, with and without ``BAT_PARAMS="PAIR_LANES
2"``, and by ``make synth-unit UNIT=bat_tag BAT_PARAMS="PIX_PER_CLK 1
CACHE_LINES 1024" NUM_CORES=2``, each in a work folder of its own. The
results are given below against those of section 3, which were measured
before these changes, the bank rows on commit 5fa76d7 and the ``bat_tag``
row on the RTL with the sample queue described there.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells, before
     - Worst slack (ps), before
     - Cells, 072cbe0
     - Worst slack (ps), 072cbe0
   * - ``bat_tag_bank``, 2,048 slots, PAIR_LANES 1
     - 44,558
     - 499.6
     - 38,728
     - 541.1
   * - ``bat_tag_bank``, 2,048 slots, PAIR_LANES 2
     - 49,904
     - 524.5
     - 47,551
     - 437.7
   * - ``bat_tag``, PIX_PER_CLK 1, CACHE_LINES 1,024
     - 208,566
     - 392.8
     - 201,079
     - 403.7

Every run keeps the 250 ps margin. Both bank paths run from a use RAM
macro output through the stage 1 decision to the use word written back,
through 27 and 29 cells, as before the change. No path to a tag RAM pin is
worse, so the wider address select of the re-read stays off the critical
path. The bank at PAIR_LANES 2 lost 86.8 ps on that path although the copy
select ahead of the decision is gone, which was not traced further. The
bank's area went from 10,240 to 9,437 square micrometres at PAIR_LANES 1
and from 10,986 to 10,591 at PAIR_LANES 2, and the tag RAM wrapper lost
its unused 176-bit read hold register at this size. In ``bat_tag`` at
1,024 lines the worst path is again the one from the frontier register to
``tag_filter_req_valid``, and the worst path between registers, from
``use_forward_q`` of bank 3 to a use RAM word, has 494.9 ps.

The registered allocation and the window test one cycle ahead of commit
5fa76d7 came with one more TAG_STALLS cycle per eye in perf_p4_throughput
and perf_p4_throughput_s12 (Belfort-ATW Measured Results, section 2.2). The
two were told apart on copies of the RTL of 072cbe0, deliberate test
variants outside the repository, by ``make test TESTS="perf_p4_throughput
perf_p4_throughput_s12"``, as given below.

.. list-table::
   :header-rows: 1

   * - RTL
     - TAG_STALLS, scale 1.0, eyes 0 and 1
     - TAG_STALLS, scale 1.2, eyes 0 and 1
   * - 33767e2, before the changes of this section
     - 387, 410
     - 1,639, 1,641
   * - 072cbe0
     - 388, 410
     - 1,639, 1,641
   * - 072cbe0 with the window tested in the cycle of the decision, limit
       WINDOW - 4
     - 388, 410
     - 1,639, 1,641
   * - 072cbe0 with an allocation pushed in the cycle of the decision, the
       window test left one cycle ahead
     - 387, 409
     - 1,638, 1,641

The added cycle comes from the registered allocation, which pushes a miss
and numbers it one cycle after the decision, and not from the window test.
Every other figure of these runs was the same in all four rows.

The walker's cells were split over its submodules by ``make synth-unit
UNIT=bat_walk BAT_PARAMS="PIX_PER_CLK 1 MAX_WIDTH 1280" SYNTH_KEEP=1000``,
which keeps every submodule above 1,000 NAND2 equivalents as a module of its
own, by the same command without ``BAT_PARAMS`` at the default size, and
with ``BAT_PARAMS="PIX_PER_CLK 4"``. Each run was made on an export of its
commit in a work folder of its own under ``/tmp``, at commit 8d17a99 before
the changes below and at commit 81eb8d7 after them. The table below gives the
cells and flops of each instance. The fade datapath and its three multipliers
are built once per pixel, and their rows give the sum over the pixels.

.. list-table::
   :header-rows: 1

   * - Instance
     - PIX_PER_CLK 1, before
     - PIX_PER_CLK 1, after
     - Default, before
     - Default, after
     - PIX_PER_CLK 4, before
     - PIX_PER_CLK 4, after
   * - ``bat_walk`` less its submodules
     - 2,757 (542 flops)
     - 1,583 (198 flops)
     - 2,826 (542 flops)
     - 1,498 (198 flops)
     - 3,093 (600 flops)
     - 1,481 (201 flops)
   * - ``u_corner``
     - 6,663 (451)
     - 6,663 (451)
     - 6,663 (451)
     - 6,663 (451)
     - 7,049 (451)
     - 7,049 (451)
   * - ``u_req_fifo``
     - 3,773 (717)
     - 3,773 (717)
     - 3,773 (717)
     - 3,773 (717)
     - 3,850 (717)
     - 3,850 (717)
   * - ``u_column_fifo``, then ``u_column_queue``
     - 7,396 (1,427)
     - 7,571 (1,432)
     - 7,396 (1,427)
     - 7,571 (1,432)
     - 14,003 (2,850)
     - 15,702 (2,857)
   * - ``u_interp`` less its submodules
     - 28,455 (5,260)
     - 15,544 (2,545)
     - 44,352 (7,333)
     - 23,073 (3,509)
     - 69,285 (11,158)
     - 38,248 (5,416)
   * - ``u_interp.u_pair_fifo``, then ``u_interp.u_pair_queue``
     - 17,076 (3,261)
     - 17,508 (3,269)
     - 30,991 (5,981)
     - 31,738 (5,989)
     - 58,582 (11,437)
     - 59,557 (11,445)
   * - ``u_fade`` less its multipliers
     - 7,566 (1,551)
     - 4,939 (687)
     - 15,186 (3,102)
     - 9,893 (1,374)
     - 30,445 (6,204)
     - 19,784 (2,748)
   * - ``u_fade_mul``
     - 11,043 (606)
     - 11,043 (606)
     - 22,086 (1,212)
     - 22,086 (1,212)
     - 43,944 (2,424)
     - 43,944 (2,424)
   * - Whole unit
     - 84,729 (13,815)
     - 68,624 (9,905)
     - 133,273 (20,765)
     - 106,295 (14,882)
     - 230,251 (35,841)
     - 189,615 (26,259)
   * - Area (um\ :sup:`2`)
     - 12,024.8
     - 9,367.2
     - 18,800.4
     - 14,495.6
     - 32,593.6
     - 25,957.7
   * - Worst slack (ps)
     - 463.9
     - 482.9
     - 508.6
     - 447.6
     - 419.0
     - 394.6
   * - Worst register-to-register slack (ps)
     - 896.1
     - 896.1
     - 773.4
     - 773.4
     - 429.2
     - 429.2

Before the changes the flops took most of the cells, at about five cells per
flop once the enable and read multiplexers are counted. Three structures held
far more than their job needed:

* The block setup held all six channel axes in each of its three stages and
  filled a next-block bank of four values per pixel and channel axis, while a
  block runs for at least 16 clocks. The setup now takes one channel axis per
  clock through two stages and writes the bank directly, and the bank and the
  runner keep the top and step of each pixel, with the next group column's
  values formed by the runner's own stride adders.
* Every group's rounded coordinates and tag were carried through seven and
  eight output stages beside the fade datapath. The pair queue now takes the
  tag at issue and the coordinates one clock later into the entry that the
  group's credit reserves, and the fade completes the entry.
* Corner results were collected in an assembly register of five corners and
  a separate tag FIFO before the column FIFO. The column queue now takes the
  tag at the column's first issue and each result into its entry.

The walker bench compares each pixel with the reference model at one, two and
four pixels per clock. Every one of its runs gives the same result as before
the changes, and its throughput runs give the figures of Belfort-ATW
Microarchitecture, section 9.2, including the known 7-cycle wait of
``walk_p4_throughput_shared_s12``.

The pair queue is now the largest part (26% at one pixel per clock, 30% at the
default and 31% at four pixels per clock). At one pixel per clock it is
followed by the interpolator's runner and bank, the fade multipliers, the
column queue and the corner interpolation. The pair queue stays in flops. At
one pixel per clock it holds 3,248 bits, under the 4,096 bits above which the
RAM wrappers use macros, and every entry is written in three different clocks
and read in a fourth, which no one-port macro allows.

In every run the worst path runs from an input to an output, from
``seq_walk_frame_start`` to ``walk_mesh_rd_en`` at one pixel per clock before
the changes, from ``homography_walk_hbuf`` to ``walk_rob_band_start`` at four
pixels per clock before them, and from ``mesh_walk_ready_rows`` to
``walk_rob_band_start`` in the other four runs. None of these paths passes
through the changed logic. The worst path between registers runs from the
fade gain register into the first stage of a fade multiplier in all six.

A layout synthesizes the unit flat, without ``SYNTH_KEEP``, which lets
synthesis optimize across the submodules. The flat runs at PIX_PER_CLK 1 and
MAX_WIDTH 1,280 gave the figures below, by the first command above without
``SYNTH_KEEP``. The run at commit 8d17a99 gives the same cells and slack as
the run at commit c13e393 in the table of unit sizes above.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before (8d17a99)
     - After (81eb8d7)
   * - Cells
     - 80,779
     - 64,247
   * - Flops
     - 13,660
     - 9,747
   * - Area (um\ :sup:`2`)
     - 11,431.6
     - 8,794.4
   * - Worst slack (ps)
     - 438.9
     - 415.4
   * - Worst path
     - Input ``mesh_walk_ready_rows[0]`` to output ``walk_rob_band_start``
     - ``front_band_q[0]`` to output ``walk_mesh_rd_en``
   * - Worst register-to-register slack (ps)
     - 722.8
     - 553.7

6.9 ``bat_filter`` and ``bat_homography`` Runs
----------------------------------------------

Both runs were started together at commit ad938d5, each by ``make pnr`` on a
clone of the repository outside the work tree, on a machine shared with
simulation builds at a load average of about 10 to 20. ``bat_filter`` was run
at PIX_PER_CLK 1 (section 6.8) with ``BAT_PARAMS="PIX_PER_CLK 1"`` and
NUM_CORES 4 in a shell limited to 15 GB of virtual memory, and
``bat_homography`` at its only size with NUM_CORES 3 in one limited to 21 GB.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_filter``, PIX_PER_CLK 1
     - ``bat_homography``
   * - Synthesized cells
     - 32,841
     - 58,581
   * - Instances after placement and repair
     - 36,041
     - 69,169 (after global routing)
   * - Hold buffers at clock tree synthesis, after global routing
     - 2,017, 21
     - 7,642, 29
   * - Setup and hold slack after global routing, WC (ps)
     - Met
     - 406.2, 20.0
   * - Detailed routing
     - 108 min, peak 10.46 GB, 0 violations after 6 iterations
     - Stopped in its first iteration after 46 min, at 10.5 GB
   * - Whole run
     - 159 min, peak 10.46 GB
     - Not finished
   * - Setup slack WC, BC (ps)
     - 128.4, 524.6
     - Not reached
   * - Hold slack WC, BC (ps)
     - 34.5, 13.5
     - Not reached
   * - DRC violations, unrouted nets
     - 0, 0 of 36,272
     - Not reached

The ``bat_filter`` run passed the check of section 6.1 as it was when the
run was made. Its worst WC setup path ends at the output
``filter_texstore_rd_slot[516]``. Under the check of section 6.1 as it is now
(``make pnr-check`` on a copy of the run folder) the same figures are read,
with 1,096 of 1,470 inputs and 734 of 764 outputs read back at both corners,
no partly annotated driver and no DRC violation, and the check fails on three
counts. The reset input is a false path, so no recovery or removal check has
a timed path. 374 inputs have no load. The 30 outputs
``filter_rob_write[30..59]`` are driven by tie cells. The copy of the
``bat_mesh`` run of section 6.7 fails the same check on the first two counts
(358 inputs without a load), with the figures of that section.

``bat_homography`` reached detailed routing while ``bat_filter`` was still
routing. The two routers then held 10.2 and 10.5 GB and the machine had 2 GB
left, so the ``bat_homography`` router was stopped and the run abandoned. It
is not counted as an attempt. Its netlist also failed ``make gate-sim``
(section 7), so the run cannot be resumed and the next one starts from the
corrected RTL. ``bat_filter`` peaked at 10.46 GB for 36,041
instances, on the line of section 6.8 (10.3 GB), which puts
``bat_homography`` at about 18 GB.

6.10 Runs under the Final Constraints
-------------------------------------

The runs below were made at commit 8d17a99, which times the reset input like
the data inputs (section 6.1). Each ran by ``make pnr UNIT=<unit>
PNR_WORK=<folder> NUM_CORES=3`` on a clone of the repository outside the work
tree, in a shell limited to 10 to 16 GB of virtual memory, with up to three
layouts and the simulation and synthesis builds of other work on the machine
at a load average of about 10 to 20. ``bat_filter`` ran with
``BAT_PARAMS="PIX_PER_CLK 1"`` (section 6.8). The figures were then read by
``make pnr-check`` with the check of section 6.1 on the run folders. The time
and peak memory are those of the whole ``make pnr``, read by ``time -v``.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_seq``
     - ``bat_recip``
     - ``bat_mesh``
     - ``bat_rob``
     - ``bat_filter``, PIX_PER_CLK 1
   * - Instances, macros
     - 11,657, none
     - 17,358, none
     - 15,319, 56
     - 25,624, 12
     - 36,074, none
   * - Area (um\ :sup:`2`)
     - 1,395.9
     - 2,124.5
     - 6,385.5
     - 41,969.3
     - 4,135.7
   * - Hold buffers
     - 1,715
     - 1,393
     - 1,454
     - 1,423
     - 2,061
   * - Setup slack WC, BC (ps)
     - 86.1, 843.0
     - 527.4, 1,167.4
     - 541.5, 1,025.7
     - 704.4, 1,097.4
     - 148.6, 521.5
   * - Hold slack WC, BC (ps)
     - 53.9, 14.3
     - 82.3, 15.0
     - 66.6, 15.3
     - 81.5, -3.7
     - 29.4, 14.1
   * - Recovery slack WC, BC (ps)
     - 1,082.5, 1,283.2
     - 1,397.8, 1,456.2
     - 1,295.6, 1,379.6
     - 1,078.1, 1,278.3
     - 1,255.2, 1,387.1
   * - Removal slack WC, BC (ps)
     - 55.2, 61.1
     - 42.6, 46.3
     - 38.5, 43.6
     - 48.1, 52.7
     - 41.3, 43.8
   * - DRC violations, unrouted nets
     - 0, 0 of 11,375
     - 0, 0 of 16,589
     - 0, 0 of 16,044
     - 0, 0 of 7,134
     - 0, 0 of 36,305
   * - Inputs without a load, outputs tied
     - 113, 0
     - 0, 0
     - 358, 0
     - 332, 1
     - 374, 30
   * - Run time, peak memory
     - 26 min, 3.9 GB
     - 33 min, 5.3 GB
     - 46 min, 8.5 GB
     - 66 min, 15.7 GB
     - 62 min, 10.1 GB
   * - Check
     - Pass
     - Pass
     - Pass
     - Fails on hold at BC
     - Pass

The runs took from a third to a half of the time of the earlier runs of the
same units (sections 6.5, 6.7 and 6.9), and the peak memory of ``bat_rob``
rose from 12.5 GB to 15.7 GB. ``bat_filter`` at 36,074 instances peaked at
10.1 GB, close to the line of section 6.8.

The worst hold path of ``bat_rob`` ends at the write-data pin ``wd_in[22]`` of
a band-store macro, which needs 50 ps of hold. Hold repair after global
routing left 20.1 ps on those pins, the margin of the configuration, and
detailed routing took 23.8 ps of it, against 8.0 ps on ``bat_seq``, because
the wires to the macros are long. The second attempt repairs ``bat_rob`` to a
40 ps margin, set for that unit in the configuration. It ran by the same
command on commit 8d17a99 with that setting added, and gave the figures
below. The netlist is the same as that of the first attempt, apart from the
source paths in its attributes.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_rob``, attempt 2
   * - Instances, macros
     - 26,812, 12
   * - Area (um\ :sup:`2`)
     - 42,056.0
   * - Hold buffers
     - 2,611
   * - Setup slack WC, BC (ps)
     - 678.2, 1,088.9
   * - Hold slack WC, BC (ps)
     - 81.9, 11.8
   * - Recovery slack WC, BC (ps)
     - 1,073.9, 1,275.4
   * - Removal slack WC, BC (ps)
     - 48.5, 53.7
   * - DRC violations, unrouted nets
     - 0, 0 of 8,322
   * - Inputs without a load, outputs tied
     - 332, 1
   * - Run time, peak memory
     - 42 min, 15.8 GB
   * - Check
     - Pass

The worst hold path at BC again ends at a write-data pin of a band-store
macro, now with 11.8 ps.

6.11 Register Block
-------------------

``bat_regs`` was laid out whole at its one size, on commit f02e45b, which
holds the restructured register block of section 6.8 (46,086 cells, 8,654
flops), with ``make pnr UNIT=bat_regs NUM_CORES=4``. Both attempts stopped
in the repair after clock tree synthesis with the resizer's error RSZ-0060
(maximum buffer count), before routing, so no routed figure exists.

After the clock tree, 8,164 endpoints lay below the 20 ps hold margin at BC.
They are the copies between registers: the frame-shadowed and
slice-shadowed registers loaded from the programmed ones, the pose queue
entries loaded from the staged pose, and the read data register. Such a path
has one gate between two flops, 58.6 ps at BC on the worst of them, against
a requirement of 74.8 ps made of the 50 ps clock uncertainty of
``syn/constraint.sdc``, 9.8 ps of hold time and the clock skew (-16.2 ps of
slack before repair, on ``u_pose_queue.entry_q[3][275]``).

.. list-table::
   :header-rows: 1

   * - Attempt
     - Change
     - Hold buffers when it stopped
     - Hold slack left
     - Run time, peak memory
   * - 1
     - None
     - 10,771, the flow's limit of 20 percent of the instances
     - 19.7 ps at BC on one endpoint, 0.3 ps short of the margin
     - 11 min, 1.1 GB
   * - 2
     - Limit raised to 30 percent for every repair call, in a hook of the
       configuration that is not kept
     - 16,156, the raised limit
     - Every endpoint above the margin
     - 2 min from the saved placement, 1.1 GB

The hold buffers would add a third to the unit's cells. The unit is listed
as a miss after its two attempts (Belfort-ATW, section 6).

The first hierarchical layout of ``bat_tag`` stopped the same way, in its
block. ``make pnr UNIT=bat_tag BAT_PARAMS="PIX_PER_CLK 1 CACHE_LINES 256"
BLOCKS=bat_tag_bank bat_tag_bank_PARAMS="PAIR_LANES 1 SLOTS 64"
PNR_STAGE=floorplan NUM_CORES=3`` on commit 30b3867 found 4,469 endpoints of
the bank block below the hold margin after its clock tree, and the repair
stopped at its limit with 5,085 buffers, after 7 minutes and 0.8 GB. The
unit around the blocks was not reached.

6.12 ``bat_homography``
-----------------------

``bat_homography`` was laid out whole at its one size on commit d6ce5d4,
whose homography RTL is that of commit 8d17a99, with ``make pnr
UNIT=bat_homography NUM_CORES=4``, alone on the machine apart from
simulation builds, and checked with ``make pnr-check``. The estimate of
section 6.8 gave 17.9 to 21.2 GB, and detailed routing peaked at 18.8 GB. The
table below gives the figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_homography``
   * - Cells after synthesis, instances after layout
     - 57,836, 68,685
   * - Area (um\ :sup:`2`)
     - 8,414.5
   * - Hold buffers
     - 7,892
   * - Setup slack WC, BC (ps)
     - 384.9, 989.7
   * - Hold slack WC, BC (ps)
     - 63.9, 6.8
   * - Recovery slack WC, BC (ps)
     - 1,029.1, 1,260.0
   * - Removal slack WC, BC (ps)
     - 57.6, 53.3
   * - DRC violations, unrouted nets
     - 0, 0 of 68,530
   * - Inputs without a load, outputs tied
     - 431, 0
   * - Run time, peak memory
     - 81 min, 18.8 GB
   * - Check
     - Pass

The setup slack at WC lies 323.6 ps below the 708.5 ps of the unit's
synthesis (section 3), inside a multiplier lane. Most of the hold buffers
sit on short paths between registers, as in ``bat_regs`` (section 6.11).

6.13 ``bat_axi_rd``
-------------------

``bat_axi_rd`` was laid out whole at OUTSTANDING 64, its smallest swept size,
by ``make pnr UNIT=bat_axi_rd BAT_PARAMS="OUTSTANDING 64" NUM_CORES=4`` on
commit e2fdbce, and checked with ``make pnr-check``. The default size of 512
reads does not fit this machine's memory in routing. The estimate of section
6.8 gave 18.1 to 21.4 GB. The table below gives the figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_axi_rd``, OUTSTANDING 64
   * - Macros
     - 6 fakeram7_64x28
   * - Area (um\ :sup:`2`), utilisation
     - 7,572, 42 percent
   * - Hold buffers
     - 4,269
   * - Setup slack WC, BC (ps)
     - 398.9, 645.8
   * - Hold slack WC, BC (ps)
     - 79.4, 6.8
   * - Recovery slack WC, BC (ps)
     - 975.4, 1,251.7
   * - Removal slack WC, BC (ps)
     - 66.2, 62.4
   * - DRC violations, unrouted nets
     - 0, 0 of 62,015
   * - Inputs without a load, outputs tied
     - 384, 19
   * - Run time, peak memory
     - 100 min, 19.0 GB
   * - Check
     - Pass

The worst setup path ends at the output ``tag_axi_miss_ready[1]``, the
endpoint of the unit's worst path before placement at this size (section
6.8).

7. Netlist Checks
=================

Both checks take the synthesized netlist (``1_2_yosys.v``) of a unit's ``make
pnr`` or ``make synth-unit`` build. Most figures below used the ``bat_rob``
netlist of the earlier layout build named in section 6.3 and the ``bat_seq``
netlist of ``make synth-unit UNIT=bat_seq PNR_WORK=/tmp/pnr_synth`` on the
current RTL, which gave the same 8,906 cells and 254.4 ps of slack as section
3. The next two rows used the ``bat_seq`` netlist of the layout runs of
section 6.2, and the rows after them the netlists of the layout runs of
section 6.5 with the testbenches of commit c8c6b5c. The last rows used the
netlists of the ``bat_filter`` and ``bat_homography`` layout runs started at
commit ad938d5 and those of ``make synth-unit`` in section 6.8.

``make gate-sim UNIT=<unit>`` rebuilds the netlist's cells from their Liberty
functions and flattens them into the unit with yosys, because Verilator cannot
read the UDP tables of the cell library's Verilog models. The top-level
testbench is then built with that netlist in place of the unit's RTL, with
the RAM macro models and the bound checkers of every other unit, and one test
is run against the reference model (``first_proof`` with seed 1 unless
``GATE_TEST`` and ``GATE_SEED`` are given). The netlist has no parameters, so
``BAT_PARAMS`` must repeat the top parameters given to its synthesis. The
testbench is then built at those values, as the top-level builds at other
sizes are, with each one also given to the C++ bench as a ``BAT_<name>``
define. A netlist port whose width differs from the top's stops the check.
PIX_PER_CLK 1 and 2 give the same port widths in several units, so a wrong
PIX_PER_CLK can pass that test unseen. CACHE_LINES changes no port width of
``bat_texstore``, whose default of 4,096 lines differs from the top's 8,192.
The check therefore stops when a parameter of the unit has a default other
than the top's and ``BAT_PARAMS`` does not give it. ``bat_filter`` and
``bat_walk`` take their eye number as a parameter and select that eye's
border colour or fade gain with it. Their netlist is synthesized for eye 0,
so it replaces the unit in eye 0 only, and eye 1 keeps the RTL behind a
wrapper of the same name.

``make gate-reset UNIT=<unit>`` builds the netlist in Icarus with the ASAP7
cell models (the ``RVT`` Verilog files of the platform and ``empty.v``) and
the macro models. Every flop starts at X. The testbench
``dv/gate/<unit>_reset_tb.sv`` ties the unit's inputs to zero and connects its
valid, ready and flag outputs to ``dv/gate/bat_gate_reset_check.sv``, which
holds reset for four cycles and then checks that those outputs are known on
each of the 32 cycles after release. ``bat_recip`` has no such outputs and its
data flops are not reset, so its testbench sends one known operand on every
cycle from release and checks the result on the 32 cycles after the first
operand has passed the 15-cycle pipeline. ``BAT_PARAMS`` is handed to the
testbench as parameters of the same names, which set its port widths.

The testbenches of ``bat_homography``, ``bat_filter``, ``bat_regs`` and
``bat_vxform`` were run on the netlists of ``make synth-unit`` at commit
974e159, because those units have not been laid out. Their flags are the
busy and buffer valid outputs, the request ready, read enable and write valid
outputs, the APB ready and error, the enable, valid, change and interrupt
outputs of the register bank, and the corner ready and valid outputs. In
``bat_filter`` the write valid flag comes through an 8-stage shift register
that the idle request input fills with zeros, so in the copy with the reset
tied high it was known from the 9th clock on.

The testbenches of ``bat_axi_rd``, ``bat_texstore``, ``bat_walk`` and
``bat_tag`` take the unit's size parameters, and were run on the netlists of
section 6.8 at the sizes given there. Their flags are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flags
   * - ``bat_axi_rd``
     - Address valid, read-data ready, miss and mesh request ready, fill,
       fill-done and mesh beat valid, the beat and error event pulses of both
       eyes, and the fill error valid
   * - ``bat_texstore``
     - Fill-done valid and read stall
   * - ``bat_walk``
     - Band start, slice valid, mesh frame start and run, mesh read enable,
       corner request valid, tag valid and idle
   * - ``bat_tag``
     - Walker ready, miss valid, filter request valid and both stall events

The table below gives the results.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Measured by
   * - ``top_first_proof`` with ``bat_rob`` of both eyes as its netlist
     - Pass, 102,683 cycles and 1,475 bursts, both streams bit-exact with the
       reference model
     - ``make gate-sim UNIT=bat_rob PNR_WORK=/tmp/pnr_synth``
   * - ``top_first_proof`` with ``bat_seq`` as its netlist
     - Pass, 102,683 cycles and 1,475 bursts, both streams bit-exact with the
       reference model
     - ``make gate-sim UNIT=bat_seq PNR_WORK=/tmp/pnr_synth``
   * - The ``bat_rob`` test with a deliberate test bug in a copy of the netlist
       (the buffer that drives ``vid_tdata[5]`` replaced by an inverter)
     - Fail, 4,096 pixel mismatches in each of the three frames of both eyes
     - ``make gate-sim UNIT=bat_rob GATE_NETLIST=<copy>``
   * - ``bat_rob`` netlist from X through reset, before the fix below
     - Fail. ``vid_tuser`` and ``vid_tlast`` are unknown on all 32 cycles,
       and every other flag is known
     - ``make gate-reset UNIT=bat_rob PNR_WORK=/tmp/pnr_synth``
   * - ``bat_rob`` netlist from X through reset, after the fix
     - Pass, every flag known on all 32 cycles
     - ``make synth-unit UNIT=bat_rob PNR_WORK=/tmp/pnr_integ``, then
       ``make gate-reset UNIT=bat_rob PNR_WORK=/tmp/pnr_integ``
   * - ``bat_seq`` netlist from X through reset
     - Pass, every flag known on all 32 cycles
     - ``make gate-reset UNIT=bat_seq PNR_WORK=/tmp/pnr_synth``
   * - ``bat_seq`` netlist of the layout runs from X through reset
     - Pass, every flag known on all 32 cycles
     - ``make gate-reset UNIT=bat_seq PNR_WORK=/tmp/pnr_s17``
   * - ``top_first_proof`` with the ``bat_seq`` netlist of the layout runs
     - Pass, 102,683 cycles and 1,475 bursts, both streams bit-exact with the
       reference model
     - ``make gate-sim UNIT=bat_seq PNR_WORK=/tmp/pnr_s17b``
   * - ``top_first_proof`` with the ``bat_seq`` netlist of the layout run of
       section 6.5
     - Pass, 102,683 cycles and 1,475 bursts, both streams bit-exact with the
       reference model
     - ``make gate-sim UNIT=bat_seq PNR_WORK=/tmp/pnr_bat_seq``
   * - ``bat_seq`` netlist of the layout run of section 6.5 from X through
       reset
     - Pass, every flag known on all 32 cycles
     - ``make gate-reset UNIT=bat_seq PNR_WORK=/tmp/pnr_bat_seq``
   * - ``top_first_proof`` with the ``bat_rob`` netlist of the layout run of
       section 6.5 in both eyes
     - Pass, 102,683 cycles and 1,475 bursts, both streams bit-exact with the
       reference model
     - ``make gate-sim UNIT=bat_rob PNR_WORK=/tmp/pnr_bat_rob``
   * - ``bat_rob`` netlist of the layout run of section 6.5 from X through
       reset
     - Pass, every flag known on all 32 cycles
     - ``make gate-reset UNIT=bat_rob PNR_WORK=/tmp/pnr_bat_rob``
   * - ``top_first_proof`` with the ``bat_recip`` netlist of the layout run
       of section 6.5 in the vertex transform
     - Pass, 102,683 cycles and 1,475 bursts, both streams bit-exact with the
       reference model
     - ``make gate-sim UNIT=bat_recip PNR_WORK=/tmp/pnr_bat_recip``
   * - ``bat_recip`` netlist of the layout run of section 6.5 from X through
       reset, with one operand on every cycle from release
     - Pass, the result known on the 32 cycles after the pipeline filled (and
       unknown on the 15 cycles before, in a copy of the testbench that
       checks from release)
     - ``make gate-reset UNIT=bat_recip PNR_WORK=/tmp/pnr_bat_recip``
   * - ``top_first_proof`` with the ``bat_mesh`` netlist of its layout run of
       section 6.6, which stopped after synthesis, in both eyes
     - Pass, 102,683 cycles and 1,475 bursts, both streams bit-exact with the
       reference model
     - ``make gate-sim UNIT=bat_mesh PNR_WORK=/tmp/pnr_bat_mesh``
   * - ``bat_mesh`` netlist of its layout run of section 6.6, which stopped
       after synthesis, from X through reset
     - Fail. ``mesh_walk_rd_vertex_valid`` (4 bits) is unknown on all 32
       cycles, and the other flags are known
     - ``make gate-reset UNIT=bat_mesh PNR_WORK=/tmp/pnr_bat_mesh``
   * - ``bat_mesh`` netlist with the hold register of the valid flags reset,
       from X through reset
     - Pass, every flag known on all 32 cycles
     - ``make synth-unit UNIT=bat_mesh PNR_WORK=/tmp/integ_mesh_syn``, then
       ``make gate-reset UNIT=bat_mesh PNR_WORK=/tmp/integ_mesh_syn``
   * - ``top_first_proof`` with the ``bat_mesh`` netlist of its second run of
       section 6.7 in both eyes
     - Pass, 102,683 cycles and 1,475 bursts, both streams bit-exact with the
       reference model
     - ``make gate-sim UNIT=bat_mesh PNR_WORK=/tmp/pnr_bat_mesh2``
   * - ``bat_mesh`` netlists of its second and third runs of section 6.7 from
       X through reset
     - Pass, every flag known on all 32 cycles
     - ``make gate-reset UNIT=bat_mesh PNR_WORK=/tmp/pnr_bat_mesh2``, and the
       same with ``PNR_WORK=/tmp/pnr_bat_mesh3``
   * - ``bat_homography``, ``bat_filter``, ``bat_regs`` and ``bat_vxform``
       netlists from X through reset
     - Pass, every flag known on all 32 cycles in each
     - ``make synth-unit UNIT=<unit> PNR_WORK=/tmp/pnr_<unit>``, then ``make
       gate-reset UNIT=<unit> PNR_WORK=/tmp/pnr_<unit>``
   * - The same four netlists with a deliberate test bug in a copy of each
       testbench (the unit's reset input tied high)
     - Fail in each. Unknown flags on 32, 4, 32 and 26 of the 32 cycles
     - ``iverilog`` and ``vvp`` with the files of ``make gate-reset``
   * - ``top_first_proof`` at PIX_PER_CLK 1 with the ``bat_filter`` netlist
       of its layout run at PIX_PER_CLK 1 (commit ad938d5, 32,841 cells) in
       eye 0 and the RTL in eye 1
     - Pass, 102,683 cycles and 1,475 bursts, both streams bit-exact with the
       reference model
     - ``make gate-sim UNIT=bat_filter BAT_PARAMS="PIX_PER_CLK 1"
       PNR_WORK=/tmp/pnr_bat_filter`` at commit ba25b7c
   * - The same ``bat_filter`` netlist from X through reset
     - Pass, every flag known on all 32 cycles
     - ``make gate-reset UNIT=bat_filter BAT_PARAMS="PIX_PER_CLK 1"
       PNR_WORK=/tmp/pnr_bat_filter`` at commit ba25b7c
   * - The same netlist with a deliberate test bug in a copy of the
       testbench (the reset input tied high)
     - Fail, unknown flags on 4 of the 32 cycles
     - ``iverilog`` and ``vvp`` with the files of ``make gate-reset``
   * - ``top_first_proof`` with the ``bat_homography`` netlist of its layout
       run (commit ad938d5, 58,581 cells)
     - Fail. No texel is fetched (FRAME_BYTES 0 in both eyes), and 7,405 to
       7,932 pixels of each frame and eye differ from the reference model,
       every one of them the eye's border colour
     - ``make gate-sim UNIT=bat_homography PNR_WORK=/tmp/pnr_bat_homography``
       at commit b04240b
   * - The unit bench of ``bat_homography`` with the same netlist beside the
       RTL, outputs and stored matrices from the netlist
     - Fail, 2,136 errors with seed 1. The first flop to differ is
       ``low_s7`` bit 33 of the stage 6 add
     - Verilator with the netlist flattened as by ``make gate-sim``, in a
       copy outside the repository
   * - The same bench with the netlist of the corrected RTL (57,836 cells,
       615.7 ps of slack before placement)
     - Pass with seeds 1 to 3 and the hold test of seed 1, no difference
       from the RTL
     - ``make synth-unit UNIT=bat_homography`` at commit e2e5127, then the
       bench above
   * - ``top_first_proof`` with that corrected ``bat_homography`` netlist
     - Pass, 102,683 cycles
     - ``make gate-sim UNIT=bat_homography PNR_WORK=/tmp/hg_synth`` at
       commit e2e5127
   * - ``top_first_proof`` with the ``bat_vxform`` netlist of ``make
       synth-unit`` at commit 974e159 (the RTL before the change)
     - Fail. FRAME_BYTES of eye 0 falls below its unique tile bytes, and
       pixels differ from the reference model from frame 0 on
     - ``make gate-sim UNIT=bat_vxform PNR_WORK=/tmp/pnr_bat_vxform`` at
       commit cae96fc
   * - ``top_first_proof`` with the ``bat_vxform`` netlist of the corrected
       RTL (67,692 cells, 695.4 ps of slack before placement)
     - Fail. Pixels differ from the reference model by a few low bits from
       frame 0 on, as with the earlier netlist
     - ``make synth-unit UNIT=bat_vxform PNR_WORK=/tmp/vx_synth`` and ``make
       gate-sim UNIT=bat_vxform PNR_WORK=/tmp/vx_synth`` at commit cae96fc
   * - The unit bench of ``bat_vxform`` with that netlist beside the RTL,
       outputs from the netlist
     - Fail, 3,461 errors with seed 1. The first flop to differ is
       ``rounded_s9`` in cycle 14, 2 below the RTL
     - Verilator with the netlist flattened as by ``make gate-sim``, in a
       copy outside the repository
   * - The same bench with the netlist of the RTL with the round bit widened
       by concatenation (67,411 cells, 516.1 ps of slack before placement)
     - Pass with seeds 1 to 3, no difference from the RTL. ``make gate-sim``
       was not run with it
     - ``make synth-unit UNIT=bat_vxform`` at commit ab4e6ff, then the bench
       above
   * - ``bat_axi_rd`` (OUTSTANDING 64), ``bat_texstore`` (PIX_PER_CLK 1,
       CACHE_LINES 1,024), ``bat_walk`` (PIX_PER_CLK 1, MAX_WIDTH 1,280) and
       ``bat_tag`` (PIX_PER_CLK 1, CACHE_LINES 256) netlists from X through
       reset
     - Pass, every flag known on all 32 cycles in each
     - ``make gate-reset UNIT=<unit> BAT_PARAMS="<parameters>"
       PNR_WORK=/tmp/lp_synth_<unit>`` with the testbenches of commits
       c13e393, dda6f66 and 26b7305
   * - The same four netlists with a deliberate test bug in a copy of each
       testbench (the unit's reset input tied high)
     - Fail in each, with unknown flags on all 32 cycles
     - ``iverilog`` and ``vvp`` with the files of ``make gate-reset``
   * - ``bat_walk`` netlists after the setup and queue changes of section 6.8
       from X through reset, flat at PIX_PER_CLK 1 and MAX_WIDTH 1,280
       (64,247 cells) and with ``SYNTH_KEEP=1000`` at the default size
       (106,295 cells)
     - Pass, every flag known on all 32 cycles in each
     - ``make gate-reset UNIT=bat_walk``, with ``BAT_PARAMS="PIX_PER_CLK 1
       MAX_WIDTH 1280"`` for the first, ``PNR_WORK`` naming the run folders
       and the RTL and testbenches of commit 81eb8d7
   * - ``top_first_proof`` with the flat ``bat_walk`` netlist above in eye 0
       at PIX_PER_CLK 1 and MAX_WIDTH 1,280
     - Pass, 102,683 cycles
     - ``make gate-sim UNIT=bat_walk BAT_PARAMS="PIX_PER_CLK 1 MAX_WIDTH
       1280"`` with ``PNR_WORK`` naming the run folder and the RTL and
       testbenches of commit 81eb8d7

The netlists of commit 8d17a99 were checked next. Those of ``bat_seq``,
``bat_recip``, ``bat_rob``, ``bat_mesh`` and ``bat_filter`` come from their
layout runs started at that commit, each read once the run had gone past
synthesis. The others come from ``make synth-unit`` at the same RTL, run one
at a time with ``NUM_CORES=2`` and ``PNR_WORK=/tmp/netlist_<unit>``.
``bat_axi_rd``, ``bat_walk`` and ``bat_tag`` were not run. Every ``make
gate-sim`` ran ``top_first_proof`` with seed 1, and a pass there means
102,683 cycles and 1,475 bursts with both streams bit-exact with the
reference model. A ``make gate-reset`` pass means every flag known on all 32
cycles. The table below gives the results.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Command
     - Result
   * - ``bat_seq``, 8,906 cells
     - Default
     - ``make gate-sim UNIT=bat_seq PNR_WORK=/tmp/pnr_seq``
     - Pass
   * - ``bat_seq``
     - Default
     - ``make gate-reset UNIT=bat_seq PNR_WORK=/tmp/pnr_seq``
     - Pass
   * - ``bat_recip``, 15,806 cells, in the vertex transform
     - Default
     - ``make gate-sim UNIT=bat_recip PNR_WORK=/tmp/pnr_recip``
     - Pass
   * - ``bat_recip``
     - Default
     - ``make gate-reset UNIT=bat_recip PNR_WORK=/tmp/pnr_recip``
     - Pass
   * - ``bat_rob``, 4,174 cells, in both eyes
     - Default
     - ``make gate-sim UNIT=bat_rob PNR_WORK=/tmp/pnr_rob``
     - Pass
   * - ``bat_rob``
     - Default
     - ``make gate-reset UNIT=bat_rob PNR_WORK=/tmp/pnr_rob``
     - Pass
   * - ``bat_vxform``, 67,411 cells, 516.1 ps of slack before placement
     - Default
     - ``make synth-unit UNIT=bat_vxform PNR_WORK=/tmp/netlist_bat_vxform``,
       then ``make gate-sim`` with the same arguments
     - Pass
   * - ``bat_vxform``
     - Default
     - ``make gate-reset UNIT=bat_vxform PNR_WORK=/tmp/netlist_bat_vxform``
     - Pass
   * - ``bat_mesh``, 10,184 cells, in both eyes
     - Default
     - ``make gate-sim UNIT=bat_mesh PNR_WORK=/tmp/pnr_mesh``
     - Pass
   * - ``bat_mesh``
     - Default
     - ``make gate-reset UNIT=bat_mesh PNR_WORK=/tmp/pnr_mesh``
     - Pass
   * - ``bat_regs``, 66,484 cells, 627.6 ps of slack before placement
     - Default
     - ``make synth-unit UNIT=bat_regs PNR_WORK=/tmp/netlist_bat_regs``, then
       ``make gate-sim`` with the same arguments
     - Pass
   * - ``bat_regs``
     - Default
     - ``make gate-reset UNIT=bat_regs PNR_WORK=/tmp/netlist_bat_regs``
     - Pass
   * - ``bat_filter``, 32,841 cells, in eye 0 with the RTL in eye 1
     - PIX_PER_CLK 1
     - ``make gate-sim UNIT=bat_filter BAT_PARAMS="PIX_PER_CLK 1"
       PNR_WORK=/tmp/pnr_filter``
     - Pass
   * - ``bat_filter``
     - PIX_PER_CLK 1
     - ``make gate-reset UNIT=bat_filter BAT_PARAMS="PIX_PER_CLK 1"
       PNR_WORK=/tmp/pnr_filter``
     - Pass
   * - ``bat_texstore``, 63,560 cells, 838.5 ps of slack before placement,
       in both eyes
     - PIX_PER_CLK 1, CACHE_LINES 1,024
     - ``make synth-unit UNIT=bat_texstore BAT_PARAMS="PIX_PER_CLK 1
       CACHE_LINES 1024" PNR_WORK=/tmp/netlist_bat_texstore``, then ``make
       gate-sim`` with the same arguments
     - Pass
   * - ``bat_texstore``
     - PIX_PER_CLK 1, CACHE_LINES 1,024
     - ``make gate-reset UNIT=bat_texstore BAT_PARAMS="PIX_PER_CLK 1
       CACHE_LINES 1024" PNR_WORK=/tmp/netlist_bat_texstore``
     - Pass
   * - ``bat_homography``, 57,836 cells, 615.7 ps of slack before placement
     - Default
     - ``make synth-unit UNIT=bat_homography
       PNR_WORK=/tmp/netlist_bat_homography``, then ``make gate-sim`` with
       the same arguments
     - Pass
   * - ``bat_homography``
     - Default
     - ``make gate-reset UNIT=bat_homography
       PNR_WORK=/tmp/netlist_bat_homography``
     - Pass

The first ``make gate-sim`` of ``bat_recip`` stopped before its build,
because the step of ``syn/gate_sim.sh`` that writes the test list failed for
a unit with no bound checker. The list is now built from an array of the checkers, and the
row above comes from the run after that change.

The ``bat_homography`` netlist added the low 33 bits of its two stage 6
carry-save sums sign-extended, where the RTL zero-extends them. Both sums
were registers of a signed type, and the RTL widened a part-select of each by
a size cast, which is unsigned in the language. The sums are now unsigned
vectors widened by concatenation, which leaves the RTL's behaviour unchanged.
``bat_vxform`` used the same construct and got the same change. Its netlist
also added the round bit of its stage 9 result, a size cast of one bit of a
signed register, as -1 where the RTL adds +1. That bit is now widened by
concatenation as well.

The fault lies in slang, the synthesis frontend. It types a bit-select or
part-select as signed when the selected value has a named signed type (a
typedef such as ``sum_t``), while the language makes every such select
unsigned. yosys-slang follows that type, so it sign-extends the select
wherever it is widened, not only in a cast, and compares and shifts it as
signed. A select of a vector declared ``logic signed`` directly is typed
unsigned and synthesized correctly, which is why the earlier small copies of
the statement did not fail. The table below gives a reduced case, in which
``named`` has a typedef of ``logic signed [7:0]``, ``plain`` is declared
``logic signed [7:0]``, both hold 8'hff, ``b`` is 4'sd1 and every result
is 10 bits wide unless noted.

.. list-table::
   :header-rows: 1

   * - Expression
     - Verilator 5.052 and Icarus
     - yosys-slang (``read_slang``, ``proc``, ``sat``)
   * - ``10'(named[3:0])``
     - 10'h00f
     - 10'h3ff
   * - ``10'(named[3])``
     - 10'h001
     - 10'h3ff
   * - ``named[3:0]`` assigned to 10 bits
     - 10'h00f
     - 10'h3ff
   * - ``10'(plain[3:0])``
     - 10'h00f
     - 10'h00f
   * - ``{6'b0, named[3:0]}``
     - 10'h00f
     - 10'h00f
   * - ``named[3:0] < b``
     - 0
     - 1
   * - ``named[3:0] >>> 1``, 4 bits
     - 4'h7
     - 4'hf

``make lint`` now checks for the construct. Every lint build also writes
slang's AST, which ``scripts/signed_select_cast.py`` reads. It fails on a
cast whose operand is a bit-select or part-select of a signed vector, and on
a select that slang types as signed when it is widened, compared, shifted
right arithmetically, divided or taken modulo. The check passes on the
current RTL in all 15 lint builds (2,386 casts and 5,592 selects in the
default build). On a copy with the ``bat_homography`` file from before
commit e2e5127 and the ``bat_vxform`` file from before commit cae96fc, all
15 builds failed, on the two stage 6 casts of each unit and the stage 9
round bit. The script on the default build's AST with only the
``bat_vxform`` file from before commit ab4e6ff failed on the round bit. The check sees only what the 15 lint builds elaborate, so a
generate branch that none of them builds is not read. It also fails on a
bit-select of a packed array of signed one-bit elements, which the language
makes signed.

``mesh_walk_rd_vertex_valid`` comes with the vertex data from the mesh RAMs
in the cycle after a read, and from its hold register in the other cycles.
That register was not reset, so the flags were unknown until the walker's
first read. It is now reset, and the netlist of the unit with that change
passes the check.

``vid_tuser`` and ``vid_tlast`` are read from the entries of the output FIFO,
which are not reset, so they stay unknown after reset until the first beat
is written, while ``vid_tvalid`` is low. The RTL simulations start every flop
at a random value and cannot show this. Both flags are now held low while
``vid_tvalid`` is low. The ``bat_rob`` rows of section 3 come from the same
synthesis run as the passing check. The earlier layout named in section 6.3
and the first netlist simulation above used the netlist from before the fix,
and the layout runs of section 6.2 used the netlist after it.

The netlists of ``bat_axi_rd`` and ``bat_walk`` at their default sizes were
checked last, on commit a95c33c, which holds the read tracker's free flags
and the walker's queues of section 6.8. Each came from ``make synth-unit
UNIT=<unit> PNR_WORK=<folder> NUM_CORES=3``, and was then run by ``make
gate-sim`` and ``make gate-reset`` with the same arguments, with the meaning
of a pass given above.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, slack before placement
     - ``make gate-sim``
     - ``make gate-reset``
   * - ``bat_axi_rd``
     - 74,476, 372.1 ps
     - Pass
     - Pass
   * - ``bat_walk``, in eye 0
     - 100,186, 482.6 ps
     - Pass
     - Pass

The netlists of ``bat_tag`` and of ``bat_texstore`` were checked on commit
33767e2, which keeps a copy of the write queue head in every texel-store lane
and holds the queue's sub-bank decoded. Each came from ``make synth-unit
UNIT=<unit> BAT_PARAMS="<parameters>" NUM_CORES=2 PNR_WORK=<folder>``, run
one at a time, and was then run by ``make gate-sim`` and ``make gate-reset``
with the same ``BAT_PARAMS`` and folder. The ``bat_texstore`` netlist at its
default size was synthesized with no ``BAT_PARAMS``, once with
``SYNTH_KEEP=1000`` and once flat, and was checked with
``BAT_PARAMS="CACHE_LINES 4096"``, so that the top holds the unit's own
default of 4,096 lines. Each netlist replaces its unit in both eyes. The
table below gives the results.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells, slack before placement
     - ``make gate-sim``
     - ``make gate-reset``
   * - ``bat_tag``
     - PIX_PER_CLK 1, CACHE_LINES 256
     - 138,540, 424.0 ps
     - Pass, 102,683 cycles and 3,500 bursts
     - Pass
   * - ``bat_tag``
     - PIX_PER_CLK 2, CACHE_LINES 1,024
     - 214,051, 321.4 ps
     - Fail, not run. Verilator stopped out of memory (``std::bad_alloc``
       at 8.0 GB) before the build was complete, also with
       ``VERILATOR="verilator -fno-dfg"``
     - Pass
   * - ``bat_texstore``
     - PIX_PER_CLK 1, CACHE_LINES 1,024
     - 63,847, 869.7 ps
     - Pass, 102,683 cycles and 1,475 bursts
     - Pass
   * - ``bat_texstore``, ``SYNTH_KEEP=1000``
     - Default (PIX_PER_CLK 2, CACHE_LINES 4,096)
     - 108,153, 872.0 ps
     - Pass, 102,683 cycles and 1,475 bursts
     - Pass
   * - ``bat_texstore``, flat
     - Default (PIX_PER_CLK 2, CACHE_LINES 4,096)
     - 99,361, 852.0 ps
     - Pass, 102,683 cycles and 1,475 bursts
     - Pass
   * - ``bat_axi_rd``, layout of section 6.13 at commit e2fdbce
     - OUTSTANDING 64
     - Not recorded
     - Pass, 102,683 cycles and 1,475 bursts, in 6 min with 2.5 GB
     - Pass

The first ``make gate-sim`` of the default ``bat_texstore`` netlist was run
without ``BAT_PARAMS``. The top was then built at 8,192 lines around a
netlist of 4,096, in which slots 4,096 apart map to the same texels, and
648 to 2,047 pixels of each frame and eye differed from the reference
model. The unit bench of ``bat_texstore`` with the same netlist beside the
RTL (Verilator, in a copy outside the repository) passed with seed 1 and no
difference between the two, and the run with ``CACHE_LINES 4096`` passed as
above.
``syn/gate_sim.sh`` now refuses such a run (see the method above), and
stops the same command before its build.

At 256 lines ``first_proof`` makes 3,500 bursts in place of 1,475, because
the smaller cache fetches tiles again. ``make gate-sim`` of ``bat_tag`` at
PIX_PER_CLK 2 and CACHE_LINES 1,024 does not fit the 8 GB limit of a build
on this machine (7.75 GB at 138,540 cells), so that netlist has been checked
through reset only. The RTL of ``bat_homography`` and ``bat_vxform`` and of every module they
instantiate has not changed since commit 8d17a99, so their rows above stand.
``bat_regs`` was restructured after these runs (section 6.8), and its new
flat netlist passed ``make gate-reset`` at commit 0539af1 but has not been
through ``make gate-sim``. The tag banks were changed after commit 33767e2
(section 6.8), so the ``bat_tag`` rows above are of the earlier banks. The
flat ``bat_tag`` netlist of the changed banks (commit 694d172, PIX_PER_CLK 1
and CACHE_LINES 256, 133,223 cells, 556.0 ps) passed ``make gate-sim``
(102,683 cycles, 3,500 bursts) and ``make gate-reset`` with the same
arguments. The netlist of the ``bat_homography`` layout of section 6.12
passed both with the layout's folder as ``PNR_WORK``.

8. Misses and Runs Not Made
===========================

``bat_top`` meets 450 MHz before placement at the default size with 425.3
ps of setup slack on data pins (run 9, section 5.7), and no endpoint of it
lies below the 250 ps margin. No unit that was timed on its own misses. The
list below gives the earlier misses and what was not measured.

.. list-table::
   :header-rows: 1

   * - Design
     - Status
   * - ``bat_top``
     - Meets with 425.3 ps before placement (run 9). Run 7 missed by 143.1
       ps on the frontier path, on the RTL before the allocation count was
       registered
   * - ``bat_eye``
     - Not run again after run 8, which missed by 207.4 ps on a
       ``bat_texstore`` path from the queue head to the lanes' RAM write
       data. Run 9 holds both eyes with the texel store change and has no
       such path below 250 ps
   * - ``bat_tag``, PIX_PER_CLK 1, CACHE_LINES 1,024
     - Meets 450 MHz with 392.8 ps before placement, above the 250 ps
       margin (section 3)
   * - ``bat_tag_bank``, version with a registered copy of the set
     - Not part of the design, because it slowed every simulation with tag
       banks five to ten times. It updated every line's count with its own
       adder, took about 100 minutes with ``BAT_PARAMS="PAIR_LANES 2"`` and
       gave 265,950 cells, 37,674 square micrometres and 508.0 ps of slack
   * - ``bat_regs``, ``bat_homography``, ``bat_vxform``, ``bat_walk``,
       ``bat_tag``, ``bat_texstore`` and ``bat_axi_rd``
     - Not laid out, so no figure of theirs includes wires, the clock tree or
       hold timing. The estimate of section 6.8 puts the detailed routing of
       each at 18 GB or more at its smallest swept size, so each must run
       alone on the machine, and ``bat_tag`` needs a hierarchical layout
