# Veronica-AE build and check targets

N_MODULES ?= 3
N_LANES ?= 7
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

export TMPDIR := /tmp

RTL_F := rtl/vae.f
LINT_CFG := rtl/lint/waivers.vlt

ci: lint elab test formal mutants coverage

.PHONY: all ci lint elab test test-unit test-model test-top formal mutants mutants-draw mutants-equiv coverage sweep synth pnr clean

all: ci

# LINT
# slang's useless-cast warning is waived because those casts are the ones Verilator's width
# checks ask for, and the two tools cannot both be satisfied on the same line.
lint:
	verilator --lint-only -Wall --top-module vae_top -GN_MODULES=$(N_MODULES) -GN_LANES=$(N_LANES) $(LINT_CFG) -F $(RTL_F)
	cd rtl && slang -f vae.f --top vae_top -GN_MODULES=$(N_MODULES) -GN_LANES=$(N_LANES) -Wextra -Wno-useless-cast -Werror

# ELABORATION
elab:
	mkdir -p $(BUILD)
	BUILD=$(BUILD) N_MODULES=$(N_MODULES) N_LANES=$(N_LANES) yosys -q -l $(BUILD)/elab.log -c syn/elab.tcl

# TESTS
test: test-model test-unit test-top

test-model:
	$(PYTHON) -m pytest -q dv/model dv/sw

test-unit:
	$(PYTHON) dv/run_scripts.py unit --build $(BUILD)/unit --jobs $(JOBS)

# The parameter sweep cases run under make sweep, which does not fit the CI time aim.
# The top-level cases are built with coverage, and make coverage reads what they left.
test-top:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/tb --jobs $(JOBS) --coverage --filter '^(?!sweep_)'

# PROOFS
formal:
	$(PYTHON) dv/run_scripts.py formal --build $(BUILD)/formal --jobs $(JOBS)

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

# PARAMETER SWEEP
sweep:
	$(PYTHON) dv/run_sweep.py --build $(BUILD)/sweep --jobs $(JOBS)

# IMPLEMENTATION
ORFS = $(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(BUILD))/synth

synth:
	test -n "$(FLOW_HOME)"
	$(ORFS) synth
	SYNTH_BUILD=$(abspath $(BUILD))/synth SDC_FILE=syn/constraint.sdc \
	  WC_LIBS="$$($(ORFS) print-WC_NLDM_LIB_FILES | sed 's/^[^:]*: //')" \
	  BC_LIBS="$$($(ORFS) print-BC_NLDM_LIB_FILES | sed 's/^[^:]*: //')" \
	  sta -no_init -exit syn/sta.tcl > $(BUILD)/synth/sta.log
	$(PYTHON) syn/report.py $(BUILD)/synth

pnr:
	@echo "make pnr is not built yet, see feature:pnr in doc/known_issues.rst"
	@exit 1

clean:
	rm -rf $(BUILD)
