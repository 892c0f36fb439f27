# Commands of the team's tools for layout and the netlist checks.

# UNIT SYNTHESIS: gatesyn runs tools/unit_synth.tcl on the settings of syn/synth.mk
# and the unit's top, parameters and reset, with the layout SDC
UNIT_SYNTH_CMD = gatesyn tools/unit_synth.tcl

# LAYOUT: laypnr runs the stock OpenROAD flow scripts in place of openroad, and
# the sign-off timing script on the finished layout
LAYOUT_EXE = $(shell command -v laypnr)
LAYOUT_SCRIPT_CMD = $(LAYOUT_EXE) -exit -no_splash

# EQUIVALENCE: eqcheck proves each routed netlist equal to the RTL of its unit
ROUTED_EQUIV = sh $(ROOT)/tools/routed_equiv.sh

# NETLIST SIMULATION: Poppy runs the full synthesized netlist with the kit's cell
# models (timing checks off) and the macro models of dv/gate
NETLIST_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# $(1) is the testbench top, $(2) the folder, $(3) the sources
define netlist_sim
	cd $(2) && poppy sim --top $(1) --timescale 1ns/1ps --seed 1 -nospecify $(3) > sim.log 2>&1; echo $$? > exit.code
endef

# $(1) is the folder, $(2) the sources: the top-level cocotb bench on the netlist
define netlist_cocotb
	cd $(1) && COCOTB_RANDOM_SEED=1 COCOTB_TEST_MODULES=test_top COCOTB_TOPLEVEL=ytd_tb_top \
	COCOTB_TESTCASE=$(NETLIST_TEST) COCOTB_RESULTS_FILE=results.xml \
	PYGPI_PYTHON_BIN=$(PYTHON) GPI_USERS="$(POPPY_GPI_USERS)" \
	PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv:$(ROOT)/dv/unit \
	poppy sim --top ytd_tb_top --timescale 1ns/1ps --seed 1 -nospecify -vpi $(POPPY_VPI) $(2) \
	  > sim.log 2>&1; echo $$? > exit.code
endef
