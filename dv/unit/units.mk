PYTHON ?= python3

# Keep the including Makefile's default goal, which the first rule below would take.
UNITS_GOAL := $(.DEFAULT_GOAL)

UNIT_DIR    := build/unit
UNIT_BUILDS := large small
UNIT_SEED   ?= 1
UNIT_JOBS   ?= 4
UNIT_TIMEOUT ?= 600

# Every unit testbench builds for longer than it runs, so testbench and design are
# compiled without optimization.
UNIT_OPT ?= -O0
UNIT_PLUSARGS ?=

# A mutant run puts its object reuse script in front of Verilator here.
UNIT_VERILATOR ?= verilator

# One object per generated file, so that a mutant build can take most of them from here
UNIT_VERILATE = $(UNIT_VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	-Wno-TIMESCALEMOD --x-assign unique --x-initial unique -j $(UNIT_JOBS) --output-groups 0 \
	-CFLAGS $(UNIT_OPT) -CFLAGS -I$(CURDIR)/dv/model \
	-MAKEFLAGS "OPT_FAST=$(UNIT_OPT) OPT_SLOW=$(UNIT_OPT) OPT_GLOBAL=$(UNIT_OPT)" +incdir+rtl/include

UNIT_LEAVES = rtl/common/*.v rtl/fp/*.v

# Bound checkers are picked up when the unit has one.
RED_SOURCES = $(UNIT_LEAVES) rtl/units/emb_red*.v $(wildcard dv/sva/emb_red_sva.sv) \
	dv/unit/red/red_tb.sv dv/unit/red/red_ref.c dv/model/emb_num.c

ROB_SOURCES = $(UNIT_LEAVES) rtl/units/emb_rd.v rtl/units/emb_rob*.v rtl/units/emb_rc*.v rtl/units/emb_fence.v \
	$(wildcard dv/sva/emb_rd_sva.sv dv/sva/emb_rob_sva.sv dv/sva/emb_fence_sva.sv dv/sva/emb_common_sva.sv) dv/unit/rob/rob_tb.sv

RC_SOURCES = $(UNIT_LEAVES) rtl/units/emb_rc*.v $(wildcard dv/sva/emb_rc_sva.sv) dv/unit/rc/rc_tb.sv

BWD_SOURCES = $(UNIT_LEAVES) rtl/units/emb_crd_arb.v rtl/units/emb_bxp*.v rtl/units/emb_bwd*.v \
	$(wildcard dv/sva/emb_bxp_sva.sv dv/sva/emb_bwd_sva.sv dv/sva/emb_common_sva.sv) dv/unit/bwd/bwd_tb.sv \
	dv/unit/bwd/bwd_ref.c dv/model/emb_num.c

CRD_ARB_SOURCES = rtl/common/emb_rr_arb.v rtl/units/emb_crd_arb.v dv/unit/bwd/crd_arb_tb.sv

OPT_SOURCES = $(UNIT_LEAVES) rtl/units/emb_opt*.v rtl/units/emb_out_wr.v rtl/units/emb_fence.v \
	$(wildcard dv/sva/emb_opt_sva.sv dv/sva/emb_fence_sva.sv dv/sva/emb_opt_haz_sva.sv \
	dv/sva/emb_common_sva.sv) dv/unit/opt/opt_tb.sv dv/model/emb_num.c

RSQRT_SOURCES = $(UNIT_LEAVES) dv/unit/opt/rsqrt_tb.sv dv/model/emb_num.c

CQJOB_SOURCES = $(UNIT_LEAVES) rtl/units/emb_cq_job.v $(wildcard dv/sva/emb_cq_sva.sv) \
	dv/unit/cqjob/cqjob_tb.sv

# Every wrapper shape with the macro mapping on. The shapes do not depend on the build.
MACRO_MODELS := $(shell cat dv/macros/models.f)

RAM_SOURCES = +define+EMB_MACROS rtl/common/emb_ram_*.v $(MACRO_MODELS) dv/unit/ram/ram_reference.sv \
	dv/unit/ram/ram_check_1p.sv dv/unit/ram/ram_check_1r1w.sv dv/unit/ram/ram_tb.sv

.PHONY: test-unit-ram test-unit-red test-unit-rob test-unit-rc test-unit-bwd test-unit-opt test-unit-cqjob mutants

# Build and run one unit test in both builds. A failed build or run fails the
# target only after the other build has run too. Tests listed in the unit's
# known_issues.list (test, build or both, reason) report KNOWN instead of FAIL.
# $(1) name, $(2) top module, $(3) sources
define unit_test
	@status=0; \
	for build in $(UNIT_BUILDS); do \
	  dir=$(UNIT_DIR)/$(1)-$$build; mkdir -p $$dir; \
	  if ! $(UNIT_VERILATE) +incdir+rtl/build/$$build --top-module $(2) -Mdir $$dir \
	      -o V$(2) $(3) > $$dir/build.log 2>&1; then \
	    tail -n 20 $$dir/build.log; echo "FAIL $(1) build=$$build (build error, $$dir/build.log)"; \
	    status=1; continue; \
	  fi; \
	  known=$$(awk -v build=$$build '!/^#/ && NF >= 3 && ($$2 == build || $$2 == "both") \
	    { printf "%s%s", sep, $$1; sep = "," }' dv/unit/$(1)/known_issues.list 2>/dev/null); \
	  timeout $(UNIT_TIMEOUT) $$dir/V$(2) +seed=$(UNIT_SEED) +verilator+rand+reset+2 \
	    +verilator+seed+$(UNIT_SEED) +known=$$known $(UNIT_PLUSARGS) > $$dir/run.log 2>&1; rc=$$?; \
	  grep -E '^(PASS|FAIL|KNOWN|METRIC|known|  |[0-9]+ passed)|Error|Assertion' $$dir/run.log; \
	  if [ $$rc -ne 0 ]; then echo "FAIL $(1) build=$$build (exit $$rc, $$dir/run.log)"; status=1; fi; \
	done; \
	exit $$status
endef

test-unit-ram: UNIT_BUILDS = large
test-unit-ram:
	$(call unit_test,ram,ram_tb,$(RAM_SOURCES))

test-unit-red:
	$(call unit_test,red,red_tb,$(RED_SOURCES))

test-unit-rob:
	$(call unit_test,rob,rob_tb,$(ROB_SOURCES))

test-unit-rc:
	$(call unit_test,rc,rc_tb,$(RC_SOURCES))
test-unit-bwd:
	$(call unit_test,bwd,crd_arb_tb,$(CRD_ARB_SOURCES))
	$(call unit_test,bwd,bwd_tb,$(BWD_SOURCES))
test-unit-opt:
	$(call unit_test,opt,rsqrt_tb,$(RSQRT_SOURCES))
	$(call unit_test,opt,opt_tb,$(OPT_SOURCES))

test-unit-cqjob:
	$(call unit_test,cqjob,cqjob_tb,$(CQJOB_SOURCES))

# MUTANTS
mutants:
	bash dv/mutants/run.sh

.DEFAULT_GOAL := $(UNITS_GOAL)
