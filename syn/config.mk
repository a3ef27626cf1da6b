export DESIGN_NAME     = cf_slice_layout
export DESIGN_NICKNAME = cf_slice_layout
export PLATFORM        = asap7

export SDC_FILE        = $(dir $(DESIGN_CONFIG))cf_slice_layout.sdc
export PRE_CTS_TCL     = $(dir $(DESIGN_CONFIG))cts_reset.tcl

# MACROS
# Every shape that the RAM wrappers can choose. The region SRAMs are one-port fakeram7
# macros, and the tag, back-pointer and buffer arrays 1R1W fakeregfile macros.
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef) \
                           $(wildcard $(PLATFORM_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) \
                           $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Setup is timed at the slow corner (WC) and hold at the fast one (BC).
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The register-file macros along the bottom edge sit beside the four 256-bit buses, and at
# 50% and a 2 um halo the detailed route left shorts on M6 over them that repeated routing
# did not clear. The larger core and the wider channels at the macro pins give those wires
# room.
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 4 4

# TIMING REPAIR
# Hold is repaired after CTS and after global routing, never after detailed routing, and
# short paths lose slack at BC between the global-route estimate and the extracted wires
# (up to 47 ps at the outputs in an earlier run). The margin keeps that in hand on every
# path. The hook after global routing repairs the paths to the outputs once more with a
# larger margin.
# Every hold repair, that of the hook included, sees the inputs 60 ps later than the
# constraints give (input_hold.tcl), which keeps the padding off the long input paths.
export HOLD_SLACK_MARGIN     = 40
export POST_CTS_TCL          = $(dir $(DESIGN_CONFIG))cts_done.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(dir $(DESIGN_CONFIG))grt_start.tcl
export POST_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))port_hold.tcl

export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff_report.tcl
