# Layout runs: synthesis of each unit's flat-port wrapper by gatesyn, then the
# stock OpenROAD-flow-scripts on laypnr. One unit at a time: make pnr-UNIT.

PNR_TOP_UNITS := host ctrl rand cliff1 cliff2 emit demod disc stats
PNR_QEC_UNITS := qec_host qec_front qec_frame qec_meas qec_dec_x qec_dec_z
PNR_UNITS := $(PNR_TOP_UNITS) $(PNR_QEC_UNITS)
PNR_DIR = $(BUILD)/pnr
PNR_THREADS ?= 8
PNR_EXE ?= $(shell command -v laypnr)
PNR_FILE_LIST := rtl/jrb_top.f
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/jrb_pnr.sdc

# the decoder block has its own file list, config and SDC
$(addprefix pnr-,$(PNR_QEC_UNITS)) $(addprefix pnr-synth-,$(PNR_QEC_UNITS)): PNR_FILE_LIST := rtl/jrb_qec.f
$(addprefix pnr-,$(PNR_QEC_UNITS)) $(addprefix pnr-synth-,$(PNR_QEC_UNITS)): PNR_CONFIG := syn/pnr/config_qec.mk
$(addprefix pnr-,$(PNR_QEC_UNITS)) $(addprefix pnr-synth-,$(PNR_QEC_UNITS)): PNR_SDC := syn/pnr/jrb_qec_pnr.sdc

.PHONY: pnr pnr-qec pnr-report pnr-report-qec $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS))

# every unit in turn, then the results table; a unit that fails does not stop the others
PNR_LOOP = failed=""; \
	for unit in $(1); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	python3 syn/pnr/pnr_report.py $(PNR_DIR) $(1) || failed="$$failed report"; \
	[ -z "$$failed" ] || { echo "make $(2) failed:$$failed"; exit 1; }

pnr:
	@$(call PNR_LOOP,$(PNR_UNITS),pnr)

pnr-qec:
	@$(call PNR_LOOP,$(PNR_QEC_UNITS),pnr-qec)

pnr-report:
	@python3 syn/pnr/pnr_report.py $(PNR_DIR) $(PNR_UNITS)

pnr-report-qec:
	@python3 syn/pnr/pnr_report.py $(PNR_DIR) $(PNR_QEC_UNITS)

$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@rm -rf $(PNR_DIR)/$*/flow
	@mkdir -p $(PNR_DIR)/$*/synth
	@echo "synthesis jrb_$*_pnr"
	@TMPDIR=/tmp gatesyn tools/synth_unit.tcl jrb_$*_pnr $(PNR_FILE_LIST) syn/pnr/jrb_$*_pnr.sv \
	  $(PNR_SDC) $(PNR_DIR)/$*/synth $(PNR_THREADS) >$(PNR_DIR)/$*/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/synth/synth.log; echo "synthesis of $* failed"; exit 1; }
	@cat $(PNR_DIR)/$*/synth/jrb_$*_pnr.rpt

# the flow redoes every stage in a fresh folder
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: pnr-synth-%
	@rm -rf $(PNR_DIR)/$*/flow
	@mkdir -p $(PNR_DIR)/$*/flow
	@echo "layout jrb_$*_pnr ($(PNR_DIR)/$*/flow/flow.log)"
	@cd $(PNR_DIR)/$*/flow && /usr/bin/time -f "layout time %e s" -o time.txt \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  DESIGN_NAME=jrb_$*_pnr \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/synth/jrb_$*_pnr.v) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  NUM_CORES=$(PNR_THREADS) \
	  $(PNR_FLOW_ARGS) finish >flow.log 2>&1 \
	  || { tail -30 flow.log; echo "layout of $* failed"; exit 1; }
	@cat $(PNR_DIR)/$*/flow/time.txt
