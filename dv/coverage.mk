.PHONY: coverage

# Unit testbench builds take the coverage flags when dv/coverage.py sets COV_UNIT.
UNIT_VERILATE += $(if $(COV_UNIT),--coverage-line) $(if $(COV_TOGGLE),--coverage-toggle)

coverage:
	$(PYTHON) dv/coverage.py --build both --units --toggle --report doc/coverage_report.txt $(DV_ARGS)
