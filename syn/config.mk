# =============================================================================
# config.mk: OpenROAD flow settings for ASAP7
# =============================================================================
# Set by the project Makefile: BAT_ROOT (repository), BAT_DESIGN (top module),
# BAT_PARAMS (name value pairs), BAT_NICKNAME (result folder) and BAT_BLOCKS
# (submodules already laid out as macros).

BAT_ROOT     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BAT_DESIGN   ?= bat_top
BAT_PARAMS   ?=
BAT_NICKNAME ?= $(BAT_DESIGN)
BAT_BLOCKS   ?=

export PLATFORM          = asap7
export DESIGN_NAME       = $(BAT_DESIGN)
export DESIGN_NICKNAME   = $(BAT_NICKNAME)

# =============================================================================
# Sources
# =============================================================================
BAT_COMMON_FILES := $(shell grep -v '^[[:space:]]*$$' $(BAT_ROOT)/rtl/bat_common.f)
BAT_UNIT_FILES   := $(shell grep -v -e '^[[:space:]]*-' -e '^[[:space:]]*$$' $(BAT_ROOT)/rtl/bat_top.f)

export VERILOG_FILES      = $(addprefix $(BAT_ROOT)/,$(BAT_COMMON_FILES) $(BAT_UNIT_FILES))
export SDC_FILE           = $(BAT_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_TOP_PARAMS = $(BAT_PARAMS)

# =============================================================================
# Hierarchical synthesis
# =============================================================================
# BAT_SYNTH_KEEP, a size in NAND2 equivalents, keeps every module above that
# size as a module of its own, and ABC then maps one module at a time. The
# slang frontend gives every instance a module of its own, so two instances
# with the same parameters are still mapped twice.
BAT_SYNTH_KEEP ?=

ifneq ($(strip $(BAT_SYNTH_KEEP)),)
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = $(BAT_SYNTH_KEEP)
endif

# =============================================================================
# Macros
# =============================================================================
BAT_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
              fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
              fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
BAT_MACRO_LIBS = $(foreach macro,$(BAT_MACROS),$(FLOW_HOME)/platforms/$(PLATFORM)/lib/NLDM/$(macro).lib)

# Blocks of a hierarchical layout, built first under the unit's work folder
# with the nickname <unit>_<block>. The flow's own BLOCKS option is not used,
# because it expects one typical library per block and the block run here
# writes one library per corner.
BAT_BLOCK_DIR  = $(WORK_HOME)/results/$(PLATFORM)/$(BAT_DESIGN)_$(1)/base
BAT_BLOCK_LEFS = $(foreach block,$(BAT_BLOCKS),$(call BAT_BLOCK_DIR,$(block))/$(block).lef)
BAT_BLOCK_LIBS = $(foreach block,$(BAT_BLOCKS),$(call BAT_BLOCK_DIR,$(block))/$(block)_$(1).lib)

export ADDITIONAL_LEFS = $(foreach macro,$(BAT_MACROS),$(FLOW_HOME)/platforms/$(PLATFORM)/lef/$(macro).lef) \
                         $(BAT_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(BAT_MACRO_LIBS)
export ADDITIONAL_GDS  = $(foreach block,$(BAT_BLOCKS),$(call BAT_BLOCK_DIR,$(block))/6_final.gds)

# Synthesis takes a block as a black box from the frontend, not from its
# Liberty model. The frontend keeps the instance's parameters on the black
# box, which a Liberty cell of the same name does not have, and the layout
# tools cannot read, so syn/synth_blocks.tcl removes them.
ifneq ($(strip $(BAT_BLOCKS)),)
export SYNTH_BLACKBOXES       = $(BAT_BLOCKS)
export SYNTH_CANONICALIZE_TCL = $(BAT_ROOT)/syn/synth_blocks.tcl
endif

# Power grid of a block (pins on M5 inside an M4 and M5 ring) or of a unit
# around blocks (M6 straps joined to each block's M5), with the straps of the
# platform's block and unit grids. The platform's own unit grid joins every
# macro on M5 and M6, which leaves the M4 power pins of the RAM macros
# unconnected, so syn/pdn_grid.tcl gives each macro master the grid of its
# power pin layer. syn/check_pdn.tcl then fails the flow on any macro power
# pin without a via and on any supply shape not connected to the grid.
ifneq ($(BAT_NICKNAME),$(BAT_DESIGN))
export BAT_GRID = block
else ifneq ($(strip $(BAT_BLOCKS)),)
export BAT_GRID = unit
endif
ifneq ($(BAT_GRID),)
export PDN_TCL = $(BAT_ROOT)/syn/pdn_grid.tcl
endif
export POST_PDN_TCL = $(BAT_ROOT)/syn/check_pdn.tcl

# =============================================================================
# Corners and libraries
# =============================================================================
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(BAT_MACRO_LIBS) $(call BAT_BLOCK_LIBS,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(BAT_MACRO_LIBS) $(call BAT_BLOCK_LIBS,BC)

# An empty adder map keeps the generic adder mapping of the frontend
export ADDER_MAP_FILE :=

# The RAM macros have their pins on one side and block M1 to M4 over their
# whole area. A 6 um halo leaves rows between neighbours, so cells that global
# placement leaves on a macro can be legalized beside it.
export MACRO_PLACE_HALO = 6 2
export GDS_ALLOW_EMPTY  = fake.*

# bat_mesh holds 56 short macros (fakeram7_64x28, 14.6 um by 6.0 um) and
# little logic. With the 6 um halo each macro needs 266 um2, and all of them
# about the whole core at 40 percent utilisation, so the macro placer finds no
# room (MPL-0065). The macros are stacked at twice the halo, and rows stop
# 2 um from a macro, so a 2 um halo above and below left no row between
# stacked macros, and a clock buffer placed among them could not be legalized
# (DPL-0036). A 3 um halo above and below leaves 2 um of rows there. The 30
# percent utilisation leaves room for the cells between the macro rows.
ifeq ($(BAT_DESIGN),bat_mesh)
export MACRO_PLACE_HALO  = 2 3
BAT_CORE_UTILIZATION    := 30
endif
BAT_CORE_UTILIZATION ?= 40

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION  = $(BAT_CORE_UTILIZATION)
# A core twice as wide as it is tall keeps a row of tall macros, such as the
# twelve 166.6 um band-store macros of bat_rob, along one edge.
export CORE_ASPECT_RATIO = 0.5
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# =============================================================================
# Timing repair
# =============================================================================
# Hold is last repaired with global-route parasitics. The 20 ps margin covers
# the change to the routed parasitics, which took bat_seq from 0.4 ps of hold
# slack at BC after global routing to -7.6 ps after detailed routing.
export HOLD_SLACK_MARGIN = 20

# The band-store macros of bat_rob need 50 ps of hold at their write pins,
# and their long input wires lost 23.8 ps of hold slack between global and
# detailed routing (20.1 ps to -3.7 ps at BC), so that unit is repaired to
# a 40 ps margin.
ifeq ($(BAT_DESIGN),bat_rob)
export HOLD_SLACK_MARGIN = 40
endif
