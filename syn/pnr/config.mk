export PLATFORM     = asap7
export DESIGN_NAME  = rn_cluster
export DESIGN_NICKNAME = rn_cluster_$(RN_BUILD)

# NETLIST AND CONSTRAINTS
# The make targets synthesize rtl/build_$(RN_BUILD).f and pass the netlist in.
# Every build shares this config and the SDC of synthesis.
export SYNTH_NETLIST_FILES = $(RN_NETLIST)
export VERILOG_FILES       = $(RN_NETLIST)
export SDC_FILE            = $(RN_SYN_DIR)/constraints.sdc

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.55

# HOOKS
export POST_DETAIL_PLACE_TCL = $(RN_SYN_DIR)/pnr/place_report.tcl
export PRE_CTS_TCL           = $(RN_SYN_DIR)/pnr/reset_timing.tcl

# The timing repair after placement runs only for builds that stop there. It
# repairs the reset release as well, as the repair after the clock tree does
# in the full flow, and the placed figures are written again after it.
export PRE_REPAIR_TIMING_POST_PLACE_TCL  = $(RN_SYN_DIR)/pnr/reset_timing.tcl
export POST_REPAIR_TIMING_POST_PLACE_TCL = $(RN_SYN_DIR)/pnr/place_report.tcl
export POST_FINAL_REPORT_TCL = $(RN_SYN_DIR)/pnr/signoff_report.tcl
