.. =============================================================================
.. timing.rst: unit synthesis timing at the ASAP7 slow corner
.. =============================================================================

====================================
Belfort-ATW Unit Synthesis Timing
====================================

1. Method
=========

Each unit is synthesized on its own by ``make synth-unit UNIT=<unit>``, which
runs the synthesis step of the OpenROAD flow for ASAP7 with the settings in
``syn/config.mk``. The work folder is ``/tmp/bat_pnr/<unit>`` unless
``PNR_WORK`` is set. Setup timing is then read from the synthesized netlist by
OpenSTA with the command below, run from the repository root.

.. code-block:: sh

   BAT_UNIT=<unit> sta -no_init -exit syn/sta_unit.tcl

The script loads the slow-corner (SS) RVT libraries, links the netlist written
by the synthesis step and applies ``syn/constraint.sdc``. That constraint sets
a 2,222 ps clock (450 MHz) with 50 ps of uncertainty, and an input and an output
delay of 30 percent of the period on every data port. The reset port is a false
path. The script also runs ``check_setup`` for unconstrained endpoints, missing
clocks and combinational loops.

The figures come before placement. Clocks are ideal, nets carry no wire load
and no timing repair has been done. Slack is expected to shrink once wires
and the clock tree are in, even though repair during layout recovers part of
it. The floorplan-stage report of the flow was not used, because the
floorplan target rebuilds synthesis whenever any file in ``rtl/bat_top.f`` is
newer than the netlist.

2. Memories
===========

The flow stops synthesis when an inferred memory holds more than 4,096 bits.
``syn/config.mk`` lists no RAM macro, so no array is mapped to the fakeram
macros and every such memory stops the run. The units were therefore handled
as follows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Memory at the requested size
     - Handling
   * - ``bat_rob``
     - Two band stores of 5,120 by 30 bits at MAX_WIDTH 1,280
     - Run at MAX_WIDTH 32, where each store is 128 by 30 bits of flops
   * - ``bat_axi_rd``
     - Tracker entry RAM of 64 by 83 bits at OUTSTANDING 64
     - Run at OUTSTANDING 32, where the entry RAM is 32 by 83 bits of flops
   * - ``bat_tag_bank``
     - Tag RAM of 32 sets by 176 bits at SLOTS 256
     - Run at SLOTS 128, where the tag RAM is 16 sets of flops
   * - ``bat_walk_interp``
     - No RAM. The flow counts the coordinate pipeline array (1 by 4,608 bits)
       and the 16-deep pair FIFO (16 by 378 bits) as memories
     - Run at its default size with ``SYNTH_MEMORY_MAX_BITS=8192`` given on
       the command line, both arrays stay flops as intended

A reduced unit times its memory as flops with a read multiplexer, where the
full-size unit would use a macro. Its paths into and out of the store are
therefore not those of the full-size unit.

3. Results
==========

The table below gives the worst setup path of each unit at the slow corner,
over all path groups. Register names are those of the netlist without the cell
suffix added by synthesis. Cells are the instance count of the synthesis
statistics report. All figures were measured by ``make synth-unit`` followed by
``syn/sta_unit.tcl``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Worst slack (ps)
     - Worst path start
     - Worst path end
     - Command
   * - ``bat_filter``
     - EYE 0
     - 63,585
     - 299.3
     - Input ``tag_filter_req[138]``
     - Output ``filter_texstore_rd_slot[100]``
     - ``make synth-unit UNIT=bat_filter``
   * - ``bat_vxform``
     - Defaults
     - 67,769
     - 664.0 (run not finished, see section 6)
     - ``dir_y_s2[7]``
     - ``g_row_mul[1].u_mul_col1.pp_low_low_s1[32]``
     - ``make synth-unit UNIT=bat_vxform``
   * - ``bat_recip``
     - LATENCY 15
     - 15,806
     - 737.2
     - ``y1_delay_q[1][99]``
     - ``u_mul_y1_e2.pp_low_low_s1[33]``
     - ``make synth-unit UNIT=bat_recip``
   * - ``bat_walk_interp``
     - PAIR_FIFO_DEPTH 16
     - 106,224
     - 236.2
     - Input ``column[57]``
     - ``top_diff_s1[133]``
     - ``make synth-unit UNIT=bat_walk_interp SYNTH_MEMORY_MAX_BITS=8192``
   * - ``bat_rob``
     - PIX_PER_CLK 2, MAX_WIDTH 32 (reduced)
     - 44,328
     - 980.7
     - Input ``filter_rob_write[65]``
     - ``g_column[0].u_band_store.mem[20][10]``
     - ``make synth-unit UNIT=bat_rob BAT_PARAMS="MAX_WIDTH 32"``
   * - ``bat_axi_rd``
     - OUTSTANDING 32 (reduced)
     - 74,904
     - 647.9
     - Input ``mesh_axi_req_valid[1]``
     - Output ``tag_axi_miss_ready[0]``
     - ``make synth-unit UNIT=bat_axi_rd BAT_PARAMS="OUTSTANDING 32"``
   * - ``bat_tag_bank``
     - BANK 0, SLOTS 128 (reduced)
     - 36,881
     - 340.5
     - Input ``release_lanes[1]``
     - ``line_count_q[424]``
     - ``make synth-unit UNIT=bat_tag_bank BAT_PARAMS="SLOTS 128"``
   * - ``bat_regs``
     - Defaults
     - 66,484
     - 627.6
     - Input ``eye_regs_events[0]``
     - ``u_counters.counter_eye_words[241]``
     - ``make synth-unit UNIT=bat_regs``

No unit has a negative slack before placement, and the total negative slack
is zero in every unit. The worst path of most units starts or ends at a port,
where the 30 percent port budgets leave 839 ps for an input-to-output path.
The next table splits the worst slack by path group, in picoseconds, so that
the internal margin can be read apart from the port budgets.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register to register
     - Input to register
     - Register to output
     - Input to output
   * - ``bat_filter``
     - 606.8
     - 1,185.0
     - 1,277.8
     - 299.3
   * - ``bat_vxform``
     - 664.0
     - 1,274.7
     - 1,280.5
     - 697.9
   * - ``bat_recip``
     - 737.2
     - 1,008.2
     - 1,406.2
     - No path
   * - ``bat_walk_interp``
     - 659.1
     - 236.2
     - 1,041.0
     - 496.5
   * - ``bat_rob``
     - 1,545.2
     - 980.7
     - 1,149.4
     - No path
   * - ``bat_axi_rd``
     - 1,449.4
     - 919.1
     - 1,175.4
     - 647.9
   * - ``bat_tag_bank``
     - 574.7
     - 340.5
     - 530.8
     - 622.3
   * - ``bat_regs``
     - 1,146.3
     - 627.6
     - 1,238.7
     - 665.7

The worst register-to-register path of each unit is listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
   * - ``bat_filter``
     - ``g_pix[1].g_chan[2].ctl_s4[4]``
     - ``g_pix[1].g_chan[2].prod_top_s5[31]``
   * - ``bat_vxform``
     - ``dir_y_s2[7]``
     - ``g_row_mul[1].u_mul_col1.pp_low_low_s1[32]``
   * - ``bat_recip``
     - ``y1_delay_q[1][99]``
     - ``u_mul_y1_e2.pp_low_low_s1[33]``
   * - ``bat_walk_interp``
     - ``gain_q[2]``
     - ``g_fade_pixel[0].g_fade_channel[0].u_fade_mul.pp_high_low_s1[22]``
   * - ``bat_rob``
     - ``gen_addr_q[1]``
     - ``g_column[0].u_band_store.rd_data[12]``
   * - ``bat_axi_rd``
     - ``beat_data_s2[427]``
     - ``axi_texstore_fill[678]``
   * - ``bat_tag_bank``
     - ``set_s1[0]``
     - ``line_count_q[424]``
   * - ``bat_regs``
     - ``time_next_q[0]``
     - ``time_next_q[63]``

4. Setup Check Findings
=======================

``check_setup`` found no combinational loop and no unclocked register in any
unit. It found one unconstrained endpoint, the output ``axi_rready`` of
``bat_axi_rd``. That output is driven from ``rst_n``, and the constraint makes
every path from ``rst_n`` false, so the output is not timed.

5. Requested Sizes with One-Row Memories
========================================

As a second view, the units whose memories stop the run were synthesized at
the requested size with ``SYNTH_MOCK_LARGE_MEMORIES=1``. The flow then cuts
each memory above the limit down to a single row of flops, so the address,
control and data logic keeps its full width while the store itself is absent.
These runs use the work folder ``/tmp/bat_pnr_mock``, set by
``PNR_WORK=/tmp/bat_pnr_mock`` on both the make and the OpenSTA command. The
table below gives their worst path over all groups and their worst
register-to-register slack in picoseconds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Worst slack (ps)
     - Worst path start
     - Worst path end
     - Register to register (ps)
   * - ``bat_rob``
     - PIX_PER_CLK 2, MAX_WIDTH 1,280
     - 3,361
     - 1,076.9
     - Input ``filter_rob_write[74]``
     - ``g_column[0].u_band_store.mem[0][0]``
     - 1,627.2
   * - ``bat_axi_rd``
     - OUTSTANDING 64
     - 62,983
     - 637.5
     - Input ``mesh_axi_req_valid[0]``
     - Output ``tag_axi_miss_ready[0]``
     - 1,460.7
   * - ``bat_tag_bank``
     - BANK 0, SLOTS 256
     - 41,444
     - 69.0
     - Input ``release_lanes[1]``
     - ``line_count_q[1385]``
     - 474.2

The command for ``bat_rob`` was
``make synth-unit UNIT=bat_rob BAT_PARAMS="MAX_WIDTH 1280" SYNTH_MOCK_LARGE_MEMORIES=1 PNR_WORK=/tmp/bat_pnr_mock``,
and the others differ only in the unit and its parameter. A one-row store has
no read multiplexer and no decode, so these figures leave out the memory
access paths entirely. They are not a substitute for a run with the macros.

The ``bat_tag_bank`` figure is the smallest margin measured. Its path starts
at the ``release_lanes`` input, selects the released slot's line count from
the count registers, updates it and decodes the write back into the
registers, all within one cycle. The selection and the decode both grow with
SLOTS, so the margin drops from 340.5 ps at SLOTS 128 to 69.0 ps at SLOTS 256
before placement. Larger SLOTS values were not run.

6. Units Not Run or Not Finished
================================

The units below have no complete figure.

.. list-table::
   :header-rows: 1

   * - Unit
     - Status
   * - ``bat_vxform``
     - Not finished. The synthesis step was stopped at its 15-minute limit
       while it wrote the flow database, after the netlist had been written.
       The figures in section 3 come from that netlist.
   * - ``bat_rob`` at MAX_WIDTH 1,280
     - Not run with its band stores, which exceed the memory limit. Run with
       one-row stores only (section 5)
   * - ``bat_axi_rd`` at OUTSTANDING 64
     - Not run with its entry RAM, which exceeds the memory limit. Run with a
       one-row entry RAM only (section 5)
   * - ``bat_tag_bank`` at SLOTS 256
     - Not run with its tag RAM, which exceeds the memory limit. Run with a
       one-row tag RAM only (section 5)
   * - All other units and ``bat_top``
     - Not run
