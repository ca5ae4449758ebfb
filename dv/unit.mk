PYTHON ?= python3

CROSSCHECK_DIR := build/crosscheck
CROSSCHECK_MODEL_FLAGS := -O2 -ffp-contract=off -fPIC -Wall -Wextra -Werror
CROSSCHECK_REGS_FLAGS := -Wall -Wextra -Wpedantic -Werror -Isw

# Keep the including Makefile's default goal, which the first rule below would take.
CROSSCHECK_GOAL := $(.DEFAULT_GOAL)

.PHONY: crosscheck
crosscheck: $(CROSSCHECK_DIR)/libemb_num.so $(CROSSCHECK_DIR)/emb_num_cxx.o \
            $(CROSSCHECK_DIR)/regs_check.o $(CROSSCHECK_DIR)/regs_check_cxx.o
	$(PYTHON) dv/model/crosscheck.py $(CROSSCHECK_DIR)

$(CROSSCHECK_DIR)/libemb_num.so: dv/model/emb_num.c dv/model/emb_num.h
	@mkdir -p $(@D)
	$(CC) $(CROSSCHECK_MODEL_FLAGS) -shared $< -o $@

# the testbench compiles the model as C++
$(CROSSCHECK_DIR)/emb_num_cxx.o: dv/model/emb_num.c dv/model/emb_num.h
	@mkdir -p $(@D)
	$(CXX) -x c++ -std=c++11 $(CROSSCHECK_MODEL_FLAGS) -c $< -o $@

$(CROSSCHECK_DIR)/regs_check.o: dv/model/regs_check.c sw/emb_regs.h
	@mkdir -p $(@D)
	$(CC) -std=c11 $(CROSSCHECK_REGS_FLAGS) -c $< -o $@

$(CROSSCHECK_DIR)/regs_check_cxx.o: dv/model/regs_check.c sw/emb_regs.h
	@mkdir -p $(@D)
	$(CXX) -x c++ -std=c++11 $(CROSSCHECK_REGS_FLAGS) -c $< -o $@

.DEFAULT_GOAL := $(CROSSCHECK_GOAL)
