# Layout of one unit of the syndrome decoder block on ASAP7, at D = 5. The
# make include that calls the flow sets DESIGN_NAME (the unit's flat-port
# wrapper), SYNTH_NETLIST_FILES (its synthesized netlist) and WORK_HOME (the
# run's folder) for each run.
PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= jrb_qec_front_pnr
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_CONFIG_DIR)/jrb_qec_pnr.sdc

# CORNERS
# Setup and hold are signed off at the slow (WC, SS 0.63 V 100 C) and the
# fast (BC, FF 0.77 V 25 C) corner. The block holds no RAM macro.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.60

# REPORTS
# Per-corner slack and unrouted nets, after the flow's own final report.
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/corners.tcl
