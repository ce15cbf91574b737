# OpenROAD-flow-scripts configuration for cd_top and its units on ASAP7.
# syn/flow.sh sets CD_SYN_* from the block's file lists.

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = $(CD_SYN_TOP)
export DESIGN_NICKNAME = $(or $(CD_SYN_BLOCK),$(CD_SYN_TOP))
export VERILOG_FILES = $(CD_SYN_FILES)
export VERILOG_INCLUDE_DIRS = $(CD_SYN_INCDIRS)
export VERILOG_DEFINES = $(foreach define,$(CD_SYN_DEFINES),-D $(define))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Parameters of a sub-block, as its unit sets them
export VERILOG_TOP_PARAMS = $(subst =, ,$(CD_SYN_PARAMS))

# A block of a shared module is renamed after elaboration (see syn/flow.sh)
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/rename.tcl

# The build machines are shared, so layout runs on two threads unless told
# otherwise.
export NUM_CORES ?= 2

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 2083

# cd_top keeps its units as modules, so ABC maps one unit at a time. Flat,
# ABC took 28 minutes on cd_upk alone.
export SYNTH_HIERARCHICAL = $(if $(filter cd_top,$(CD_SYN_TOP)),1,0)

# Adders take the default Yosys mapping
export ADDER_MAP_FILE =

# RAM macros
# cd_ram_1r1w tiles every array over 4,096 bits from these.
CD_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(CD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Pins at every track of the edge layers. cd_pck has 5,797 ports, more than the
# 4,752 places that the default spacing of two tracks leaves around its die.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# cd_axm at 40 percent and 0.60 overflowed global routing next to its slot
# RAM tiles. Each tile has about 150 M4 pins on one 16.8 um edge, so it gets a
# wider halo for those wires to turn onto M5, and a lower density spreads the
# builder logic that meets them. cd_stm has two builders of the same kind, and
# at 40 percent detailed placement found no site for 43 cells among its tiles.
ifneq ($(filter cd_axm cd_stm,$(CD_SYN_TOP)),)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 6 6
endif

# The B queue of cd_upk is six RAM tiles and little logic. At 40 percent its
# core cannot take two rows of three tiles with their halos, and macro
# placement finds no tiling.
ifeq ($(CD_SYN_BLOCK),cd_upk_bq)
export CORE_UTILIZATION = 25
endif

# The RAM tiles of cd_axs_wr stand in bands along the die edges with their
# halos touching, and clock tree synthesis drops the leaf buffer and dummy load
# of each tile at its clock pin, inside a band. In the top right corner the
# dummy load of one tile found no free site within the legalizer's reach, so
# this block's clock tree has no dummy loads. CTS_ARGS replaces the flow's own
# arguments, so the two defaults are given again.
ifeq ($(CD_SYN_BLOCK),cd_axs_wr)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
endif

# cd_axs_wr and cd_stm_raw missed BC hold after routing at RAM tile inputs
# only. The flow repairs hold at both corners, but to zero slack on estimated
# wires, and the extracted wires speed up the register clock tree and the
# write data more than the clock of a tile, which is mostly its own 25 fF
# clock pins. Hold repair in these blocks therefore stops 20 ps above zero,
# and it adds no hold buffer where setup slack cannot take it.
ifneq ($(filter cd_axs_wr cd_stm_raw,$(CD_SYN_BLOCK)),)
export HOLD_SLACK_MARGIN = 20
endif

# With that margin cd_axs_wr takes about 5,200 hold buffers at clock tree
# synthesis, and global routing ends with an overflow of 73 spread thinly over
# the die at 25 percent use. Global routing may end with it here, and detailed
# routing must clear it, because sign-off still takes no DRC violation.
ifeq ($(CD_SYN_BLOCK),cd_axs_wr)
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion
endif

# Macro placement stood the RAM tiles of cd_upk_buf in two columns along the
# west edge, where 1,802 of its ports sit on M4 behind them, and global routing
# overflowed over both columns. The tiles go in rows along the south and north
# edges instead, where the ports are on M5 and pass over them. At 40 percent
# the 3.6 um gaps between the tiles and the rows in front of them still
# overflowed vertically, so the block gets a larger core.
ifeq ($(CD_SYN_BLOCK),cd_upk_buf)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/cd_upk_buf_macros.tcl
export CORE_UTILIZATION = 30
endif

# cd_pwr at 40 percent kept two M5 spacing violations after detailed routing.
ifeq ($(CD_SYN_TOP),cd_pwr)
export CORE_UTILIZATION = 30
endif

# The transmit and raw flit blocks of cd_stm take the unit's density and halo,
# which its builders needed among their RAM tiles. Each block has about 50
# tiles, which macro placement scattered over a core of 15 to 18 percent, and
# detailed routing then ran out of memory. syn/tile_columns.tcl stands the
# tiles in columns with their pin edges facing channels of logic, which fits
# a smaller core.
ifneq ($(filter cd_stm_tx cd_stm_raw,$(CD_SYN_TOP)),)
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 6 6
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/tile_columns.tcl
export CORE_UTILIZATION = 35
endif
