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

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  waivers=rtl/lint.vlt; [ $$b = jrb_top ] || waivers="$$waivers rtl/lint_unit.vlt"; \
	  verilator --lint-only -Wall --timing $$waivers -f rtl/$$b.f --top-module $$b; \
	  slang -q --allow-toplevel-iface-ports -f rtl/$$b.f --top $$b; \
	done
	@echo "lint jrb_top with its bound checkers"
	@verilator --lint-only -Wall --timing rtl/lint.vlt rtl/chk/lint_chk.vlt -f rtl/jrb_top.f \
	  rtl/chk/*.sv --top-module jrb_top
	@slang -q --allow-toplevel-iface-ports -f rtl/jrb_top.f rtl/chk/*.sv --top jrb_top

# one test: make run-NAME
run-%:
	@rm -f $(BUILD)/test/$*.result
	@$(SIM_TEST) $(BUILD)/test/$*.log $($*_TOP) "$($*_DUT)" $(or $($*_SEED),1) $($*_ARGS) \
	  && { echo pass > $(BUILD)/test/$*.result; echo "pass $*"; } \
	  || { echo fail > $(BUILD)/test/$*.result; echo "FAIL $* (see $(BUILD)/test/$*.log)"; exit 1; }

JOBS ?= $(shell nproc)

test:
	@mkdir -p $(BUILD)/test
	@$(MAKE) -s -k --no-print-directory -j$(JOBS) $(addprefix run-,$(TESTS)) || true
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

clean:
	rm -rf $(BUILD)
