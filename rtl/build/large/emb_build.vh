// Large build parameters
// Every module includes the whole set, so most names are unused in any one of them.
/* verilator lint_off UNUSEDPARAM */
localparam EMB_BUILD_SMALL = 0;
localparam NUM_PORTS       = 4;
localparam PORT_W          = 2;     // port index width
localparam DATA_W          = 512;   // AXI data width per port
localparam LANES           = 32;    // FP32 lanes per slice, DATA_W / 16
localparam LANE_W          = 5;     // log2(LANES)
localparam CACHE_BYTES     = 262144;
localparam NUM_TABLES      = 64;
localparam TABLE_W         = 6;
localparam NUM_RINGS       = 8;
localparam RING_W          = 3;
/* verilator lint_on UNUSEDPARAM */
