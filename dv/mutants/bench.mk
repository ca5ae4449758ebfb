include dv/unit/units.mk

MUTANT_BENCH   ?=
MUTANT_TOP     ?=
MUTANT_SOURCES ?=

.PHONY: mutant-bench mutant-sources

mutant-bench:
	$(call unit_test,$(MUTANT_BENCH),$(MUTANT_TOP),$($(MUTANT_SOURCES)))

mutant-sources:
	@echo $($(MUTANT_SOURCES))
