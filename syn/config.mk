AL1_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# A layout run names one unit and may override its parameters (a Tcl dict of name and value).
# The defaults of every unit are those of the large build.
AL1_UNIT ?= al1_top
AL1_PARAMS ?=

export PLATFORM = asap7
export DESIGN_NAME = $(AL1_UNIT)
export DESIGN_NICKNAME = $(AL1_UNIT)

# sources
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(AL1_ROOT)/,$(filter %.sv,$(shell sed 's://.*::' $(AL1_ROOT)/rtl/al1_large.f)))
export VERILOG_INCLUDE_DIRS = $(AL1_ROOT)/rtl
export VERILOG_TOP_PARAMS = $(AL1_PARAMS)
export SDC_FILE = $(AL1_ROOT)/syn/al1_top.sdc

# synthesis
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Units of al1_top, as instance:module. make synth sets AL1_KEEP_UNITS=1, which keeps exactly
# these modules through synthesis and flattens everything inside them. Yosys then does not
# optimize the whole design as one module, and the report can give cells, area and paths by
# unit. SYNTH_HIERARCHICAL would instead keep any module above a size threshold, down to FIFOs.
# read_slang names a module after the path of its instance, hence the suffix. Layout runs stay
# flat, because the gate-level checks read a flat netlist.
AL1_KEEP_UNITS ?= 0
AL1_UNITS ?= u_tag_pipe:al1_tag_pipe u_epoch_mgr:al1_epoch_mgr u_mshr:al1_mshr \
  u_data_banks:al1_data_banks u_ret_path:al1_ret_path u_store_path:al1_store_path \
  u_link:al1_link u_atomic:al1_atomic u_regs:al1_regs
ifeq ($(AL1_KEEP_UNITS),1)
export AL1_UNITS
export SYNTH_KEEP_MODULES = $(foreach unit,$(AL1_UNITS),$(lastword $(subst :, ,$(unit)))$$$(AL1_UNIT).$(firstword $(subst :, ,$(unit))))
endif

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros the RAM wrappers can instantiate at the large build and at reduced sizes
AL1_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(AL1_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AL1_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# The register-file macros have every signal pin on one 33.6 um edge, and a unit that reads a
# line across sixteen of them brings over 2,000 data pins to those edges. With a 2 um halo the
# return path's detailed routing kept thousands of violations, so the two units built on sixteen
# or more register files get a wide horizontal halo, a lower utilization and a lower placement
# density. The tag pipe takes the same floorplan, because with a 2 um halo its global routing
# ended with 33 overflows on M3, M5 and M7 beside its eight macros.
AL1_WIDE_MACRO_UNITS := al1_ret_path al1_store_path al1_tag_pipe
ifneq ($(filter $(AL1_UNIT),$(AL1_WIDE_MACRO_UNITS)),)
export MACRO_PLACE_HALO = 10 4
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
else
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
endif

# The accumulate stage and the lane ALU carry whole lines in and out (5,674 and 3,333 ports),
# more than the die edge takes at the default spacing of two tracks. Their pins are placed one
# track apart on a die of 30% utilization.
AL1_PIN_BOUND_UNITS := al1_cmb_accum al1_amo_alu
ifneq ($(filter $(AL1_UNIT),$(AL1_PIN_BOUND_UNITS)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION = 30
endif

# The tag pipe's clock tree placed a dummy load in a pocket closed by three register-file macros
# and their halos, more than 100 rows from a free site, and detailed placement failed. Its tree
# is built without dummy loads.
ifeq ($(AL1_UNIT),al1_tag_pipe)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
endif

# Hold repair before routing aims 20 ps past zero, because detailed routing moved a register to
# register-file hold path of the tag pipe from met to -0.4 ps at the fast corner.
export HOLD_SLACK_MARGIN = 20
