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

.PHONY: all lint elab test test-verilator test-sim model mutants mutants-prove venv clean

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

# TEST: model self-checks, then every cocotb bench on Verilator and on the team's
# simulator, benches side by side. A bench that crashes leaves no results and
# fails in the summary.
BENCHES := $(shell awk '!/^\#/ && NF { print $$1 }' dv/benches.txt)
TEST_JOBS ?= 4

test: venv
	$(PYTHON) -m pytest -q dv/model
	rm -rf $(BUILD)/test
	-$(MAKE) --no-print-directory --keep-going -j$(TEST_JOBS) test-verilator test-sim
	$(PYTHON) dv/summary.py $(BUILD)/test

test-verilator: $(BENCHES:%=verilator-%)

test-sim: $(BENCHES:%=sim-%)

verilator-%: venv
	-$(PYTHON) dv/run.py --build $(BUILD)/test/verilator --bench $* --jobs 2

sim-%: venv
	$(call sim_bench,$(shell awk '$$1 == "$*"' dv/benches.txt))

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

# MUTANTS: every row of dv/mutants/table.csv applied to a copy of the RTL and run
# against its own test, every answer of dv/mutants/survivors.csv run or proved,
# and the proofs' controls. Fails unless each row is killed, proved equivalent
# or waived, with at most two waivers.
MUTANT_JOBS ?= 4

mutants: venv
	$(PYTHON) dv/mutants/run.py --checker "$(MUTANT_EQUIV)" --jobs $(MUTANT_JOBS)

# Proofs of the survivors marked proved-equivalent and their controls alone
mutants-prove: venv
	$(PYTHON) dv/mutants/prove.py --checker "$(MUTANT_EQUIV)" --build $(BUILD)/mutants-prove

clean:
	rm -rf $(BUILD)
