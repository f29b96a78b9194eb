# read by the OpenROAD flow as DESIGN_CONFIG
# PNR_CFG names the build file in rtl/, and PNR_UNIT the module laid out (top, or a unit such as tlb)
PNR_CFG ?= x_small
PNR_UNIT ?= top

PNR_ROOT := $(realpath $(dir $(DESIGN_CONFIG))/../..)
PNR_RTL := $(PNR_ROOT)/rtl

export PLATFORM = asap7
export DESIGN_NAME = dvl_$(PNR_UNIT)
export DESIGN_NICKNAME = dvl_$(PNR_CFG)_$(PNR_UNIT)

# sources and sizes from the build's file list
export VERILOG_FILES = $(addprefix $(PNR_RTL)/,$(shell grep -v '^[-+]' $(PNR_RTL)/dvl_files.f))
export VERILOG_INCLUDE_DIRS = $(PNR_RTL)
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Za-z0-9_]*\)=\(.*\)$$/\1 \2/p' $(PNR_RTL)/dvl_$(PNR_CFG).f)
export SDC_FILE = $(PNR_ROOT)/syn/pnr/constraints.sdc
export PNR_BUDGETS = $(PNR_ROOT)/syn/pnr/budgets.tcl

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# timing at the slow corner, checked at both
export CORNER = WC
export CORNERS = WC BC

# hold margin of the repair, the same for every unit
export HOLD_SLACK_MARGIN = 20
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
