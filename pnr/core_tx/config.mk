# Transmit core: the transmit stage and the units around it
export PLATFORM = asap7
export DESIGN_NAME = dfc_core
export DESIGN_NICKNAME = core_tx
export BLOCKS = dfc_stage

export SYNTH_NETLIST_FILES = $(DFC_NETLIST_DIR)/core_tx/dfc_core.v
export SDC_FILE = $(DFC_PNR_DIR)/../syn/dfc_top.sdc

include $(dir $(DESIGN_CONFIG))../common.mk

# SRAM macros of the counters, meters, RSS tables and update buffers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.30

# Place by wirelength alone and repair timing after placement, as in the stage
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
export GLOBAL_PLACEMENT_ARGS = $(DFC_ROUTER_PLACE_ARGS)

# Reach the stage from M8 and the SRAM macros from M5
export PDN_TCL = $(DFC_PNR_DIR)/pdn_blocks.tcl

# Place the stage in the lower left corner and the SRAMs in rows at the top
export MACRO_PLACEMENT_TCL = $(DFC_PNR_DIR)/place_macros.tcl
