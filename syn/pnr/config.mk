export DESIGN_NAME = jt_top
export DESIGN_NICKNAME = jt_top_1k
export PLATFORM = asap7

PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))/../..)
PNR_DIR := $(PROJECT_DIR)/syn/pnr

# NETLIST AND CONSTRAINTS
# The 1,024-meter netlist comes from the project's own synthesis step.
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/synth/1k/jt_top.v
export SDC_FILE = $(PROJECT_DIR)/syn/jt_top.sdc

# MACROS
MEMORY_MACROS = fakeram7_2048x39 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MEMORY_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MEMORY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 6 2

# CORNERS
# The macros have one timing view, which is used at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# REPAIR
# Routed nets come out with slower edges than the global-route estimate that
# repair works from (12 % on the write-data nets to the banks), so repair aims
# 20 % below the transition limit.
export SLEW_MARGIN = 20

# RESET TIMING
export PRE_CTS_TCL = $(PNR_DIR)/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
