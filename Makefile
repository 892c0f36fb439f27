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
include tools/pnr.mk
include pnr/units.mk

.PHONY: all lint elab test test-verilator test-sim coverage model formal mutants mutants-ci mutants-prove mutants-draw venv clean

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
# for make coverage. Each bench run exits non-zero when a test fails or leaves
# no readable results, and the summary fails on any failure that
# dv/known_failures.txt does not list.
BENCHES := $(shell awk '!/^\#/ && NF { print $$1 }' dv/benches.txt)
SIM_BENCHES := top faults cbqm writer
SIM_TESTS := reset|first_cycle

# JOB COUNTS
# From the core count. TEST_JOBS benches run at once, and BENCH_JOBS
# simulators run at once over all the Verilator benches together, so that the
# top bench, whose tests take longest, gets every core once the others are
# done. A simulator build compiles BUILD_JOBS files at once. The top level's
# build is on the critical path, because seven benches wait for it, so it
# gets half the cores while the unit benches build beside it.
CORES := $(shell nproc)
HALF_CORES := $(shell n=$$(nproc); echo $$(( n > 3 ? n / 2 : 2 )))
TEST_JOBS ?= $(CORES)
BENCH_JOBS ?= $(CORES)
BUILD_JOBS ?= $(HALF_CORES)

test: venv
	$(PYTHON) -m pytest -q dv/model
	rm -rf $(BUILD)/test
	-$(MAKE) --no-print-directory --keep-going -j$(TEST_JOBS) test-verilator test-sim
	$(PYTHON) dv/summary.py $(BUILD)/test --sim "$(SIM_BENCHES)"

test-verilator: $(BENCHES:%=verilator-%)

test-sim: $(SIM_BENCHES:%=sim-%)

verilator-%: venv
	$(PYTHON) dv/run.py --build $(BUILD)/test/verilator --bench $* --jobs $(BENCH_JOBS) --build-jobs $(BUILD_JOBS) \
	  --slots $(BENCH_JOBS) --coverage --share

sim-%: venv
	$(call sim_bench,$(shell awk '$$1 == "$*"' dv/benches.txt))

# COVERAGE: merges the data of the Verilator test run and checks lines, branches
# and cover points. Run alone, it runs the Verilator benches first.
COVERAGE := $(BUILD)/coverage

coverage: venv
	@test -d $(BUILD)/test/verilator || { \
	  echo "coverage: no Verilator test run in $(BUILD)/test, running the benches"; \
	  $(MAKE) --no-print-directory --keep-going -j$(TEST_JOBS) test-verilator || \
	  echo "coverage: some tests failed, their coverage data is still merged"; }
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

# FORMAL: the proofs of dv/formal at the reduced sizes of the package, one solver
# per core, one line per property
FORMAL_JOBS ?= $(CORES)

formal:
	python3 dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# MUTANTS: every row of dv/mutants/table.csv applied to a copy of the RTL and run
# against its own test, every answer of dv/mutants/survivors.csv run or proved,
# and the proofs' controls. Fails unless each row is killed, proved equivalent
# or waived, with at most two waivers, and fails at once when a row's line is
# gone from the RTL.
MUTANT_JOBS ?= $(CORES)

# The equivalence checker's wall-clock budget of one proof, in seconds. The
# proof of row 20 ran out of 900 s at eight jobs on a shared machine, and
# 1,500 s still leaves time for synthesis inside the proof's own limit of 1,800 s.
MUTANT_EQUIV_BUDGET ?= 1500
mutants mutants-ci mutants-prove: export EQUIV_BUDGET = $(MUTANT_EQUIV_BUDGET)

mutants: venv
	$(PYTHON) dv/mutants/run.py --checker "$(MUTANT_EQUIV)" --jobs $(MUTANT_JOBS)

# CI share: every row that a test kills, against its own test and its answer.
# Rows answered by a proof or a waiver, and the proof controls, run in make
# mutants only. The proofs and controls take about 34 minutes of job time.
MUTANT_CI_IDS = $(shell awk -F, 'FNR == 1 { next } FILENAME ~ /survivors/ { if ($$2 == "proved-equivalent" || $$2 == "waived") skip[$$1] = 1; next } !($$1 in skip) { print $$1 }' dv/mutants/survivors.csv dv/mutants/table.csv)

mutants-ci: venv
	$(PYTHON) dv/mutants/run.py --checker "$(MUTANT_EQUIV)" --jobs $(MUTANT_JOBS) \
	  --build $(BUILD)/mutants-ci --results $(BUILD)/mutants-ci/results.csv $(MUTANT_CI_IDS)

# Proofs of the survivors marked proved-equivalent and their controls alone
mutants-prove: venv
	$(PYTHON) dv/mutants/prove.py --checker "$(MUTANT_EQUIV)" --build $(BUILD)/mutants-prove

# Rows whose line is gone leave the table, and a later draw tops it up to 30 rows, 15 in control logic
mutants-draw:
	python3 dv/mutants/draw.py --top-up

# LAYOUT: each unit of pnr/units.mk is synthesized alone, laid out under the
# OpenROAD flow scripts from pnr/config.mk, timed at both corners and checked
# against the platform's own macro views, one unit at a time on every core.
# The flow's own synthesis is skipped because its inputs are made here and
# marked old.
PNR_BUILD = $(BUILD)/pnr
PNR_CORES ?= $(CORES)
PNR_RESULTS = $(PNR_BUILD)/$*/results/asap7/$*/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/pnr/config.mk \
  PNR_UNIT=$* PNR_NETLIST=$(PNR_BUILD)/$*/synth/$(PNR_TOP_$*).v WORK_HOME=$(PNR_BUILD)/$* \
  PNR_ABSTRACTS=$(PNR_BUILD)/$*/abstracts \
  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report pnr-equiv netlist-test netlist-reset-x

pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	  $(MAKE) --no-print-directory pnr-equiv-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	python3 pnr/report.py $(PNR_BUILD) $(PNR_UNITS)

pnr-synth-%:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "pnr: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	rm -rf $(PNR_BUILD)/$*/synth && mkdir -p $(PNR_BUILD)/$*/synth
	UNIT_TOP=$(PNR_TOP_$*) UNIT_PARAMETERS="$(PNR_PARAMETERS_$*)" UNIT_RESET="$(PNR_RESET_$*)" \
	UNIT_SDC=$(ROOT)/pnr/ytd.sdc UNIT_OUT=$(PNR_BUILD)/$*/synth \
	  $(UNIT_SYNTH_CMD) > $(PNR_BUILD)/$*/synth/synth.log 2>&1 || { tail -20 $(PNR_BUILD)/$*/synth/synth.log; exit 1; }
	cat $(PNR_BUILD)/$*/synth/results.rpt

pnr-%: pnr-synth-%
	rm -rf $(PNR_BUILD)/$*/results $(PNR_BUILD)/$*/logs $(PNR_BUILD)/$*/reports $(PNR_BUILD)/$*/objects \
	  $(PNR_BUILD)/$*/abstracts $(PNR_BUILD)/$*/flow.log $(PNR_BUILD)/$*/signoff.rpt $(PNR_BUILD)/$*/platform_drc.rpt
	mkdir -p $(PNR_RESULTS)
	python3 pnr/routing_abstracts.py $(PNR_BUILD)/$*/abstracts $(PNR_ROUTING_MACROS:%=$(ASAP7)/lef/%.lef)
	cp $(PNR_BUILD)/$*/synth/$(PNR_TOP_$*).v $(PNR_RESULTS)/1_2_yosys.v
	cp pnr/ytd.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || { tail -30 $(PNR_BUILD)/$*/flow.log; exit 1; }
	$(PNR_FLOW) run RUN_SCRIPT=$(ROOT)/pnr/signoff.tcl RUN_LOG_NAME_STEM=signoff \
	  > $(PNR_BUILD)/$*/signoff.rpt 2>&1 || { tail -30 $(PNR_BUILD)/$*/signoff.rpt; exit 1; }
	$(PNR_FLOW) run RUN_SCRIPT=$(ROOT)/pnr/platform_drc.tcl RUN_LOG_NAME_STEM=platform_drc \
	  > $(PNR_BUILD)/$*/platform_drc.rpt 2>&1 || { tail -30 $(PNR_BUILD)/$*/platform_drc.rpt; exit 1; }
	python3 pnr/report.py $(PNR_BUILD) $*

# NETLIST CHECKS
# Routed netlist of each laid-out unit against its RTL
pnr-equiv: $(PNR_UNITS:%=pnr-equiv-%)

pnr-equiv-%:
	$(ROUTED_EQUIV) $(PNR_TOP_$*) $(ROOT)/$(DESIGN_F) $(PNR_RESULTS)/6_final.v $(PNR_BUILD)/$*/synth/stages \
	  $(PNR_BUILD)/$*/equiv "$(PNR_RESET_$*)" $(PNR_PARAMETERS_$*)

# The full synthesized netlist of make synth in the simulator: one top-level
# test, and a start from unknown state
NETLIST = $(SYNTH_DIR)/$(TOP).v
NETLIST_TEST ?= test_one_frame_end_to_end
NETLIST_SOURCES = $(ROOT)/rtl/pkg/ytd_pkg.sv $(NETLIST) $(NETLIST_CELL_MODELS) $(ROOT)/dv/gate/ytd_macro_models.sv

# A netlist older than the RTL is refused. make synth writes the netlist even
# when it fails on a missed clock, so a stale one is easy to keep by mistake.
NETLIST_STALE = find $(ROOT)/rtl -name '*.sv' -newer $(NETLIST)

netlist-test: venv
	@test -f $(NETLIST) || { echo "netlist-test: $(NETLIST) is missing, run make synth"; exit 1; }
	@test -z "$$($(NETLIST_STALE))" || { echo "netlist-test: the RTL is newer than $(NETLIST), run make synth"; exit 1; }
	rm -rf $(BUILD)/netlist/test && mkdir -p $(BUILD)/netlist/test
	$(call netlist_cocotb,$(BUILD)/netlist/test,$(NETLIST_SOURCES) $(ROOT)/dv/tb/ytd_tb_top.sv)
	$(PYTHON) dv/results.py $(BUILD)/netlist/test

netlist-reset-x:
	@test -f $(NETLIST) || { echo "netlist-reset-x: $(NETLIST) is missing, run make synth"; exit 1; }
	@test -z "$$($(NETLIST_STALE))" || { echo "netlist-reset-x: the RTL is newer than $(NETLIST), run make synth"; exit 1; }
	rm -rf $(BUILD)/netlist/reset_x && mkdir -p $(BUILD)/netlist/reset_x
	$(call netlist_sim,ytd_reset_x_tb,$(BUILD)/netlist/reset_x,$(NETLIST_SOURCES) $(ROOT)/dv/gate/ytd_reset_x_tb.sv)
	tail -5 $(BUILD)/netlist/reset_x/sim.log
	@test "$$(cat $(BUILD)/netlist/reset_x/exit.code)" = 0

clean:
	rm -rf $(BUILD)
