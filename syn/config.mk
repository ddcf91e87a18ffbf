# Layout-size flow settings for ASAP7

# The whole block, or one unit of it named by MZ_LAYOUT_TOP
MZ_LAYOUT_TOP ?= mz_top
export PLATFORM = asap7
export DESIGN_NAME = $(MZ_LAYOUT_TOP)
export DESIGN_NICKNAME = $(MZ_LAYOUT_TOP)

MZ_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
include $(MZ_SYN_DIR)/asap7.mk

# Netlist from synthesis at the layout size, named by the caller
export VERILOG_FILES = $(MZ_NETLIST)
export SYNTH_NETLIST_FILES = $(MZ_NETLIST)
export SDC_FILE = $(MZ_SYN_DIR)/mz_top.sdc

# Macros
# Register-file abstracts come from the caller's folder, with their M4
# blockage over the pins (scripts/regfile_abstract.py)
export ADDITIONAL_LEFS = $(foreach lef,$(MZ_MACRO_LEFS),$(if $(findstring /fakeregfile_,$(lef)),$(MZ_LAYOUT_LEF_DIR)/$(notdir $(lef)),$(lef)))
export ADDITIONAL_LIBS = $(MZ_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*
# Keep channels of 10 um between macros, because a register-file macro has
# over 200 pins on one 34 um edge
export MACRO_PLACE_HALO = 5 5

# Slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair margin
export HOLD_SLACK_MARGIN = 20

# Repair after the clock tree in a script of our own, with more room for
# hold buffers than the stock step allows (syn/cts_repair.tcl)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(MZ_SYN_DIR)/cts_repair.tcl

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
