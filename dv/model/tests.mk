TESTS += model_selftest
model_selftest_TOP := tb_model
model_selftest_SEED := 1
model_selftest_ARGS := -f dv/model/model.f dv/model/tb_model.sv

TESTS += model_tables
model_tables_TOP := tb_model_tables
model_tables_SEED := 1
model_tables_ARGS := rtl/jrb_cliff1_tables_pkg.sv -f dv/model/model.f dv/model/tb_model_tables.sv
