# LAYOUT
# Units of the large build laid out one at a time, each alone from one config and one SDC. A unit
# of more than about 60,000 cells does not route in 24 GB. Each run has its own work folder and
# generated config under build/pnr, and every run starts from a clean folder.
PNR_DIR   := $(BUILD_DIR)/pnr
PNR_UNITS := emb_csr emb_tdt emb_cq emb_bxp emb_rd

PNR_MAKE = $(MAKE) -S -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath $(PNR_DIR)/$*/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$*)

.PHONY: pnr pnr-runs pnr-report
pnr:
	-$(MAKE) --no-print-directory pnr-runs
	$(PYTHON) syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

# One layout at a time, whatever the -j of the caller, because one takes up to 18 GB.
pnr-runs:
	status=0; \
	for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	exit $$status

pnr-report:
	$(PYTHON) syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

.PHONY: $(addprefix pnr-,$(PNR_UNITS))
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	printf 'EMB_ROOT  = %s\nEMB_BUILD = large\nEMB_UNIT  = %s\ninclude $$(EMB_ROOT)/syn/config.mk\ninclude $$(EMB_ROOT)/syn/pnr_config.mk\n' \
	    $(CURDIR) $* > $(PNR_DIR)/$*/config.mk
	echo "$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn || echo -dirty)" \
	    > $(PNR_DIR)/$*/rtl_commit.txt
	$(PNR_MAKE) finish > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(MAKE) --no-print-directory pnr-sta-$*

# Timing at each corner apart, from the routed design and its extracted parasitics, with the
# area, macro and cell counts. The flow's own reports give the worst slack over both corners.
.PHONY: $(addprefix pnr-sta-,$(PNR_UNITS))
$(addprefix pnr-sta-,$(PNR_UNITS)): pnr-sta-%:
	rm -f $(PNR_DIR)/$*/summary.txt
	EMB_SUMMARY=$(abspath $(PNR_DIR)/$*/summary.txt) \
	    $(PNR_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=7_corners \
	    > $(PNR_DIR)/$*/sta.log 2>&1
	@test -s $(PNR_DIR)/$*/summary.txt || { tail -30 $(PNR_DIR)/$*/sta.log; exit 1; }
