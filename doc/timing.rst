.. =============================================================================
.. timing.rst: synthesis, layout and netlist checks on ASAP7
.. =============================================================================

====================================
Belfort-ATW Synthesis Timing
====================================

1. Constraints
==============

The engine runs on one clock at 450 MHz. Every unit is synthesized, timed and
laid out on its own with the stock OpenROAD flow for ASAP7, the settings of
``syn/config.mk`` and the one constraint file ``syn/constraint.sdc``. The
constraints are given in the table below.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,222 ps (450 MHz)
   * - Clock uncertainty, setup and hold
     - 50 ps
   * - Maximum input and output delay, every port
     - 666.6 ps (30 percent of the period)
   * - Minimum input delay, every input
     - 111.1 ps (5 percent of the period)
   * - Minimum output delay, every output
     - -111.1 ps (minus the minimum input delay, section 2.1)
   * - Port delay reference
     - Clock pin of the first flop by instance name whose cell is a DFF
   * - Reset input ``rst_n``
     - Timed like the data inputs, with recovery and removal checks
   * - Corners
     - WC with the SS libraries, BC with the FF libraries
   * - RAM macros
     - One Liberty file each, read with the SS cells at both corners

A port delay starts from the clock at the reference pin. While the clock is
ideal that is the clock edge itself. Once the clock tree is built it is the
insertion delay of the unit's own tree at the corner being timed, which is
about where a neighbouring unit on the same tree launches and captures the
port's paths. The reset input comes from the reset synchronizer of
``bat_top``, a flop on the same clock, so it has the same budgets.

Every unit and ``bat_top`` at the default size (PIX_PER_CLK 2, MAX_WIDTH
2,880, OUTSTANDING 512, CACHE_LINES 8,192) must have no negative setup slack
at 2,222 ps. Before placement every path is held to a margin of 250 ps of
setup slack, because wires, the clock tree and repair take part of it. A
layout must pass ``make pnr-check`` (section 2.3).

The floorplan and repair settings of ``syn/config.mk`` that bear on timing
are listed below. Section 7.1 gives the reason for each value that differs
from the first layouts.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - First layouts
   * - ``CORE_UTILIZATION``
     - 40 percent, 30 percent in ``bat_mesh``
     - 40 percent
   * - ``CORE_ASPECT_RATIO``
     - 0.5 (height over width)
     - 1
   * - ``MACRO_PLACE_HALO``
     - 6 um by 2 um, in ``bat_mesh`` 2 um beside and 3 um above and below
     - 2 um by 2 um
   * - ``PLACE_DENSITY``
     - 0.55
     - 0.55
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps, 40 ps in ``bat_rob``
     - 0 ps

2. Method
=========

2.1 Synthesis
-------------

``make synth-unit UNIT=<unit>`` synthesizes one unit and ``make synth`` the
whole engine (``bat_top``). Both run the synthesis step of the flow up to the
netlist and then time it with OpenSTA through ``syn/sta_unit.tcl`` at the
slow corner, with the clock ideal, no wire load and no repair. The script
also runs ``check_setup`` for unconstrained endpoints, missing clocks and
combinational loops. The report is ``sta_setup.log`` in the work folder
``$(PNR_WORK)/<unit>``, and the flow uses ``NUM_CORES`` cores (4 by default).

``BAT_PARAMS`` sets top parameters, for example ``BAT_PARAMS="PIX_PER_CLK
1"``. The flow does not rebuild a netlist when only ``BAT_PARAMS`` changes, so
the work folder must be removed before a run at another size.

The flow stops synthesis when an inferred memory holds more than 4,096 bits.
The RAM wrappers place such arrays on the fakeram7 and fakeregfile macros of
``syn/config.mk`` and build smaller ones from flops. Arrays meant to be flops
(FIFO entries and pipeline delay lines) are packed arrays, so that no memory
is inferred from them. ASAP7 has no flop with an enable, so every stored bit
with an enable also takes a multiplexer.

``SYNTH_KEEP=<size>`` turns on the flow's hierarchical synthesis
(``SYNTH_HIERARCHICAL`` with ``SYNTH_MINIMUM_KEEP_SIZE`` set to the size in
NAND2 equivalents). Every module above that size stays a module of its own
and ABC maps one module at a time. ``bat_eye`` and ``bat_top`` are run with
``SYNTH_KEEP=1000``, because the flat mapping of the eye did not finish
(section 7.2). Without ``SYNTH_KEEP`` the netlist is flat, as in every unit
figure unless noted. The slang frontend gives every instance a module of its
own, named by its instance path, also where the parameters are equal, so both
eyes are mapped in full.

The minimum port delays are a budget shared by neighbouring units, because
every unit is laid out alone from the same constraint file. A unit assumes
that its inputs change no earlier than 111.1 ps after the clock, so the unit
that drives them must not change its outputs before that time plus the clock
uncertainty, which is what a minimum output delay of -111.1 ps asks. The
budgets add up when the minimum output delay plus the minimum input delay is
at most the clock uncertainty. The hold slack of a path between two units
(s_j) is then at least the sum of the slack of its part in the driving unit,
at the output (s_d), and of its part in the receiving unit, from the input to
the flop (s_r). With the minimum output delay of +111.1 ps of the first
layouts, an output hold check asked only for an arrival after -61.1 ps, and
two units that each met hold alone could miss it joined. The figures of
sections 3 to 7 were all measured with that value.

``make budget`` checks the rule at the fast corner with
``syn/budget_check.sh``, in about 10 s. A driving unit, a receiving unit and
the two joined, from ``dv/tests/cases/budget``, are synthesized with yosys to
the ASAP7 cells without the platform's don't-use cells. Each is timed by
OpenSTA with the FF libraries of the flow's BC corner, an ideal clock and
``syn/constraint.sdc`` (or the SDC file given as the script's argument),
whose port delays do not reach the path inside the joined top. The driving
unit has two flops on its outputs. The receiving unit takes one output
straight into a flop and the other through an inverter. The check reads s_d,
s_r and s_j of both paths and fails when s_j is below s_d + s_r. It also
fails when a joined path does not run through the expected cells, or when a
tool, netlist, report or slack is missing or cannot be read. Its netlists and
logs are written to ``build/budget``.

The slacks are given in the table below, at the current minimum output delay
by ``make budget`` and at +111.1 ps by ``syn/budget_check.sh`` on a copy of
``syn/constraint.sdc`` that differs only in that value.

.. list-table::
   :header-rows: 1

   * - Path
     - Minimum output delay (ps)
     - s_d (ps)
     - s_r (ps)
     - s_j (ps)
     - s_d + s_r (ps)
     - Result
   * - Flop to flop
     - -111.1
     - -117.9
     - 53.2
     - -13.3
     - -64.7
     - Passes
   * - Flop, inverter, flop
     - -111.1
     - -117.9
     - 56.9
     - -7.4
     - -61.0
     - Passes
   * - Flop to flop
     - +111.1
     - 104.3
     - 53.2
     - -13.3
     - 157.5
     - Fails
   * - Flop, inverter, flop
     - +111.1
     - 104.3
     - 56.9
     - -7.4
     - 161.2
     - Fails

At the current budgets s_j exceeds s_d + s_r by about the 50 ps of clock
uncertainty, which the two units count once each and the joined path once.
The check compares slacks only and asks neither the units nor the joined path
to meet hold, which is left to hold repair in the layout. A flop of the
driving unit reaches its output 43.2 ps after the clock at BC, so hold repair
must delay an output driven straight from a flop by about 118 ps.

2.2 Layout
----------

``make pnr UNIT=<unit>`` runs the whole flow on one unit at its default size,
or at the top parameters given in ``BAT_PARAMS``, and then runs ``make
pnr-check``. The layout is made unit by unit, because ``bat_eye`` and
``bat_top`` are far larger than what routes in this machine's memory
(section 6). A unit whose default size does not fit is laid out at a swept
size of Interface Specification, section 2.

The figures of a layout are read as follows. Slack, latencies and unrouted
nets come from ``make pnr-check``. Instances, area and utilisation come from
the flow's metrics, and the router DRC count from its detailed-route
metrics. Hold buffers are those inserted at clock tree synthesis and after
global routing. Run time and peak memory are those of the whole ``make pnr``
read by ``/usr/bin/time -v``, unless a stage log is named.

2.3 Layout Check
----------------

``make pnr-check`` runs ``syn/sta_corners.tcl`` on the final database with
its extracted parasitics and with recovery and removal checks enabled, and
``syn/check_pnr.py`` then reads the timer's log, the final SDC, the router's
DRC report and the routing metrics. The limits are constants of the script
and are not read from the files under test. A report or line that is missing
or cannot be parsed fails the check, as does any error in the timer's log.
The layout passes only when every condition in the table below holds.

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
   * - Maximum delay of 666.6 ps set on every port, minimum delay of
       111.1 ps on every input and of -111.1 ps on every output
     - Final SDC
   * - Both delays read back with those values at WC and BC on every input
       with a load and every output not driven by a tie cell
     - Worst path of each port, check and corner
   * - No error
     - Log of the timer

An input without a load and an output driven by a tie cell have no path to
time. The check lists them by name with their count and does not fail on
them, but their delays must still be set in the SDC.

``syn/check_pnr_faults.sh <unit> <work folder>`` shows that the check can
fail. It copies a checked work folder once per fault, plants one fault in
each copy and checks the copy. The last three faults are planted in the
flow's results, so the timer runs again on them. These are deliberate test
faults in copies, never in the flow. The script was run on copies of the
``bat_seq`` and ``bat_recip`` layouts of commit 8d17a99, and every fault
failed the check on both. The table below gives the first message of each
``bat_seq`` copy.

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

2.4 Hierarchical Layout
-----------------------

A unit that is still above about 70,000 cells at its smallest swept size
(``bat_tag`` and ``bat_walk``) is laid out hierarchically. Its large
submodules are named in ``BLOCKS``, for example:

.. code-block:: none

   make pnr UNIT=bat_tag BAT_PARAMS="PIX_PER_CLK 1 CACHE_LINES 256" \
     BLOCKS=bat_tag_bank bat_tag_bank_PARAMS="PAIR_LANES 1 SLOTS 64" NUM_CORES=2

Each block first runs the whole flow from the same ``syn/config.mk`` and
``syn/constraint.sdc``, in the unit's work folder under the name
``<unit>_<block>``, so its ports are timed against the budgets of the unit
SDC. The flow then writes the block's abstract LEF and one Liberty timing
model per corner. The unit is synthesized with each block as a black box and
laid out around the block macros, with each block's WC and BC models read at
the matching corner. ``make pnr-check`` checks every block and then the unit,
and fails if any of them fails. The flow's own ``BLOCKS`` option is not used,
because it reads one typical Liberty file per block. ``make pnr`` clears it on
the flow's command line, where it would otherwise be inherited.

The slang frontend keeps the source name of a black-boxed module and puts
the parameters of each instance on the black box, localparams included. The
OpenROAD Verilog reader stops on an instance with parameters, and the Yosys
hierarchy check stops on a parameter that the block's Liberty cell does not
have. The block is therefore black-boxed in the frontend
(``SYNTH_BLACKBOXES``), and ``syn/synth_blocks.tcl`` removes the parameters
of its instances after elaboration.

Every instance of a block is the one macro built at the parameters of
``<block>_PARAMS``. Before any block is built, ``syn/block_params.py``
elaborates the unit with its blocks as black boxes, beside one instance of
each block at its given parameters, and fails if any instance differs from
it in any parameter. A module whose instances differ, such as ``bat_mul`` in
``bat_seq``, cannot be a block. The four tag banks have had the same
parameters since commit 187a312 (section 7.3). A block must have the port
``clk`` and a flop for the port reference, so the combinational
``bat_recip_seed`` cannot be a block.

The power grid of a block and that of a unit around blocks are built by
``syn/pdn_grid.tcl``. A block has the straps of the platform's block grid,
with its power pins on M5 inside a ring on M4 and M5. A unit around blocks
has the straps of the platform's unit grid, M5 and M6 inside a ring on M5
and M6. The M4 pins of a RAM macro are joined to the M5 straps that cross
it, and the M5 pins of a block to the M6 straps. The platform's own unit grid
joins every macro on M5 and M6 and leaves the RAM macros of such a unit
unpowered. A master with power pins on any other layer, and a block that
holds a block, stop the flow. A unit without blocks keeps the platform's
default grid.

After the grid is built, ``syn/check_pdn.tcl`` stops the flow when a power
or ground pin of a macro has no via of its net on the pin's layer, or when
``check_power_grid`` finds a supply shape that does not reach the grid. The
table below gives its results on the tap-cell floorplan of the ``bat_tag``
trial of section 4.6 with each of the two unit grids.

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
from that stage instead of its finished layout, for example
``3_2_place_iop``, the first stage with the block's pins placed. Such an
abstract serves floorplan trials only, because its timing model has no clock
tree and no routed parasitics.

2.5 Netlist Checks
------------------

Both checks take the synthesized netlist (``1_2_yosys.v``) of a unit's
``make pnr`` or ``make synth-unit`` build in ``PNR_WORK``.

``make gate-sim UNIT=<unit>`` rebuilds the netlist's cells from their Liberty
functions and flattens them into the unit with yosys, because Verilator
cannot read the UDP tables of the cell library's Verilog models. The
top-level testbench is then built with that netlist in place of the unit's
RTL, with the RAM macro models and the bound checkers of every other unit,
and one test is run against the reference model (``first_proof`` with seed 1
unless ``GATE_TEST`` and ``GATE_SEED`` are given). A pass means 102,683
cycles with both streams bit-exact with the reference model, in 1,475 bursts
at the default cache size.

The netlist has no parameters, so ``BAT_PARAMS`` must repeat the top
parameters of its synthesis. The testbench is then built at those values,
each also given to the C++ bench as a ``BAT_<name>`` define. A netlist port
whose width differs from the top's stops the check. PIX_PER_CLK 1 and 2 give
the same port widths in several units, and CACHE_LINES changes no port width
of ``bat_texstore``, so the check also stops when a parameter of the unit has
a default other than the top's and ``BAT_PARAMS`` does not give it.
``bat_filter`` and ``bat_walk`` select their eye's border colour or fade gain
by an eye parameter. Their netlist is synthesized for eye 0 and replaces the
unit in eye 0 only, and eye 1 keeps the RTL behind a wrapper of the same
name. The netlist of every other eye unit replaces it in both eyes.

``make gate-reset UNIT=<unit>`` builds the netlist in Icarus with the ASAP7
cell models (the ``RVT`` Verilog files of the platform and ``empty.v``) and
the macro models. Every flop starts at X. The testbench
``dv/gate/<unit>_reset_tb.sv`` ties the unit's inputs to zero and connects
its valid, ready and flag outputs to ``dv/gate/bat_gate_reset_check.sv``,
which holds reset for four cycles and then checks that those outputs are
known on each of the 32 cycles after release. ``bat_recip`` has no such
outputs and its data flops are not reset, so its testbench sends one known
operand on every cycle from release and checks the result on the 32 cycles
after the first operand has passed the 15-cycle pipeline. ``BAT_PARAMS`` is
handed to the testbench as parameters of the same names. The flags of the
units with size parameters are listed below.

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

The other units check the busy and buffer valid outputs (``bat_homography``),
the request ready, read enable and write valid outputs (``bat_filter``), the
APB ready and error and the enable, valid, change and interrupt outputs
(``bat_regs``) and the corner ready and valid outputs (``bat_vxform``). In
``bat_filter`` the write valid flag comes through an 8-stage shift register
that the idle request input fills with zeros.

3. Pre-Placement Timing
=======================

3.1 Whole Engine
----------------

``bat_top`` at the default size meets 450 MHz before placement with 425.3 ps
of setup slack on its data pins, and no endpoint of a data pin lies below the
250 ps margin. The run was ``make synth SYNTH_KEEP=1000`` on commit 33767e2,
and OpenSTA read its netlist with the slow-corner libraries and
``syn/constraint.sdc``, as ``syn/sta_unit.tcl`` does. Synthesis took 78 min
56 s with a peak of 5.2 GB in yosys, and the timing 3 min 14 s with 4.9 GB.
The figures are given below.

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
     - -304,444.5, on the asynchronous reset pins

The recovery figure is not a timing figure of the design. Before placement
the synchronized reset drives every asynchronous reset pin through one
inverter, and the flow buffers such a net in placement. ``bat_top`` has not
been laid out.

The next table splits the netlist by unit, from the flow's hierarchical
statistics (``synth_stat.txt``), with every kept module counted in the unit
that holds it. The two eyes differ by less than 1.3 percent.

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
flops. ``bat_regs`` was restructured after this run (section 7.8) and now
synthesizes alone to 46,086 cells and 8,654 flops.

3.2 Units
---------

The table below gives the latest flat synthesis of each unit by ``make
synth-unit UNIT=<unit>``, with the ``BAT_PARAMS`` of its size. Cells are the
instance count of the synthesis statistics report, macros included, and area
is that report's chip area. Levels count the cells on the worst path, the
start flop included. A commit is given where the run recorded it.

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Cells
     - Area (um\ :sup:`2`)
     - Worst slack (ps)
     - Worst path
     - Commit
   * - ``bat_regs``
     - 46,086
     - 6,568
     - 672.8
     - Input ``apb_penable`` to output ``apb_prdata[10]``, 5 levels
     - 0539af1
   * - ``bat_seq``
     - 8,906
     - 1,207
     - 254.4
     - Input ``regs_frame_cfg[167]`` to
       ``u_step_mul.pp_low_high_s1[21]``, 28 levels
     - 9eb38a5
   * - ``bat_homography``
     - 57,836
     - Not recorded
     - 615.7
     - Not recorded
     - e2e5127
   * - ``bat_recip``
     - 15,806
     - 2,014
     - 737.2
     - ``y1_delay_q[1][99]`` to ``u_mul_y1_e2.pp_low_low_s1[33]``, 31
       levels
     - Not recorded
   * - ``bat_vxform``
     - 67,411
     - Not recorded
     - 516.1
     - Not recorded
     - ab4e6ff
   * - ``bat_axi_rd``
     - 74,476
     - 12,972
     - 372.1
     - Input ``mesh_axi_req_valid[1]`` to output ``tag_axi_miss_ready[0]``,
       12 levels
     - 8f2e048
   * - ``bat_axi_rd``, OUTSTANDING 64
     - 59,097
     - 7,177
     - 511.8
     - Input ``mesh_axi_req_valid[0]`` to output ``tag_axi_miss_ready[1]``,
       8 levels
     - 8f2e048
   * - ``bat_walk``
     - 100,186
     - Not recorded
     - 482.6
     - Not recorded
     - a95c33c
   * - ``bat_walk``, PIX_PER_CLK 1, MAX_WIDTH 1,280
     - 64,247
     - 8,794.4
     - 415.4
     - ``front_band_q[0]`` to output ``walk_mesh_rd_en``
     - 81eb8d7
   * - ``bat_mesh``
     - 10,258
     - 5,332
     - 271.8
     - Input ``axi_mesh_beat_valid`` to the chip enable of a ring macro, 5
       levels
     - 3e51806
   * - ``bat_rob``
     - 4,174
     - 40,815
     - 962.6
     - Input ``seq_rob_line[6]`` to ``rob_walk_abandon_band[3]``, 12 levels
     - Not recorded
   * - ``bat_rob``, PIX_PER_CLK 4
     - 15,852
     - 51,255
     - 267.5
     - ``g_buffer[2].buffer_read`` to an address pin of a band-store macro,
       6 levels
     - Not recorded
   * - ``bat_filter``
     - 65,237
     - 7,732
     - 280.7
     - Input ``tag_filter_req[214]`` to output
       ``filter_texstore_rd_slot[473]``, 14 levels
     - Not recorded
   * - ``bat_filter``, PIX_PER_CLK 1
     - 32,841
     - 3,899
     - 367.3
     - Input ``tag_filter_req[26]`` to output
       ``filter_texstore_rd_slot[106]``, 11 levels
     - Not recorded
   * - ``bat_filter``, PIX_PER_CLK 4
     - 127,899
     - 15,215
     - 280.4
     - Input ``tag_filter_req[64]`` to output
       ``filter_texstore_rd_slot[211]``, 13 levels
     - Not recorded
   * - ``bat_texstore`` (CACHE_LINES 4,096, its own default)
     - 99,361
     - Not recorded
     - 852.0
     - Not recorded
     - 33767e2
   * - ``bat_texstore``, PIX_PER_CLK 1, CACHE_LINES 1,024
     - 63,847
     - Not recorded
     - 869.7
     - Not recorded
     - 33767e2
   * - ``bat_texstore``, CACHE_LINES 8,192
     - 78,106
     - 654,811
     - 792.5
     - ``queue_head_q[0]`` to output ``texstore_tag_fill_done_valid``, 17
       levels
     - Before 61d4b65
   * - ``bat_texstore``, PIX_PER_CLK 1, CACHE_LINES 8,192
     - 65,924
     - 331,377
     - 775.0
     - ``queue_head_q[1]`` to output ``texstore_tag_fill_done_valid``, 15
       levels
     - Before 61d4b65
   * - ``bat_texstore``, PIX_PER_CLK 4, CACHE_LINES 8,192
     - 134,253
     - 1,305,887
     - 798.4
     - ``queue_head_q[0]`` to output ``texstore_tag_fill_done_valid``, 14
       levels
     - Before 61d4b65
   * - ``bat_tag_bank`` (2,048 slots, PAIR_LANES 1)
     - 38,728
     - 9,437
     - 541.1
     - A use RAM macro output through the stage 1 decision to the use word
       written back, 27 cells
     - 072cbe0
   * - ``bat_tag_bank``, PAIR_LANES 2
     - 47,551
     - 10,591
     - 437.7
     - The same path, 29 cells
     - 072cbe0
   * - ``bat_tag``, PIX_PER_CLK 1, CACHE_LINES 1,024
     - 201,079
     - Not recorded
     - 403.7
     - Frontier register to output ``tag_filter_req_valid``
     - 072cbe0
   * - ``bat_tag``, PIX_PER_CLK 1, CACHE_LINES 256
     - 133,223
     - 30,906
     - 556.0
     - Not recorded
     - 072cbe0
   * - ``bat_tag`` (CACHE_LINES 8,192)
     - 219,082
     - 69,690
     - 331.0
     - ``g_bank[2].u_bank.set_s1[1]`` to the row select register of
       ``g_bank[2].u_bank.u_tag_ram``, 33 levels
     - Before 5fa76d7

The macros of the default builds are 12 fakeram7_256x32 in ``bat_axi_rd`` (6
fakeram7_64x28 at OUTSTANDING 64), 56 fakeram7_64x28 in ``bat_mesh``, 12
fakeram7_2048x39 in ``bat_rob`` (144 fakeram7_256x32 at PIX_PER_CLK 4) and
192 fakeram7_2048x39 in ``bat_texstore`` at 8,192 lines (96 at PIX_PER_CLK
1, 384 at PIX_PER_CLK 4). ``bat_regs``, ``bat_seq``, ``bat_homography``,
``bat_recip``, ``bat_vxform``, ``bat_walk`` and ``bat_filter`` hold none.

Every unit meets 450 MHz before placement. ``bat_rob`` at PIX_PER_CLK 4 is
17.5 ps above the 250 ps margin, because about 1,555 ps of its worst path
sit in the last gate, which drives the address pins of a buffer's 48 macros
and which synthesis leaves unbuffered. ``bat_seq`` keeps 254.4 ps flat and
437.9 ps with ``SYNTH_KEEP=1000`` (section 7.2). ``bat_tag`` at 8,192 lines
was run before the tag RAM port was chosen from registers and took 109
minutes, and its worst path ends at the row select that this change removes.
It was not run again at that size. The ``bat_texstore`` rows at 8,192 lines
predate the lane copy of the queue head (section 7.4). Before the signed
select fix of section 5.2, ``bat_homography`` gave 58,242 cells and 708.5 ps
and ``bat_vxform`` 67,769 cells and 664.0 ps. Section 7 gives the walker, tag
and read port figures before their latest changes.

The multipliers of ``bat_tag_miss`` and ``bat_walk_fade`` are enabled only
while they hold an operation. Synthesized alone by ``make synth-unit`` at
commit 9eb38a5, ``bat_walk_fade`` keeps 300.5 ps on its worst path, from the
input ``gain`` to a multiplier stage, against 278.8 ps with the enables tied
high at commit a6c1b5c, and ``bat_tag_miss`` keeps 548.4 ps. The two
multipliers of ``bat_seq`` stay enabled in every cycle, because the enable
took its worst path, from ``regs_frame_cfg`` to a multiplier stage, from
254.4 ps to 207.5 ps. Their operands change only at a frame start.

The next table splits the worst slack by path group, in picoseconds, for
the rows above whose split was recorded. The 30 percent port budgets leave
839 ps for a path from an input to an output, so the worst path of most
units starts or ends at a port.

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
   * - ``bat_recip``
     - 737.2
     - 1,008.2
     - 1,406.2
     - No path
   * - ``bat_axi_rd``
     - 1,161.9
     - 717.8
     - 925.5
     - 372.1
   * - ``bat_mesh``
     - 1,320.5
     - 271.8
     - 1,023.5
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

The worst path between registers has 553.7 ps in ``bat_walk`` at
PIX_PER_CLK 1 (commit 81eb8d7) and 494.9 ps in ``bat_tag`` at 1,024 lines
(commit 072cbe0, from ``use_forward_q`` of bank 3 to a use RAM word).

3.3 Size Parameters
-------------------

The size of each large unit follows the top parameters as below, read from
its RTL.

* ``bat_axi_rd``: OUTSTANDING sets the read tracker, which holds a state
  entry for every read in flight, one free flag per entry and one beat
  record per ID. The texel unpacking and the rest of the unit take no
  parameter, so the unit keeps 59,097 cells at 64 reads, of which the 48
  sRGB tables take 61 percent (section 7.6).
* ``bat_texstore``: PIX_PER_CLK sets the number of read lanes (24 at one
  pixel per clock, 48 at two and 96 at four), and each lane has four RAMs.
  CACHE_LINES sets their depth, a quarter of the lines. From 1,024 lines up
  the RAMs are macros and the cell count hardly changes (63,560 cells at
  1,024 lines and 65,924 at 8,192, both at one pixel per clock). At 512 and
  256 lines each RAM holds at most 4,096 bits and is built from flops, so
  those sizes add 393,216 or 196,608 flop bits and are larger.
* ``bat_tag``: CACHE_LINES sets the slots of each of the four banks and the
  frontier's window (the number of lines, at most 1,024), and REQ_DEPTH,
  left at 1,024, sets the request queue. At 256 lines every bank RAM holds at
  most 4,096 bits and is built from flops. The four banks hold 71 percent
  of the cells at that size at commit 1994a95 (section 7.3). The count at
  512 lines was not measured.
* ``bat_walk``: MAX_WIDTH sets only a constant that the active width is
  compared with, so PIX_PER_CLK sets the size. One and two pixels per clock
  share the pair lanes, the band buffers and the depth of the column queues,
  and the interpolator makes one pixel per clock instead of two.
* ``bat_filter`` and ``bat_rob`` grow with PIX_PER_CLK, as the table of
  section 3.2 gives.

4. Layouts
==========

4.1 Units at Commit 8d17a99
---------------------------

The layouts below were made at commit 8d17a99 by ``make pnr UNIT=<unit>
NUM_CORES=3``, ``bat_filter`` with ``BAT_PARAMS="PIX_PER_CLK 1"`` because
its default size is estimated at 18 GB in routing (section 6.2). Their
figures were read by ``make pnr-check`` with the check of section 2.3.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_seq``
     - ``bat_recip``
     - ``bat_mesh``
     - ``bat_rob``, attempt 1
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

The 30 tied outputs of ``bat_filter`` are ``filter_rob_write[30..59]``,
driven low. Its worst WC setup path ends at the output
``filter_texstore_rd_slot[516]``.

The first ``bat_rob`` attempt failed on hold at BC by 3.7 ps, at the
write-data pin ``wd_in[22]`` of a band-store macro, which needs 50 ps of
hold. Hold repair after global routing left 20.1 ps on those pins, the
margin of the configuration, and detailed routing took 23.8 ps of it,
against 8.0 ps on ``bat_seq``, because the wires to the macros are long.
``bat_rob`` is therefore repaired to a 40 ps hold margin, set for that unit
alone in ``syn/config.mk``. The second attempt ran by the same command at
commit 8d17a99 with that setting, on the same netlist apart from the source
paths in its attributes, and gave the figures below.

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
macro, now with 11.8 ps. The layout of ``bat_rob`` peaks at 15.8 GB, so it
cannot share the machine with another large layout.

4.2 ``bat_homography``
----------------------

``bat_homography`` was laid out whole at its one size by ``make pnr
UNIT=bat_homography NUM_CORES=4`` on commit d6ce5d4, whose homography RTL is
that of commit 8d17a99, alone on the machine apart from simulation builds,
and checked with ``make pnr-check``. Section 6.2 estimated 17.9 to 21.2 GB
for its routing. The table below gives the figures.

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

The worst WC setup path lies inside a multiplier lane. The same RTL gives
615.7 ps before placement (section 3.2). Most of the hold buffers sit on
short paths between registers, as in ``bat_regs`` (section 4.5).

4.3 ``bat_axi_rd``
------------------

``bat_axi_rd`` was laid out whole at OUTSTANDING 64 by ``make pnr
UNIT=bat_axi_rd BAT_PARAMS="OUTSTANDING 64" NUM_CORES=4`` on commit e2fdbce,
and checked with ``make pnr-check``. The default size of 512 reads does not
fit this machine's memory in routing, and 64 is its smallest swept size.
Section 6.2 estimated 18.1 to 21.4 GB for its routing. The table below gives
the figures.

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
endpoint of the unit's worst path before placement (section 3.2).

4.4 ``bat_walk``
----------------

``bat_walk`` was laid out whole at PIX_PER_CLK 1 and MAX_WIDTH 1,280 by
``make pnr UNIT=bat_walk BAT_PARAMS="PIX_PER_CLK 1 MAX_WIDTH 1280"
NUM_CORES=4`` on commit a6c1b5c, and checked with ``make pnr-check``. Its
default size does not fit this machine's memory in routing, and these are
its smallest swept values. Synthesis gave 64,247 cells, and section 6.2
estimated 19.6 to 23.2 GB for its routing. The table below gives the
figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_walk``, PIX_PER_CLK 1, MAX_WIDTH 1,280
   * - Macros
     - None
   * - Area (um\ :sup:`2`), utilisation
     - 10,092, 46 percent
   * - Hold buffers
     - 2,743
   * - Setup slack WC, BC (ps)
     - 208.5, 556.8
   * - Hold slack WC, BC (ps)
     - 72.6, 11.9
   * - Recovery slack WC, BC (ps)
     - 986.9, 1,238.5
   * - Removal slack WC, BC (ps)
     - 61.0, 63.8
   * - DRC violations, unrouted nets
     - 0, 0 of 78,745
   * - Inputs without a load, outputs tied
     - 899, 174
   * - Run time, peak memory
     - 158 min, 21.3 GB
   * - Check
     - Pass

The worst setup path ends at the output ``walk_mesh_rd_en``, the endpoint
of the unit's worst path before placement (section 3.2). The tied outputs
are the second pair lane of ``walk_tag_pair``, which one pixel per clock
does not use. Detailed routing left 13,665 violations after its first
iteration and none after its last, and it set the peak memory.

4.5 Register Block and Tag Bank Block
-------------------------------------

``bat_regs`` has not been laid out. Both attempts, ``make pnr UNIT=bat_regs
NUM_CORES=4`` on commit f02e45b with the restructured register block of
section 7.8 (46,086 cells, 8,654 flops), stopped in the repair after clock
tree synthesis with the resizer's error RSZ-0060 (maximum buffer count),
before routing. No routed figure exists.

After the clock tree, 8,164 endpoints lay below the 20 ps hold margin at BC.
They are the copies between registers: the frame-shadowed and
slice-shadowed registers loaded from the programmed ones, the pose queue
entries loaded from the staged pose, and the read data register. Such a
path has one gate between two flops, 58.6 ps at BC on the worst of them,
against a requirement of 74.8 ps made of the 50 ps clock uncertainty, 9.8 ps
of hold time and the clock skew (-16.2 ps of slack before repair, on
``u_pose_queue.entry_q[3][275]``). The attempts are compared below.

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

4.6 Hierarchical Trials
-----------------------

The hierarchical layout of section 2.4 has been run only up to the unit's
power grid, with block abstracts from unfinished layouts. No block has been
laid out to the end, and no unit has been placed, routed or checked around a
block.

``bat_tag`` at PIX_PER_CLK 1 and CACHE_LINES 256 was run around its four tag
banks by the command of section 2.4 at commit ee95a83, with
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
flat netlist of the same RTL at commit 072cbe0.

``bat_walk`` at PIX_PER_CLK 1 and MAX_WIDTH 1,280 was run with
``bat_walk_corner`` as its one block, by the flow steps of ``make pnr`` one
at a time with ``NUM_CORES=2``. The block (6,663 cells from synthesis) was
laid out up to global routing, and its abstract was written from the
global-routed database (``ABSTRACT_SOURCE=5_1_grt``). The unit then
synthesized to 73,755 cells and the block macro, its floorplan placed the
macro and built the power grid, and the timer at the floorplan timed setup
and hold on the block's pins at both corners. The unit was not placed,
routed or checked, because the machine did not have the memory free for it.

4.7 Layouts Under the Present Port Budgets
------------------------------------------

The layouts of sections 4.1 to 4.4 were made with an output minimum delay of
+111.1 ps. The output minimum is now -111.1 ps (section 2.1), so their output
hold at BC was checked against a budget that does not add up, and they fail
``make pnr-check`` as it stands. The units below were laid out again under
the present SDC by ``make pnr UNIT=<unit>``, ``bat_rob`` at commit 2398947
with NUM_CORES 4, ``bat_seq`` at commit b955c77 with NUM_CORES 2, and
``bat_recip`` and ``bat_mesh`` at commit edfefce with NUM_CORES 3 and 2, all
at their default sizes. The RTL of the four units is that of the present
main. The table gives the figures of ``make pnr-check``.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bat_rob``
     - ``bat_seq``
     - ``bat_recip``
     - ``bat_mesh``
   * - Instances, macros
     - 28,983, 12
     - 12,463, none
     - 17,625, none
     - Not finished
   * - Area (um\ :sup:`2`)
     - 42,219.6
     - 1,455.8
     - 2,143.9
     - Not finished
   * - Hold buffers
     - 4,668
     - 774
     - 116
     - 2,687 when the repair stopped
   * - Setup slack WC, BC (ps)
     - 496.6, 1,033.6
     - 73.3, 833.9
     - 529.6, 1,165.1
     - Not routed
   * - Hold slack WC, BC (ps)
     - 78.8, 33.0
     - 58.4, 10.6
     - 82.9, 15.3
     - -44.3 at BC before routing
   * - Recovery slack WC, BC (ps)
     - 1,176.1, 1,342.1
     - 981.9, 1,273.6
     - 1,397.9, 1,456.2
     - Not routed
   * - Removal slack WC, BC (ps)
     - 74.7, 73.3
     - 58.1, 58.8
     - 42.6, 46.3
     - Not routed
   * - DRC violations, unrouted nets
     - 0, 0 of 10,495
     - 0, 0 of 12,181
     - 0, 0 of 16,856
     - Not routed
   * - Run time, peak memory
     - 20 min, 14.2 GB
     - 11 min, 3.6 GB
     - 15 min, 5.5 GB
     - 5 min to the stop
   * - Check
     - Pass
     - Pass
     - Pass
     - Stopped in clock tree synthesis

The ``bat_rob`` and ``bat_seq`` netlists of these layouts pass ``make
gate-reset`` and ``make gate-sim`` with ``GATE_TEST`` set to first_proof
(102,683 cycles), latch_old_line (7,281 cycles for ``bat_rob``, 7,279 for
``bat_seq``) and latch_two_frames (9,409 cycles). ``bat_mesh`` stopped
in the hold repair after the clock tree on the resizer's buffer limit
(RSZ-0060), with 1,246 endpoints short of hold, nearly all of them outputs
(``mesh_axi_req``, ``mesh_walk_rd_vertex``, ``mesh_walk_ready_rows``) that a
flop drives and that now need an arrival of 161.1 ps at BC. ``bat_filter``,
``bat_homography``, ``bat_axi_rd`` and ``bat_walk`` have not been laid out
again.

5. Netlist Checks
=================

5.1 Results
-----------

The table below gives the latest netlist of each unit and size that was run
through ``make gate-sim`` and ``make gate-reset`` (section 2.5), each with
the same ``PNR_WORK`` and ``BAT_PARAMS`` as the run that made it. A
``make gate-sim`` pass means 102,683 cycles of ``top_first_proof`` with seed
1, both streams bit-exact with the reference model, and a ``make
gate-reset`` pass means every flag known on all 32 cycles.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Netlist (cells, slack before placement)
     - ``make gate-sim``
     - ``make gate-reset``
   * - ``bat_seq``
     - Default
     - Layout at commit 8d17a99 (8,906)
     - Pass, 1,475 bursts
     - Pass
   * - ``bat_recip``, in the vertex transform
     - Default
     - Layout at commit 8d17a99 (15,806)
     - Pass, 1,475 bursts
     - Pass
   * - ``bat_rob``, both eyes
     - Default
     - Layout at commit 8d17a99 (4,174)
     - Pass, 1,475 bursts
     - Pass
   * - ``bat_mesh``, both eyes
     - Default
     - Layout at commit 8d17a99 (10,184)
     - Pass, 1,475 bursts
     - Pass
   * - ``bat_filter``, eye 0
     - PIX_PER_CLK 1
     - Layout at commit 8d17a99 (32,841)
     - Pass, 1,475 bursts
     - Pass
   * - ``bat_vxform``
     - Default
     - ``make synth-unit`` at commit 8d17a99 (67,411, 516.1 ps)
     - Pass, 1,475 bursts
     - Pass
   * - ``bat_homography``
     - Default
     - ``make synth-unit`` at commit 8d17a99 (57,836, 615.7 ps)
     - Pass, 1,475 bursts
     - Pass
   * - ``bat_homography``
     - Default
     - Layout at commit d6ce5d4 (section 4.2)
     - Pass
     - Pass
   * - ``bat_regs``
     - Default
     - ``make synth-unit`` at commit 8d17a99 (66,484, 627.6 ps), before the
       restructure of section 7.8
     - Pass, 1,475 bursts
     - Pass
   * - ``bat_regs``
     - Default
     - ``make synth-unit`` at commit 0539af1 (46,086, 672.8 ps)
     - Not run
     - Pass
   * - ``bat_axi_rd``
     - Default
     - ``make synth-unit`` at commit a95c33c (74,476, 372.1 ps)
     - Pass
     - Pass
   * - ``bat_axi_rd``
     - OUTSTANDING 64
     - Layout at commit e2fdbce (section 4.3)
     - Pass, 1,475 bursts, 6 min and 2.5 GB
     - Pass
   * - ``bat_walk``, eye 0
     - Default
     - ``make synth-unit`` at commit a95c33c (100,186, 482.6 ps)
     - Pass
     - Pass
   * - ``bat_walk``, eye 0
     - PIX_PER_CLK 1, MAX_WIDTH 1,280
     - Layout at commit a6c1b5c (section 4.4)
     - Pass, 1,475 bursts, 18 min and 2.5 GB
     - Pass
   * - ``bat_texstore``, both eyes
     - PIX_PER_CLK 1, CACHE_LINES 1,024
     - ``make synth-unit`` at commit 33767e2 (63,847, 869.7 ps)
     - Pass, 1,475 bursts
     - Pass
   * - ``bat_texstore``, both eyes
     - CACHE_LINES 4,096 (the unit's default)
     - ``make synth-unit`` at commit 33767e2, flat (99,361, 852.0 ps) and
       with ``SYNTH_KEEP=1000`` (108,153, 872.0 ps)
     - Pass in each, 1,475 bursts
     - Pass in each
   * - ``bat_tag``, both eyes
     - PIX_PER_CLK 1, CACHE_LINES 256
     - ``make synth-unit`` at commit 694d172, flat (133,223, 556.0 ps)
     - Pass, 3,500 bursts
     - Pass
   * - ``bat_tag``, both eyes
     - PIX_PER_CLK 1, CACHE_LINES 256
     - ``make synth-unit`` at commit 33767e2 (138,540, 424.0 ps), before the
       bank changes of section 7.3
     - Pass, 3,500 bursts
     - Pass
   * - ``bat_tag``
     - PIX_PER_CLK 2, CACHE_LINES 1,024
     - ``make synth-unit`` at commit 33767e2 (214,051, 321.4 ps)
     - Fail, not run. Verilator stopped out of memory (``std::bad_alloc`` at
       8.0 GB) before the build was complete, also with
       ``VERILATOR="verilator -fno-dfg"``
     - Pass

At 256 lines ``first_proof`` makes 3,500 bursts in place of 1,475, because
the smaller cache fetches tiles again. The Verilator build of the top with
the ``bat_tag`` netlist at PIX_PER_CLK 2 and CACHE_LINES 1,024 does not fit
the 8 GB allowed to a build on this machine (7.75 GB at 138,540 cells), so
that netlist has been checked through reset only. The RTL of
``bat_homography`` and ``bat_vxform`` and of every module they instantiate
has not changed since commit 8d17a99. The restructured ``bat_regs`` has
passed ``make gate-reset`` only. The ``bat_walk`` netlist with
``SYNTH_KEEP=1000`` at the default size (106,295 cells, commit 81eb8d7) also
passes ``make gate-reset``. The gate-level reset testbench of ``bat_rob``
fixes PIX_PER_CLK, so its netlist at four pixels per clock has not been
checked.

5.2 Faults Found
----------------

The checks found the faults below. Each was fixed, and the check passes on
the netlist made after the fix.

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlist result
     - Cause
     - Fix
   * - ``bat_rob``
     - ``make gate-reset`` fails, ``vid_tuser`` and ``vid_tlast`` unknown on
       all 32 cycles
     - Both are read from the output FIFO's entries, which are not reset,
       while ``vid_tvalid`` is low
     - Both flags are held low while ``vid_tvalid`` is low
   * - ``bat_mesh``
     - ``make gate-reset`` fails, ``mesh_walk_rd_vertex_valid`` (4 bits)
       unknown on all 32 cycles
     - The flags come from a hold register outside the cycle after a read,
       and that register was not reset
     - The hold register is reset
   * - ``bat_homography``
     - ``make gate-sim`` at commit b04240b of the netlist of its layout run
       at commit ad938d5 (58,581 cells) fails. No texel is fetched
       (FRAME_BYTES 0 in both eyes), and 7,405 to 7,932 pixels of each
       frame and eye are the border colour. The unit bench with the netlist
       beside the RTL gives 2,136 errors with seed 1, first at ``low_s7``
       bit 33
     - The low 33 bits of the two stage 6 carry-save sums are sign-extended
       where the RTL zero-extends them (section 5.3)
     - The sums are unsigned vectors widened by concatenation (commit
       e2e5127)
   * - ``bat_vxform``
     - ``make gate-sim`` at commit cae96fc of the netlist of ``make
       synth-unit`` at commit 974e159 fails, with FRAME_BYTES of eye 0 below
       its unique tile bytes. The netlist with the stage 6 change (67,692
       cells, 695.4 ps) still fails by a few low bits from frame 0 on, and
       its unit bench gives 3,461 errors with seed 1, first at
       ``rounded_s9`` in cycle 14, 2 below the RTL
     - The stage 6 sums as in ``bat_homography``, and the round bit of the
       stage 9 result, a size cast of one bit of a signed register, added as
       -1 where the RTL adds +1
     - Stage 6 as in ``bat_homography`` (commit cae96fc), and the round bit
       widened by concatenation (commit ab4e6ff)
   * - ``bat_texstore``
     - ``make gate-sim`` of the default netlist without ``BAT_PARAMS``
       fails, 648 to 2,047 pixels of each frame and eye differ
     - The top is built at 8,192 lines around a netlist of 4,096, in which
       slots 4,096 apart map to the same texels
     - ``syn/gate_sim.sh`` refuses a run whose unit default differs from the
       top's and is not given (commit 70b25ea)

The RTL simulations start every flop at a random value and cannot show the
first two faults. The unit bench of ``bat_texstore`` with the same netlist
beside the RTL passed with seed 1, so the texel store fault was one of the
check, not of the netlist. The corrected ``bat_homography`` netlist (57,836
cells, 615.7 ps) passes the unit bench with seeds 1 to 3 and the hold test of
seed 1, and ``make gate-sim`` at commit e2e5127. The ``bat_vxform`` netlist
with the widened round bit (67,411 cells, 516.1 ps) passes the unit bench
with seeds 1 to 3 at commit ab4e6ff and ``make gate-sim`` at commit 8d17a99.
The unit benches with a netlist beside the RTL were run in copies outside
the repository.

5.3 Signed Selects in the Frontend
----------------------------------

The fault of ``bat_homography`` and ``bat_vxform`` lies in slang, the
synthesis frontend. It types a bit-select or part-select as signed when the
selected value has a named signed type (a typedef such as ``sum_t``), while
the language makes every such select unsigned. yosys-slang follows that
type, so it sign-extends the select wherever it is widened, not only in a
cast, and compares and shifts it as signed. A select of a vector declared
``logic signed`` directly is typed unsigned and synthesized correctly. The
table below gives a reduced case, in which ``named`` has a typedef of
``logic signed [7:0]``, ``plain`` is declared ``logic signed [7:0]``, both
hold 8'hff, ``b`` is 4'sd1 and every result is 10 bits wide unless noted.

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

``make lint`` checks for the construct. Every lint build writes slang's AST,
which ``scripts/signed_select_cast.py`` reads. It fails on a cast whose
operand is a bit-select or part-select of a signed vector, and on a select
that slang types as signed when it is widened, compared, shifted right
arithmetically, divided or taken modulo. The check passes on the current RTL
in all 15 lint builds (2,386 casts and 5,592 selects in the default build).
On a copy with the ``bat_homography`` file from before commit e2e5127 and the
``bat_vxform`` file from before commit cae96fc, all 15 builds failed, on the
two stage 6 casts of each unit and the stage 9 round bit. The script on the
default build's AST with only the ``bat_vxform`` file from before commit
ab4e6ff failed on the round bit. The check sees only what the 15 lint builds
elaborate, so a generate branch that none of them builds is not read. It
also fails on a bit-select of a packed array of signed one-bit elements,
which the language makes signed. A netlist can still differ from its RTL in
other ways until it has been simulated.

5.4 Planted Faults
------------------

The checks were shown to fail on the deliberate test bugs below, each planted
in a copy of a netlist or testbench and run with the files of the check.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Result
   * - ``bat_rob`` netlist with the buffer that drives ``vid_tdata[5]``
       replaced by an inverter, ``make gate-sim UNIT=bat_rob
       GATE_NETLIST=<copy>``
     - Fail, 4,096 pixel mismatches in each of the three frames of both eyes
   * - Reset input tied high in the ``make gate-reset`` testbenches of
       ``bat_homography``, ``bat_filter``, ``bat_regs`` and ``bat_vxform``
       (netlists of ``make synth-unit`` at commit 974e159)
     - Fail in each, unknown flags on 32, 4, 32 and 26 of the 32 cycles
   * - Reset input tied high in the testbench of ``bat_filter`` at
       PIX_PER_CLK 1 (netlist of its layout run at commit ad938d5)
     - Fail, unknown flags on 4 of the 32 cycles
   * - Reset input tied high in the testbenches of ``bat_axi_rd``
       (OUTSTANDING 64), ``bat_texstore`` (PIX_PER_CLK 1, CACHE_LINES 1,024),
       ``bat_walk`` (PIX_PER_CLK 1, MAX_WIDTH 1,280) and ``bat_tag``
       (PIX_PER_CLK 1, CACHE_LINES 256)
     - Fail in each, with unknown flags on all 32 cycles
   * - ``bat_recip`` testbench checking from release instead of after the
       15-cycle pipeline
     - Result unknown on the 15 cycles before the pipeline fills

In ``bat_filter`` the write valid flag is known from the 9th clock on even
with the reset tied high, because its shift register fills with zeros.

6. Routing Memory
=================

6.1 Measured Peaks
------------------

Detailed routing sets the peak memory of every layout that reached it. The
table below gives the peaks of the layouts, with the instances after
filling.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Threads
     - Peak memory
     - Run
   * - ``bat_seq``
     - 11,656
     - 4
     - 4.0 GB
     - Commit deae793, stage logs
   * - ``bat_recip``
     - 17,321
     - 4
     - 5.5 GB
     - Commit c8c6b5c, stage logs
   * - ``bat_mesh``
     - 15,463
     - 3
     - 8.4 GB
     - Commit bab00aa, stage logs
   * - ``bat_rob``
     - 25,122
     - 4
     - 12.5 GB
     - Commit c8c6b5c, stage logs
   * - ``bat_filter``, PIX_PER_CLK 1
     - 36,041
     - 4
     - 10.46 GB
     - Commit ad938d5, stage logs
   * - ``bat_seq``, ``bat_recip``, ``bat_mesh``, ``bat_rob``, ``bat_filter``
     - Section 4.1
     - 3
     - 3.9, 5.3, 8.5, 15.7 and 15.8, 10.1 GB
     - Commit 8d17a99, whole ``make pnr``
   * - ``bat_homography``
     - 68,685
     - 4
     - 18.8 GB
     - Commit d6ce5d4, whole ``make pnr``
   * - ``bat_axi_rd``, OUTSTANDING 64
     - Not recorded (62,015 nets)
     - 4
     - 19.0 GB
     - Commit e2fdbce, whole ``make pnr``
   * - ``bat_walk``, PIX_PER_CLK 1, MAX_WIDTH 1,280
     - 79,997 in routing, before filling
     - 4
     - 21.3 GB
     - Commit a6c1b5c, whole ``make pnr``

The two units without macros of the first runs lie on a line of about 0.26
GB per 1,000 instances above 0.9 GB. Units with macros lie above that line,
because macros and a larger core add to the memory. ``bat_filter`` at 36,041
instances peaked at 10.46 GB, on the line (10.3 GB).

6.2 Estimates
-------------

``bat_recip`` has 1.10 and ``bat_seq`` 1.31 instances per synthesized cell,
so a unit of a given cell count is estimated at that range of instances and
then on the line of section 6.1 with 4 threads. The line rests on two runs of
at most 17,321 instances and is extended here to several times that, so
only a layout run shows whether a size fits. The table below gives the
estimate of every unit not laid out at its default size, at the size it
would be laid out at, and the peak of those that have since been laid
out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Instances, estimated
     - Routing memory, estimated
     - Measured
   * - ``bat_filter``
     - PIX_PER_CLK 1, the smallest
     - 32,841
     - 36,000 to 43,000
     - 10.4 to 12.3 GB
     - 10.46 GB (section 6.1)
   * - ``bat_homography``
     - No size parameter
     - 58,581
     - 64,200 to 76,700
     - 17.9 to 21.2 GB
     - 18.8 GB (section 4.2)
   * - ``bat_regs``
     - No size parameter
     - 46,086
     - 50,500 to 60,300
     - 14.3 to 16.9 GB
     - Not routed (section 4.5)
   * - ``bat_vxform``
     - No size parameter
     - 67,769
     - 74,300 to 88,700
     - 20.6 to 24.4 GB
     - Not laid out
   * - ``bat_axi_rd``
     - OUTSTANDING 64, the smallest
     - 59,097
     - 64,800 to 77,300
     - 18.1 to 21.4 GB
     - 19.0 GB (section 4.3)
   * - ``bat_texstore``
     - PIX_PER_CLK 1 and CACHE_LINES 1,024, the fewest cells
     - 63,560
     - 69,700 to 83,200
     - 19.4 to 22.9 GB, and more for its 96 macros
     - Not laid out
   * - ``bat_tag``
     - PIX_PER_CLK 1 and CACHE_LINES 256, the fewest cells measured
     - 155,981
     - 170,900 to 204,100
     - 46.2 to 55.0 GB
     - Not laid out
   * - ``bat_walk``
     - PIX_PER_CLK 1 and MAX_WIDTH 1,280, the smallest
     - 64,247
     - 70,400 to 84,100
     - 19.6 to 23.2 GB
     - 21.3 GB (section 4.4)

At their default sizes ``bat_homography``, ``bat_filter`` and
``bat_vxform`` (58,242 to 67,769 cells) were estimated at 64,000 to 89,000
instances and 18 to 24 GB. A layout of 60,000 to 70,000 cells therefore needs
about 18 to 24 GB and must run alone on the machine. ``bat_filter`` at
PIX_PER_CLK 1 was the one unit whose estimate reached below the 12 GB limit
of the layout shell then in use, so it was laid out at that size.

The cells of the table are those of the latest synthesis when the estimate
was made. ``bat_vxform`` now synthesizes to 67,411 cells. ``bat_tag`` at 256
lines synthesizes to 139,276 cells at commit 1994a95 (about 152,600 to
182,200 instances and 41 to 49 GB) and to 133,223 at commit 072cbe0 (about
146,000 to 174,300 instances and 39 to 47 GB), so it needs a hierarchical
layout.

7. History
==========

7.1 Layout Constraints
----------------------

The first layouts took the port delays from the clock port and used the
settings of the "First layouts" column of section 1. Each later setting
came from a failed or marginal run, as listed below.

.. list-table::
   :header-rows: 1

   * - Setting
     - Run that showed the need
     - Run with the setting
   * - Halo of 6 um by 2 um and aspect ratio 0.5
     - ``make pnr UNIT=bat_rob`` at commit 8245c32 stopped in detailed
       placement (DPL-0036) with 116 cells that could not be legalized
     - The same at commit a8c3b11 legalized every cell
   * - Hold margin of 20 ps
     - ``make pnr UNIT=bat_seq`` at commit 8245c32 had -7.6 ps of hold slack
       at BC on 61 endpoints (-72.1 ps in total), where the flow's metrics
       gave 0.4 ps after global routing
     - The same at commit 43d6a05 had 20.1 ps after global routing and
       12.2 ps at BC after detailed routing, and passed
   * - Port delays referenced to a flop of the unit
     - ``make pnr UNIT=bat_rob`` at commit a8c3b11 inserted 4,446 hold
       buffers and had 0.1 ps of WC setup slack after global routing
     - ``make pnr UNIT=bat_rob`` at commit c8c6b5c inserted 1,283 and had
       794.5 ps after detailed routing, and passed
   * - Halo of 2 um beside and 3 um above and below, 30 percent utilisation,
       in ``bat_mesh``
     - ``make pnr UNIT=bat_mesh`` at commit 04b55a9 stopped in macro
       placement (MPL-0065), and at commit 974e159 with a 2 um halo and 30
       percent in clock tree synthesis (DPL-0036)
     - The same at commit bab00aa passed
   * - Reset input timed like the data inputs
     - The check of section 2.3 needs a timed recovery and removal path,
       which a reset set as a false path does not give, and it failed on
       copies of the ``bat_filter`` and ``bat_mesh`` layouts
     - The layouts at commit 8d17a99 (section 4.1)
   * - Hold margin of 40 ps in ``bat_rob``
     - Attempt 1 at commit 8d17a99 failed on hold at BC by 3.7 ps
     - Attempt 2 at commit 8d17a99 passed (section 4.1)

In the first ``bat_rob`` run the macro placer put the twelve band-store
macros (20.3 um by 166.6 um) in one row along the bottom edge with 4 um
between neighbours. Rows start 2 um from a macro, so no rows were left
between them. Global placement and the buffering that follows it left 311
cells on top of the macros, and the legalizer searches only 500 sites and
100 rows (27 um) around a cell. The wider core and the 6 um halo give gaps of
at least 12 um, with 8 um of rows in each.

Hold is last repaired with global-route parasitics, and the routed
parasitics moved the hold slack of ``bat_seq`` below zero. The worst path ran
from ``u_first_mul.pp_low_low_s1[0]`` through one hold buffer to
``u_first_mul.pair_low_s2[0]``. With the 20 ps margin and the new floorplan
its hold buffers rose from 405 to 1,783 and its WC setup slack fell from
199.6 ps to 178.0 ps.

With the port delays taken from the clock port, the clock reached the
``bat_rob`` macros up to 456 ps after the port at WC, against a minimum input
delay of 111 ps, so hold repair filled the input paths with buffers. The
worst WC setup path, from ``filter_rob_write[74]`` to the write enable of a
band-store macro, passed 39 of them. That run was stopped in the first pass
of detailed routing at 9.7 GB. The table below gives the first
runs with the port reference, by ``make pnr UNIT=<unit> NUM_CORES=4``, each
checked again by ``make pnr-check`` at commit 04b55a9. The reference latency
is the clock arrival at the reference pin, and the flop latency the range
over the unit's flops and macros.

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
   * - Hold buffers
     - 1,716
     - 1,283
     - 1,361
   * - Setup slack WC, BC (ps)
     - 56.4, 829.3
     - 794.5, 1,157.4
     - 528.5, 1,160.8
   * - Hold slack WC, BC (ps)
     - 53.1, 14.2
     - 66.1, 6.9
     - 83.3, 15.8
   * - Port reference pin
     - ``beat_line_q[0]``
     - ``abandon_second_q``
     - ``e1_s5[0]``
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
   * - Run time, peak memory
     - 27 min, 4.0 GB
     - 83 min, 12.5 GB
     - 40 min, 5.5 GB

The reference latency lies inside the flop latency range at each corner, and
at BC it is 55 percent (``bat_seq``), 58 percent (``bat_recip``) and 62
percent (``bat_rob``) of its WC value. A virtual clock with one fixed latency
was not used, because the WC value would then apply at BC too and add that
difference to every output hold check, which would need delay cells.
``bat_seq`` lost WC setup slack (56.4 ps against 178.0 ps), because its input
paths no longer gain the insertion delay of the capturing flops.

``bat_mesh`` holds 56 macros (fakeram7_64x28, 14.63 um by 6.0 um) of
4,915.7 um\ :sup:`2`. With the 6 um halo each needs 266 um\ :sup:`2`, 14,913
um\ :sup:`2` in all, against a core of 15,074.9 um\ :sup:`2` at 40 percent
utilisation. With a 2 um halo the macro placer stacked the macros 4 um apart,
and since every row ends 2 um from a macro no row was left between them.
Clock tree synthesis put a leaf buffer (``clkbuf_leaf_11_clk``, a BUFx24) on
the upper edge of a macro, and the legalizer found no site within its reach.
The 3 um halo above and below places stacked macros 6 um apart, with 2 um of
rows between them. The passing run at commit bab00aa had 529.6 ps of WC
setup slack and 16.3 ps of BC hold slack, in 136 min with a peak of 8.4 GB.

The ``bat_filter`` layout at commit ad938d5, before the reset was timed, had
128.4 ps and 524.6 ps of setup slack and 34.5 ps and 13.5 ps of hold slack at
WC and BC, in 159 min. ``make pnr-check`` on a copy of it failed on the
untimed reset, its 374 inputs without a load and its 30 tied outputs, and a
copy of the ``bat_mesh`` layout of commit bab00aa on the first two. The
check now lists inputs without a load and tied outputs without failing.

7.2 Eye and Top Synthesis
-------------------------

The whole engine was brought to 450 MHz before placement by the runs below.
Each was measured with ``/usr/bin/time -v``, and from run 3 on each used
``SYNTH_KEEP=1000``.

.. list-table::
   :header-rows: 1

   * - Run
     - Command and commit
     - Tag bank
     - Result
     - Wall time, peak memory
   * - 1
     - ``make synth-unit UNIT=bat_eye``
     - Line state read from the line flops
     - Stopped in ABC mapping
     - 36 min 56 s, 5.4 GB
   * - 2
     - ``make synth-unit UNIT=bat_eye ABC_AREA=1``
     - Line state decided from a registered copy of the set
     - ABC killed by the kernel at 11.3 GB
     - 69 min 49 s
   * - 3
     - ``make synth-unit UNIT=bat_eye``, commit 326d8e9
     - Counts, stamps and line state in RAM
     - -62.4 ps, 554,420 cells
     - 51 min 50 s, 2.3 GB
   * - 5
     - ``make synth-unit UNIT=bat_eye``, commit 07cf7d8
     - As run 3, with the frontier's sums formed ahead
     - -68.7 ps, 554 thousand cells
     - 59 min 54 s, 2.3 GB
   * - 6
     - ``make synth-unit UNIT=bat_eye``, commit b55fdd8
     - As run 3, with the allocation count registered ahead of the
       frontier's add
     - 58.9 ps, 553,038 cells
     - 121 min 6 s, 2.3 GB
   * - 7
     - ``make synth``, commit 974e159
     - As run 3
     - -143.1 ps on data pins, 1,428,027 cells
     - 171 min 22 s and 11 min 35 s of timing, 4.7 GB (yosys) and 5.6 GB
       (OpenSTA)
   * - 8
     - ``make synth-unit UNIT=bat_eye``, commit 438c008
     - Allocation registered in the banks, window test a cycle ahead
     - -207.4 ps in ``bat_texstore``, 507,233 cells
     - 25 min, 2.0 GB
   * - 9
     - ``make synth``, commit 33767e2
     - As run 8, with the texel store's lane copy of the queue head
     - 425.3 ps on data pins, 1,314,033 cells (section 3.1)
     - 78 min 56 s and 3 min 14 s of timing, 5.2 GB (yosys) and 4.9 GB
       (OpenSTA)

Run 4, ``make synth`` on the RTL of run 3, was stopped after 22 minutes, and
an earlier ``bat_top`` run with ``SYNTH_HIERARCHICAL=1`` and
``SYNTH_MOCK_LARGE_MEMORIES=1`` after 18 minutes in the first design check.

ABC decides the run time. The flow's speed script runs five rounds of
``&syn2``, ``&if``, ``&synch2`` and ``&nf`` over the whole flattened eye, and
in run 1 ``bat_walk`` alone took 41 minutes of it. The four tag banks of run
1 also held the widest cells of the design, 12,288-bit multiplexers over the
line state, which took the two design checks to 3.5 and 5 minutes. Run 2
used the area script and was killed by the kernel when the shared machine
ran out of memory. With the hierarchical option ABC maps one module at a
time. Run 3 held 416 modules and its ABC took 40.7 minutes, about 29 of them
on the four tag banks, and run 7 took 141 minutes of ABC, 8 to 10 minutes for
each of the eight tag banks.

The option was first checked on ``bat_seq``, which holds two multipliers, by
``make synth-unit UNIT=bat_seq SYNTH_KEEP=1000`` at commit 343f592. The
netlist holds three modules (``bat_mul$bat_seq.u_first_mul``,
``bat_mul$bat_seq.u_step_mul`` and ``bat_seq``), with 9,756 cells, 1,298.4
um\ :sup:`2` and 437.9 ps in 35 s, against 8,906 cells, 1,207.3 um\ :sup:`2`
and 254.4 ps in 33 s flat.

Runs 3, 5, 6 and 7 failed or nearly failed on the tag unit's frontier, and
run 8 on the texel store. Sections 7.3 and 7.4 give those changes. Run 9
holds both, and every data path of the engine has at least 250 ps of setup
slack before placement.

7.3 Tag Unit
------------

In run 3 both failing endpoints were in the frontier, ``newest[15]`` at
-62.4 ps and ``newest[14]`` at -27.1 ps, both starting at the use RAM of tag
bank 0. The path ran from the line counts through the bank's victim choice
and stage 1 decision to its ``alloc`` output, which it left after 1,442.0
ps, and then through the allocation count of ``bat_tag`` into the 16-bit add
of ``newest``, which took the remaining 757.7 ps. ``bat_tag_bank`` alone met
the 30 percent output budget on ``alloc`` with 153.3 ps, but the count and
the add took more than the 666.6 ps that the budget leaves to the receiving
side. Run 5 formed the sums of ``newest`` and each possible count ahead, but
synthesis merged them back into one 16-bit add. Run 6 registers the
allocation count ahead of the add (Microarchitecture, section 4), and the
late ``alloc`` bits only load the 3-bit count and select one of four
candidate miss numbers through an AND-OR, because an indexed select was
folded back into an add. The eye then had 58.9 ps of slack, on the path
through the frontier's ``alloc_seq`` into a miss queue entry of tag bank 3,
187.2 ps through ``window_open`` and 1,409.7 ps through ``newest``. Run 7 of
``bat_top`` was made on the RTL from before that change and missed by 143.1
ps on the same path, 80.7 ps less than run 3.

The tag banks then registered their allocation ahead of the miss queue, made
the window test one cycle ahead and chose the tag RAM port from registers
(Microarchitecture, sections 4 and 4.2), at commit 5fa76d7. ``make
synth-unit UNIT=bat_tag_bank NUM_CORES=2``, with and without
``BAT_PARAMS="PAIR_LANES 2"``, gave 112.6 ps and 105.9 ps on commit 8d17a99,
from the use RAM through the decision to the ``alloc`` output, and 499.6 ps
(44,558 cells, 10,240 um\ :sup:`2`) and 524.5 ps (49,904 cells, 10,986
um\ :sup:`2`) on commit 5fa76d7, from a RAM word of the set through the
victim choice and the decision to the use word written back. No path of the
decision reaches a port or a tag RAM pin any more. In run 8 the paths through
the frontier's ``alloc_seq``, ``window_open`` and ``newest`` had 1,428.3 ps,
1,434.9 ps and 1,228.8 ps.

``make synth-unit UNIT=bat_tag BAT_PARAMS="PIX_PER_CLK 1 CACHE_LINES 1024"
NUM_CORES=2`` traced the unit through these changes, as below.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Worst slack (ps)
     - Worst path
   * - Commit 26b7305
     - 222,482
     - 67.5
     - ``g_bank[0].u_bank.set_s1[1]`` to a tag RAM macro of the same bank
   * - Commit 5fa76d7, banks changed
     - 223,033
     - 202.6
     - Frontier register through the request queue's 16-bit frontier
       compare to the write enable of the queue's RAM macros, 646.3 ps of it
       in the last gate
   * - Request queue samples in RAM as well
     - 208,566
     - 392.8
     - Frontier register to output ``tag_filter_req_valid``
   * - Commit 072cbe0, one bank module
     - 201,079
     - 403.7
     - Frontier register to output ``tag_filter_req_valid``

At commit 5fa76d7 the worst endpoint outside the request queue had 445.9 ps
and the worst tag RAM pin of the banks 991.8 ps. With the samples in RAM the
worst path between registers had 465.5 ps.

The registered allocation came with one more TAG_STALLS cycle per eye in
``perf_p4_throughput`` and ``perf_p4_throughput_s12`` (Belfort-ATW Measured
Results, section 2.2). The two parts of the change were told apart on
deliberate test variants of the RTL of commit 072cbe0, in copies outside the
repository, by ``make test TESTS="perf_p4_throughput
perf_p4_throughput_s12"``, as below.

.. list-table::
   :header-rows: 1

   * - RTL
     - TAG_STALLS, scale 1.0, eyes 0 and 1
     - TAG_STALLS, scale 1.2, eyes 0 and 1
   * - 33767e2, before the bank module changes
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

The request queue's waiting samples were moved from flops into its RAM at
commit 1994a95 (Belfort-ATW Microarchitecture, section 9.3). The split of
``bat_tag`` at 256 lines over its parts was measured before and after by
``make synth-unit UNIT=bat_tag BAT_PARAMS="PIX_PER_CLK 1 CACHE_LINES 256"
SYNTH_KEEP=1000 NUM_CORES=2``, with the four banks added together, as below.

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

The change removes 11,348 cells and 2,549 flops, 6.4% of the unit, and the
worst setup slack of this build went from 240.2 ps to 319.1 ps. The bank
parts hold 71% of the cells and were not changed. The flat netlist went from
155,981 cells and 26,783 flops (258.1 ps) to 139,276 cells and 23,562 flops
(461.2 ps), losing more than the kept one because the bits of the banks'
result slots above the slot within the bank are no longer read (672 flops).
Most cells store a bit, at 4.3 (tag RAMs) to 6.8 (stage logic) cells per
flop. The state that grows with the cache comes to about 10,500 bits at 256
lines, held in flops because each bank array is under 4,096 bits, and the
rest is queues and stage registers of a fixed size.

The four banks were then made one module with one set of parameters, as a
layout with the bank as a block requires (section 2.4). A bank numbers its
lines within the bank, and ``bat_tag`` puts the bank number on a miss as it
leaves the unit (commit 187a312). The bank's result queue holds only the
slot within the bank of its own pair lanes (a85a389), its job queue holds
only the lookups of its own pair lanes (1944e23), and stage 1 keeps no copy
of the RAM words it read but reads a waiting lookup's set again (072cbe0,
Belfort-ATW Microarchitecture, sections 4.2 and 4.4). The same command gave
the split below before (commit 33767e2) and after (commit 072cbe0). The
bank's result queue is now below the keep size and is counted with the stage
logic in both columns.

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
each bank's stage 1 drops 312 flops of copies. The request queue FIFOs and
the mapper, whose RTL did not change, differ by 749 and 271 cells between
the two runs. The worst slack of the kept netlist went from 447.2 ps to
445.3 ps. The flat netlist went from 138,540 cells, 23,668 flops and 31,769
um\ :sup:`2` (424.0 ps) to 133,223 cells, 22,420 flops and 30,906
um\ :sup:`2` (556.0 ps).

The bank alone at 64 slots, by ``make synth-unit UNIT=bat_tag_bank
BAT_PARAMS="SLOTS 64 PAIR_LANES 1"`` with and without ``SYNTH_KEEP=1000``,
went from 33,333 to 26,248 cells kept (518.6 ps to 564.8 ps) and from 31,325
cells and 5,660 flops to 25,421 cells and 4,532 flops flat (614.4 ps to
652.9 ps). At 2,048 slots the bank went from 499.6 ps to 541.1 ps at
PAIR_LANES 1 and from 524.5 ps to 437.7 ps at PAIR_LANES 2 (section 3.2),
on the same path as before. The 86.8 ps lost at PAIR_LANES 2, although the
copy select ahead of the decision is gone, was not traced further. No path
to a tag RAM pin is worse, so the wider address select of the re-read stays
off the critical path.

A tag bank that decided the line state from a registered copy of the set
(run 2) is not part of the design, because it slowed every simulation with
tag banks five to ten times. It updated every line's count with its own
adder, took about 100 minutes with ``BAT_PARAMS="PAIR_LANES 2"`` and gave
265,950 cells, 37,674 um\ :sup:`2` and 508.0 ps.

7.4 Texel Store
---------------

In run 8 the texel store missed 450 MHz by 207.4 ps, with 5,568 endpoints
below 250 ps. One AO21 gate after the queue head register took 1,283.5 ps,
because it drove the write data of all 16 lanes' macros unbuffered, and with
the lanes kept as modules the mapping cannot split that load. Flat and alone
the unit kept 792.5 ps (section 3.2), and run 6 gave 457.5 ps for the same
RTL. The store was changed in two steps, each measured by ``make synth-unit
UNIT=bat_texstore SYNTH_KEEP=1000`` at the default size. Each lane keeps its
own copy of the queue head, loaded with the next head, and decodes from it
which entries lie after the head (commit 61d4b65). The queue then holds the
sub-bank decode of its slots in its entries, written with the slot (commit
33767e2). The table below gives both runs.

.. list-table::
   :header-rows: 1

   * - Commit
     - Worst slack (ps)
     - Register to register (ps)
     - Lane copy of the head to a write data pin (ps)
   * - 61d4b65
     - -176.9, the sub-bank decode of the queued slots, one NOR2 driving
       every lane
     - -176.9
     - 1,368.1
   * - 33767e2
     - 872.0, input ``filter_texstore_rd_en`` to a pending bit
     - 1,141.3, held decode to a write data pin
     - Above 1,141.3

7.5 Walker
----------

The walker's abandonment test was moved off its ports in two steps. First
the test of the front band against the abandoned band plus two was made as
the front band less two against the abandoned band, so the adder works on a
register and leaves the input path. By ``make synth-unit UNIT=bat_walk`` the
path from the input ``rob_walk_abandon_band`` to the outputs
``walk_rob_band_start`` and ``walk_mesh_rd_en`` went from -52.9 ps to 97.2
ps. The figure before was measured with ``SYNTH_MEMORY_MAX_BITS=8192``,
because the interpolator's coordinate delay line was then inferred as a
4,608-bit memory, which stopped the run at the default limit. That delay line
is now a packed array and stays in flops.

The walker now tests an abandonment from registers one clock after its pulse
(Belfort-ATW Microarchitecture, section 3), so no band compare lies between
the reorder buffer's ports and the walker's outputs. The earlier walker made
the test in the pulse cycle, and its worst path at every rate ran from
``rob_walk_abandon_band`` through the test of the front band to an output.
``make synth-unit UNIT=bat_walk
NUM_CORES=2`` gave the figures below.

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

At four pixels per clock the path runs through 30 buffers of the read
pointer's fan-out. The paths that start at the abandon inputs gave 590.9 ps,
596.6 ps and 587.3 ps at one, two and four pixels per clock, each from
``rob_walk_abandon`` to ``walk_mesh_rd_en``.

Three structures of the walker then held far more state than their job
needed, at about five cells per flop. The block setup held all six channel
axes in each of its three stages and filled a next-block bank of four values
per pixel and channel axis, while a block runs for at least 16 clocks. It
now takes one channel axis per clock through two stages and writes the bank
directly, and the runner forms the next group column's values with its own
stride adders. Every group's rounded coordinates and tag were carried
through seven and eight output stages beside the fade datapath, and the pair
queue now takes them into the entry that the group's credit reserves. Corner
results were collected in an assembly register and a separate tag FIFO, and
the column queue now takes the tag and each result into its entry. The walker
bench gives the same result as before at one, two and four pixels per clock.

The cells of each submodule were measured by ``make synth-unit UNIT=bat_walk
SYNTH_KEEP=1000`` at PIX_PER_CLK 1 and MAX_WIDTH 1,280, at the default size
and at PIX_PER_CLK 4, at commit 8d17a99 before the change and at commit
81eb8d7 after it. The table below gives the cells and flops of each
instance. The fade datapath and its three multipliers are built once per
pixel, and their rows give the sum over the pixels.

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

The pair queue is now the largest part (26% at one pixel per clock, 30% at
the default and 31% at four). It stays in flops, because at one pixel per
clock it holds 3,248 bits, under the 4,096 bits above which the RAM wrappers
use macros, and every entry is written in three different clocks and read in
a fourth, which no one-port macro allows. In every run the worst path runs
from an input to an output and none passes through the changed logic. The
worst path between registers runs from the fade gain register into the first
stage of a fade multiplier in all six.

The flat netlist at PIX_PER_CLK 1 and MAX_WIDTH 1,280, by the same command
without ``SYNTH_KEEP``, went from 80,779 cells, 13,660 flops, 11,431.6
um\ :sup:`2` and 438.9 ps (commit 8d17a99, input ``mesh_walk_ready_rows[0]``
to output ``walk_rob_band_start``, 722.8 ps between registers) to 64,247
cells, 9,747 flops, 8,794.4 um\ :sup:`2` and 415.4 ps (commit 81eb8d7,
553.7 ps between registers).

The wait of a frame for the work of its parity added the band end count and
the abandonment taken during the wait. ``make synth-unit UNIT=bat_walk
BAT_PARAMS="PIX_PER_CLK 1" NUM_CORES=2`` gave the figures below, under the
present port budgets, before the change (commit bf359a6) and after it
(commit 2f58c7e). The worst path is the same in both, from the input
``mesh_walk_ready_rows[1]`` to the output ``walk_rob_band_start``, and
passes through none of the changed logic. Why its slack fell by 48.4 ps was
not traced. Both figures are above the 250 ps margin.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells
     - 66,063
     - 66,557
   * - Worst slack (ps)
     - 319.2
     - 270.8
   * - Worst register-to-register slack (ps)
     - 682.9
     - 733.1

7.6 Read Port
-------------

``axi_rready`` was driven from the reset and so was not timed. It is now a
register that is set in the first cycle after reset release, with 1,242.1
ps of slack.

The read tracker used to keep a free list of entry numbers and a beat count
and error flag per entry. It now keeps one free flag per entry with a tree
that picks the lowest free one, and one beat record per ID with one shared
incrementer (Belfort-ATW Microarchitecture, section 8.5, commit 8f2e048). An
issue takes the lowest free entry, so the ARIDs differ from the first reuse
of an entry on, and a read can still be issued in every cycle while an entry
is free. By ``make synth-unit UNIT=bat_axi_rd`` the unit went from 107,267
cells, 17,457 um\ :sup:`2` and 544.4 ps to 74,476 cells, 12,972
um\ :sup:`2` and 372.1 ps at 512 reads, on the same kind of path from an
input request valid to an output ready. The path of the present tracker
passes a chain of 8 buffers that synthesis built to carry one arbitration
signal to 605 gates. At 64 reads it went from 61,254 cells (4,141 flops),
7,424 um\ :sup:`2` and 640.7 ps (commit ba25b7c) to 59,097 cells (3,759
flops), 7,177 um\ :sup:`2` and 511.8 ps. The cells by part were measured by
the same command with ``SYNTH_KEEP=1000``, which counts 2 to 4 percent more
cells than the flat runs, as below.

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

The free list's two banks of 256 x 9 stayed under the 4,096-bit limit of the
RAM wrapper and were built from flops with a 256-to-1 read multiplexer. At
512 reads the present tracker's 3,102 flops are the 512 free flags, the 512
copy bits of the entry store, the order count and head bit of each of the 256
IDs and the 256 records of 5 bits. The sRGB tables take 61 percent of the
unit at 64 reads, because the read data port takes a beat in every cycle, so
all 16 texels of a beat are converted in one cycle, three components each,
and each of the 48 conversions is a 256-entry table of 16-bit values of
about 770 cells. The rest of ``bat_unpack`` holds the 24 half-float
conversions and the format multiplexer of 768 bits. ``bat_axi_rd`` itself
holds the beat pipeline and the address queue, 2,527 flops. After the change
the five ``axi_rd`` runs, the five ``bat_axi_tracker`` proof tasks, mutant
M013, ``top_smoke``, ``top_first_proof``, ``top_reset``, ``top_mem_random``,
``top_mem_random_s5``, ``top_fill_error_16f``, the smoke and first-proof runs
of ``top_os64``, ``top_os256`` and ``top_p4``, ``perf_throughput``,
``perf_both_stalls``, ``perf_both_s8_combined`` and ``perf_p4_throughput``
pass.

7.7 Reorder Buffer
------------------

``bat_rob`` at PIX_PER_CLK 4 has three band buffers, a write register in
front of each buffer's RAMs, and reads a buffer's RAMs in every cycle of a
line from a register of its own (Belfort-ATW Microarchitecture, section 8.3).
By ``make synth-unit UNIT=bat_rob BAT_PARAMS="PIX_PER_CLK 4"`` the unit gave
-379.1 ps before the write register, from the input ``filter_rob_write``
through the band match to the address pins of every band-store macro. With
the write register and the read gated by the output credit it gave 72.5 ps
(15,732 cells, 51,243 um\ :sup:`2`), from the output queue count through the
credit check and the read select to the same pins, through 11 cells, also at
commit 8d17a99. The read register leaves only the fan-out buffers of the read
select in front of the last gate, which gives 267.5 ps (section 3.2). At one
and two pixels per clock the read stays gated by the credit. After the change
every ``rob`` run of ``dv/tests.list`` (five at each pixel rate),
``top_smoke``, ``top_first_proof`` and every ``top_p4`` run (34) pass.

At the default size the worst path is the test of an ignored start of a
band's last line, from the input ``seq_rob_line`` through the band compare to
the abandon band register, and the register-to-register slack is 1,514.1 ps.

7.8 Register Block
------------------

``bat_regs`` was restructured to shrink it towards a layout. The table below
gives its cells by part before (commit 33767e2) and after (commit 0539af1),
by ``make synth-unit UNIT=bat_regs SYNTH_KEEP=1000 NUM_CORES=2``, and the
flat totals by the same command without ``SYNTH_KEEP``. Flops are counted
from the synthesis statistics report.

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

The worst setup slack went from 370.3 ps to 401.0 ps kept and from 627.6 ps
to 672.8 ps flat, on paths from the APB inputs through the queues to a
counter.

Each register word used to be written through an index by the access
address, with its field mask looked up by the same index. Synthesis could
not tell that the mask is constant for every word, so it kept a reset flop, a
write multiplexer and a read input for each of the 4,096 bits of the 64
global and 64 eye words, where the register map has 2,208 writable bits.
Every word is now built on its own with its constant mask, and bits outside
it hold no flop. The submission queue now keeps the newest entry whole and a
16-bit ID for each pending entry, because a frame start takes only the
newest entry and retires the older ones by ID, and a drop retires the oldest
by ID. The pose queue sets the due
flag of a stored entry when its timestamp equals the next time base value
and clears it when the time base wraps to zero, which needs one equality per
entry instead of a magnitude compare. A counter adds its increment into its
low bits and selects its upper bits or their increment by the carry, which
adds about 480 cells to ``bat_counters`` and took the worst kept path, from
``apb_penable`` to the RETIRE_LOST counter, from 248.9 ps (commit 611b902) to
442.0 ps (commit edd7354).

The 8,654 flops are those the register map needs: 2,208 register bits, 1,531
frame, slice and mesh shadow bits, the 2,304 bits of the eight pose entries,
the latched pose, the newest and the current submission, the retire FIFO, the
counters and the time base. After the change the four ``regs`` runs, mutants
M021, M022 (its miter proof) and M023, ``make lint`` and 39 top-level runs
without coverage pass, among them ``top_first_proof``,
``top_shadow_registers`` and ``top_counter_clear``.

8. Misses and Runs Not Made
===========================

``bat_top`` meets 450 MHz before placement at the default size, and no unit
timed on its own misses. The table below gives what is missing.

.. list-table::
   :header-rows: 1

   * - Design
     - Status
   * - ``bat_top`` and ``bat_eye``
     - Not laid out, far above what routes in this machine's memory. The
       paths between the eye and the shared units are timed only in run 9,
       before placement, and the clock skew between neighbouring units is
       not modelled, because each unit's port delays start from one of its
       own flops
   * - ``bat_eye``
     - Not synthesized again after run 8. Run 9 holds both eyes with the
       texel store change
   * - ``bat_regs``
     - Not laid out, both attempts stopped in hold repair (section 4.5).
       Restructured netlist not run through ``make gate-sim``
   * - ``bat_vxform``, ``bat_texstore`` and ``bat_tag``
     - Not laid out, so no figure of theirs includes wires, the clock tree or
       hold timing. Each needs 18 GB or more in routing at its smallest swept
       size (section 6.2), and ``bat_tag`` needs a hierarchical layout
   * - ``bat_axi_rd``
     - Laid out at OUTSTANDING 64 only (section 4.3)
   * - ``bat_walk``
     - Laid out at PIX_PER_CLK 1 and MAX_WIDTH 1,280 only (section 4.4)
   * - Hierarchical layout
     - Run to the unit's power grid only (section 4.6)
   * - ``bat_tag``, PIX_PER_CLK 2, CACHE_LINES 1,024
     - ``make gate-reset`` only, because the ``make gate-sim`` build needs
       more than 8 GB
   * - ``bat_tag``, CACHE_LINES 8,192
     - Not synthesized since the bank changes of commit 5fa76d7
   * - ``bat_rob``, PIX_PER_CLK 4
     - Not checked at gate level, because its reset testbench fixes
       PIX_PER_CLK
