# Keep the including Makefile's default goal, which the first rule below would take.
MUTANTS_GOAL := $(.DEFAULT_GOAL)

MUTANT_TOP_LOCK ?=

.PHONY: mutants-top

# Every row rebuilds the top-level testbench, so this target stays out of make test and CI.
mutants-top:
	MUTANT_TOP_LOCK="$(MUTANT_TOP_LOCK)" bash dv/mutants/run.sh --top

.DEFAULT_GOAL := $(MUTANTS_GOAL)
