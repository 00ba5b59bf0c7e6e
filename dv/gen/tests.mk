GEN_ARGS := -f dv/model/model.f -f dv/gen/gen.f

TESTS += gen_rate
gen_rate_TOP := tb_gen
gen_rate_DUT := jrb_rand
gen_rate_SEED := 1
gen_rate_ARGS := $(GEN_ARGS) +test=rate

TESTS += gen_mixed
gen_mixed_TOP := tb_gen
gen_mixed_DUT := jrb_cliff1
gen_mixed_SEED := 2
gen_mixed_ARGS := $(GEN_ARGS) +test=mixed

TESTS += gen_flush
gen_flush_TOP := tb_gen
gen_flush_DUT := jrb_rand
gen_flush_SEED := 3
gen_flush_ARGS := $(GEN_ARGS) +test=flush

TESTS += gen_rand2q
gen_rand2q_TOP := tb_rand
gen_rand2q_DUT := jrb_rand
gen_rand2q_SEED := 4
gen_rand2q_ARGS := $(GEN_ARGS)

TESTS += gen_reset
gen_reset_TOP := tb_gen
gen_reset_DUT := jrb_cliff1
gen_reset_SEED := 5
gen_reset_ARGS := $(GEN_ARGS) +test=reset

# TWO-QUBIT RB THROUGH THE RANDOMIZER
GEN2_ARGS := $(GEN_ARGS) -f dv/gen/gen2.f

TESTS += gen_rate2
gen_rate2_TOP := tb_gen2
gen_rate2_DUT := jrb_rand
gen_rate2_SEED := 6
gen_rate2_ARGS := $(GEN2_ARGS) +test=rate

TESTS += gen_mixed2
gen_mixed2_TOP := tb_gen2
gen_mixed2_DUT := jrb_cliff2
gen_mixed2_SEED := 7
gen_mixed2_ARGS := $(GEN2_ARGS) +test=mixed
