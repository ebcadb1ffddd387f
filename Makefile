# Lorient-EC build and check targets
SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
export LOR_BUILD ?= $(abspath $(BUILD))/sim

FULL_F := rtl/lor_full.f
REDUCED_F := rtl/lor_reduced.f
CHECKER_F := rtl/lor_chk.f
WAIVERS := rtl/lint/waivers.vlt
VERILATOR_LINT := verilator --lint-only -Wall --top-module lor_top $(WAIVERS)
PYTEST := $(PYTHON) -m pytest -q -p no:cacheprovider -m "not slow"

# Test groups run side by side, each with its own build folder. The two
# top-level groups split dv/tests by a keyword and its negation, so together
# they select every test there, and each builds its own lor_top.
TEST_GROUPS := model unit-a unit-b top-a top-b
GROUP_model := dv/model dv/targets
GROUP_unit-a := dv/unit/ec dv/unit/lms dv/unit/booth
GROUP_unit-b := dv/unit/csr dv/unit/front dv/unit/slicer dv/unit/ffe
GROUP_top-a := dv/tests -k "random_closed_loop or test_master"
GROUP_top-b := dv/tests -k "not random_closed_loop and not test_master"
TEST_DIRS := $(filter dv/%,$(foreach group,$(TEST_GROUPS),$(GROUP_$(group))))

.PHONY: all lint lint-full lint-reduced lint-checkers lint-slang lint-tables elab elab-full elab-reduced \
        test $(addprefix test-,$(TEST_GROUPS)) test-ungrouped test-full synth targets formal \
        mutants mutants-unit mutants-top coverage clean

all: lint elab test

# Lint and elaboration steps are independent, so make -j runs them together
lint: lint-full lint-reduced lint-checkers lint-slang lint-tables

lint-full:
	$(VERILATOR_LINT) -f $(FULL_F)

lint-reduced:
	$(VERILATOR_LINT) -f $(REDUCED_F)

lint-checkers:
	$(VERILATOR_LINT) -Wno-UNUSEDSIGNAL --assert -f $(REDUCED_F) -f $(CHECKER_F)

lint-slang:
	slang --quiet --top lor_top -f $(FULL_F)
	slang --quiet --top lor_top -f $(REDUCED_F)
	slang --quiet --top lor_top -f $(REDUCED_F) -f $(CHECKER_F)

# The generator writes next to itself, so it runs from a scratch copy and the
# result must match the checked-in table byte for byte
lint-tables:
	scratch=$$(mktemp -d) && mkdir -p $$scratch/scripts $$scratch/rtl && \
	  cp scripts/lor_mon_log_gen.py $$scratch/scripts/ && \
	  $(PYTHON) $$scratch/scripts/lor_mon_log_gen.py && \
	  cmp $$scratch/rtl/lor_mon_log_pkg.sv rtl/lor_mon_log_pkg.sv && rm -rf $$scratch

elab: elab-full elab-reduced

elab-full:
	mkdir -p $(BUILD)
	scripts/elab.sh $(FULL_F) $(BUILD)/elab_full.log

elab-reduced:
	mkdir -p $(BUILD)
	scripts/elab.sh $(REDUCED_F) $(BUILD)/elab_reduced.log

# Unit benches, model tests and the reduced top-level tests
test: $(addprefix test-,$(TEST_GROUPS)) test-ungrouped

$(addprefix test-,$(TEST_GROUPS)): test-%:
	LOR_BUILD=$(LOR_BUILD)/$* $(PYTEST) $(GROUP_$*)

# A test folder outside every group would be skipped silently, so collecting
# anything here fails (pytest exits 5 when nothing is collected)
test-ungrouped:
	@status=0; $(PYTEST) --collect-only dv $(addprefix --ignore=,$(TEST_DIRS)) >/dev/null || status=$$?; \
	  [ $$status -eq 5 ] || { echo "test: tests outside the groups of the Makefile (pytest $$status)"; exit 1; }

# Full-size runs that are too long for every landing
test-full:
	$(PYTHON) -m pytest -q -p no:cacheprovider -m slow dv

synth:
	mkdir -p $(BUILD)/synth
	syn/synth_top.sh $(BUILD)/synth

targets:
	$(PYTHON) dv/targets/startup_100m.py
	$(PYTHON) dv/targets/snr.py
	$(PYTHON) dv/targets/jitter.py

formal:
	scripts/formal.sh $(BUILD)/formal

# Every row of the mutant table in one pool, top-level rows first. CI sets
# MUTANT_BASELINE=settings because its coverage step runs the same tests and
# must pass as well.
MUTANT_JOBS ?= $(JOBS)
MUTANT_TIMEOUT ?= 1800
MUTANT_BASELINE ?= all
MUTANTS := LOR_BUILD_JOBS=2 $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants \
           --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --baseline $(MUTANT_BASELINE)

mutants:
	$(MUTANTS)

mutants-unit:
	$(MUTANTS) --test-prefix dv/unit

mutants-top:
	$(MUTANTS) --test-prefix dv/tests

# The test groups other than the model, each in its own process and built once
# with coverage, so a pass here also passes those groups of make test
coverage:
	scripts/coverage.sh $(BUILD)/coverage \
	  $(foreach group,$(filter-out model,$(TEST_GROUPS)),'$(group):$(GROUP_$(group))')

clean:
	rm -rf $(BUILD)
