# Yvetot-TDF build and test entry points. Tool-specific commands live in tools/.

ROOT := $(abspath .)
BUILD := $(ROOT)/build
VENV := $(BUILD)/venv
PYTHON := $(VENV)/bin/python

DESIGN_F := rtl/ytd.f
ASSERT_F := rtl/ytd_assert.f
TOP := ytd_top

VERILATOR ?= verilator
SLANG ?= slang

include tools/tools.mk
include syn/synth.mk

.PHONY: all lint elab test test-verilator test-sim coverage model mutants mutants-ci mutants-prove venv clean

all: lint elab test

# PYTHON ENVIRONMENT
venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --upgrade pip
	$(VENV)/bin/pip install --quiet -r dv/requirements.txt
	touch $@

# LINT: both shipped builds, with and without the bound checkers
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(DESIGN_F)
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) rtl/lint/waivers.vlt -f $(DESIGN_F) -f $(ASSERT_F)
	$(SLANG) --quiet --top $(TOP) -f $(DESIGN_F)
	$(SLANG) --quiet --top $(TOP) -f $(DESIGN_F) -f $(ASSERT_F)
	cc -fsyntax-only -Wall -Wextra -Werror -std=c99 -x c sw/include/ytd_regs.h

# ELAB: synthesis read of the whole design, refusing latches, loops and undriven or multiply driven nets
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_CMD) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	cat $(BUILD)/elab/elab.log

# TEST: model self-checks, then every cocotb bench on Verilator with coverage on,
# and the reset tests (SIM_TESTS) of SIM_BENCHES on the team's simulator from an
# unknown start state, side by side. The Verilator run keeps its coverage data
# for make coverage. A bench that crashes leaves no results and fails in the
# summary.
BENCHES := $(shell awk '!/^\#/ && NF { print $$1 }' dv/benches.txt)
SIM_BENCHES := top faults cbqm writer
SIM_TESTS := reset|first_cycle
TEST_JOBS ?= 4
BENCH_JOBS ?= 2
BUILD_JOBS ?= 2

test: venv
	$(PYTHON) -m pytest -q dv/model
	rm -rf $(BUILD)/test
	-$(MAKE) --no-print-directory --keep-going -j$(TEST_JOBS) test-verilator test-sim
	$(PYTHON) dv/summary.py $(BUILD)/test --sim "$(SIM_BENCHES)"

test-verilator: $(BENCHES:%=verilator-%)

test-sim: $(SIM_BENCHES:%=sim-%)

verilator-%: venv
	-$(PYTHON) dv/run.py --build $(BUILD)/test/verilator --bench $* --jobs $(BENCH_JOBS) --build-jobs $(BUILD_JOBS) \
	  --coverage --share

sim-%: venv
	$(call sim_bench,$(shell awk '$$1 == "$*"' dv/benches.txt))

# COVERAGE: merges the data of the Verilator test run and checks lines, branches
# and cover points. Run alone, it runs the Verilator benches first.
COVERAGE := $(BUILD)/coverage

coverage: venv
	@test -d $(BUILD)/test/verilator || { \
	  echo "coverage: no Verilator test run in $(BUILD)/test, running the benches"; \
	  $(MAKE) --no-print-directory --keep-going -j$(TEST_JOBS) test-verilator; }
	rm -rf $(COVERAGE) && mkdir -p $(COVERAGE)
	$(PYTHON) dv/cover/check.py --build $(BUILD)/test/verilator --merged $(COVERAGE)/merged.dat \
	  --report $(COVERAGE)/report.txt --annotate $(COVERAGE)/annotated

# MODEL: protocol models of the accelerator link and the scheduler pipeline, outside CI
MODELS := link scheduler

model:
	mkdir -p $(BUILD)/model
	for name in $(MODELS); do \
	  rumur --deadlock-detection stuck model/$$name.m -o $(BUILD)/model/$$name.c && \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread && \
	  timeout 300 $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1; \
	  tail -4 $(BUILD)/model/$$name.log; \
	  grep -q "No error found" $(BUILD)/model/$$name.log || { echo "model $$name failed"; exit 1; }; \
	done

# MUTANTS: each row of dv/mutants/table.csv applied to a copy of the RTL and run
# against its test
mutants: venv
	$(PYTHON) dv/mutants/run.py --jobs 3

# CI share: every mutant of the units whose survivors are all answered in
# dv/mutants/survivors.csv, each against the test that kills it
MUTANT_CI_UNITS := cell_buffer,egress_engine,frame_sequencer,queue_manager,regs,result_writer,scheduler,tile_tracker

mutants-ci: venv
	$(PYTHON) dv/mutants/run.py --resolved --units $(MUTANT_CI_UNITS) --jobs $(TEST_JOBS) \
	  --build $(BUILD)/mutants-ci --results $(BUILD)/mutants-ci/results.csv

# Proofs of the survivors marked proved-equivalent, and control mutants that
# must come out different, outside CI for their run time
mutants-prove: venv
	$(PYTHON) dv/mutants/prove.py --checker "$(MUTANT_EQUIV)" --build $(BUILD)/mutants-prove

clean:
	rm -rf $(BUILD)
