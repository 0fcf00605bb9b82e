# Layout settings shared by every unit, on the ASAP7 platform
#
# UNIT names the module, UNIT_NETLIST its synthesized netlist and UNIT_MACROS
# the SRAM macros that it holds. A unit with more pins than the edges of its
# die at CORE_UTILIZATION can take gets UNIT_DIE_AREA and UNIT_CORE_AREA.

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))rdc_unit.sdc)

# Slow and fast corners, each timed in a mode of its own by the hook that
# every stage runs once it has loaded the design. CORNERS stays empty while
# the design loads, since the flow would put all the corners that it names in
# one mode. The flow reads the slow libraries of CORNER first, and the hook
# reads the rest.
export TIMING_CORNERS = WC BC
export CORNERS =
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros
export ADDITIONAL_LEFS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 4 4

# The fakeram and fakeregfile macros have no layout of their own
export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*

# Data bank: its 32 macros in quads whose read pins meet in the channels, and
# a balanced clock tree that repair keeps. The port clock spans the earliest
# to the last arrival of the tree at each corner, so every picosecond of skew
# widens the window that the read ports and the write data must fit.
ifeq ($(UNIT),rdc_data_bank)
export MACRO_PLACEMENT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))rdc_data_bank_macros.tcl)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 0 -sink_clustering_buffer BUFx24_ASAP7_75t_R -buf_list {BUFx12f_ASAP7_75t_R BUFx16f_ASAP7_75t_R BUFx24_ASAP7_75t_R}
export POST_DETAIL_ROUTE_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../tools/pnr_routed_repair.tcl)
endif

# Port, dispatch and miss tracker slice: a balanced clock tree. Their port
# paths are timed against a port clock that spans the earliest and latest
# arrival at their registers, so skew that the tree builder spends on internal
# paths is lost at every port, and twice on a path from an input to an output
# such as the MSHR CAM.
ifneq ($(filter $(UNIT),rdc_port rdc_dispatch rdc_mshr_slice),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 0
endif

# Floorplan: the data bank's die fits its quads of macros, another unit's die
# is sized by the pins where UNIT_DIE_AREA is given
ifeq ($(UNIT),rdc_data_bank)
export DIE_AREA = 0 0 384 386
export CORE_AREA = 2 2 382 384
else ifneq ($(UNIT_DIE_AREA),)
export DIE_AREA = $(UNIT_DIE_AREA)
export CORE_AREA = $(UNIT_CORE_AREA)
else
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY ?= 0.60

# Repairs
export HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 0
