include $(dir $(DESIGN_CONFIG))config.mk

# one unit alone, its interface ports flattened into plain ports
export DESIGN_NAME = $(PTG_UNIT)
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
