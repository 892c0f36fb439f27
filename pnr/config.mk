PNR_HOME := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(PNR_HOME)units.mk

ifeq ($(filter $(PNR_UNIT),$(PNR_UNITS)),)
  $(error PNR_UNIT must be one of: $(PNR_UNITS))
endif
ifeq ($(PNR_NETLIST),)
  $(error PNR_NETLIST must name the synthesized netlist of $(PNR_UNIT))
endif
ifeq ($(PNR_ABSTRACTS),)
  $(error PNR_ABSTRACTS must name the folder of the routing copies of $(PNR_ROUTING_MACROS))
endif

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP_$(PNR_UNIT))
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)ytd.sdc

# CORNERS
# Setup and hold are signed off at the slow (WC) and the fast (BC) corner. The
# macros have one Liberty file each, read at both.
PNR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 \
  fakeram7_64x25 fakeram7_64x21 fakeram_64x22 fakeram_64x20 fakeram_32x46 fakeram_512x8 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

# The register-file macros are routed against their copies in PNR_ABSTRACTS
# (pnr/units.mk), and the layout is checked against PNR_PLATFORM_LEFS.
export PNR_PLATFORM_LEFS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(if $(filter $(macro),$(PNR_ROUTING_MACROS)),$(PNR_ABSTRACTS)/$(macro).lef,$(PLATFORM_DIR)/lef/$(macro).lef))
export ADDITIONAL_LIBS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
ifneq ($(PNR_DIE_$(PNR_UNIT)),)
  export DIE_AREA = $(PNR_DIE_$(PNR_UNIT))
  export CORE_AREA = $(PNR_CORE_$(PNR_UNIT))
else
  export CORE_UTILIZATION = $(PNR_UTILIZATION_$(PNR_UNIT))
endif
export PLACE_PINS_ARGS = $(PNR_PIN_ARGS_$(PNR_UNIT))
ifneq ($(PNR_VERTICAL_PIN_LAYERS_$(PNR_UNIT)),)
  export IO_PLACER_V = $(PNR_VERTICAL_PIN_LAYERS_$(PNR_UNIT))
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
ifneq ($(PNR_DENSITY_$(PNR_UNIT)),)
  export PLACE_DENSITY = $(PNR_DENSITY_$(PNR_UNIT))
else
  export PLACE_DENSITY_LB_ADDON = 0.10
endif
ifneq ($(PNR_MACRO_HALO_$(PNR_UNIT)),)
  export MACRO_PLACE_HALO = $(PNR_MACRO_HALO_$(PNR_UNIT))
else
  export MACRO_PLACE_HALO = 2 2
endif

# TIMING
export PRE_CTS_TCL = $(PNR_HOME)time_resets.tcl
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
