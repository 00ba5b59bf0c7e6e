TESTS += qec_model_selftest
qec_model_selftest_TOP := tb_qec_model
qec_model_selftest_SEED := 1
qec_model_selftest_ARGS := -f dv/qec_model/qec_model.f dv/qec_model/jrb_qec_selftest.c \
  dv/qec_model/tb_qec_model.sv

# Shared library of the reference model for the Python scripts
QEC_MODEL_SOURCES := $(addprefix dv/qec_model/,jrb_qec_geom.c jrb_qec_decode.c jrb_qec_block.c)

.PHONY: qec-model-lib

qec-model-lib: $(BUILD)/qec_model/libjrb_qec_model.so

$(BUILD)/qec_model/libjrb_qec_model.so: $(QEC_MODEL_SOURCES) $(wildcard dv/qec_model/*.h)
	@mkdir -p $(dir $@)
	@gcc -O2 -std=c99 -Wall -Wextra -fPIC -shared -o $@ $(QEC_MODEL_SOURCES)
