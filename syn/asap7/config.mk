# Chirripo-DCLS layout settings for the ASAP7 platform

CPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
CPO_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram_256x64 fakeram7_128x64

# Name the design and its sources
export PLATFORM = asap7
export DESIGN_NAME ?= cpo_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES = $(addprefix $(CPO_ROOT)/,$(filter-out +%,$(shell cat $(CPO_ROOT)/rtl/cpo_top.f)))
export VERILOG_INCLUDE_DIRS = $(CPO_ROOT)/rtl
export VERILOG_DEFINES = -D CPO_ASAP7
export SDC_FILE = $(CPO_ROOT)/syn/cpo_top.sdc

# Add the memory macros behind the RAM wrappers
export ADDITIONAL_LEFS = $(foreach macro,$(CPO_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CPO_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Build at the slow corner and check hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
