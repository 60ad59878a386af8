# Samarkand-PAE on ASAP7

SK_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Take the design from the run script
# SK_DESIGN names the top module, SK_SOURCES the flat source list made by
# syn/flist.py, and SK_PARAMS the top parameters as NAME VALUE pairs.
ifeq ($(strip $(SK_DESIGN)),)
  $(error SK_DESIGN is not set, start the flow through syn/run.sh)
endif
ifeq ($(wildcard $(SK_SOURCES)),)
  $(error SK_SOURCES does not name a source list, start the flow through syn/run.sh)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(SK_DESIGN)
export DESIGN_NICKNAME = $(SK_DESIGN)
export VERILOG_FILES = $(shell cat $(SK_SOURCES))
export VERILOG_TOP_PARAMS = $(SK_PARAMS)
export SDC_FILE = $(SK_SYN_DIR)/constraint.sdc

# Read SystemVerilog with slang
export SYNTH_HDL_FRONTEND = slang

# Skip the generic ABC pass before the flow's own mapping
# It moved the slack of three arithmetic cells by -58 to +31 ps, but took ten
# times as long on the exp2 table logic.
export SYNTH_ARGS ?= -noabc

# Map constant tables to logic before the flow checks memory sizes
export SYNTH_CANONICALIZE_TCL = $(SK_SYN_DIR)/canonicalize.tcl

# Keep the hierarchy of the arrays and the top
# ABC did not finish a flat score array in 100 minutes. Kept modules are
# mapped one at a time, and because every FP32 adder and multiplier has its
# own registers, little is lost at the module boundaries.
SK_HIERARCHICAL = sk_syn_score_array sk_syn_value_array sk_top
export SYNTH_HIERARCHICAL ?= $(if $(filter $(SK_DESIGN),$(SK_HIERARCHICAL)),1,0)

# Refuse flop arrays over 4096 bits
# Larger arrays must go through the RAM wrappers to a macro. A design listed
# here may hold up to 4344 bits of flops in one array. The list is empty since
# the page decoder's word FIFO was split.
SK_MEMORY_WAIVED =
export SYNTH_MEMORY_MAX_BITS ?= $(if $(filter $(SK_DESIGN),$(SK_MEMORY_WAIVED)),4344,4096)

# Time at the slow corner, check hold at the fast one
export CORNER = WC
export CORNERS = WC BC

# Add the fakeram macros
SK_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SK_MACROS),$(LIB_DIR)/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Leave adders to ABC
# The platform's full-adder map builds ripple carry chains, which cost the
# FP32 adder 685 ps of slack.
export ADDER_MAP_FILE ?=

# Floorplan for layout runs
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.50

# Keep a free site beside every cell
# Pin access solves every row of abutted cells as one group, which took half
# an hour of CPU time on sk_regs in global and again in detailed routing. With
# one site of padding on both sides each cell is its own group, and pin access
# takes half a minute. The die size does not change.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1
# The halo must match the one that the RAM wrappers charge every macro with.
export MACRO_PLACE_HALO = 2 2

# Raise the buffer limit of timing repair after the clock tree and global routing
export PRE_CTS_TCL = $(SK_SYN_DIR)/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SK_SYN_DIR)/repair.tcl

# Report each corner on its own after global and detailed routing
export POST_GLOBAL_ROUTE_TCL = $(SK_SYN_DIR)/corners.tcl
export POST_FINAL_REPORT_TCL = $(SK_SYN_DIR)/corners.tcl
