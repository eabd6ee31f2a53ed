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

# KEPT HIERARCHY
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 100000000
export SYNTH_KEEP_MODULES = vae_timer$$vae_top.u_timer vae_input$$vae_top.u_input vae_conv$$vae_top.u_conv vae_dense$$vae_top.u_dense vae_select$$vae_top.u_select vae_sched$$vae_top.u_sched vae_cfg$$vae_top.u_cfg vae_health$$vae_top.u_health

# UNIT LAYOUT
# make pnr sets UNIT and lays that unit out alone, flat, at the smallest legal size where
# the unit scales with N_MODULES or N_LANES.
UNIT_TOP_timer_health = vae_timer_health
UNIT_TOP_input = vae_input
UNIT_TOP_conv = vae_conv
UNIT_TOP_dense = vae_dense
UNIT_TOP_select = vae_select
UNIT_TOP_sched = vae_sched
UNIT_TOP_cfg = vae_cfg

# Sched, dense and cfg are too large to lay out whole, so their slices below are laid out
# instead. cfg_wbank is kept for its synthesis count and is itself too large to lay out. Its
# storage and decoders are covered by one group of 48 dense slice words, the set words of one bank
# and the dense slice decoder.
UNIT_TOP_sched_ring = vae_ring
UNIT_TOP_sched_tbuf = vae_tbuf
UNIT_TOP_sched_alloc = vae_alloc_slice
UNIT_TOP_sched_format = vae_format
UNIT_TOP_dense_column = vae_dense_slice
UNIT_TOP_cfg_wbank = vae_wbank
UNIT_TOP_cfg_apb = vae_apb
UNIT_TOP_cfg_swap = vae_swap
UNIT_TOP_cfg_settings = vae_mod_settings
UNIT_TOP_cfg_wbank_group = vae_wbank_words
UNIT_TOP_cfg_wbank_set = vae_wbank_set
UNIT_TOP_cfg_wbank_dense = vae_wbank_dense_slice
UNIT_FILES_timer_health = $(SYN_DIR)/vae_timer_health.sv
UNIT_FILES_dense_column = $(SYN_DIR)/vae_dense_slice.sv
UNIT_FILES_sched_alloc = $(SYN_DIR)/vae_alloc_slice.sv
UNIT_FILES_cfg_wbank_dense = $(SYN_DIR)/vae_wbank_dense_slice.sv

UNIT_PARAMS_input = N_MODULES 1
UNIT_PARAMS_sched = N_MODULES 1 N_LANES 4
UNIT_PARAMS_cfg = N_MODULES 1 N_LANES 4
UNIT_PARAMS_sched_ring = N_MODULES 1
UNIT_PARAMS_sched_tbuf = N_MODULES 1
UNIT_PARAMS_sched_alloc = N_MODULES 1 N_LANES 4
UNIT_PARAMS_sched_format = N_MODULES 1 N_LANES 4
UNIT_PARAMS_dense_column = COLUMN 0
UNIT_PARAMS_cfg_apb = N_MODULES 1 N_LANES 4
UNIT_PARAMS_cfg_swap = N_MODULES 1 N_LANES 4
UNIT_PARAMS_cfg_settings = MODULE_INDEX 0 N_LANES 4
# EVENT BUFFER
# make synth BLOCK=evb synthesizes the event buffer with its RAM macros instead of the
# concentrator, and the evb_ units below lay out its units with their macros. The flow blackboxes
# every cell of ADDITIONAL_LIBS, and the PDK's Verilog view of the macro carries parameters that
# its liberty view lacks, so only its ports are declared here.
EVB_UNIT := $(filter evb_%,$(UNIT))
ifneq ($(filter evb,$(BLOCK))$(EVB_UNIT),)
export DESIGN_NAME = vae_evb_top
export DESIGN_NICKNAME = vae_evb_top
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell grep -v '^\s*$$' $(RTL_DIR)/evb.f)) \
  $(SYN_DIR)/fakeram7_2048x39_ports.v $(SYN_DIR)/fakeram7_256x256_ports.v
export VERILOG_DEFINES = -D VAE_ASAP7_MACROS
export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/fakeram7_2048x39.lef \
  $(FLOW_HOME)/platforms/asap7/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib \
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x256.lib
export SYNTH_KEEP_MODULES = vae_timer$$vae_evb_top.u_timer vae_evb_input$$vae_evb_top.u_input vae_evb_ring$$vae_evb_top.u_ring vae_evb_trigger$$vae_evb_top.u_trigger vae_evb_pack$$vae_evb_top.u_pack vae_evb_store$$vae_evb_top.u_store vae_evb_readout$$vae_evb_top.u_readout vae_evb_cfg$$vae_evb_top.u_cfg
else ifneq ($(BLOCK),)
$(error BLOCK $(BLOCK) is not evb; leave it empty for the concentrator)
endif

# The whole event buffer at N_MODULES 1 and EVENTS 4 is still about 74,000 cells, so its units
# are laid out instead: the ring with its macros, the store with its macros beside the readout,
# the copy and the register unit.
UNIT_TOP_evb_ring = vae_evb_ring
UNIT_TOP_evb_store_readout = vae_evb_store_readout
UNIT_TOP_evb_pack = vae_evb_pack
UNIT_TOP_evb_cfg = vae_evb_cfg
UNIT_FILES_evb_store_readout = $(SYN_DIR)/vae_evb_store_readout.sv
UNIT_PARAMS_evb_ring = N_MODULES 1
UNIT_PARAMS_evb_store_readout = EVENTS 4
UNIT_PARAMS_evb_pack = N_MODULES 1
UNIT_PARAMS_evb_cfg = N_MODULES 1 EVENTS 4
# The ring's macros are 166.6 um tall, which the default die would not hold.
UNIT_CORE_UTILIZATION_evb_ring = 25
# A macro's clock pin sits behind the clock tree and asks for 50 ps of hold on its data pins, so
# an input that reaches them through a few gates is repaired with 30 ps to spare. Routing took
# back 15 ps from a repair without that margin in the first ring run.
ifneq ($(EVB_UNIT),)
export HOLD_SLACK_MARGIN = 30
endif

UNIT_PARAMS_cfg_wbank_group = BASE 0 WORDS 48

# cfg_apb has more ports than the default die has pin sites, so its die is made larger.
UNIT_CORE_UTILIZATION_cfg_apb = 30
# cfg_wbank_dense (1,636 ports) fits the default die now, but keeps 30% until its wrapper passes.
UNIT_CORE_UTILIZATION_cfg_wbank_dense = 30

ifneq ($(UNIT),)
ifeq ($(UNIT_TOP_$(UNIT)),)
$(error UNIT $(UNIT) is not one of: timer_health input conv dense select sched cfg sched_ring sched_tbuf sched_alloc sched_format dense_column cfg_wbank cfg_apb cfg_swap cfg_settings cfg_wbank_group cfg_wbank_set cfg_wbank_dense evb_ring evb_store_readout evb_pack evb_cfg)
endif
export DESIGN_NAME = $(UNIT_TOP_$(UNIT))
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES += $(UNIT_FILES_$(UNIT))
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(UNIT))
export SYNTH_HIERARCHICAL = 0
export SYNTH_KEEP_MODULES =
# The reset is timed like any other input once the flow builds its buffer tree.
export VAE_TIME_RESET = 1
ifneq ($(UNIT_CORE_UTILIZATION_$(UNIT)),)
export CORE_UTILIZATION = $(UNIT_CORE_UTILIZATION_$(UNIT))
endif
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_final.tcl
export PRE_CTS_TCL = $(SYN_DIR)/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr_hold.tcl
endif
