# Package geometry against stim's rotated layout, and the memory targets on the reference model.
TESTS += qec_geometry_dump
qec_geometry_dump_TOP := dump_geometry
qec_geometry_dump_SEED := 1
qec_geometry_dump_ARGS := rtl/jrb_qec_pkg.sv dv/qec_analysis/dump_geometry.sv

ANALYSIS_TESTS += qec_geometry qec_memory
QEC_MODEL_LIB = $(BUILD)/qec_model/libjrb_qec_model.so

# These two rules take the place of the generic analysis rule, whose scripts live in dv/analysis.
analysis-qec_geometry:
	@mkdir -p $(BUILD)/test
	@[ "$$(cat $(BUILD)/test/qec_geometry_dump.result 2>/dev/null)" = pass ] \
	  || $(MAKE) -s --no-print-directory run-qec_geometry_dump || true
	@python3 dv/qec_analysis/check_geometry.py $(BUILD)/test/qec_geometry_dump.log \
	  >$(BUILD)/test/qec_geometry.log 2>&1 \
	  && grep -q '^TEST PASSED' $(BUILD)/test/qec_geometry.log \
	  && echo "pass qec_geometry" || { echo "FAIL qec_geometry (see $(BUILD)/test/qec_geometry.log)"; exit 1; }

analysis-qec_memory: qec-model-lib
	@mkdir -p $(BUILD)/test
	@python3 dv/qec_analysis/qec_memory.py $(QEC_MODEL_LIB) >$(BUILD)/test/qec_memory.log 2>&1 \
	  && grep -q '^TEST PASSED' $(BUILD)/test/qec_memory.log \
	  && { grep '^FIGURE' $(BUILD)/test/qec_memory.log; echo "pass qec_memory"; } \
	  || { echo "FAIL qec_memory (see $(BUILD)/test/qec_memory.log)"; exit 1; }
