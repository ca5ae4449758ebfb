# GATE-LEVEL SIMULATION
# Netlists come from the run folders of make synth, build/synth/<build>/<unit> unless
# GLS_SYNTH_DIR names another root. The cell models are read from the ASAP7 platform in place.
GLS_SYNTH_DIR ?= $(SYNTH_DIR)
GLS_BUILD     ?= small
GLS_RUNS      ?= $(addprefix $(GLS_SYNTH_DIR)/$(GLS_BUILD)/,$(SYNTH_UNITS))
GLS_DIR       := $(BUILD_DIR)/gls
GLS_MEMORY    ?= 10000000
GLS_CELL_DIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     := $(addprefix $(GLS_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
                 OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v SEQ_RVT_TT_220101.v)
GLS_MODELS    := $(MACRO_MODELS)

# The small build's top with every unit below taken from its netlist. emb_top, emb_ctl and
# emb_rst_sync stay RTL, because they are not synthesized alone.
GLS_TOP_ALL   := emb_crd_arb emb_csr emb_tdt emb_cq emb_idx emb_bxp emb_bwd emb_opt emb_out emb_slice
GLS_TOP_UNITS ?= $(GLS_TOP_ALL)
GLS_TOP_RUNS  ?= $(addprefix $(GLS_SYNTH_DIR)/small/,$(GLS_TOP_UNITS))
GLS_TOP_TEST  ?= latency
GLS_TOP_NAME  ?= small-gls
GLS_TOP_DIR   := $(GLS_DIR)/$(GLS_TOP_NAME)
GLS_TOP_ARGS  ?= -j 4

.PHONY: gls gls-reset gls-top gls-top-files gls-cells
gls:
	@status=0; \
	$(MAKE) --no-print-directory gls-reset || status=1; \
	$(MAKE) --no-print-directory gls-top || status=1; \
	exit $$status

gls-cells:
	@test -d "$(GLS_CELL_DIR)" || { echo "FAIL gls: FLOW_HOME holds no ASAP7 cell models"; exit 1; }

# RESET FROM X
gls-reset: gls-cells
	ulimit -v $(GLS_MEMORY) && $(PYTHON) dv/gls/gls.py reset --out $(GLS_DIR)/reset \
	  $(addprefix --cell ,$(GLS_CELLS)) $(addprefix --model ,$(GLS_MODELS)) $(GLS_RUNS)

# TOP-LEVEL TEST
# The unit checkers and the monitor of emb_tb read signals inside the units, so they are left out.
gls-top-files: gls-cells
	rm -rf $(GLS_TOP_DIR)
	$(PYTHON) dv/gls/gls.py top --out $(GLS_TOP_DIR) --rtl-flist rtl/emb_small.f \
	  $(addprefix --unit ,$(GLS_TOP_ALL)) $(addprefix --cell ,$(GLS_CELLS)) \
	  $(addprefix --model ,$(GLS_MODELS)) $(GLS_TOP_RUNS)

gls-top: gls-top-files
	ulimit -v $(GLS_MEMORY) && $(PYTHON) dv/run_tests.py --build small --only $(GLS_TOP_TEST) \
	  --flist $(GLS_TOP_DIR)/top.f --dir $(GLS_TOP_NAME) --no-sva --no-monitor $(GLS_TOP_ARGS)
