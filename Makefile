# Veronica-AE build and check targets

N_MODULES ?= 3
N_LANES ?= 7
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

export TMPDIR := /tmp

RTL_F := rtl/vae.f
EVB_F := rtl/evb.f
EVENTS ?= 32
LINT_CFG := rtl/lint/waivers.vlt
FORMAT_FLAGS := rtl/lint/verible_format.flags
RTL_SV := $(sort $(shell find rtl -name "*.sv"))

# The checks before coverage run at the same time under one make -j$(JOBS). Each runner takes
# the slots of its further jobs from make's jobserver, so all of them together stay at JOBS
# jobs, and the runners with the longest chains start first. With -k a failing check does not
# stop the others, so every one of them prints its summary.
ci:
	$(MAKE) -j$(JOBS) -k -Otarget ci-checks
	$(MAKE) coverage

ci-checks: test-top-vae formal mutants test-top-evb test-unit elab lint test-model

.PHONY: all ci ci-checks lint lint-vae lint-evb lint-format elab elab-vae elab-evb test test-unit test-model test-top test-top-vae test-top-evb formal formal-deep formal-deep-region formal-deep-words mutants mutants-draw mutants-equiv coverage sweep synth gate pnr clean

all: ci

# LINT
# slang's useless-cast warning is waived because those casts are the ones Verilator's width
# checks ask for, and the two tools cannot both be satisfied on the same line.
lint: lint-vae lint-evb
	$(MAKE) -s lint-format

lint-vae:
	verilator --lint-only -Wall --top-module vae_top -GN_MODULES=$(N_MODULES) -GN_LANES=$(N_LANES) $(LINT_CFG) -F $(RTL_F)
	cd rtl && slang -f vae.f --top vae_top -GN_MODULES=$(N_MODULES) -GN_LANES=$(N_LANES) -Wextra -Wno-useless-cast -Werror

lint-evb:
	verilator --lint-only -Wall --top-module vae_evb_top -GN_MODULES=$(N_MODULES) -GEVENTS=$(EVENTS) $(LINT_CFG) -F $(EVB_F)
	cd rtl && slang -f evb.f --top vae_evb_top -GN_MODULES=$(N_MODULES) -GEVENTS=$(EVENTS) -Wextra -Wno-useless-cast -Werror

# verible-verilog-format exits 0 on a parse error or a missing file when --verify is given,
# so each file is formatted to a scratch file and compared instead.
lint-format:
	@test -n "$(RTL_SV)" || { echo "format: no RTL files found"; exit 1; }
	@status=0; formatted=$$(mktemp); \
	for file in $(RTL_SV); do \
	  if ! verible-verilog-format --flagfile=$(FORMAT_FLAGS) --failsafe_success=false $$file > $$formatted; then \
	    echo "format: verible-verilog-format failed on $$file"; status=1; \
	  elif ! cmp -s $$formatted $$file; then \
	    echo "format: $$file differs from verible-verilog-format output"; \
	    diff -u $$file $$formatted | sed -n '3,12p'; status=1; \
	  fi; \
	done; \
	rm -f $$formatted; \
	test $$status -eq 0 && echo "format: $(words $(RTL_SV)) files match $(FORMAT_FLAGS)"; \
	exit $$status

# ELABORATION
elab: elab-vae elab-evb

elab-vae:
	mkdir -p $(BUILD)
	BUILD=$(BUILD) N_MODULES=$(N_MODULES) N_LANES=$(N_LANES) yosys -q -l $(BUILD)/elab.log -c syn/elab.tcl

elab-evb:
	mkdir -p $(BUILD)
	BUILD=$(BUILD) BLOCK=evb N_MODULES=$(N_MODULES) EVENTS=$(EVENTS) yosys -q -l $(BUILD)/elab_evb.log -c syn/elab.tcl

# TESTS
# The unit scripts and the top-level cases share JOBS slots.
test: test-model
	$(MAKE) -j$(JOBS) -Otarget test-top-vae test-top-evb test-unit

test-model:
	$(PYTHON) -m pytest -q dv/model dv/sw

test-unit:
	$(PYTHON) dv/run_scripts.py unit --build $(BUILD)/unit --jobs $(JOBS)

# The parameter sweep cases run under make sweep, which does not fit the CI time aim.
# The top-level cases are built with coverage, and make coverage reads what they left. The
# 100,000-crossing case is the longest job of make ci, so it runs first and in a build without
# coverage, and the coverage figures do not include it.
test-top: test-top-vae test-top-evb

test-top-vae:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/tb --jobs $(JOBS) --coverage \
	  --plain '^fixed_latency_100k$$' --filter '^(?!sweep_)'

test-top-evb:
	$(PYTHON) dv/run_tests.py --block evb --build $(BUILD)/tb_evb --jobs $(JOBS) --coverage \
	  --plain '^long_100k$$' --filter '^(?!sweep_)'

# PROOFS
formal:
	$(PYTHON) dv/run_scripts.py formal --build $(BUILD)/formal --jobs $(JOBS)

# The bounded scheduler proofs to one record lifetime (90 cycles) take far longer than the CI
# time aim, so they run here and not in make ci.
formal-deep: formal-deep-region formal-deep-words

formal-deep-region formal-deep-words: formal-deep-%:
	FORMAL_TASK=deep BUILD_DIR=$(abspath $(BUILD))/formal-deep bash dv/formal/sched_$*/run.sh

# MUTANTS
mutants-draw:
	$(PYTHON) dv/mutants/draw.py

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS)

# The equivalence proofs of the mutants waived as equivalent take minutes each and run outside CI.
mutants-equiv:
	$(PYTHON) dv/mutants/equiv/prove.py --build $(BUILD)/equiv M20
	$(PYTHON) dv/mutants/equiv/prove.py --build $(BUILD)/equiv M25

# COVERAGE
coverage:
	test -d $(BUILD)/tb || $(MAKE) test-top
	$(PYTHON) dv/coverage_report.py --build $(BUILD)/tb
	test -d $(BUILD)/tb_evb || $(MAKE) test-top
	$(PYTHON) dv/coverage_report.py --block evb --build $(BUILD)/tb_evb

# PARAMETER SWEEP
# BLOCK=evb sweeps the event buffer over N_MODULES and EVENTS in its own build folder.
sweep:
	$(PYTHON) dv/run_sweep.py --build $(BUILD)/sweep$(if $(BLOCK),_$(BLOCK)) --jobs $(JOBS)$(if $(BLOCK), --block $(BLOCK))

# IMPLEMENTATION
# BLOCK=evb synthesizes the event buffer in its own build folder.
BLOCK ?=
SYNTH_TOP := $(if $(filter evb,$(BLOCK)),vae_evb_top,vae_top)
SYNTH_UNITS := $(if $(filter evb,$(BLOCK)),u_timer u_input u_ring u_trigger u_pack u_store u_readout u_cfg,u_timer u_input u_conv u_dense u_select u_sched u_cfg u_health)
SYNTH_DIR := $(abspath $(BUILD))/synth$(if $(BLOCK),_$(BLOCK))
ORFS = $(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR)

synth:
	test -n "$(FLOW_HOME)"
	$(ORFS) synth
	SYNTH_BUILD=$(SYNTH_DIR) SDC_FILE=syn/constraint.sdc \
	  SYNTH_TOP=$(SYNTH_TOP) SYNTH_UNITS="$(SYNTH_UNITS)" \
	  WC_LIBS="$$($(ORFS) print-WC_NLDM_LIB_FILES | sed 's/^[^:]*: //') $$($(ORFS) print-ADDITIONAL_LIBS | sed 's/^[^:]*: //')" \
	  BC_LIBS="$$($(ORFS) print-BC_NLDM_LIB_FILES | sed 's/^[^:]*: //') $$($(ORFS) print-ADDITIONAL_LIBS | sed 's/^[^:]*: //')" \
	  sta -no_init -exit syn/sta.tcl > $(SYNTH_DIR)/sta.log
	$(PYTHON) syn/report.py $(SYNTH_DIR) $(SYNTH_TOP) "$(SYNTH_UNITS)"

# GATE-LEVEL CHECKS
# They read the netlist that make synth left, or the one given as GATE_NETLIST. BLOCK=evb checks
# the event buffer's netlist.
GATE_NETLIST ?= $(SYNTH_DIR)/results/asap7/$(SYNTH_TOP)/base/1_2_yosys.v

gate:
	$(PYTHON) dv/gate/run_gate.py --block $(or $(BLOCK),vae) --netlist $(GATE_NETLIST) \
	  --build $(BUILD)/gate$(if $(BLOCK),_$(BLOCK))

# One unit at a time, e.g. make pnr UNIT=select. UNIT=gate runs the gate-level checks of the
# make synth netlist, which belong to the layout sign-off as well.
PNR_FLOW = $(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(BUILD))/pnr

pnr:
	test -n "$(FLOW_HOME)"
	@test -n "$(UNIT)" || { echo "make pnr needs UNIT: timer_health input conv dense select sched cfg sched_ring sched_tbuf sched_alloc sched_format dense_column cfg_wbank cfg_apb cfg_swap cfg_settings cfg_wbank_group cfg_wbank_set cfg_wbank_dense evb_ring evb_store_readout evb_pack evb_cfg gate"; exit 1; }
	if [ "$(UNIT)" = gate ]; then \
	  $(MAKE) gate; \
	else \
	  $(PNR_FLOW) finish && $(PYTHON) syn/pnr_report.py $(BUILD)/pnr $(UNIT); \
	fi

clean:
	rm -rf $(BUILD)
