# Keep the including Makefile's default goal, which the first rule below would take.
MACROS_GOAL := $(.DEFAULT_GOAL)

MACRO_UNIT_DIR := build/macros/unit
MACRO_UNITS := rob rc red bwd opt cqjob

.PHONY: lint-macros test-macros $(addprefix test-macros-unit-,$(MACRO_UNITS)) \
	test-macros-top test-macros-short test-macros-short-top flops

# LINT WITH THE MACROS
lint-macros: $(addprefix lint-macros-,$(BUILDS))

lint-macros-%:
	$(VERILATOR) --lint-only -Wall --top-module emb_top -f dv/macros/emb_$*.f
	$(SLANG) --quiet --top emb_top -f dv/macros/emb_$*.f

# UNIT AND TOP-LEVEL TESTS WITH THE MACROS
test-macros-unit-%: UNIT_VERILATE += +define+EMB_MACROS $(MACRO_MODELS)
test-macros-unit-%: UNIT_DIR := $(MACRO_UNIT_DIR)

test-macros-unit-rob:
	$(call unit_test,rob,rob_tb,$(ROB_SOURCES))

test-macros-unit-rc:
	$(call unit_test,rc,rc_tb,$(RC_SOURCES))

test-macros-unit-red:
	$(call unit_test,red,red_tb,$(RED_SOURCES))

test-macros-unit-bwd:
	$(call unit_test,bwd,bwd_tb,$(BWD_SOURCES))

test-macros-unit-opt:
	$(call unit_test,opt,opt_tb,$(OPT_SOURCES))

test-macros-unit-cqjob:
	$(call unit_test,cqjob,cqjob_tb,$(CQJOB_SOURCES))

# Builds in build/<build>-macros, beside the folders of test-top-large and test-top-small.
test-macros-top:
	$(PYTHON) dv/run_tests.py --build both --list dv/tests/macros.list \
	  --flist 'dv/macros/emb_{build}.f' --dir '{build}-macros' $(DV_ARGS)

test-macros: test-unit-ram lint-macros $(addprefix test-macros-unit-,$(MACRO_UNITS)) test-macros-top

# SHORT RUN WITH THE MACROS
# One test of each unit testbench below and the tests of dv/tests/macros_short.list, on both
# builds unless MACRO_SHORT_BUILD names one. The models return random data after a cycle without a read, so a unit that takes its
# read word later than the cycle after the read fails here. The emb_rc testbench runs in
# test-macros only, to keep this run short.
MACRO_SHORT_UNITS := rob red bwd opt cqjob

# CI runs the large build only (MACRO_SHORT_BUILD=large). Every array that the small build
# takes from macros is taken from macros on the large build too, and the small build's share
# would add a top-level build and five unit builds.
MACRO_SHORT_BUILD ?= both

test-macros-short: MACRO_SHORT = 1
test-macros-short: UNIT_BUILDS = $(if $(filter both,$(MACRO_SHORT_BUILD)),large small,$(MACRO_SHORT_BUILD))
test-macros-short: $(addprefix test-macros-unit-,$(MACRO_SHORT_UNITS)) test-macros-short-top

test-macros-unit-rob: UNIT_PLUSARGS = $(if $(MACRO_SHORT),+test=random_mix)
test-macros-unit-red: UNIT_PLUSARGS = $(if $(MACRO_SHORT),+test=random_mix)
test-macros-unit-bwd: UNIT_PLUSARGS = $(if $(MACRO_SHORT),+test=bwd_segments)
test-macros-unit-opt: UNIT_PLUSARGS = $(if $(MACRO_SHORT),+test=adagrad)
test-macros-unit-cqjob: UNIT_PLUSARGS = $(if $(MACRO_SHORT),+test=cqjob_held)

# Uses the folders of test-macros-top. Its few short tests run for less time than the
# design's code takes to optimize, so that code is compiled at -O0.
test-macros-short-top:
	$(PYTHON) dv/run_tests.py --build $(MACRO_SHORT_BUILD) --list dv/tests/macros_short.list \
	  --flist 'dv/macros/emb_{build}.f' --dir '{build}-macros' --opt=-O0 $(DV_ARGS)

# FLOP STRUCTURES
# Each unit of the large build alone, as make synth takes it, with the macros as black boxes.
FLOPS_DIR := build/flops
FLOPS_UNITS := emb_cq emb_idx emb_tdt emb_csr emb_rd emb_rc emb_rob emb_deq emb_red emb_out \
	emb_bxp emb_bwd emb_opt
FLOPS_FILES := $(shell grep -v -e '^+' -e '^\#' -e '^ *$$' rtl/emb_large.f) $(MACRO_MODELS)
FLOPS_INCDIRS := $(patsubst +incdir+%,-I %,$(shell grep '^+incdir+' rtl/emb_large.f))
FLOPS_BLACKBOXES := $(foreach model,$(filter dv/macros/fake%,$(MACRO_MODELS)), \
	--blackboxed-module $(basename $(notdir $(model))))

flops:
	@mkdir -p $(FLOPS_DIR)
	@for unit in $(FLOPS_UNITS); do \
	  yosys -q -p "read_slang -D EMB_MACROS $(FLOPS_BLACKBOXES) $(FLOPS_INCDIRS) --top $$unit \
	    $(FLOPS_FILES); hierarchy -top $$unit; proc; opt -fast; memory -nomap; \
	    write_json $(FLOPS_DIR)/$$unit.json" || { echo "FAIL flops $$unit"; exit 1; }; \
	done
	$(PYTHON) dv/macros/flops.py $(addprefix $(FLOPS_DIR)/,$(addsuffix .json,$(FLOPS_UNITS)))

.DEFAULT_GOAL := $(MACROS_GOAL)
