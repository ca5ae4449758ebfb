PYTHON ?= python3

# Keep the including Makefile's default goal, which the first rule below would take.
FORMAL_GOAL := $(.DEFAULT_GOAL)

FORMAL_JOBS            ?= 2
FORMAL_TIMEOUT         ?= 900
FORMAL_RELEASE_TIMEOUT ?= 2400

.PHONY: formal formal-release

# Both fail on any failed, undecided or timed-out proof and on a missing tool.
formal:
	$(PYTHON) dv/formal/run_formal.py --set ci -j $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

formal-release:
	$(PYTHON) dv/formal/run_formal.py --set release -j $(FORMAL_JOBS) --timeout $(FORMAL_RELEASE_TIMEOUT)

.DEFAULT_GOAL := $(FORMAL_GOAL)
