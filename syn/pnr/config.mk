# Layout of one unit on ASAP7. The make include that calls the flow sets
# DESIGN_NAME (the unit's flat-port wrapper), SYNTH_NETLIST_FILES (its
# synthesized netlist) and WORK_HOME (the run's folder) for each run.
PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= jrb_ctrl_pnr
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_CONFIG_DIR)/jrb_pnr.sdc

# CORNERS
# Setup and hold are signed off at the slow (WC, SS 0.63 V 100 C) and the
# fast (BC, FF 0.77 V 25 C) corner. The RAM macro has one timing model, which
# both corners use.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.60

# MACROS
# Only the demodulator holds RAM macros (the eight weight memories).
ifeq ($(DESIGN_NAME),jrb_demod_pnr)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif

# REPORTS
# Per-corner slack and unrouted nets, after the flow's own final report.
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/corners.tcl
