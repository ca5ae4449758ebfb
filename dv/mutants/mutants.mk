# Keep the including Makefile's default goal, which the first rule below would take.
MUTANTS_GOAL := $(.DEFAULT_GOAL)

MUTANT_TOP_LOCK ?=

.PHONY: mutants-top mutants-slow

# The top-level rows alone, for a local run beside other work. make mutants runs them too.
mutants-top:
	MUTANT_TOP_LOCK="$(MUTANT_TOP_LOCK)" bash dv/mutants/run.sh --top

# The rows of dv/mutants/slow.tsv, which make mutants leaves out to keep CI on two cores
# within its time. Each must still be killed, proved or waived here.
mutants-slow:
	MUTANT_TOP_LOCK="$(MUTANT_TOP_LOCK)" bash dv/mutants/run.sh --slow

.DEFAULT_GOAL := $(MUTANTS_GOAL)
