// Shared widths, encodings and field layouts
// Every module includes the whole set, so most names are unused in any one of them.
/* verilator lint_off UNUSEDPARAM */
`include "emb_build.vh"

// EXTERNAL INTERFACES
localparam ADDR_W          = 48;
localparam AXI_ID_W        = 8;
localparam AXI_LEN_W       = 8;
localparam STRB_W          = DATA_W / 8;
localparam BEAT_BYTES      = DATA_W / 8;
localparam BEAT_SHIFT      = (DATA_W == 512) ? 6 : 5;   // log2(BEAT_BYTES)
localparam AXI_SIZE        = BEAT_SHIFT;                // AxSIZE of every burst
localparam STREAM_W        = 512;
localparam STREAM_KEEP_W   = STREAM_W / 8;
localparam TID_W           = 3;
localparam TUSER_W         = 8;
localparam APB_ADDR_W      = 16;
localparam APB_DATA_W      = 32;

// AXI RESPONSES
localparam RESP_OKAY       = 2'd0;
localparam RESP_EXOKAY     = 2'd1;
localparam RESP_SLVERR     = 2'd2;
localparam RESP_DECERR     = 2'd3;

// AXI ID MAP
localparam ROW_ID_LIMIT_P0 = 192;     // port 0 row reads use IDs 0..191
localparam CTRL_ID_BASE    = 8'hC0;   // port 0 control reads use 0xC0..0xFF
localparam CTRL_IDS        = 64;
localparam CTRL_ID_W       = 6;
localparam CQ_CTRL_IDS     = 8;       // control IDs 0..7 emb_cq, 8..47 emb_idx, 48..63 backward units

// JOBS, TABLES, EPOCHS
localparam NUM_TAGS        = 16;
localparam TAG_W           = 4;
localparam VERSIONS        = 4;
localparam VER_W           = 2;
localparam EPOCH_W         = 32;
localparam EPOCH_COUNTERS  = NUM_TAGS + 1;
localparam DIM_W           = 11;
localparam DIM_MIN         = 4;
localparam DIM_MAX         = 1024;
localparam ROWS_W          = 32;
localparam STRIDE_W        = 20;
localparam CLASS_W         = 3;
localparam NUM_CLASSES     = 8;
localparam CACHE_WAYS      = 8;
localparam BAG_W           = 32;      // bag number and bag length
localparam POS_W           = 32;      // index position within the index array

// SLICE RESOURCES
localparam ROB_BEATS       = 512;
localparam ROB_ADDR_W      = 9;
localparam NUM_IDS         = 256;
localparam MSHRS           = 64;
localparam BAG_SLOTS       = 8;       // open bags per slice
localparam BAG_SLOT_W      = 3;
localparam CHUNKS_MAX      = DIM_MAX / LANES;
localparam CHUNK_W         = (LANES == 32) ? 5 : 6;   // log2(CHUNKS_MAX)
localparam ACC_SLOT_CHUNKS = CHUNKS_MAX / 2;          // accumulators per slot, a pair for longer rows
localparam ACC_ADDR_W      = BAG_SLOT_W + CHUNK_W - 1;
localparam LINE_BYTES      = 256;
localparam SECTOR_BYTES    = 64;
localparam PIECE_BEATS     = LINE_BYTES / BEAT_BYTES; // 4 large, 8 small
localparam PIECE_BEATS_W   = 4;
localparam ROW_BEATS_W     = 8;       // beats of one row, at most 4104 bytes

// ROW CACHE
localparam RC_SETS         = CACHE_BYTES / NUM_PORTS / LINE_BYTES / CACHE_WAYS;
localparam RC_SET_W        = (RC_SETS == 32) ? 5 : 4;
localparam RC_LINES        = RC_SETS * CACHE_WAYS;
localparam RC_LINE_ADDR_W  = ADDR_W - 8;              // line address, byte address bits 47..8
localparam RC_SECTOR_ADDR_W = ADDR_W - 6;             // sector address, byte address bits 47..6
localparam RC_LTAG_W       = RC_LINE_ADDR_W - RC_SET_W;
localparam RC_WAY_W        = 3;
localparam RC_SECTORS      = LINE_BYTES / SECTOR_BYTES;
localparam RC_SECTOR_BEATS = SECTOR_BYTES / BEAT_BYTES;   // 1 large, 2 small
localparam RC_SECTOR_SHIFT = (RC_SECTOR_BEATS == 1) ? 0 : 1;
localparam RC_LBEAT_W      = 3;                       // beat within a line
localparam RC_BANK_ADDR_W  = 8;                       // 256 entries per sector bank
localparam RC_MSHR_W       = 6;
localparam RC_MERGES       = 64;
localparam RC_MERGE_W      = 6;
localparam RC_HITQ         = 4;
localparam RC_ISSQ         = 12;
localparam RC_INSTALL_URGENT = 8;                     // installs waiting before they beat lookups
localparam RC_VT           = NUM_TABLES * VERSIONS;
localparam RC_VT_W         = TABLE_W + VER_W;
localparam FNC_CNT_W       = 16;

// OPTIMIZER READS THROUGH THE SLICES
localparam ORQ_ENTRY_W     = 6;       // hazard table entry
localparam ORQ_DEPTH       = 2;       // slice intake of optimizer pieces
localparam BWD_LIMIT_W     = ROB_ADDR_W + 1;
localparam BWD_LIMIT_RESET = 16;      // ROB beats of optimizer reads beside waiting forward rows

// OUTPUT BUFFER
localparam OUT_WORDS       = 512;     // 512-bit words
localparam OUT_ADDR_W      = 9;
localparam BAG_WORDS_W     = 7;       // 1..64 words per bag
localparam BAG_BYTES_W     = 13;      // 8..4096 bytes per bag

// CONTROL PLANE SIZES
localparam CMD_BYTES       = 64;
localparam CMD_W           = 512;
localparam CPL_BYTES       = 32;
localparam CPL_W           = 256;
localparam RING_IDX_W      = 16;      // free-running ring indices
localparam RING_PREFETCH   = 4;       // commands buffered per ring
localparam CPL_QUEUE       = 16;      // completion records queued per ring, one per tag
localparam CPL_QUEUE_W     = 4;
localparam ERRLOG_DEPTH    = 64;
localparam ERR_W           = 128;
localparam INIT_CYCLES     = 1024;

// TABLE FORMATS
localparam FMT_W           = 3;
localparam FMT_FP32        = 3'd0;
localparam FMT_FP16        = 3'd1;
localparam FMT_BF16        = 3'd2;
localparam FMT_INT8        = 3'd3;
localparam FMT_INT4        = 3'd4;
localparam SCALE_FP16      = 1'b0;
localparam SCALE_FP32      = 1'b1;
localparam POLICY_ZERO     = 1'b0;
localparam POLICY_FAULT    = 1'b1;

// POOLING AND OUTPUT FORMATS
localparam POOL_W          = 2;
localparam POOL_SUM        = 2'd0;
localparam POOL_WSUM       = 2'd1;
localparam POOL_MEAN       = 2'd2;
localparam POOL_MAX        = 2'd3;
localparam OFMT_W          = 2;
localparam OFMT_FP32       = 2'd0;
localparam OFMT_FP16       = 2'd1;
localparam OFMT_BF16       = 2'd2;

// CANONICAL NANS
localparam FP32_QNAN       = 32'h7FC0_0000;
localparam FP16_QNAN       = 16'h7E00;
localparam BF16_QNAN       = 16'h7FC0;

// COMMAND LAYOUT (bit offsets in the 512-bit command, little-endian)
localparam OP_NOP          = 8'h00;
localparam OP_FWD          = 8'h01;
localparam OP_BWD          = 8'h02;
localparam CMD_OPCODE_LSB  = 0;
localparam CMD_FLAGS_LSB   = 8;
localparam CMD_TABLE_LSB   = 16;
localparam CMD_MODE_LSB    = 24;
localparam CMD_NBAGS_LSB   = 32;
localparam CMD_OFFS_LSB    = 64;
localparam CMD_IDX_LSB     = 128;
localparam CMD_WGT_LSB     = 192;
localparam CMD_OUT_LSB     = 256;
localparam CMD_OSTRIDE_LSB = 320;
localparam CMD_COOKIE_LSB  = 352;
localparam CMD_LR_LSB      = 384;
localparam CMD_EPS_LSB     = 416;
localparam CMD_STATE_LSB   = 448;
localparam FLAG_BARRIER    = 0;
localparam FLAG_IDX64      = 1;
localparam FLAG_WEIGHTS    = 2;
localparam FLAG_OUT_MEM    = 3;
localparam FLAG_IRQ        = 4;
localparam MODE_POOL_LSB   = 0;
localparam MODE_OFMT_LSB   = 2;
localparam MODE_OPT_BIT    = 4;
localparam OPT_SGD         = 1'b0;
localparam OPT_ADAGRAD     = 1'b1;

// COMPLETION STATUS
localparam STATUS_W        = 8;
localparam ST_OK           = 8'd0;
localparam ST_INDEX_FAULT  = 8'd1;
localparam ST_ROW_FAULT    = 8'd2;
localparam ST_CTRL_ERROR   = 8'd3;
localparam ST_WRITE_ERROR  = 8'd4;
localparam ST_ABORTED      = 8'd5;
localparam ST_UNSUPPORTED  = 8'd6;
localparam ST_BAD_TABLE    = 8'd7;
localparam ST_BAD_COMMAND  = 8'd8;
localparam ST_BAD_OFFSETS  = 8'd9;

// ERROR RECORD CODES
localparam ERR_CODE_W      = 8;
localparam ERR_INDEX_RANGE = 8'd1;
localparam ERR_ROW_SLVERR  = 8'd2;
localparam ERR_ROW_DECERR  = 8'd3;
localparam ERR_CTRL_SLVERR = 8'd4;
localparam ERR_CTRL_DECERR = 8'd5;
localparam ERR_WRITE       = 8'd6;
localparam ERR_CMD_FETCH   = 8'd7;
localparam ERR_BAD_OFFSETS = 8'd8;

// STREAM TUSER FIELDS
localparam TUSER_TAG_LSB   = 0;
localparam TUSER_EMPTY     = 4;
localparam TUSER_ERROR     = 5;
localparam TUSER_ABORTED   = 6;
localparam TUSER_FIRST     = 7;

// SLICE TOKEN KINDS
localparam KIND_W          = 2;
localparam KIND_ROW        = 2'd0;    // row read
localparam KIND_ZERO       = 2'd1;    // out-of-range row, contributes zeros
localparam KIND_END        = 2'd2;    // bag end with no row (empty or cut bag)

// BAG FLAGS
localparam BFLAG_W         = 3;
localparam BFLAG_EMPTY     = 0;
localparam BFLAG_ERROR     = 1;
localparam BFLAG_ABORTED   = 2;

// REGISTER MAP (byte addresses)
localparam REG_ID          = 16'h0000;
localparam REG_BUILD       = 16'h0004;
localparam REG_STATUS      = 16'h0008;
localparam REG_COMMIT      = 16'h000C;
localparam REG_EPOCH       = 16'h0010;
localparam REG_OLDEST      = 16'h0014;
localparam REG_INT_STATUS  = 16'h0018;
localparam REG_INT_ENABLE  = 16'h001C;
localparam REG_ERR_LEVEL   = 16'h0020;
localparam REG_ERR_OVF     = 16'h0024;
localparam REG_ERR_DATA0   = 16'h0028;
localparam REG_ERR_DATA1   = 16'h002C;
localparam REG_ERR_DATA2   = 16'h0030;
localparam REG_ERR_DATA3   = 16'h0034;
localparam REG_ERR_POP     = 16'h0038;
localparam REG_STREAM_SEQ  = 16'h003C;
localparam REG_SEGCAP_DIM  = 16'h0040;
localparam REG_SEGCAP      = 16'h0044;
localparam REG_CACHE_KB    = 16'h0048;
localparam REG_BWD_READ_LIMIT = 16'h004C;
localparam REG_VERSION     = 16'h0050;
localparam REG_CLASS_SHADOW= 16'h0080;    // + 4 x class
localparam REG_CLASS_ACTIVE= 16'h00A0;    // + 4 x class
localparam REG_RING_BASE   = 16'h0100;    // + 0x40 x ring
localparam RING_STRIDE     = 16'h0040;
localparam RREG_CMD_LO     = 6'h00;
localparam RREG_CMD_HI     = 6'h04;
localparam RREG_CPL_LO     = 6'h08;
localparam RREG_CPL_HI     = 6'h0C;
localparam RREG_SIZE       = 6'h10;
localparam RREG_PI         = 6'h14;
localparam RREG_CI         = 6'h18;
localparam RREG_CPL_PI     = 6'h1C;
localparam RREG_CTRL       = 6'h20;
localparam RREG_CTRL_ACT   = 6'h24;
localparam RREG_CMD        = 6'h28;
localparam RREG_RSTATUS    = 6'h2C;
localparam REG_TABLE_SHADOW= 16'h1000;    // + 0x20 x table
localparam REG_TABLE_ACTIVE= 16'h2000;    // + 0x20 x table
localparam TABLE_STRIDE    = 16'h0020;
localparam TREG_BASE_LO    = 5'h00;
localparam TREG_BASE_HI    = 5'h04;
localparam TREG_ROWS       = 5'h08;
localparam TREG_DIM        = 5'h0C;
localparam TREG_STRIDE     = 5'h10;
localparam TREG_CONFIG     = 5'h14;
localparam TREG_VERSION    = 5'h18;
localparam CFG_FMT_LSB     = 0;
localparam CFG_SCALE_BIT   = 4;
localparam CFG_POLICY_BIT  = 8;
localparam CFG_CLASS_LSB   = 16;
localparam EMB_ID_VALUE    = 32'h454D_4231;
localparam EMB_VERSION_VALUE = 32'h0000_0100;  // major 1, minor 0

// INTERRUPT STATUS BITS
localparam INT_CPL_LSB     = 0;     // one bit per ring
localparam INT_FETCH_LSB   = 8;     // one bit per ring
localparam INT_STOP_LSB    = 16;    // one bit per ring
localparam INT_ERRLOG      = 24;
localparam INT_ERRLOG_OVF  = 25;
localparam INT_COMMIT      = 26;
// FORWARD EXPANDER
localparam IDX_JOBS        = 4;       // job contexts, expanding and fetching ahead
localparam IDX_JOB_W       = 2;
localparam IDX_AHEAD       = 3;       // jobs dispatched and not yet fully reserved
localparam IDX_LANES       = (NUM_PORTS > 1) ? 2 : 1;   // rows issued per cycle
localparam IDX_BAGS        = 8;       // open bags
localparam IDX_BAG_W       = 3;

// CACHE COUNTER REGISTERS
localparam REG_CACHE_CNT   = 16'h00C0;    // + 0x10 x slice: hits, misses, merges, bypass

// BACKWARD PATH
localparam BXP_CTRL_ID_BASE = 48;     // control IDs 48..55, backward expander
localparam BXP_CTRL_IDS    = 8;
localparam BWD_CTRL_ID_BASE = 56;     // control IDs 56..63, gradient reads
localparam BWD_CTRL_IDS    = 8;
localparam CRD_BWD_BEATS_W = 10;      // backward control beats in flight, 16 IDs x 16 beats
localparam CRD_YIELD_MAX   = 4;       // forward control bursts ahead of a waiting backward one
localparam CRD_YIELD_W     = 3;
localparam STORE_ELEMS     = 16384;   // FP32 elements per combining-store half
localparam STORE_WORDS     = STORE_ELEMS / LANES;
localparam STORE_ADDR_W    = (LANES == 32) ? 9 : 10;
localparam SEGCAP_MAX      = 512;
localparam SEG_ROWS_W      = 10;      // 0..512 rows in a segment
localparam SEG_SLOT_W      = 9;
localparam GBUF_CHUNKS     = 128;     // gradient buffer, chunks of LANES elements
localparam GBUF_ADDR_W     = 7;
localparam BWD_SCALE_ONE   = 32'h3F80_0000;
localparam BWD_ADD_IDENTITY = 32'h8000_0000;
/* verilator lint_on UNUSEDPARAM */
