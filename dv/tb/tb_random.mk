TB_RANDOM_CASES := $(TB_CASES)/stress.vec

.PHONY: random-cases
random-cases: $(TB_RANDOM_CASES)

$(TB_RANDOM_CASES): $(MODEL_SRC) $(MODEL_SCHEDULE)
	$(PYTHON) -m dv.model.stress_cases --out $(TB_CASES)

# mixed random traffic on three seeds, each drawing its own fates, rings and port timing
TB_RANDOM_SEEDS := 1 2 3
TB_RANDOM_TESTS := $(addprefix tb_random_,$(TB_RANDOM_SEEDS))

TESTS += $(TB_RANDOM_TESTS)
COV_SMALL_TESTS += $(TB_RANDOM_TESTS)

.PHONY: $(addprefix run-,$(TB_RANDOM_TESTS))

$(addprefix run-,$(TB_RANDOM_TESTS)): run-tb_random_%: $(TB_SMALL) random-cases
	$(call tb_run,tb_random_$*,$(TB_SMALL),+test=random +cycles=6000000)

run-tb_random_1: TB_SEED := 11
run-tb_random_2: TB_SEED := 23
run-tb_random_3: TB_SEED := 37
