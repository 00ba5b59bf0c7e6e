# GATE-LEVEL SIMULATION
# Outside make test. The synthesized netlist of make synth runs in the simulator from
# unknown state, with the platform's cell models and our model of the RAM macro. The bound
# checkers name RTL internals and are left out, and the testbench's port-side checks stay.
GL_DIR := $(BUILD)/gl
GL_NETLIST ?= $(BUILD)/synth/jrb_top.v
GL_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS := $(sort $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GL_CELL_DIR)/empty.v
GL_TESTS := top_rb1_e2e top_rb2_e2e
GL_RESET_CYCLES := 8 1

.PHONY: gl-test gl-reset gl-netlist

gl-netlist:
	@[ -s $(GL_NETLIST) ] || { echo "FAIL: netlist $(GL_NETLIST) missing (make synth)"; exit 1; }
	@[ -n "$(filter-out $(GL_CELL_DIR)/empty.v,$(GL_CELLS))" ] \
	  || { echo "FAIL: no cell models in $(GL_CELL_DIR)"; exit 1; }

# one top-level test on the netlist: make gl-run-NAME
gl-run-%: gl-netlist
	@rm -f $(GL_DIR)/$*.result
	@start=$$(date +%s); \
	$(GL_SIM) $(GL_DIR)/$*.log tb $(or $($*_SEED),1) $(call GL_LIBRARY,$(GL_CELLS)) \
	  -f dv/gatelevel/tb.f $(GL_NETLIST) $(filter +%,$($*_ARGS)) \
	  && { echo pass > $(GL_DIR)/$*.result; echo "pass $* on the netlist ($$(($$(date +%s) - start)) s)"; } \
	  || { echo fail > $(GL_DIR)/$*.result; echo "FAIL $* on the netlist (see $(GL_DIR)/$*.log)"; exit 1; }

gl-test:
	@mkdir -p $(GL_DIR)
	@$(MAKE) -s -k --no-print-directory -j2 $(addprefix gl-run-,$(GL_TESTS)) || true
	@fail=0; for t in $(GL_TESTS); do \
	  [ "$$(cat $(GL_DIR)/$$t.result 2>/dev/null)" = pass ] || { fail=$$((fail+1)); echo "failed: $$t"; }; \
	done; \
	echo "gate level: $$(( $(words $(GL_TESTS)) - fail )) passed, $$fail failed"; [ $$fail -eq 0 ]

# the netlist from unknown state through a reset of N cycles: make gl-reset-N
gl-reset-%: gl-netlist
	@rm -f $(GL_DIR)/reset_$*.result
	@$(GL_SIM) $(GL_DIR)/reset_$*.log tb_reset 1 $(call GL_LIBRARY,$(GL_CELLS)) \
	  dv/gatelevel/tb_reset.sv dv/gatelevel/fakeram_256x128.v $(GL_NETLIST) +RESET_CYCLES=$* \
	  && { echo pass > $(GL_DIR)/reset_$*.result; echo "pass reset of $* cycles from X"; \
	    grep -h 'unknown before\|output checks' $(GL_DIR)/reset_$*.log; } \
	  || { echo fail > $(GL_DIR)/reset_$*.result; echo "FAIL reset of $* cycles from X (see $(GL_DIR)/reset_$*.log)"; \
	    grep -h '^ERROR' $(GL_DIR)/reset_$*.log | sed 's/cycle [0-9]*, //' | sort | uniq -c | head; exit 1; }

gl-reset:
	@mkdir -p $(GL_DIR)
	@fail=0; for n in $(GL_RESET_CYCLES); do \
	  $(MAKE) -s --no-print-directory gl-reset-$$n || fail=$$((fail+1)); \
	done; [ $$fail -eq 0 ]

# DECODER BLOCK AT GATE LEVEL
# The netlist of make synth-qec (D = 5) in the decoder block's top-level testbench, built with
# QEC_TB_NETLIST so that it reads no signal inside the design. gl-test-qec runs every top-level
# test at D = 5 but those of GL_QEC_SKIP, which need the correction interface (README.rst), and
# make gl-qec-run-NAME runs one test of dv/qec_top/tests.mk on the netlist with its plusargs.
GL_QEC_NETLIST ?= $(BUILD)/synth_qec/jrb_qec.v
GL_QEC_SKIP := qec_meet_frame_read_d5 qec_random_mix_d5 qec_random_clear_d5
GL_QEC_TESTS = $(filter-out $(GL_QEC_SKIP),$(filter %_d5,$(QEC_TOP_ALL)))
GL_QEC_JOBS ?= 4

.PHONY: gl-test-qec gl-reset-qec gl-qec-netlist

gl-qec-netlist:
	@[ -s $(GL_QEC_NETLIST) ] || { echo "FAIL: netlist $(GL_QEC_NETLIST) missing (make synth-qec)"; exit 1; }
	@[ -n "$(filter-out $(GL_CELL_DIR)/empty.v,$(GL_CELLS))" ] \
	  || { echo "FAIL: no cell models in $(GL_CELL_DIR)"; exit 1; }

gl-qec-run-%: gl-qec-netlist
	@[ -n "$(filter +define+QEC_D=5,$($*_ARGS))" ] || { echo "FAIL $*: not a test of D = 5"; exit 1; }
	@rm -f $(GL_DIR)/$*.result
	@start=$$(date +%s); \
	$(GL_SIM) $(GL_DIR)/$*.log tb_qec $(or $($*_SEED),1) $(call GL_LIBRARY,$(GL_CELLS)) \
	  -f dv/gatelevel/tb_qec.f $(GL_QEC_NETLIST) $(filter +%,$($*_ARGS)) \
	  && { echo pass > $(GL_DIR)/$*.result; echo "pass $* on the netlist ($$(($$(date +%s) - start)) s)"; \
	    grep -h '^checked' $(GL_DIR)/$*.log; } \
	  || { echo fail > $(GL_DIR)/$*.result; echo "FAIL $* on the netlist (see $(GL_DIR)/$*.log)"; exit 1; }

gl-test-qec:
	@mkdir -p $(GL_DIR)
	@$(MAKE) -s -k --no-print-directory -j$(GL_QEC_JOBS) $(addprefix gl-qec-run-,$(GL_QEC_TESTS)) || true
	@fail=0; for t in $(GL_QEC_TESTS); do \
	  [ "$$(cat $(GL_DIR)/$$t.result 2>/dev/null)" = pass ] || { fail=$$((fail+1)); echo "failed: $$t"; }; \
	done; \
	echo "decoder block at gate level: $$(( $(words $(GL_QEC_TESTS)) - fail )) passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# the decoder block's netlist from unknown state through a reset of N cycles: make gl-reset-qec-N
gl-reset-qec-%: gl-qec-netlist
	@rm -f $(GL_DIR)/reset_qec_$*.result
	@$(GL_SIM) $(GL_DIR)/reset_qec_$*.log tb_reset_qec 1 $(call GL_LIBRARY,$(GL_CELLS)) \
	  dv/gatelevel/tb_reset_qec.sv $(GL_QEC_NETLIST) +RESET_CYCLES=$* \
	  && { echo pass > $(GL_DIR)/reset_qec_$*.result; echo "pass reset of the decoder block, $* cycles from X"; \
	    grep -h 'unknown before\|output checks' $(GL_DIR)/reset_qec_$*.log; } \
	  || { echo fail > $(GL_DIR)/reset_qec_$*.result; \
	    echo "FAIL reset of the decoder block, $* cycles from X (see $(GL_DIR)/reset_qec_$*.log)"; \
	    grep -h '^ERROR' $(GL_DIR)/reset_qec_$*.log | sed 's/cycle [0-9]*, //' | sort | uniq -c | head; exit 1; }

gl-reset-qec:
	@mkdir -p $(GL_DIR)
	@fail=0; for n in $(GL_RESET_CYCLES); do \
	  $(MAKE) -s --no-print-directory gl-reset-qec-$$n || fail=$$((fail+1)); \
	done; [ $$fail -eq 0 ]

# EQUIVALENCE CHECK
# Outside make test. Each routed netlist of make pnr is proved equal to the RTL of its unit
# wrapper, with the stages of its own synthesis as hints. make equiv-UNIT checks one unit,
# and make equiv-trial runs the same check on a small unit that it synthesizes itself, then
# on a copy of that netlist with one gate changed, which must fail.
EQ_DIR := $(BUILD)/equiv
EQ_PNR_DIR ?= $(BUILD)/pnr
EQ_UNITS ?= host ctrl rand cliff1 cliff2 emit demod disc stats
EQ_ROUTED = $(EQ_PNR_DIR)/$(1)/flow/results/asap7/jrb_$(1)_pnr/base/6_final.v
EQ_TRIAL_TOP := jrb_host_axil
EQ_TRIAL_DIR := $(EQ_DIR)/trial

.PHONY: equiv equiv-trial

equiv:
	@mkdir -p $(EQ_DIR)
	@failed=""; for unit in $(EQ_UNITS); do \
	  $(MAKE) -s --no-print-directory equiv-$$unit > /dev/null || failed="$$failed $$unit"; \
	done; \
	echo "equivalence of the routed netlists:"; \
	for unit in $(EQ_UNITS); do echo "  $$unit: $$(cat $(EQ_DIR)/$$unit/verdict 2>/dev/null || echo 'fail: no verdict')"; done; \
	[ -z "$$failed" ] || { echo "equivalence check failed:$$failed"; exit 1; }

equiv-trial:
	@rm -rf $(EQ_TRIAL_DIR)/synth
	@mkdir -p $(EQ_TRIAL_DIR)/synth
	@$(call EQ_TRIAL_SYNTH,$(EQ_TRIAL_TOP),$(EQ_TRIAL_DIR)/synth/$(EQ_TRIAL_TOP).v,$(EQ_TRIAL_DIR)/synth/stages,syn/jrb_top.sdc,rtl/jrb_pkg.sv rtl/$(EQ_TRIAL_TOP).sv) \
	  > $(EQ_TRIAL_DIR)/synth/synth.log 2>&1 \
	  || { tail -5 $(EQ_TRIAL_DIR)/synth/synth.log; echo "FAIL: synthesis of $(EQ_TRIAL_TOP)"; exit 1; }
	@$(call EQUIV,$(EQ_TRIAL_DIR)/netlist,$(EQ_TRIAL_TOP),$(EQ_TRIAL_DIR)/synth/$(EQ_TRIAL_TOP).v,$(EQ_TRIAL_DIR)/synth/stages,none,rtl/jrb_pkg.sv rtl/$(EQ_TRIAL_TOP).sv)
	@python3 dv/gatelevel/plant_gate.py $(EQ_TRIAL_DIR)/synth/$(EQ_TRIAL_TOP).v $(EQ_TRIAL_DIR)/synth/planted.v
	@$(call EQUIV,$(EQ_TRIAL_DIR)/planted,$(EQ_TRIAL_TOP),$(EQ_TRIAL_DIR)/synth/planted.v,$(EQ_TRIAL_DIR)/synth/stages,none,rtl/jrb_pkg.sv rtl/$(EQ_TRIAL_TOP).sv) || true
	@grep -q 'not equivalent' $(EQ_TRIAL_DIR)/planted/verdict \
	  && echo "pass: the netlist with a changed gate was found not equivalent" \
	  || { echo "FAIL: the netlist with a changed gate was not found different"; exit 1; }

equiv-%:
	@mkdir -p $(EQ_DIR)
	@$(call EQUIV,$(EQ_DIR)/$*,jrb_$*_pnr,$(call EQ_ROUTED,$*),$(EQ_PNR_DIR)/$*/synth/stages,rtl/jrb_top.f,syn/pnr/jrb_$*_pnr.sv)
