export DESIGN_NAME = jt_acl_top
export DESIGN_NICKNAME = jt_acl_top_reduced
export PLATFORM = asap7

PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))/../..)
PNR_DIR := $(PROJECT_DIR)/syn/pnr

# NETLIST AND CONSTRAINTS
# The reduced build's netlist comes from the project's own synthesis step.
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/synth/acl_reduced/jt_acl_top.v
export SDC_FILE = $(PROJECT_DIR)/syn/jt_acl_top.sdc

# MACROS
MEMORY_MACROS = fakeram7_2048x39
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
# The 65 macros are 96 % of the instance area.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# REPAIR
# Repair aims 20 % below the transition limit, as for the policer, because
# routed nets come out with slower edges than the global-route estimate.
export SLEW_MARGIN = 20

# RESET TIMING
export PRE_CTS_TCL = $(PNR_DIR)/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
