# =============================================================================
# config.mk : OpenROAD flow settings for tol_top on ASAP7
# =============================================================================
# Used as DESIGN_CONFIG of $(FLOW_HOME)/Makefile. Paths are taken from the
# location of this file, so the flow can run from any build folder.

ifeq ($(TOL_ROOT),)
  TOL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
endif

# =============================================================================
# Design
# =============================================================================
# TOL_UNIT picks the module laid out. A unit without a TOL_PARAMS_ entry is
# laid out at the full size. tol_top takes the smallest size of the lint
# build, which is still past the cell count that routes on the project
# machine, so it is synthesized for the gate-level run and not laid out.
TOL_UNIT ?= tol_top

export PLATFORM    = asap7
export DESIGN_NAME = $(TOL_UNIT)

export VERILOG_FILES = $(addprefix $(TOL_ROOT)/,$(shell grep -v '^//' $(TOL_ROOT)/rtl/tol_top.f))
export SDC_FILE      = $(TOL_ROOT)/syn/tol_top.sdc

# =============================================================================
# Reduced sizes
# =============================================================================
# A unit past about 40,000 cells is laid out at a reduced set of its own
# parameters that keeps its pipeline stages and the macro types of its full
# size. The engine units keep fewer lanes (NCP check processors of 32, and
# as many banks in tol_msgmem), with N_MAX cut so that a bank's words fit
# its 9-bit address. tol_osd keeps 16 variables and 16 checks, because 16
# variables with 32 checks synthesize to 43,703 cells.
TOL_PARAMS_tol_osd        = VARS 16 CHECKS 16
TOL_PARAMS_tol_vnp        = NCP 8 NLANE 16
TOL_PARAMS_tol_graph      = NCP 8 N_MAX 384 M_MAX 256 W_MAX 12 G_MAX 36
TOL_PARAMS_tol_msgmem     = NCP 4 N_MAX 192 W_MAX 12 G_MAX 36
TOL_PARAMS_tol_commit     = N_MAX 576 M_MAX 288 K_MAX 64

# Macro types of each reduced unit at the full size, which the check
# requires of the reduced one
TOL_MACRO_TYPES_tol_osd        =
TOL_MACRO_TYPES_tol_vnp        = fakeregfile_64x64
TOL_MACRO_TYPES_tol_graph      = fakeregfile_128x64 fakeregfile_32x46
TOL_MACRO_TYPES_tol_msgmem     = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64
TOL_MACRO_TYPES_tol_commit     = fakeregfile_128x64

ifeq ($(TOL_UNIT),tol_top)
  export VERILOG_TOP_PARAMS = N_MAX 8 M_MAX 8 W_MAX 3 G_MAX 4 K_MAX 4 NCP 1 MSG_WORDS 64
else ifneq ($(TOL_PARAMS_$(TOL_UNIT)),)
  export VERILOG_TOP_PARAMS = $(TOL_PARAMS_$(TOL_UNIT))
endif

# =============================================================================
# Synthesis
# =============================================================================
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Same unroll limit as the project's own synthesis in syn/synth.tcl
export SYNTH_SLANG_ARGS = --unroll-limit=200000

# Array shapes go to the synthesis log, where the check script confirms
# the parameters above
export SYNTH_CANONICALIZE_TCL = $(TOL_ROOT)/syn/pnr/arrays.tcl

# The platform's speed script did not finish a 20,000-gate unit in 27
# minutes, so abc runs the area script.
export ABC_AREA = 1

# Arrays above SYNTH_MEMORY_MAX_BITS are refused by the flow. Setting
# TOL_MOCK_MEMORIES=1 shrinks them to one row, so the rest of the block can
# be laid out before every large array maps to a macro. The check script
# fails such a run, because it is not a layout of the whole design.
TOL_MOCK_MEMORIES ?= 0
export SYNTH_MOCK_LARGE_MEMORIES = $(TOL_MOCK_MEMORIES)

# =============================================================================
# Macros
# =============================================================================
# Every platform RAM or register file cell named in rtl/ is a macro here.
TOL_MACROS := $(sort $(shell grep -ohE '\b(fakeram7|fakeregfile)_[0-9]+x[0-9]+\b' $(TOL_ROOT)/rtl/*.sv))
TOL_MACRO_LIBS = $(foreach macro,$(TOL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export ADDITIONAL_LEFS  = $(foreach macro,$(TOL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(TOL_MACRO_LIBS)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# =============================================================================
# Blocks
# =============================================================================
# tol_cnp's own logic is laid out with its rows as blocks, tol_gkp_llr's
# with its eight lanes, and tol_window's with the store, load stages and
# load FIFO of both types. A block is the abstract of its own layout in the
# same build folder, written by the flow's generate_abstract after that
# layout: a LEF and one Liberty model per corner. Synthesis reads a block as a black box, and blocks.tcl then
# requires every block instance to carry the parameters that the block was
# laid out with and removes them, because the flow's timer refuses
# parameters on an instance of a Liberty cell. The Liberty models are kept
# out of ADDITIONAL_LIBS, because Yosys would check the parameters against
# them before that step.
TOL_BLOCKS_tol_cnp     = tol_cnp_row
TOL_BLOCKS_tol_gkp_llr = tol_gkp_llr_lane
TOL_BLOCKS_tol_window  = tol_window_store tol_window_load tol_window_fifo

export TOL_BLOCKS = $(TOL_BLOCKS_$(TOL_UNIT))
TOL_BLOCK_RESULTS = $(abspath $(WORK_HOME)/../$(1)/results/$(PLATFORM)/$(1)/base)

ifneq ($(TOL_BLOCKS),)
  ifeq ($(WORK_HOME),)
    $(error WORK_HOME must be set to lay out $(TOL_UNIT) with its blocks)
  endif
  export SYNTH_BLACKBOXES = $(TOL_BLOCKS)
  export ADDITIONAL_LEFS += $(foreach block,$(TOL_BLOCKS),$(call TOL_BLOCK_RESULTS,$(block))/$(block).lef)
endif

# A block takes the platform's block grid, with its power pins on M5, so
# that the parent's grid (pdn_blocks.tcl) can reach them from M6. That grid
# connects no macro, so a block with RAM macros takes pdn_block_rams.tcl,
# the same grid with the RAM macros connected from M4 to M5.
TOL_BLOCK_UNITS = $(sort $(foreach name,$(filter TOL_BLOCKS_%,$(.VARIABLES)),$($(name))))
TOL_RAM_BLOCKS  = tol_window_store

# A block routes on M2 to M5 only. Its abstract obstructs every layer that
# its routing uses, and the parent's grid has to cross it on M6 to reach
# the M5 power pins.
ifneq ($(filter $(TOL_UNIT),$(TOL_BLOCK_UNITS)),)
  export MAX_ROUTING_LAYER = M5
endif

ifneq ($(filter $(TOL_UNIT),$(TOL_RAM_BLOCKS)),)
  export PDN_TCL = $(TOL_ROOT)/syn/pnr/pdn_block_rams.tcl
else ifneq ($(filter $(TOL_UNIT),$(TOL_BLOCK_UNITS)),)
  export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
else ifneq ($(TOL_BLOCKS),)
  export PDN_TCL = $(TOL_ROOT)/syn/pnr/pdn_blocks.tcl
endif

# =============================================================================
# Corners
# =============================================================================
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(TOL_MACRO_LIBS) \
                      $(foreach block,$(TOL_BLOCKS),$(call TOL_BLOCK_RESULTS,$(block))/$(block)_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(TOL_MACRO_LIBS) \
                      $(foreach block,$(TOL_BLOCKS),$(call TOL_BLOCK_RESULTS,$(block))/$(block)_BC.lib)

# =============================================================================
# Reports
# =============================================================================
# The flow's reports merge the corners, so each corner is reported apart
export POST_FINAL_REPORT_TCL = $(TOL_ROOT)/syn/pnr/corners.tcl

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55

# The register files take 50 ps of hold at both corners, and a flop that
# drives their data pins directly lost its last picosecond of hold margin in
# detailed routing after repair to zero (tol_ingest, -1.1 ps at BC). Hold
# is therefore repaired to a margin.
export HOLD_SLACK_MARGIN ?= 20

# The machine is shared with other builds
export NUM_CORES = 3
