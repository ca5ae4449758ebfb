// APB4 register port, global registers, interrupts and the initialization sweep.
module emb_csr (
    clk,
    rst_n,
    init_done,
    s_apb_paddr,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_strb,
    tdt_hit,
    tdt_err,
    tdt_rdata,
    cq_hit,
    cq_err,
    cq_rdata,
    commit_pending,
    commit_apply,
    status_idle,
    out_stream_seq,
    int_cpl,
    int_fetch,
    int_stop,
    own_ev_valid,
    own_ev_ready,
    own_ev_code,
    own_ev_ring,
    own_ev_tag,
    own_ev_table,
    own_ev_cookie,
    own_ev_bag,
    own_drop,
    ext_ev_valid,
    ext_ev_ready,
    ext_ev_code,
    ext_ev_tag,
    ext_ev_ring,
    ext_ev_bag,
    ext_ev_pos,
    ext_ev_fault,
    ext_ev_zero,
    lk_tag,
    lk_ring,
    lk_table,
    lk_cookie,
    acc_valid,
    acc_tag,
    acc_code,
    acc_fault,
    acc_zero,
    rc_hits,
    rc_misses,
    rc_merges,
    rc_bypass,
    bwd_read_limit
);

  `include "emb_defs.vh"

  localparam NUM_EXT_EV = NUM_PORTS + 5;
  localparam INIT_W = 11;
  localparam SEGCAP_W = 10;
  localparam SEG_ROWS = 16384 / LANES;  // rows of one chunk that fill the store
  localparam SEG_MAX = 512;
  localparam CHUNK_IDX_W = CHUNK_W + 1;

  // APB STATES
  localparam APB_IDLE = 2'd0;
  localparam APB_PEND = 2'd1;
  localparam APB_DONE = 2'd2;

  input wire clk;
  input wire rst_n;
  output wire init_done;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire s_apb_psel;
  // The access is taken from psel in either phase, so penable is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_apb_penable;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_apb_pwrite;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq;
  output wire rb_valid;
  output wire rb_write;
  output wire [APB_ADDR_W-1:0] rb_addr;
  output wire [APB_DATA_W-1:0] rb_wdata;
  output wire [3:0] rb_strb;
  input wire tdt_hit;
  input wire tdt_err;
  input wire [APB_DATA_W-1:0] tdt_rdata;
  input wire cq_hit;
  input wire cq_err;
  input wire [APB_DATA_W-1:0] cq_rdata;
  input wire commit_pending;
  input wire commit_apply;
  input wire status_idle;
  input wire [31:0] out_stream_seq;
  input wire [NUM_RINGS-1:0] int_cpl;
  input wire [NUM_RINGS-1:0] int_fetch;
  input wire [NUM_RINGS-1:0] int_stop;
  input wire own_ev_valid;
  output wire own_ev_ready;
  input wire [ERR_CODE_W-1:0] own_ev_code;
  input wire [RING_W-1:0] own_ev_ring;
  input wire [TAG_W-1:0] own_ev_tag;
  input wire [7:0] own_ev_table;
  input wire [31:0] own_ev_cookie;
  input wire [BAG_W-1:0] own_ev_bag;
  input wire own_drop;
  input wire [NUM_EXT_EV-1:0] ext_ev_valid;
  output wire [NUM_EXT_EV-1:0] ext_ev_ready;
  input wire [NUM_EXT_EV*ERR_CODE_W-1:0] ext_ev_code;
  input wire [NUM_EXT_EV*TAG_W-1:0] ext_ev_tag;
  input wire [NUM_EXT_EV*TID_W-1:0] ext_ev_ring;
  input wire [NUM_EXT_EV*BAG_W-1:0] ext_ev_bag;
  input wire [NUM_EXT_EV*POS_W-1:0] ext_ev_pos;
  input wire [NUM_EXT_EV-1:0] ext_ev_fault;
  input wire [NUM_EXT_EV-1:0] ext_ev_zero;
  output wire [TAG_W-1:0] lk_tag;
  input wire [RING_W-1:0] lk_ring;
  input wire [7:0] lk_table;
  input wire [31:0] lk_cookie;
  output wire acc_valid;
  output wire [TAG_W-1:0] acc_tag;
  output wire [ERR_CODE_W-1:0] acc_code;
  output wire acc_fault;
  output wire acc_zero;
  input wire [NUM_PORTS*32-1:0] rc_hits;
  input wire [NUM_PORTS*32-1:0] rc_misses;
  input wire [NUM_PORTS*32-1:0] rc_merges;
  input wire [NUM_PORTS*32-1:0] rc_bypass;
  output reg [BWD_LIMIT_W-1:0] bwd_read_limit;

  // INITIALIZATION SWEEP
  reg [INIT_W-1:0] init_count_q;
  reg init_done_q;
  wire init_last = !init_done_q && (init_count_q == INIT_CYCLES[INIT_W-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= {INIT_W{1'b0}};
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_count_q <= init_count_q + 1'b1;
      init_done_q  <= init_last;
    end
  end

  assign init_done = init_done_q;

  // APB ACCESS
  // Every access has one wait state. The address is captured in the setup cycle,
  // decided in the first access cycle and completed in the second. An access
  // that starts during the sweep is decided in its last cycle.
  reg [1:0] apb_state_q;
  reg [APB_ADDR_W-1:0] apb_addr_q;
  reg apb_write_q;
  reg [APB_DATA_W-1:0] apb_wdata_q;
  reg [3:0] apb_strb_q;
  reg apb_slverr_q;
  reg [APB_DATA_W-1:0] apb_rdata_q;
  wire apb_go = init_done_q || init_last;

  assign rb_valid = (apb_state_q == APB_PEND) && apb_go;
  assign rb_write = apb_write_q;
  assign rb_addr  = apb_addr_q;
  assign rb_wdata = apb_wdata_q;
  assign rb_strb  = apb_strb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
      apb_addr_q  <= {APB_ADDR_W{1'b0}};
      apb_write_q <= 1'b0;
      apb_wdata_q <= {APB_DATA_W{1'b0}};
      apb_strb_q  <= 4'd0;
    end else begin
      case (apb_state_q)
        APB_IDLE: begin
          // An access whose setup phase fell in reset is picked up in its access phase.
          if (s_apb_psel) begin
            apb_state_q <= APB_PEND;
            apb_addr_q  <= s_apb_paddr;
            apb_write_q <= s_apb_pwrite;
            apb_wdata_q <= s_apb_pwdata;
            apb_strb_q  <= s_apb_pwrite ? s_apb_pstrb : 4'd0;
          end
        end
        APB_PEND: begin
          if (apb_go) begin
            apb_state_q <= APB_DONE;
          end
        end
        default: apb_state_q <= APB_IDLE;
      endcase
    end
  end

  // GLOBAL REGISTER DECODE
  wire dec_id = (apb_addr_q == REG_ID);
  wire dec_build = (apb_addr_q == REG_BUILD);
  wire dec_status = (apb_addr_q == REG_STATUS);
  wire dec_int_status = (apb_addr_q == REG_INT_STATUS);
  wire dec_int_enable = (apb_addr_q == REG_INT_ENABLE);
  wire dec_err_level = (apb_addr_q == REG_ERR_LEVEL);
  wire dec_err_ovf = (apb_addr_q == REG_ERR_OVF);
  wire dec_err_data = (apb_addr_q == REG_ERR_DATA0) || (apb_addr_q == REG_ERR_DATA1) ||
      (apb_addr_q == REG_ERR_DATA2) || (apb_addr_q == REG_ERR_DATA3);
  wire [1:0] err_word = apb_addr_q[3:2] - 2'd2;  // 0x28 is word 0
  wire dec_err_pop = (apb_addr_q == REG_ERR_POP);
  wire dec_stream_seq = (apb_addr_q == REG_STREAM_SEQ);
  wire dec_segcap_dim = (apb_addr_q == REG_SEGCAP_DIM);
  wire dec_segcap = (apb_addr_q == REG_SEGCAP);
  wire dec_cache_kb = (apb_addr_q == REG_CACHE_KB);
  wire dec_bwd_limit = (apb_addr_q == REG_BWD_READ_LIMIT);
  wire dec_version = (apb_addr_q == REG_VERSION);
  wire [1:0] cnt_slice = apb_addr_q[5:4];
  wire [1:0] cnt_word = apb_addr_q[3:2];
  wire dec_cache_cnt = (apb_addr_q[15:6] == REG_CACHE_CNT[15:6]) && ({30'd0, cnt_slice} < NUM_PORTS);

  wire csr_hit = dec_id || dec_build || dec_status || dec_int_status || dec_int_enable ||
      dec_err_level || dec_err_ovf || dec_err_data || dec_err_pop || dec_stream_seq ||
      dec_segcap_dim || dec_segcap || dec_cache_kb || dec_cache_cnt || dec_bwd_limit || dec_version;
  wire csr_read_only = dec_id || dec_build || dec_status || dec_err_level || dec_err_data ||
      dec_stream_seq || dec_segcap || dec_cache_kb || dec_cache_cnt || dec_version;
  wire csr_err = apb_write_q && csr_read_only;
  wire any_hit = csr_hit || tdt_hit || cq_hit;
  wire access_err = !any_hit || csr_err || tdt_err || cq_err || (apb_addr_q[1:0] != 2'b00);
  wire csr_wr = rb_valid && apb_write_q && csr_hit && !csr_err;

  // INTERRUPT STATUS
  localparam [31:0] INT_DEFINED = ({{(32 - NUM_RINGS) {1'b0}}, {NUM_RINGS{1'b1}}} << INT_CPL_LSB) |
      ({{(32 - NUM_RINGS) {1'b0}}, {NUM_RINGS{1'b1}}} << INT_FETCH_LSB) |
      ({{(32 - NUM_RINGS) {1'b0}}, {NUM_RINGS{1'b1}}} << INT_STOP_LSB) |
      (32'd1 << INT_ERRLOG) | (32'd1 << INT_ERRLOG_OVF) | (32'd1 << INT_COMMIT);

  reg [31:0] int_status_q;
  reg [31:0] int_enable_q;
  reg irq_q;
  wire log_added;
  wire log_dropped;
  wire [31:0] int_set = ({{(32 - NUM_RINGS) {1'b0}}, int_cpl} << INT_CPL_LSB) |
      ({{(32 - NUM_RINGS) {1'b0}}, int_fetch} << INT_FETCH_LSB) |
      ({{(32 - NUM_RINGS) {1'b0}}, int_stop} << INT_STOP_LSB) |
      ({31'd0, log_added} << INT_ERRLOG) | ({31'd0, log_dropped} << INT_ERRLOG_OVF) |
      ({31'd0, commit_apply} << INT_COMMIT);
  wire [31:0] strb_mask = {
    {8{apb_strb_q[3]}}, {8{apb_strb_q[2]}}, {8{apb_strb_q[1]}}, {8{apb_strb_q[0]}}
  };
  wire [31:0] int_clear = (csr_wr && dec_int_status) ? (apb_wdata_q & strb_mask) : 32'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= 32'd0;
      int_enable_q <= 32'd0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= ((int_status_q & ~int_clear) | int_set) & INT_DEFINED;
      if (csr_wr && dec_int_enable) begin
        int_enable_q <= ((int_enable_q & ~strb_mask) | (apb_wdata_q & strb_mask)) & INT_DEFINED;
      end
      irq_q <= init_done_q && (|(int_status_q & int_enable_q));
    end
  end

  assign irq = irq_q;

  // SEGMENT CAPACITY
  // Capacity depends only on the chunk count, so it is a constant table indexed
  // by ceil(dim / LANES).
  reg [DIM_W-1:0] segcap_dim_q;
  reg [SEGCAP_W-1:0] segcap_q;
  wire [SEGCAP_W-1:0] segcap_table[0:CHUNKS_MAX];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only dimensions up to DIM_MAX index the table, so the top bits are not needed.
  wire [DIM_W:0] segcap_round = {1'b0, segcap_dim_q} + (LANES - 1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHUNK_IDX_W-1:0] segcap_chunks = segcap_round[LANE_W+:CHUNK_IDX_W];

  genvar chunk;
  generate
    for (chunk = 0; chunk <= CHUNKS_MAX; chunk = chunk + 1) begin : g_segcap
      if (chunk == 0) begin : g_zero
        assign segcap_table[chunk] = {SEGCAP_W{1'b0}};
      end else if (SEG_ROWS > SEG_MAX * chunk) begin : g_cap
        assign segcap_table[chunk] = SEG_MAX[SEGCAP_W-1:0];
      end else begin : g_rows
        localparam integer ROWS = SEG_ROWS / chunk;
        assign segcap_table[chunk] = ROWS[SEGCAP_W-1:0];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segcap_dim_q <= {DIM_W{1'b0}};
      segcap_q     <= {SEGCAP_W{1'b0}};
    end else begin
      if (csr_wr && dec_segcap_dim) begin
        segcap_dim_q <= ((apb_wdata_q[DIM_W-1:0] & strb_mask[DIM_W-1:0]) |
            (segcap_dim_q & ~strb_mask[DIM_W-1:0]));
      end
      if ((segcap_dim_q >= DIM_MIN[DIM_W-1:0]) && (segcap_dim_q <= DIM_MAX[DIM_W-1:0])) begin
        segcap_q <= segcap_table[segcap_chunks];
      end else begin
        segcap_q <= {SEGCAP_W{1'b0}};
      end
    end
  end

  // BACKWARD READ LIMIT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwd_read_limit <= BWD_LIMIT_RESET[BWD_LIMIT_W-1:0];
    end else if (csr_wr && dec_bwd_limit) begin
      bwd_read_limit <= (apb_wdata_q[BWD_LIMIT_W-1:0] & strb_mask[BWD_LIMIT_W-1:0]) |
          (bwd_read_limit & ~strb_mask[BWD_LIMIT_W-1:0]);
    end
  end

  // ERROR LOG
  wire [6:0] log_level;
  wire [31:0] log_overflow;
  wire [ERR_W-1:0] log_head;

  emb_csr_log u_log (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done_q),
      .own_ev_valid (own_ev_valid),
      .own_ev_ready (own_ev_ready),
      .own_ev_code  (own_ev_code),
      .own_ev_ring  (own_ev_ring),
      .own_ev_tag   (own_ev_tag),
      .own_ev_table (own_ev_table),
      .own_ev_cookie(own_ev_cookie),
      .own_ev_bag   (own_ev_bag),
      .own_drop     (own_drop),
      .ext_ev_valid (ext_ev_valid),
      .ext_ev_ready (ext_ev_ready),
      .ext_ev_code  (ext_ev_code),
      .ext_ev_tag   (ext_ev_tag),
      .ext_ev_ring  (ext_ev_ring),
      .ext_ev_bag   (ext_ev_bag),
      .ext_ev_pos   (ext_ev_pos),
      .ext_ev_fault (ext_ev_fault),
      .ext_ev_zero  (ext_ev_zero),
      .lk_tag       (lk_tag),
      .lk_ring      (lk_ring),
      .lk_table     (lk_table),
      .lk_cookie    (lk_cookie),
      .acc_valid    (acc_valid),
      .acc_tag      (acc_tag),
      .acc_code     (acc_code),
      .acc_fault    (acc_fault),
      .acc_zero     (acc_zero),
      .log_pop      (csr_wr && dec_err_pop),
      .log_ovf_clear(csr_wr && dec_err_ovf),
      .log_level    (log_level),
      .log_overflow (log_overflow),
      .log_head     (log_head),
      .log_added    (log_added),
      .log_dropped  (log_dropped)
  );

  // READ DATA AND COMPLETION
  localparam [31:0] BUILD_VALUE = {NUM_RINGS[7:0], NUM_TABLES[7:0], LANES[7:0], NUM_PORTS[7:0]};
  localparam [31:0] CACHE_KB_VALUE = CACHE_BYTES / 1024;

  reg [31:0] csr_rdata;
  reg [31:0] cnt_rdata;
  integer slice;

  // CACHE COUNTERS
  always @* begin
    cnt_rdata = 32'd0;
    for (slice = 0; slice < NUM_PORTS; slice = slice + 1) begin
      if (cnt_slice == slice[1:0]) begin
        case (cnt_word)
          2'd0: cnt_rdata = rc_hits[slice*32+:32];
          2'd1: cnt_rdata = rc_misses[slice*32+:32];
          2'd2: cnt_rdata = rc_merges[slice*32+:32];
          default: cnt_rdata = rc_bypass[slice*32+:32];
        endcase
      end
    end
  end

  always @* begin
    csr_rdata = 32'd0;
    if (!apb_write_q) begin
      if (dec_id) csr_rdata = EMB_ID_VALUE;
      if (dec_build) csr_rdata = BUILD_VALUE;
      if (dec_version) csr_rdata = EMB_VERSION_VALUE;
      if (dec_status) csr_rdata = {29'd0, status_idle, commit_pending, apb_go};
      if (dec_int_status) csr_rdata = int_status_q;
      if (dec_int_enable) csr_rdata = int_enable_q;
      if (dec_err_level) csr_rdata = {25'd0, log_level};
      if (dec_err_ovf) csr_rdata = log_overflow;
      if (dec_err_data) csr_rdata = log_head[err_word*32+:32];
      if (dec_stream_seq) csr_rdata = out_stream_seq;
      if (dec_segcap_dim) csr_rdata = {21'd0, segcap_dim_q};
      if (dec_segcap) csr_rdata = {22'd0, segcap_q};
      if (dec_cache_kb) csr_rdata = CACHE_KB_VALUE;
      if (dec_bwd_limit) csr_rdata = {{(32 - BWD_LIMIT_W) {1'b0}}, bwd_read_limit};
      if (dec_cache_cnt) csr_rdata = cnt_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_slverr_q <= 1'b0;
      apb_rdata_q  <= {APB_DATA_W{1'b0}};
    end else if (rb_valid) begin
      apb_slverr_q <= access_err;
      apb_rdata_q  <= access_err ? {APB_DATA_W{1'b0}} : csr_rdata;
    end
  end

  // Unit read data is zero outside the completion cycle of one of its own reads.
  wire apb_done = (apb_state_q == APB_DONE);

  assign s_apb_pready = apb_done;
  assign s_apb_pslverr = apb_done && apb_slverr_q;
  assign s_apb_prdata  = (apb_done && !apb_slverr_q) ? (apb_rdata_q | tdt_rdata | cq_rdata) :
      {APB_DATA_W{1'b0}};

endmodule
