# Wildcard segment column
export PLATFORM = asap7
export DESIGN_NAME = dfc_wcam_segment
export DESIGN_NICKNAME = segment

export SYNTH_NETLIST_FILES = $(DFC_NETLIST_DIR)/segment/dfc_wcam_segment.v
export SDC_FILE = $(DESIGN_DIR)/segment.sdc

include $(dir $(DESIGN_CONFIG))../common.mk

# Flop array of 24 strides by 16 rows by 64 rules
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.62

# Keep M7 free over the macro, so that the parent can reach the supply pins
# on M6 from its own straps
export MAX_ROUTING_LAYER = M6
