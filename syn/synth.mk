# SYNTHESIS
# Large build unit by unit, small build whole. Each run has its own work folder and generated
# config under build/synth, and every run starts from a clean folder.
SYNTH_DIR   := $(BUILD_DIR)/synth
SYNTH_LARGE := emb_cq emb_idx emb_tdt emb_csr emb_rd emb_rc emb_rob emb_deq emb_red emb_out emb_crd_arb \
               emb_bxp emb_bwd emb_opt emb_slice
SYNTH_SMALL := emb_top
SYNTH_RUNS  := $(addprefix large/,$(SYNTH_LARGE)) $(addprefix small/,$(SYNTH_SMALL))

# These units keep their module hierarchy through synthesis, so ABC maps each module once instead
# of the flat unit, which ran for over an hour without finishing.
SYNTH_HIER  := emb_idx emb_rc emb_red emb_out emb_bwd emb_opt emb_slice emb_top

ORFS_MAKE = $(MAKE) -S -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(abspath $(SYNTH_DIR)/$*/config.mk) WORK_HOME=$(abspath $(SYNTH_DIR)/$*)

.PHONY: synth synth-runs synth-report
synth:
	-$(MAKE) -k synth-runs
	$(PYTHON) syn/report.py $(addprefix $(SYNTH_DIR)/,$(SYNTH_RUNS))

synth-runs: $(addprefix synth-,$(SYNTH_RUNS))

synth-report:
	$(PYTHON) syn/report.py $(addprefix $(SYNTH_DIR)/,$(SYNTH_RUNS))

.PHONY: $(addprefix synth-,$(SYNTH_RUNS))
$(addprefix synth-,$(SYNTH_RUNS)): synth-%:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
	rm -rf $(SYNTH_DIR)/$*
	mkdir -p $(SYNTH_DIR)/$*/sta
	printf 'EMB_ROOT  = %s\nEMB_BUILD = %s\nEMB_UNIT  = %s\ninclude $$(EMB_ROOT)/syn/config.mk\n' \
	    $(CURDIR) $(word 1,$(subst /, ,$*)) $(word 2,$(subst /, ,$*)) > $(SYNTH_DIR)/$*/config.mk
	$(if $(filter $(word 2,$(subst /, ,$*)),$(SYNTH_HIER)),echo 'export SYNTH_HIERARCHICAL = 1' >> $(SYNTH_DIR)/$*/config.mk)
	echo "$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl || echo -dirty)" \
	    > $(SYNTH_DIR)/$*/rtl_commit.txt
	$(ORFS_MAKE) synth > $(SYNTH_DIR)/$*/flow.log 2>&1 || { tail -30 $(SYNTH_DIR)/$*/flow.log; exit 1; }
	$(MAKE) --no-print-directory sta-$*

.PHONY: $(addprefix sta-,$(SYNTH_RUNS))
$(addprefix sta-,$(SYNTH_RUNS)): sta-%:
	mkdir -p $(SYNTH_DIR)/$*/sta
	EMB_UNIT=$(word 2,$(subst /, ,$*)) EMB_BUILD=$(word 1,$(subst /, ,$*)) \
	EMB_STA_DIR=$(SYNTH_DIR)/$*/sta \
	EMB_NETLIST=$(SYNTH_DIR)/$*/results/asap7/$(word 2,$(subst /, ,$*))/base/1_2_yosys.v \
	SDC_FILE=syn/emb.sdc \
	LIB_FILES="$$($(ORFS_MAKE) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	    sta -no_init -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/$*/sta/sta.log 2>&1 \
	    || { tail -30 $(SYNTH_DIR)/$*/sta/sta.log; exit 1; }
