# Receive stage: 18 segment columns and the exact tables
export PLATFORM = asap7
export DESIGN_NAME = dfc_stage
export DESIGN_NICKNAME = stage_rx
export BLOCKS = dfc_wcam_segment

export SYNTH_NETLIST_FILES = $(DFC_NETLIST_DIR)/stage_rx/dfc_stage.v
export SDC_FILE = $(DFC_PNR_DIR)/stage_rx/stage.sdc

include $(dir $(DESIGN_CONFIG))../common.mk

# SRAM macros of the exact tables and the wildcard action banks
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
# Spread the cells over the free rows. At 0.60 they packed into an eighth of
# the core, and the transmit stage missed by 2,276 ps after placement and
# resizing, against 1,256 ps at 0.30.
export PLACE_DENSITY = 0.30

# Place by wirelength alone and repair timing after placement. The timing and
# routability passes of global placement took 39 minutes on this level, and the
# standard cells fill a small part of the rows between the macros.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# Leave out the router's own route checks in global placement (tools/tools.mk)
export GLOBAL_PLACEMENT_ARGS = $(DFC_ROUTER_PLACE_ARGS)

# Reach the segment columns from M7 and the SRAM macros from M5
export PDN_TCL = $(DFC_PNR_DIR)/pdn_blocks.tcl

# Place the macros in rows, the segments at the bottom and the SRAMs at the top
export MACRO_PLACEMENT_TCL = $(DFC_PNR_DIR)/place_macros.tcl
