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

.PHONY: synth

synth:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/$(SYNTH_TOP).v $(SYNTH_DIR)/$(SYNTH_TOP).rpt
	@$(SYNTH) $(SYNTH_TOP) $(SYNTH_FILES) syn/$(SYNTH_TOP).sdc $(SYNTH_DIR) $(SYNTH_UNITS) \
	  >$(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/synth.log; echo "synthesis failed (see $(SYNTH_DIR)/synth.log)"; exit 1; }
	@test -s $(SYNTH_DIR)/$(SYNTH_TOP).v && test -s $(SYNTH_DIR)/$(SYNTH_TOP).rpt \
	  || { echo "synthesis report missing (see $(SYNTH_DIR)/synth.log)"; exit 1; }
	@cat $(SYNTH_DIR)/$(SYNTH_TOP).rpt
