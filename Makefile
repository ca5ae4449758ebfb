# Euclase-EMB build and check targets.

PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
BUILDS    := large small
BUILD_DIR := build

.PHONY: all lint elab test help
all: lint elab test

help:
	@echo "lint   Verilator -Wall and slang on both builds"
	@echo "elab   Yosys elaboration checks on both builds"
	@echo "test   numerics cross-check, unit and top-level tests"
	@echo "throughput  forward and backward throughput runs against the targets"
	@echo "throughput-bwd  backward throughput (0.6 of one port's write beats) and forward beside backward"
	@echo "latency     cache-hit bag latency, large build limit 48 cycles, small build reported"
	@echo "mutants     planted one-line faults against their tests"
	@echo "mutants-top planted faults of the units tested only at the top level, against their test lists"
	@echo "mutants-slow planted faults with the slowest proofs, left out of make mutants (not in CI)"
	@echo "model       Murphi models of the row cache, checked with rumur"
	@echo "synth       ASAP7 synthesis and slow-corner timing of every unit and port slice of both builds"
	@echo "sta-top     slow-corner timing of the assembled emb_top from the netlists of make synth"
	@echo "test-macros unit and top-level tests with the RAM macro mapping (EMB_MACROS)"
	@echo "gls         synthesized netlists: reset from X in Icarus and one top-level test"

# LINT
LINT_TARGETS := $(addprefix lint-,$(BUILDS))

lint: $(LINT_TARGETS)

lint-%:
	$(VERILATOR) --lint-only -Wall --top-module emb_top -f rtl/emb_$*.f
	$(SLANG) --quiet --top emb_top -f rtl/emb_$*.f

# ELABORATION
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

elab: $(ELAB_TARGETS)

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl -- rtl/emb_$*.f

# TESTS
include dv/unit.mk
include dv/unit/units.mk
include dv/dv.mk
include model/model.mk
include syn/synth.mk
include syn/top.mk
include syn/pnr.mk
include dv/macros/macros.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/coverage.mk
include dv/gls/gls.mk

test: crosscheck test-unit-ram test-unit-red test-unit-rob test-unit-rc test-unit-bwd test-unit-opt test-unit-cqjob test-top-large test-top-small
