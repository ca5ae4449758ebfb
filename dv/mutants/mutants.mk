# Keep the including Makefile's default goal, which the first rule below would take.
MUTANTS_GOAL := $(.DEFAULT_GOAL)

MUTANT_TOP_LOCK ?=

.PHONY: mutants-top

# The top-level rows alone, for a local run beside other work. make mutants runs them too.
mutants-top:
	MUTANT_TOP_LOCK="$(MUTANT_TOP_LOCK)" bash dv/mutants/run.sh --top

.DEFAULT_GOAL := $(MUTANTS_GOAL)
