# Formal proofs: make formal-NAME runs one, make formal runs every proof in FORMAL_PROOFS.
# Each dv/formal/NAME/tests.mk adds NAME. The proof's sby file is dv/formal/NAME/NAME.sby,
# with its file paths taken from the top of the repository.
FORMAL_PROOFS +=
FORMAL_DIR = $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS ?= $(JOBS)

# engine, and the depth of a bounded proof or k-induction, from the sby file
formal_sby = dv/formal/$(1)/$(1).sby
formal_how = $$(awk '/^\[engines\]/ { getline; engine = $$0 } \
  /^mode / { mode = $$2 } /^depth / { depth = $$2 } \
  END { how = (mode == "prove") ? "k-induction" : (mode == "bmc") ? "bounded, depth " depth : mode; \
  if (mode == "prove" && engine ~ /pdr/) how = "unbounded (pdr)"; \
  else if (mode == "prove" && depth != "") how = how " (depth " depth ")"; \
  print engine ", " how }' $(call formal_sby,$(1)))

.PHONY: formal

# A proof passes only when sby exits 0 and its status is PASS. A time-out, an
# undecided proof, a failed assertion or a missing file all fail.
formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$* $(FORMAL_DIR)/$*.result $(FORMAL_DIR)/$*.log
	@[ -f $(call formal_sby,$*) ] || { echo "FAIL formal $* ($(call formal_sby,$*) missing)"; \
	  echo "fail missing" > $(FORMAL_DIR)/$*.result; exit 1; }
	@start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$* $(call formal_sby,$*) \
	  > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(awk '{ print $$1; exit }' $(FORMAL_DIR)/$*/status 2>/dev/null); \
	[ $$rc -eq 124 ] && status=TIMEOUT; \
	how="$(call formal_how,$*)"; \
	if [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then \
	  echo "pass $$seconds" > $(FORMAL_DIR)/$*.result; \
	  echo "pass formal $*: $$how, PASS, $$seconds s"; \
	else \
	  echo "fail $$seconds" > $(FORMAL_DIR)/$*.result; \
	  echo "FAIL formal $*: $$how, $${status:-no status}, $$seconds s (see $(FORMAL_DIR)/$*.log)"; \
	  exit 1; \
	fi

formal:
	@[ -n "$(strip $(FORMAL_PROOFS))" ] || { echo "FAIL formal: no proofs listed"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) -s -k --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) \
	  || true
	@pass=0; fail=0; \
	for p in $(FORMAL_PROOFS); do \
	  if [ "$$(awk '{ print $$1 }' $(FORMAL_DIR)/$$p.result 2>/dev/null)" = pass ]; then \
	    pass=$$((pass+1)); else fail=$$((fail+1)); echo "failed: formal $$p"; fi; \
	done; \
	echo "$$pass proofs passed, $$fail failed"; \
	[ $$fail -eq 0 ]
