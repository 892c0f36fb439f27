# SYNTHESIS: full-size design at the ASAP7 slow corner (WC, RVT), RAMs as macros
include tools/synth.mk

ASAP7 = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB = $(ASAP7)/lib/NLDM

SYNTH_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 \
  fakeram7_64x25 fakeram7_64x21 fakeram_64x22 fakeram_64x20 fakeram_32x46 fakeram_512x8 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

SYNTH_DIR = $(BUILD)/syn

export SYNTH_ROOT = $(ROOT)
export SYNTH_TOP = $(TOP)
export SYNTH_RESET = rst_n
export SYNTH_FILE_LIST = $(ROOT)/$(DESIGN_F)
export SYNTH_SDC = $(ROOT)/syn/ytd_top.sdc
export SYNTH_MARGIN_SDC = $(ROOT)/syn/ytd_top_margin.sdc
export SYNTH_OUT = $(SYNTH_DIR)
export SYNTH_THREADS ?= 2
export SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
export SYNTH_MACRO_LIBS = $(SYNTH_MACROS:%=$(ASAP7_LIB)/%.lib)
export SYNTH_LEFS = $(ASAP7)/lef/asap7_tech_1x_201209.lef $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYNTH_MACROS:%=$(ASAP7)/lef/%.lef)
export SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
export SYNTH_UNITS = u_regs g_ingress u_cell_buffer u_queue_manager u_tile_tracker u_scheduler \
  u_dispatcher/g_engine u_dispatcher u_result_writer u_frame_sequencer

.PHONY: synth

# The run fails when a step fails or the netlist misses the clock, after all reports are written
synth:
	@test -n "$(BUILD)" || { echo "synth: BUILD is not set"; exit 1; }
	@test -d "$(ASAP7_LIB)" || { echo "synth: FLOW_HOME must name the OpenROAD flow scripts with the asap7 platform"; exit 1; }
	rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1; status=$$?; \
	  cat $(SYNTH_DIR)/summary.rpt 2>/dev/null || tail -40 $(SYNTH_DIR)/synth.log; \
	  exit $$status

# Black-box declarations of the macros for tools that read the synthesis view
# without their Liberty files
.PHONY: synth-macros

synth-macros:
	python3 syn/macro_stubs.py syn/ram_macros.sv $(SYNTH_MACROS:%=$(ASAP7)/lef/%.lef)
