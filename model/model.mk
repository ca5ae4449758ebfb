# MURPHI MODELS
MODEL_DIR     := $(BUILD_DIR)/model
MODEL_SOURCES := model/cache_life.m model/rc_pipe.m
MODEL_PLANTED := model/planted.tsv

.PHONY: model
model:
	@passed=0; failed=0; \
	for m in $(MODEL_SOURCES); do \
	    if model/check.sh $$m $(MODEL_DIR); then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	while IFS='	' read -r file edit what; do \
	    case "$$file" in ''|'#'*) continue ;; esac; \
	    if model/check.sh model/$$file $(MODEL_DIR) "$$edit"; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done < $(MODEL_PLANTED); \
	echo "model: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
