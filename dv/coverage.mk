.PHONY: coverage

coverage:
	$(PYTHON) dv/coverage.py --build both $(DV_ARGS)
