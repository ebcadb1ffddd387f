# Lorient-EC build and check targets
SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
export LOR_BUILD ?= $(abspath $(BUILD))/sim

FULL_F := rtl/lor_full.f
REDUCED_F := rtl/lor_reduced.f
CHECKER_F := rtl/lor_chk.f
WAIVERS := rtl/lint/waivers.vlt
VERILATOR_LINT := verilator --lint-only -Wall --top-module lor_top $(WAIVERS)

.PHONY: all lint test test-full elab synth targets formal mutants mutants-top coverage clean

all: lint elab test

lint:
	$(VERILATOR_LINT) -f $(FULL_F)
	$(VERILATOR_LINT) -f $(REDUCED_F)
	$(VERILATOR_LINT) -Wno-UNUSEDSIGNAL --assert -f $(REDUCED_F) -f $(CHECKER_F)
	slang --quiet --top lor_top -f $(FULL_F)
	slang --quiet --top lor_top -f $(REDUCED_F)
	slang --quiet --top lor_top -f $(REDUCED_F) -f $(CHECKER_F)

# Unit benches, model tests and the top-level tests that CI runs
test:
	$(PYTHON) -m pytest -q -p no:cacheprovider -m "not slow" dv

# Full-size runs that are too long for every landing
test-full:
	$(PYTHON) -m pytest -q -p no:cacheprovider -m slow dv

elab:
	mkdir -p $(BUILD)
	scripts/elab.sh $(FULL_F) $(BUILD)/elab_full.log
	scripts/elab.sh $(REDUCED_F) $(BUILD)/elab_reduced.log

synth:
	mkdir -p $(BUILD)/synth
	syn/synth_top.sh $(BUILD)/synth

targets:
	$(PYTHON) dv/targets/startup_100m.py
	$(PYTHON) dv/targets/snr.py
	$(PYTHON) dv/targets/jitter.py

formal:
	scripts/formal.sh $(BUILD)/formal

# Rows caught by unit benches, then rows that only the top-level tests catch
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --test-prefix dv/unit --jobs 4

mutants-top:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants-top --test-prefix dv/tests --jobs 2 --timeout 2400

coverage:
	scripts/coverage.sh $(BUILD)/coverage

clean:
	rm -rf $(BUILD)
