# OpenROAD flow settings for vae_top on ASAP7
export DESIGN_NAME = vae_top
export DESIGN_NICKNAME = vae_top
export PLATFORM = asap7

# The machine is shared with other jobs
export NUM_CORES ?= 4

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell grep -v '^\s*$$' $(RTL_DIR)/vae.f))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
