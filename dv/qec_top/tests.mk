QEC_TOP_ARGS := -f dv/qec_top/tb.f $(sort $(wildcard rtl/chk/jrb_qec_*.sv))

# qec_test NAME D TEST EXTRA
define qec_test
TESTS += $(1)
$(1)_TOP := tb_qec
$(1)_DUT := jrb_qec
$(1)_SEED := 1
$(1)_ARGS = $$(QEC_TOP_ARGS) +define+QEC_D=$(2) +TEST=$(3) $(4)
$(1)_VL_BIN = $$(VL_DIR)/qec_d$(2)/Vtb_qec
$(1)_COV_BENCH := tb_qec_d$(2)
endef

# at D = 3 and D = 5
QEC_TOP_TESTS := qec_regs qec_zmem_p0 qec_zmem_p1 qec_xmem qec_both_perfect qec_backpressure \
  qec_err_no_stream qec_err_perfect qec_err_first qec_err_bad_op qec_err_late qec_err_stamp \
  qec_err_unpaired qec_clear_traffic qec_reset_traffic qec_reset_first_cycle qec_q1_one_type \
  qec_q2_pending qec_q3_noisy qec_q5_order qec_frame_ops \
  qec_meet_op_beat qec_meet_frame_read qec_meet_counter_read qec_meet_clear_input \
  qec_meet_clear_output qec_meet_raw_first qec_meet_err_w1c qec_meet_counters \
  qec_meet_clear_counters qec_meet_config_first

$(foreach t,$(QEC_TOP_TESTS),$(eval $(call qec_test,$(t)_d3,3,$(t),)))
$(foreach t,$(QEC_TOP_TESTS),$(eval $(call qec_test,$(t)_d5,5,$(t),)))

# targets of the shipped distance
QEC_TOP_D5_TESTS := qec_window_worst qec_throughput qec_latency
$(foreach t,$(QEC_TOP_D5_TESTS),$(eval $(call qec_test,$(t)_d5,5,$(t),)))

# D = 7
QEC_TOP_D7_TESTS := qec_d7_memory qec_q2_pending
$(foreach t,$(QEC_TOP_D7_TESTS),$(eval $(call qec_test,$(t)_d7,7,$(t),)))

QEC_TOP_ALL := $(addsuffix _d3,$(QEC_TOP_TESTS)) $(addsuffix _d5,$(QEC_TOP_TESTS) \
  $(QEC_TOP_D5_TESTS)) $(addsuffix _d7,$(QEC_TOP_D7_TESTS))

# faults that the tests above let through
QEC_MUTANT_TESTS := qec_stream_done_each
$(foreach t,$(QEC_MUTANT_TESTS),$(eval $(call qec_test,$(t)_d3,3,$(t),)))
QEC_TOP_ALL += $(addsuffix _d3,$(QEC_MUTANT_TESTS))

.PHONY: qec-top
qec-top:
	@mkdir -p $(BUILD)/test
	@$(MAKE) -s -k --no-print-directory $(addprefix run-,$(QEC_TOP_ALL)) || true
	@grep -h '^FIGURE' $(addprefix $(BUILD)/test/,$(addsuffix .log,$(QEC_TOP_ALL))) 2>/dev/null || true

# random stress on fixed seeds
QEC_RANDOM_TESTS := qec_random_mix qec_random_clear qec_random_ops
$(foreach t,$(QEC_RANDOM_TESTS),$(eval $(call qec_test,$(t)_d3,3,$(t),)))
$(foreach t,$(QEC_RANDOM_TESTS),$(eval $(call qec_test,$(t)_d5,5,$(t),)))
QEC_TOP_ALL += $(addsuffix _d3,$(QEC_RANDOM_TESTS)) $(addsuffix _d5,$(QEC_RANDOM_TESTS))

# aimed at the cover points of the test plan
QEC_PLAN_TESTS := qec_plan_errors qec_plan_late qec_plan_queues qec_plan_corrq qec_plan_clear \
  qec_plan_last_rows qec_plan_carry
$(foreach t,$(QEC_PLAN_TESTS),$(eval $(call qec_test,$(t)_d3,3,$(t),)))
$(foreach t,$(QEC_PLAN_TESTS),$(eval $(call qec_test,$(t)_d5,5,$(t),)))
QEC_TOP_ALL += $(addsuffix _d3,$(QEC_PLAN_TESTS)) $(addsuffix _d5,$(QEC_PLAN_TESTS))

# latency after chains of windows
QEC_CHAIN_TESTS := qec_latency_chain
$(foreach t,$(QEC_CHAIN_TESTS),$(eval $(call qec_test,$(t)_d3,3,$(t),)))
$(foreach t,$(QEC_CHAIN_TESTS),$(eval $(call qec_test,$(t)_d5,5,$(t),)))
QEC_TOP_ALL += $(addsuffix _d3,$(QEC_CHAIN_TESTS)) $(addsuffix _d5,$(QEC_CHAIN_TESTS))

# TESTBENCH UNDER VERILATOR
# make qec-verilator builds this testbench at each distance for make vl-test, which runs every
# test above in both simulators.
QEC_VL_D := 3 5 7

.PHONY: qec-verilator
qec-verilator: $(addprefix qec-verilator-d,$(QEC_VL_D))

qec-verilator-d%:
	@mkdir -p $(VL_DIR)/qec_d$*
	verilator --binary --timing --assert -j $(VL_JOBS) --x-assign unique --x-initial unique \
	  rtl/lint.vlt rtl/lint_qec.vlt rtl/chk/lint_chk.vlt dv/top/tb.vlt dv/qec_top/tb.vlt \
	  $(QEC_TOP_ARGS) +define+QEC_D=$* --top-module tb_qec -Mdir $(VL_DIR)/qec_d$* -o Vtb_qec

# TESTBENCH LINT
# make lint also reads every testbench of the block with slang, the top-level one at each
# distance, leaving out the model's C files.
QEC_LINT_UNIT_TESTS := qec_graph_d5 qec_dec_d5 qec_frame_smoke qec_model_selftest

.PHONY: lint-qec-tb
lint: lint-qec-tb
lint-qec-tb:
	@set -e; for d in $(QEC_VL_D); do \
	  echo "lint tb_qec at D = $$d"; \
	  slang -q --exclude-ext c $(QEC_TOP_ARGS) -D QEC_D=$$d --top tb_qec; \
	done
	@set -e; $(foreach t,$(QEC_LINT_UNIT_TESTS),echo "lint $($(t)_TOP) ($(t))"; \
	  slang -q --exclude-ext c $(filter-out +%,$($(t)_ARGS)) \
	  $(filter +incdir+% +define+%,$($(t)_ARGS)) --top $($(t)_TOP);)
