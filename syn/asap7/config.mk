# Chirripo-DCLS layout settings for the ASAP7 platform

CPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
CPO_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram_256x64 fakeram7_128x64

# Pick the module of a reduced run by its nickname
include $(CPO_ROOT)/syn/asap7/units.mk
export DESIGN_NICKNAME ?= cpo_top
export DESIGN_NAME = $(or $(PNR_TOP_$(DESIGN_NICKNAME)),$(DESIGN_NICKNAME))
export VERILOG_TOP_PARAMS = $(subst =, ,$(PNR_PARAMS_$(DESIGN_NICKNAME)))

# Name the sources
export PLATFORM = asap7
export VERILOG_FILES = $(addprefix $(CPO_ROOT)/,$(filter-out +%,$(shell cat $(CPO_ROOT)/rtl/cpo_top.f)))
export VERILOG_INCLUDE_DIRS = $(CPO_ROOT)/rtl
export VERILOG_DEFINES = -D CPO_ASAP7
# The flow keeps SDC_FILE from its later steps, so the clock tree step reads CPO_SDC_FILE
export CPO_SDC_FILE = $(CPO_ROOT)/$(or $(PNR_SDC_$(DESIGN_NICKNAME)),syn/cpo_top.sdc)
export SDC_FILE = $(CPO_SDC_FILE)

# Add the memory macros behind the RAM wrappers
export ADDITIONAL_LEFS = $(foreach macro,$(CPO_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CPO_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_MACRO_PLACEMENT_TCL_$(DESIGN_NICKNAME))

# Cut the rows around each macro, 2 um unless the run asks for more
export MACRO_ROWS_HALO_X = $(or $(word 1,$(PNR_MACRO_ROWS_HALO_$(DESIGN_NICKNAME))),2)
export MACRO_ROWS_HALO_Y = $(or $(word 2,$(PNR_MACRO_ROWS_HALO_$(DESIGN_NICKNAME))),2)

# Build at the slow corner and check hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core
export CORE_UTILIZATION ?= $(or $(PNR_UTILIZATION_$(DESIGN_NICKNAME)),40)
export PLACE_DENSITY ?= 0.60

# Repair hold 20 ps past zero. The routed parasitics come out a little worse than the global
# route's estimate, which left a 0.1 ps hold miss into the image macro at the fast corner.
export HOLD_SLACK_MARGIN = 20

# Keep rst_n untimed until placement has buffered it. The clock tree step then takes the
# exception back, so every later step times the reset as a data input.
export CPO_PRE_LAYOUT = 1
export PRE_CTS_TCL = $(CPO_ROOT)/syn/asap7/time_reset.tcl

# Write the figures of each corner after the final timing
export POST_FINAL_REPORT_TCL = $(CPO_ROOT)/syn/asap7/figures.tcl
