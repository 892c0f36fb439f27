# Commands of the team's tools: the synthesis lint and the simulator's cocotb runs.

# ELAB: gatesyn reads the whole design under the chip rules, refusing latches,
# combinational loops and undriven or multiply driven nets. The RAM macros of
# the synthesis view are declared as black boxes from syn/ram_macros.sv.
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches --ours syn/ram_macros.sv -f $(DESIGN_F)

# SIMULATOR: Poppy runs the tests of a cocotb bench of dv/benches.txt that
# match SIM_TESTS, or all of them if it is empty, through its VPI library. A
# failed cocotb test still exits 0 there, so dv/results.py reads the results
# file after the run and fails the target on a failed test or a missing or
# unreadable file.
POPPY_VPI = $(shell $(VENV)/bin/cocotb-config --lib-name-path vpi icarus)
POPPY_GPI_USERS = $(shell $(VENV)/bin/cocotb-config --libpython);$(shell $(VENV)/bin/cocotb-config --pygpi-entry-point)
POPPY_SEED ?= 1

# $(1) is one line of dv/benches.txt: name, toplevel, test module, Python
# folder and extra sources
define sim_bench
	@echo "simulator: bench $(word 1,$(1))"
	@rm -rf $(BUILD)/test/sim/$(word 1,$(1)) && mkdir -p $(BUILD)/test/sim/$(word 1,$(1))
	@cd $(BUILD)/test/sim/$(word 1,$(1)) && \
	COCOTB_RANDOM_SEED=$(POPPY_SEED) COCOTB_TEST_MODULES=$(word 3,$(1)) COCOTB_TOPLEVEL=$(word 2,$(1)) COCOTB_RESULTS_FILE=results.xml \
	COCOTB_TEST_FILTER='$(SIM_TESTS)' \
	PYGPI_PYTHON_BIN=$(PYTHON) GPI_USERS="$(POPPY_GPI_USERS)" \
	PYTHONPATH=$(ROOT)/$(word 4,$(1)):$(ROOT)/dv:$(ROOT)/dv/unit \
	poppy sim --top $(word 2,$(1)) --timescale 1ns/1ps --seed $(POPPY_SEED) \
	  -vpi $(POPPY_VPI) $(addprefix $(ROOT)/,$(shell grep -v '^\s*#' $(ROOT)/$(DESIGN_F)) $(shell grep -v '^\s*#' $(ROOT)/$(ASSERT_F)) $(wordlist 5,99,$(1))) \
	  > sim.log 2>&1; echo $$? > exit.code
	@$(PYTHON) $(ROOT)/dv/results.py $(BUILD)/test/sim/$(word 1,$(1))
endef

# EQUIVALENCE: gatesyn writes the original unit as the reference and
# synthesizes the mutated copy, and eqcheck proves the two equal
MUTANT_EQUIV = sh $(ROOT)/tools/mutant_equiv.sh
