FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

SYNTH_DIR := $(BUILD)/synth
SYNTH_TOP := jrb_top
SYNTH_FILES ?= rtl/$(SYNTH_TOP).f
SYNTH_UNITS := \
  u_host:jrb_host \
  u_ctrl:jrb_ctrl \
  u_rand:jrb_rand \
  u_cliff1:jrb_cliff1 \
  u_cliff2:jrb_cliff2 \
  u_emit:jrb_emit \
  u_demod:jrb_demod \
  u_disc:jrb_disc \
  u_stats:jrb_stats

QEC_SYNTH_DIR := $(BUILD)/synth_qec
QEC_SYNTH_TOP := jrb_qec
QEC_SYNTH_UNITS := \
  u_host:jrb_qec_host \
  u_front:jrb_qec_front \
  u_dec_x:jrb_qec_dec \
  u_dec_z:jrb_qec_dec \
  u_frame:jrb_qec_frame \
  u_meas:jrb_qec_meas

.PHONY: synth synth-qec

synth:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/$(SYNTH_TOP).v $(SYNTH_DIR)/$(SYNTH_TOP).rpt
	@$(SYNTH) $(SYNTH_TOP) $(SYNTH_FILES) syn/$(SYNTH_TOP).sdc $(SYNTH_DIR) $(SYNTH_UNITS) \
	  >$(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/synth.log; echo "synthesis failed (see $(SYNTH_DIR)/synth.log)"; exit 1; }
	@test -s $(SYNTH_DIR)/$(SYNTH_TOP).v && test -s $(SYNTH_DIR)/$(SYNTH_TOP).rpt \
	  || { echo "synthesis report missing (see $(SYNTH_DIR)/synth.log)"; exit 1; }
	@cat $(SYNTH_DIR)/$(SYNTH_TOP).rpt

# the syndrome decoder block at its shipped distance, D = 5
synth-qec:
	@mkdir -p $(QEC_SYNTH_DIR)
	@rm -f $(QEC_SYNTH_DIR)/$(QEC_SYNTH_TOP).v $(QEC_SYNTH_DIR)/$(QEC_SYNTH_TOP).rpt
	@$(SYNTH) $(QEC_SYNTH_TOP) rtl/$(QEC_SYNTH_TOP).f syn/$(QEC_SYNTH_TOP).sdc $(QEC_SYNTH_DIR) \
	  $(QEC_SYNTH_UNITS) >$(QEC_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -20 $(QEC_SYNTH_DIR)/synth.log; echo "synthesis failed (see $(QEC_SYNTH_DIR)/synth.log)"; exit 1; }
	@test -s $(QEC_SYNTH_DIR)/$(QEC_SYNTH_TOP).v && test -s $(QEC_SYNTH_DIR)/$(QEC_SYNTH_TOP).rpt \
	  || { echo "synthesis report missing (see $(QEC_SYNTH_DIR)/synth.log)"; exit 1; }
	@cat $(QEC_SYNTH_DIR)/$(QEC_SYNTH_TOP).rpt
