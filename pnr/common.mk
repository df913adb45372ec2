# Settings shared by every level

DFC_PNR_DIR := $(abspath $(dir $(DESIGN_CONFIG))..)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS:_typ.lib=_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS:_typ.lib=_BC.lib)

# Macros
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Threads of one run
export NUM_CORES = 4

# Time the resets from placement on
export POST_FLOORPLAN_TCL = $(DFC_PNR_DIR)/time_resets.tcl

# Write the level summary after the final report
export POST_FINAL_REPORT_TCL = $(DFC_PNR_DIR)/summary.tcl
