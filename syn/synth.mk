# SYNTHESIS
# A run is <build>/<unit>, with its own work folder and generated config under build/synth, and it
# starts from a clean folder. The small build is not synthesized whole, because that run never
# finished, and its units and slice take its place.
SYNTH_DIR   := $(BUILD_DIR)/synth
SYNTH_UNITS := emb_crd_arb emb_csr emb_tdt emb_cq emb_rd emb_bxp emb_rob emb_idx emb_deq emb_rc \
               emb_out emb_red emb_opt emb_bwd emb_slice
SYNTH_LARGE := $(addprefix large/,$(SYNTH_UNITS))
SYNTH_SMALL := $(addprefix small/,$(SYNTH_UNITS))
SYNTH_RUNS  := $(SYNTH_LARGE) $(SYNTH_SMALL)

# These runs keep their module hierarchy through synthesis, so ABC maps each module alone. The
# flat mapping of these large units ran for over an hour without finishing. The small emb_idx and
# emb_out, expected under 80,000 cells, are mapped flat. Nothing is buffered across a kept
# module's ports.
SYNTH_HIER  := $(addprefix large/,emb_idx emb_rc emb_out emb_red emb_opt emb_bwd emb_slice) \
               $(addprefix small/,emb_rc emb_red emb_opt emb_bwd emb_slice)

# Runs of more than 400,000 cells, the small ones by estimate, take one lock, so that only one of
# them synthesizes at a time whatever the -j of the caller.
SYNTH_BIG   := $(addprefix large/,emb_red emb_opt emb_bwd emb_slice) \
               $(addprefix small/,emb_opt emb_bwd emb_slice)
SYNTH_LOCK  := $(SYNTH_DIR)/big.lock

SYNTH_REPORT_ARGS ?=

ORFS_MAKE = $(MAKE) -S -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(abspath $(SYNTH_DIR)/$*/config.mk) WORK_HOME=$(abspath $(SYNTH_DIR)/$*)

# Queries of the flow's variables call make by name, because a recipe line that holds $(MAKE)
# runs even under make -n.
LIB_QUERY = make -s --no-print-directory -f $(FLOW_HOME)/Makefile print-LIB_FILES \
            DESIGN_CONFIG=$(abspath $(1)) | sed -n 's/^LIB_FILES: //p'

synth_build = $(word 1,$(subst /, ,$*))
synth_unit  = $(word 2,$(subst /, ,$*))

.PHONY: synth synth-runs synth-report synth-large-runs synth-small-runs synth-large-report \
        synth-small-report
synth:
	-$(MAKE) -k synth-runs
	$(PYTHON) syn/report.py $(SYNTH_REPORT_ARGS) $(addprefix $(SYNTH_DIR)/,$(SYNTH_RUNS))

synth-runs: synth-large-runs synth-small-runs

synth-large-runs: $(addprefix synth-,$(SYNTH_LARGE))

synth-small-runs: $(addprefix synth-,$(SYNTH_SMALL))

synth-report:
	$(PYTHON) syn/report.py $(SYNTH_REPORT_ARGS) $(addprefix $(SYNTH_DIR)/,$(SYNTH_RUNS))

synth-large-report:
	$(PYTHON) syn/report.py $(SYNTH_REPORT_ARGS) $(addprefix $(SYNTH_DIR)/,$(SYNTH_LARGE))

synth-small-report:
	$(PYTHON) syn/report.py $(SYNTH_REPORT_ARGS) $(addprefix $(SYNTH_DIR)/,$(SYNTH_SMALL))

# ONE RUN
# The run records the last commit that changed rtl/, marked dirty if rtl/ differs from it.
.PHONY: $(addprefix synth-,$(SYNTH_RUNS))
$(addprefix synth-,$(SYNTH_RUNS)): synth-%:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
	rm -rf $(SYNTH_DIR)/$*
	mkdir -p $(SYNTH_DIR)/$*/sta
	printf 'EMB_ROOT  = %s\nEMB_BUILD = %s\nEMB_UNIT  = %s\ninclude $$(EMB_ROOT)/syn/config.mk\n' \
	    $(CURDIR) $(synth_build) $(synth_unit) > $(SYNTH_DIR)/$*/config.mk
	$(if $(filter $*,$(SYNTH_HIER)),echo 'export SYNTH_HIERARCHICAL = 1' >> $(SYNTH_DIR)/$*/config.mk)
	echo "$$(git log -1 --format=%H -- rtl)$$(test -z "$$(git status --porcelain -- rtl)" || echo -dirty)" \
	    > $(SYNTH_DIR)/$*/rtl_commit.txt
	$(if $(filter $*,$(SYNTH_BIG)),mkdir -p $(SYNTH_DIR) && flock $(SYNTH_LOCK)) \
	    $(MAKE) --no-print-directory synth-flow-$*

.PHONY: $(addprefix synth-flow-,$(SYNTH_RUNS))
$(addprefix synth-flow-,$(SYNTH_RUNS)): synth-flow-%:
	$(ORFS_MAKE) synth > $(SYNTH_DIR)/$*/flow.log 2>&1 || { tail -30 $(SYNTH_DIR)/$*/flow.log; exit 1; }
	$(MAKE) --no-print-directory sta-$*

.PHONY: $(addprefix sta-,$(SYNTH_RUNS))
$(addprefix sta-,$(SYNTH_RUNS)): sta-%:
	rm -rf $(SYNTH_DIR)/$*/sta
	mkdir -p $(SYNTH_DIR)/$*/sta
	EMB_UNIT=$(synth_unit) EMB_BUILD=$(synth_build) \
	EMB_STA_DIR=$(SYNTH_DIR)/$*/sta \
	EMB_NETLIST=$(SYNTH_DIR)/$*/results/asap7/$(synth_unit)/base/1_2_yosys.v \
	SDC_FILE=syn/emb.sdc \
	LIB_FILES="$$($(call LIB_QUERY,$(SYNTH_DIR)/$*/config.mk))" \
	    sta -no_init -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/$*/sta/sta.log 2>&1 \
	    || { tail -30 $(SYNTH_DIR)/$*/sta/sta.log; exit 1; }

# NAMED PATHS OF ONE RUN
# The worst path through each pin list of STA_PATHS in the netlist of a run, with the SDC of the
# run. The run folder is only read, and the reports go to build/sta_paths/<build>/<unit>.
STA_PATHS ?= syn/slice_paths.txt
PATHS_DIR := $(BUILD_DIR)/sta_paths

.PHONY: $(addprefix sta-paths-,$(SYNTH_RUNS))
$(addprefix sta-paths-,$(SYNTH_RUNS)): sta-paths-%:
	rm -rf $(PATHS_DIR)/$*
	mkdir -p $(PATHS_DIR)/$*
	cp $(SYNTH_DIR)/$*/rtl_commit.txt $(PATHS_DIR)/$*/
	EMB_UNIT=$(synth_unit) EMB_STA_DIR=$(PATHS_DIR)/$* EMB_STA_PATHS=$(STA_PATHS) \
	EMB_NETLIST=$(SYNTH_DIR)/$*/results/asap7/$(synth_unit)/base/1_2_yosys.v \
	SDC_FILE=syn/emb.sdc \
	LIB_FILES="$$($(call LIB_QUERY,$(SYNTH_DIR)/$*/config.mk))" \
	    /usr/bin/time -v -o $(PATHS_DIR)/$*/sta_time.txt \
	    sta -no_init -no_splash -exit syn/sta_paths.tcl > $(PATHS_DIR)/$*/sta.log 2>&1 \
	    || { tail -30 $(PATHS_DIR)/$*/sta.log; exit 1; }
	cat $(PATHS_DIR)/$*/paths.txt
