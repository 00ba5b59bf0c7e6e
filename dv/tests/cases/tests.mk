# REJECTION BOUNDARY SEEDS
# The list is committed, so make test never runs the search (about 15 s). The program
# writes the list only when every case was found.
CASES_DIR := dv/tests/cases

.PHONY: rejection-boundary
rejection-boundary:
	@mkdir -p $(BUILD)/cases
	$(CC) -O2 -std=c11 -Wall -Wextra -Idv/model -o $(BUILD)/cases/find_boundary \
	  $(CASES_DIR)/find_boundary.c $(wildcard dv/model/*.c) -lm
	$(BUILD)/cases/find_boundary $(CASES_DIR)/rejection_boundary.txt

TESTS += cases_boundary2q
cases_boundary2q_TOP := tb_boundary2q
cases_boundary2q_SEED := 1
cases_boundary2q_ARGS := -f dv/model/model.f $(CASES_DIR)/tb_boundary2q.sv \
  +BOUNDARY_FILE=$(CASES_DIR)/rejection_boundary.txt
