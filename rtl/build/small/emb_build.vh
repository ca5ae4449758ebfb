// Small build parameters
// Every module includes the whole set, so most names are unused in any one of them.
/* verilator lint_off UNUSEDPARAM */
localparam EMB_BUILD_SMALL = 1;
localparam NUM_PORTS       = 1;
localparam PORT_W          = 1;     // port index width, at least one bit
localparam DATA_W          = 256;   // AXI data width per port
localparam LANES           = 16;    // FP32 lanes per slice, DATA_W / 16
localparam LANE_W          = 4;     // log2(LANES)
localparam CACHE_BYTES     = 32768;
localparam NUM_TABLES      = 16;
localparam TABLE_W         = 4;
localparam NUM_RINGS       = 4;
localparam RING_W          = 2;
/* verilator lint_on UNUSEDPARAM */
