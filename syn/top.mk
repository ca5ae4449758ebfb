# ASSEMBLED DESIGN
# emb_top is timed from the unit netlists of make synth. Its own logic (emb_top, emb_ctl and
# emb_rst_sync) is the glue run <build>/emb_top, synthesized with these units as black boxes.
TOP_UNITS := emb_csr emb_tdt emb_cq emb_crd_arb emb_idx emb_bxp emb_bwd emb_opt emb_slice emb_out
TOP_DIR   := $(BUILD_DIR)/sta_top
TOP_PATHS := syn/top_paths.txt

GLUE_MAKE = $(MAKE) -S -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(abspath $(SYNTH_DIR)/$*/emb_top/config.mk) \
            WORK_HOME=$(abspath $(SYNTH_DIR)/$*/emb_top)

.PHONY: sta-top $(addprefix sta-top-,$(BUILDS)) $(addsuffix /emb_top,$(addprefix synth-,$(BUILDS)))
sta-top: $(addprefix sta-top-,$(BUILDS))

# GLUE RUN
# Only the flow's Yosys step runs, because the netlist does not link without its units.
$(addsuffix /emb_top,$(addprefix synth-,$(BUILDS))): synth-%/emb_top:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
	rm -rf $(SYNTH_DIR)/$*/emb_top
	mkdir -p $(SYNTH_DIR)/$*/emb_top
	printf 'EMB_ROOT  = %s\nEMB_BUILD = %s\nEMB_UNIT  = emb_top\ninclude $$(EMB_ROOT)/syn/config.mk\nexport SYNTH_BLACKBOXES = %s\n' \
	    $(CURDIR) $* "$(TOP_UNITS)" > $(SYNTH_DIR)/$*/emb_top/config.mk
	echo "$$(git log -1 --format=%H -- rtl)$$(test -z "$$(git status --porcelain -- rtl)" || echo -dirty)" \
	    > $(SYNTH_DIR)/$*/emb_top/rtl_commit.txt
	$(GLUE_MAKE) $(abspath $(SYNTH_DIR)/$*/emb_top)/results/asap7/emb_top/base/1_2_yosys.v \
	    > $(SYNTH_DIR)/$*/emb_top/flow.log 2>&1 || { tail -30 $(SYNTH_DIR)/$*/emb_top/flow.log; exit 1; }

# TIMING
# The netlists are checked against the RTL and copied with their module names prefixed by unit,
# then OpenSTA links the whole design.
$(addprefix sta-top-,$(BUILDS)): sta-top-%:
	rm -rf $(TOP_DIR)/$*
	mkdir -p $(TOP_DIR)/$*/netlists
	$(PYTHON) syn/top_prepare.py --build $* --synth-dir $(SYNTH_DIR) --out $(TOP_DIR)/$* $(TOP_UNITS)
	EMB_BUILD=$* EMB_STA_DIR=$(TOP_DIR)/$* SDC_FILE=syn/emb.sdc EMB_STA_PATHS=$(TOP_PATHS) \
	LIB_FILES="$$($(call LIB_QUERY,$(SYNTH_DIR)/$*/emb_top/config.mk))" \
	    /usr/bin/time -v -o $(TOP_DIR)/$*/sta_time.txt \
	    sta -no_init -no_splash -exit syn/sta_top.tcl > $(TOP_DIR)/$*/sta.log 2>&1 \
	    || { tail -30 $(TOP_DIR)/$*/sta.log; exit 1; }
	$(PYTHON) syn/top_report.py --paths $(TOP_PATHS) $(TOP_DIR)/$*

# INTERFACE MODELS
# The same design with each unit cut down to its interface logic, and the units listed in
# STA_TOP_MODELS replaced by extracted timing models. STA_TOP_EXACT names instances of a modelled
# unit that keep their interface logic instead. The unit runs time the paths inside each unit.
STA_TOP_MODELS     ?= emb_slice
STA_TOP_EXACT      ?=
STA_TOP_MARGIN     := 10

# Input slew (ps) at which each build's models are written. The report fails when a model input
# sees more. In the large build the broadcasts into the four slices (ver_dead of emb_tdt above
# all) are nets that synthesis leaves unbuffered and reach 525.4 ps, so its models are written at
# 560 ps, which is pessimistic for the other inputs.
STA_TOP_SLEW_large := 560
STA_TOP_SLEW_small := 160
STA_TOP_MODEL_SLEW ?= $(STA_TOP_SLEW_$*)
TOP_MODEL_DIR      := $(BUILD_DIR)/sta_top_model

.PHONY: $(addprefix sta-top-model-,$(BUILDS)) $(addprefix sta-top-compare-,$(BUILDS))
$(addprefix sta-top-model-,$(BUILDS)): sta-top-model-%:
	rm -rf $(TOP_MODEL_DIR)/$*
	mkdir -p $(TOP_MODEL_DIR)/$*/netlists
	$(PYTHON) syn/top_prepare.py --build $* --synth-dir $(SYNTH_DIR) --out $(TOP_MODEL_DIR)/$* $(TOP_UNITS)
	LIB_FILES="$$($(call LIB_QUERY,$(SYNTH_DIR)/$*/emb_top/config.mk))" && \
	SDC_FILE=syn/emb.sdc /usr/bin/time -v -o $(TOP_MODEL_DIR)/$*/prepare_time.txt \
	    $(PYTHON) syn/top_ilm.py --dir $(TOP_MODEL_DIR)/$* --models "$(STA_TOP_MODELS)" \
	    --exact "$(STA_TOP_EXACT)" --model-slew $(STA_TOP_MODEL_SLEW) $$LIB_FILES && \
	EMB_BUILD=$* EMB_STA_DIR=$(TOP_MODEL_DIR)/$* SDC_FILE=syn/emb.sdc EMB_STA_PATHS=$(TOP_PATHS) \
	    LIB_FILES="$$LIB_FILES" \
	    /usr/bin/time -v -o $(TOP_MODEL_DIR)/$*/sta_time.txt \
	    sta -no_init -no_splash -exit syn/sta_top.tcl > $(TOP_MODEL_DIR)/$*/sta.log 2>&1 \
	    || { tail -30 $(TOP_MODEL_DIR)/$*/sta.log; exit 1; }
	$(PYTHON) syn/top_report.py --paths $(TOP_PATHS) --margin $(STA_TOP_MARGIN) --model-slew $(STA_TOP_MODEL_SLEW) \
	    $(TOP_MODEL_DIR)/$*
	$(PYTHON) syn/report.py --mixed-commits $(addprefix $(SYNTH_DIR)/$*/,$(TOP_UNITS))

# Every boundary pin of the model run against the full run of the same netlists. Where the full
# run does not fit in memory, STA_TOP_REFERENCE can name a kept model run with more units exact.
STA_TOP_REFERENCE ?= $(TOP_DIR)/$*

$(addprefix sta-top-compare-,$(BUILDS)): sta-top-compare-%:
	$(PYTHON) syn/top_compare.py --margin $(STA_TOP_MARGIN) $(STA_TOP_REFERENCE) $(TOP_MODEL_DIR)/$*
