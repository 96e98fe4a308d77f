export PLATFORM = asap7
export DESIGN_NAME = ptg_gate
export DESIGN_NICKNAME = ptg_gate

PTG_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

PTG_SOURCES = $(filter %.sv %.v,$(file < $(PTG_ROOT)/rtl/ptg_gate.f))
export VERILOG_FILES = $(foreach file,$(PTG_SOURCES),$(if $(filter /%,$(file)),,$(PTG_ROOT)/)$(file))
export VERILOG_DEFINES = -DPTG_ASAP7_MACROS -DSYNTHESIS
export SDC_FILE = $(PTG_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Arrays above this size become fakeram macros in ptg_ram_sp, so the two limits must agree.
export SYNTH_MEMORY_MAX_BITS = 4096

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# fakeram macros that ptg_ram_sp can choose
PTG_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
export ADDITIONAL_LEFS = $(foreach macro,$(PTG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PTG_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
