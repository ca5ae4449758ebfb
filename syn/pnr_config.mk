# CONSTRAINTS
export SDC_FILE = $(EMB_ROOT)/syn/pnr.sdc

# FLOORPLAN
# The core is sized from the synthesized area, macros included. emb_cq holds 17 register-file
# macros in under 50,000 cells, and at 40% its global routing overflowed around them, so it gets
# a larger core.
export CORE_UTILIZATION  = 40
ifeq ($(EMB_UNIT),emb_cq)
export CORE_UTILIZATION  = 30
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2

# PLACEMENT
# Global placement aims just above the lowest density that fits, which leaves room for the
# buffers of timing repair and for routing.
export PLACE_DENSITY_LB_ADDON = 0.20

# CLOCK TREE
# Timing repair after the tree runs in syn/pnr_cts.tcl, once the port clock has its latency.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(EMB_ROOT)/syn/pnr_cts.tcl

# RUN
# Three threads, so that a layout can share the machine with simulation.
export NUM_CORES ?= 3
