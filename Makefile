# Jewelry-RB build and test
SHELL := /bin/bash
BUILD ?= build

include tools/flow.mk
include syn/synth.mk
include tools/pnr.mk

# shipped builds: each rtl/NAME.f has top module NAME
BUILDS := $(basename $(notdir $(wildcard rtl/*.f)))

TESTS :=
ANALYSIS_TESTS :=
KNOWN_FAIL :=
-include $(sort $(wildcard dv/*/tests.mk dv/*/*/tests.mk))

.PHONY: all lint test elab clean

all: lint test elab

# the syndrome decoder block: distances linted and elaborated, and its checkers
QEC_D := 3 5 7
QEC_CHK := $(sort $(wildcard rtl/chk/jrb_qec_*_chk.sv rtl/chk/jrb_qec_*_bind.sv))
RB_CHK := $(filter-out rtl/chk/jrb_qec_%,$(wildcard rtl/chk/*.sv))

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  case $$b in \
	    jrb_top) waivers=rtl/lint.vlt ;; \
	    jrb_qec) waivers="rtl/lint.vlt rtl/lint_qec.vlt" ;; \
	    *) waivers="rtl/lint.vlt rtl/lint_unit.vlt" ;; \
	  esac; \
	  verilator --lint-only -Wall --timing $$waivers -f rtl/$$b.f --top-module $$b; \
	  slang -q --allow-toplevel-iface-ports -f rtl/$$b.f --top $$b; \
	done
	@set -e; for d in $(filter-out 5,$(QEC_D)); do \
	  echo "lint jrb_qec at D = $$d"; \
	  verilator --lint-only -Wall --timing rtl/lint.vlt rtl/lint_qec.vlt -f rtl/jrb_qec.f \
	    --top-module jrb_qec -GD=$$d; \
	  slang -q -f rtl/jrb_qec.f --top jrb_qec -G D=$$d; \
	done
	@echo "lint jrb_top with its bound checkers"
	@verilator --lint-only -Wall --timing rtl/lint.vlt rtl/chk/lint_chk.vlt -f rtl/jrb_top.f \
	  $(RB_CHK) --top-module jrb_top
	@slang -q --allow-toplevel-iface-ports -f rtl/jrb_top.f $(RB_CHK) --top jrb_top
	@echo "lint jrb_qec with its bound checkers"
	@verilator --lint-only -Wall --timing rtl/lint.vlt rtl/lint_qec.vlt rtl/chk/lint_chk.vlt \
	  -f rtl/jrb_qec.f $(QEC_CHK) --top-module jrb_qec
	@slang -q -f rtl/jrb_qec.f $(QEC_CHK) --top jrb_qec

# one test: make run-NAME
run-%:
	@rm -f $(BUILD)/test/$*.result
	@$(SIM_TEST) $(BUILD)/test/$*.log $($*_TOP) "$($*_DUT)" $(or $($*_SEED),1) $($*_ARGS) \
	  && { echo pass > $(BUILD)/test/$*.result; echo "pass $*"; } \
	  || { echo fail > $(BUILD)/test/$*.result; echo "FAIL $* (see $(BUILD)/test/$*.log)"; exit 1; }

JOBS ?= $(shell nproc)

# the longest runs start first, so that they do not set the end of the run
TESTS_FIRST := top_irb2_cz top_rb2_decay top_irb1_extra top_rb1_decay qec_dec_d7 qec_dec_d5 \
  top_rb2_ilv_one_sided top_rb2_random
TESTS_ORDER = $(filter $(TESTS_FIRST),$(TESTS)) $(filter-out $(TESTS_FIRST),$(TESTS))

test:
	@mkdir -p $(BUILD)/test
	@$(MAKE) -s -k --no-print-directory -j$(JOBS) $(addprefix run-,$(TESTS_ORDER)) || true
	@pass=0; fail=0; known=0; \
	for t in $(TESTS); do \
	  if [ "$$(cat $(BUILD)/test/$$t.result 2>/dev/null)" = pass ]; then pass=$$((pass+1)); \
	  elif [[ " $(KNOWN_FAIL) " == *" $$t "* ]]; then known=$$((known+1)); echo "known issue: $$t"; \
	  else fail=$$((fail+1)); echo "failed: $$t"; fi; \
	done; \
	for t in $(ANALYSIS_TESTS); do \
	  if $(MAKE) -s --no-print-directory analysis-$$t; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "failed: $$t"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$known -eq 0 ] || echo "$$known known failing (listed in README.rst)"; \
	[ $$((pass+fail+known)) -gt 0 ] && [ $$fail -eq 0 ]

elab:
	$(call ELAB,jrb_top,rtl/jrb_top.f)
	@set -e; for d in $(QEC_D); do \
	  echo "elab jrb_qec at D = $$d"; \
	  $(call ELAB,jrb_qec,rtl/jrb_qec.f) $(call TOP_PARAM,D,$$d); \
	done

clean:
	rm -rf $(BUILD)
