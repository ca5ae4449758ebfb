PYTHON  ?= python3
DV_JOBS ?=
DV_ARGS := $(if $(DV_JOBS),-j $(DV_JOBS))

.PHONY: test-top-large test-top-small throughput throughput-bwd latency

test-top-large:
	$(PYTHON) dv/run_tests.py --build large $(DV_ARGS)

test-top-small:
	$(PYTHON) dv/run_tests.py --build small $(DV_ARGS)

throughput:
	$(PYTHON) dv/run_tests.py --build both --list dv/tests/throughput.list $(DV_ARGS)

# Known-issue entries do not excuse a missed target here.
throughput-bwd:
	$(PYTHON) dv/run_tests.py --build both --list dv/tests/throughput.list --strict \
	  --only tp_bwd_sgd,tp_bwd_adagrad,tp_bwd_beside $(DV_ARGS)

latency:
	$(PYTHON) dv/run_tests.py --build both --list dv/tests/latency.list $(DV_ARGS)
