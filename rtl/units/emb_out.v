// Output unit with the output reorder buffer, stream output and AXI write engines.
module emb_out (
    clk,
    rst_n,
    init_done,
    res_valid,
    res_ready,
    res_words,
    res_bytes,
    res_tag,
    res_ring,
    res_port,
    res_mem,
    res_mem_addr,
    res_first,
    res_addr,
    ow_valid,
    ow_ready,
    ow_addr,
    ow_data,
    ow_last,
    ow_flags,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tid,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    opt_aw_push,
    opt_aw_room,
    opt_aw_addr,
    opt_aw_beats_a,
    opt_aw_beats_b,
    opt_aw_entry,
    opt_aw_final,
    opt_w_push,
    opt_w_room,
    opt_w_data,
    opt_w_strb,
    opt_w_last,
    opt_b_valid,
    opt_b_entry,
    opt_b_final,
    opt_b_err,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    winv_valid,
    winv_addr,
    winv_bytes,
    winv_done,
    cpl_valid,
    cpl_ready,
    cpl_addr,
    cpl_data,
    cpl_done,
    cpl_done_err,
    out_tag_busy,
    out_first_seq,
    out_stream_seq,
    ev_valid,
    ev_ready,
    ev_code,
    ev_tag,
    ev_ring,
    ev_bag,
    ev_pos,
    ev_fault,
    ev_zero
);

  `include "emb_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // BAG RESERVATIONS
  input wire res_valid;
  output wire res_ready;
  input wire [BAG_WORDS_W-1:0] res_words;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the byte count of the last word is needed, the word count comes with res_words.
  input wire [BAG_BYTES_W-1:0] res_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TAG_W-1:0] res_tag;
  input wire [TID_W-1:0] res_ring;
  input wire [PORT_W-1:0] res_port;
  input wire res_mem;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bag addresses are 64-byte aligned, so the low six bits are never read.
  input wire [ADDR_W-1:0] res_mem_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire res_first;
  output wire [OUT_ADDR_W-1:0] res_addr;

  // OUTPUT WORDS FROM THE SLICES
  input wire [NUM_PORTS-1:0] ow_valid;
  output wire [NUM_PORTS-1:0] ow_ready;
  input wire [NUM_PORTS*OUT_ADDR_W-1:0] ow_addr;
  input wire [NUM_PORTS*STREAM_W-1:0] ow_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The word count of each bag is known from its reservation, ow_last is checked by the bound checker.
  input wire [NUM_PORTS-1:0] ow_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_PORTS*BFLAG_W-1:0] ow_flags;

  // STREAM OUTPUT
  output wire [STREAM_W-1:0] m_axis_tdata;
  output wire [STREAM_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [TID_W-1:0] m_axis_tid;
  output wire [TUSER_W-1:0] m_axis_tuser;
  output wire m_axis_tvalid;
  input wire m_axis_tready;

  // AXI WRITE CHANNELS, PORT 0 IN THE LOW BITS
  output wire [NUM_PORTS*AXI_ID_W-1:0] m_axi_awid;
  output wire [NUM_PORTS*ADDR_W-1:0] m_axi_awaddr;
  output wire [NUM_PORTS*AXI_LEN_W-1:0] m_axi_awlen;
  output wire [NUM_PORTS*3-1:0] m_axi_awsize;
  output wire [NUM_PORTS*2-1:0] m_axi_awburst;
  output wire [NUM_PORTS-1:0] m_axi_awlock;
  output wire [NUM_PORTS*4-1:0] m_axi_awcache;
  output wire [NUM_PORTS*3-1:0] m_axi_awprot;
  output wire [NUM_PORTS*4-1:0] m_axi_awqos;
  output wire [NUM_PORTS-1:0] m_axi_awvalid;
  input wire [NUM_PORTS-1:0] m_axi_awready;
  output wire [NUM_PORTS*DATA_W-1:0] m_axi_wdata;
  output wire [NUM_PORTS*STRB_W-1:0] m_axi_wstrb;
  output wire [NUM_PORTS-1:0] m_axi_wlast;
  output wire [NUM_PORTS-1:0] m_axi_wvalid;
  input wire [NUM_PORTS-1:0] m_axi_wready;
  input wire [NUM_PORTS*AXI_ID_W-1:0] m_axi_bid;
  input wire [NUM_PORTS*2-1:0] m_axi_bresp;
  input wire [NUM_PORTS-1:0] m_axi_bvalid;
  output wire [NUM_PORTS-1:0] m_axi_bready;

  // CACHE INVALIDATION REQUESTS, ONE STREAM PER PORT
  output wire [NUM_PORTS-1:0] winv_valid;
  output wire [NUM_PORTS*ADDR_W-1:0] winv_addr;
  output wire [NUM_PORTS*BAG_BYTES_W-1:0] winv_bytes;
  input wire [NUM_PORTS-1:0] winv_done;

  // COMPLETION RECORDS
  input wire cpl_valid;
  output wire cpl_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Records are 32-byte aligned, so the low five bits are never read.
  input wire [ADDR_W-1:0] cpl_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CPL_W-1:0] cpl_data;
  output wire cpl_done;
  output wire cpl_done_err;

  // OPTIMIZER WRITES, PER PORT
  input wire [NUM_PORTS-1:0] opt_aw_push;
  output wire [NUM_PORTS-1:0] opt_aw_room;
  input wire [NUM_PORTS*ADDR_W-1:0] opt_aw_addr;
  input wire [NUM_PORTS*AXI_LEN_W-1:0] opt_aw_beats_a;
  input wire [NUM_PORTS*AXI_LEN_W-1:0] opt_aw_beats_b;
  input wire [NUM_PORTS*6-1:0] opt_aw_entry;
  input wire [NUM_PORTS-1:0] opt_aw_final;
  input wire [NUM_PORTS-1:0] opt_w_push;
  output wire [NUM_PORTS-1:0] opt_w_room;
  input wire [NUM_PORTS*DATA_W-1:0] opt_w_data;
  input wire [NUM_PORTS*STRB_W-1:0] opt_w_strb;
  input wire [NUM_PORTS-1:0] opt_w_last;
  output wire [NUM_PORTS-1:0] opt_b_valid;
  output wire [NUM_PORTS*6-1:0] opt_b_entry;
  output wire [NUM_PORTS-1:0] opt_b_final;
  output wire [NUM_PORTS-1:0] opt_b_err;

  // JOB STATUS
  output wire [NUM_TAGS-1:0] out_tag_busy;
  output wire [NUM_TAGS*32-1:0] out_first_seq;
  output wire [31:0] out_stream_seq;

  // ERROR EVENTS
  output wire ev_valid;
  input wire ev_ready;
  output wire [ERR_CODE_W-1:0] ev_code;
  output wire [TAG_W-1:0] ev_tag;
  output wire [TID_W-1:0] ev_ring;
  output wire [BAG_W-1:0] ev_bag;
  output wire [POS_W-1:0] ev_pos;
  output wire ev_fault;
  output wire ev_zero;

  localparam BUF_W = STREAM_W + BFLAG_W;  // buffer word with its bag flags
  localparam TAIL_W = 7;  // bytes in the last word of a bag, 1 to 64
  localparam COUNT_W = OUT_ADDR_W + 1;
  localparam LIVE_W = 10;  // bags of one tag in flight, at most 512 plus the write trackers
  localparam WORD_ADDR_W = ADDR_W - 6;
  localparam BEATS_W = AXI_LEN_W;
  localparam STAGE_DEPTH = 4;
  localparam STAGE_ADDR_W = 2;
  localparam STREAM_ENTRY_W = STREAM_W + STREAM_KEEP_W + 1 + TID_W + TUSER_W;
  localparam INFO_W = BAG_WORDS_W + TAIL_W + TAG_W + TID_W + 1 + PORT_W + BAG_W + WORD_ADDR_W;
  localparam EV_W = TAG_W + BAG_W;

  genvar port;
  integer                      tag_index;
  integer                      port_index;

  // RESERVATION
  // Bag numbers are counted per tag, so reservations of two jobs may interleave.
  reg     [    OUT_ADDR_W-1:0] res_tail_q;
  reg     [       COUNT_W-1:0] res_free_q;  // words not reserved
  reg     [NUM_TAGS*BAG_W-1:0] res_next_bag_q;  // per tag, number of its job's next bag
  reg     [              31:0] res_seq_q;  // stream bags reserved since reset
  reg     [   NUM_TAGS*32-1:0] first_seq_q;
  wire                         res_fire = res_valid && res_ready;
  wire    [         BAG_W-1:0] res_next_bag = res_next_bag_q[res_tag*BAG_W+:BAG_W];
  wire    [         BAG_W-1:0] res_bag_number = res_first ? {BAG_W{1'b0}} : res_next_bag;
  wire    [               5:0] res_tail_less_one = res_bytes[5:0] - 6'd1;
  wire    [        TAIL_W-1:0] res_tail_bytes = {1'b0, res_tail_less_one} + 7'd1;
  wire                         hd_issue;
  wire                         hd_bypass;
  wire                         hd_direct;

  assign res_ready = init_done && (res_free_q >= {{(COUNT_W - BAG_WORDS_W) {1'b0}}, res_words});
  assign res_addr  = res_tail_q;

  wire [COUNT_W-1:0] res_free_next = res_free_q
      - (res_fire ? {{(COUNT_W - BAG_WORDS_W) {1'b0}}, res_words} : {COUNT_W{1'b0}})
      + {{(COUNT_W - 1) {1'b0}}, hd_issue};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_tail_q <= {OUT_ADDR_W{1'b0}};
      res_free_q <= OUT_WORDS[COUNT_W-1:0];
      res_next_bag_q <= {(NUM_TAGS * BAG_W) {1'b0}};
      res_seq_q <= 32'd0;
      first_seq_q <= {(NUM_TAGS * 32) {1'b0}};
    end else begin
      res_free_q <= res_free_next;
      if (res_fire) begin
        res_tail_q <= res_tail_q + {{(OUT_ADDR_W - BAG_WORDS_W) {1'b0}}, res_words};
        res_next_bag_q[res_tag*BAG_W+:BAG_W] <= res_bag_number + 1'b1;
        if (!res_mem) begin
          res_seq_q <= res_seq_q + 32'd1;
        end
        if (res_first) begin
          first_seq_q[res_tag*32+:32] <= res_mem ? 32'd0 : res_seq_q;
        end
      end
    end
  end

  assign out_first_seq = first_seq_q;

  // BAG QUEUE
  // Bag fields wait in a RAM in reservation order, and a short prefetch FIFO
  // in front of the head keeps the next bag ready so bags follow without a gap.
  reg [OUT_ADDR_W-1:0] bq_wr_ptr_q;
  reg [OUT_ADDR_W-1:0] bq_rd_ptr_q;
  reg [COUNT_W-1:0] bq_count_q;
  reg bq_rd_pending_q;
  reg bq_wr_valid_q;
  reg [INFO_W-1:0] bq_wr_info_q;
  reg bq_rd_armed_q;  // the queue holds a bag
  wire [INFO_W-1:0] bq_wr_info;
  wire [INFO_W-1:0] bq_rd_info;
  wire [STAGE_ADDR_W:0] pf_level;
  wire pf_valid;
  wire pf_pop;
  wire [INFO_W-1:0] pf_info;
  /* verilator lint_off UNUSEDSIGNAL */
  // Credits keep the FIFOs from overflowing, and the bound checker asserts it.
  wire pf_in_ready;
  wire st_in_ready;
  wire [NUM_PORTS-1:0] wr_w_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  bq_rd = (bq_count_q != {COUNT_W{1'b0}})
      && (({1'b0, pf_level} + {{STAGE_ADDR_W{1'b0}}, 1'b0, bq_rd_pending_q}) < STAGE_DEPTH);

  assign bq_wr_info = {
    res_words,
    res_tail_bytes,
    res_tag,
    res_ring,
    res_mem,
    res_port,
    res_bag_number,
    res_mem_addr[ADDR_W-1:6]
  };

  // A bag is written one cycle after its reservation, from flops, and counted once written.
  // The RAM reads at the read pointer whenever the queue holds a bag, and the prefetch FIFO
  // takes the word only after a read of its own.
  wire [COUNT_W-1:0] bq_count_next = bq_count_q + {{(COUNT_W - 1) {1'b0}}, bq_wr_valid_q}
      - {{(COUNT_W - 1) {1'b0}}, bq_rd};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_wr_ptr_q     <= {OUT_ADDR_W{1'b0}};
      bq_rd_ptr_q     <= {OUT_ADDR_W{1'b0}};
      bq_count_q      <= {COUNT_W{1'b0}};
      bq_rd_pending_q <= 1'b0;
      bq_wr_valid_q   <= 1'b0;
      bq_rd_armed_q   <= 1'b0;
    end else begin
      bq_rd_pending_q <= bq_rd;
      bq_wr_valid_q   <= res_fire;
      if (bq_wr_valid_q) begin
        bq_wr_ptr_q <= bq_wr_ptr_q + 1'b1;
      end
      if (bq_rd) begin
        bq_rd_ptr_q <= bq_rd_ptr_q + 1'b1;
      end
      bq_count_q    <= bq_count_next;
      bq_rd_armed_q <= (bq_count_next != {COUNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (res_fire) begin
      bq_wr_info_q <= bq_wr_info;
    end
  end

  emb_ram_1r1w #(
      .WIDTH (INFO_W),
      .DEPTH (OUT_WORDS),
      .ADDR_W(OUT_ADDR_W)
  ) u_bag_ram (
      .clk    (clk),
      .wr_en  (bq_wr_valid_q),
      .wr_addr(bq_wr_ptr_q),
      .wr_data(bq_wr_info_q),
      .rd_en  (bq_rd_armed_q),
      .rd_addr(bq_rd_ptr_q),
      .rd_data(bq_rd_info)
  );

  emb_fifo #(
      .WIDTH (INFO_W),
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bq_rd_pending_q),
      .in_ready (pf_in_ready),
      .in_data  (bq_rd_info),
      .out_valid(pf_valid),
      .out_ready(pf_pop),
      .out_data (pf_info),
      .level    (pf_level)
  );

  // WORD WRITES
  // One slice writes per cycle. The slice that reduces the head bag goes first,
  // and the others take turns, so the head never waits behind later bags.
  wire [ NUM_PORTS-1:0] ow_rr_grant;
  wire [ NUM_PORTS-1:0] ow_head_sel;
  wire                  ow_head_pref = |(ow_valid & ow_head_sel);
  reg                   ow_s1_valid;
  reg  [OUT_ADDR_W-1:0] ow_s1_addr;
  reg  [     BUF_W-1:0] ow_s1_word;
  reg  [OUT_ADDR_W-1:0] ow_sel_addr;
  reg  [     BUF_W-1:0] ow_sel_word;
  wire                  ow_take = |(ow_valid & ow_ready);

  generate
    if (NUM_PORTS > 1) begin : g_ow_arb
      emb_rr_arb #(
          .N(NUM_PORTS)
      ) u_ow_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (ow_valid),
          .take (!ow_head_pref),
          .grant(ow_rr_grant)
      );
    end else begin : g_ow_single
      assign ow_rr_grant = ow_valid;
    end
  endgenerate

  assign ow_ready = ow_head_pref ? ow_head_sel : ow_rr_grant;

  always @* begin
    ow_sel_addr = {OUT_ADDR_W{1'b0}};
    ow_sel_word = {BUF_W{1'b0}};
    for (port_index = 0; port_index < NUM_PORTS; port_index = port_index + 1) begin
      if (ow_ready[port_index]) begin
        ow_sel_addr = ow_sel_addr | ow_addr[port_index*OUT_ADDR_W+:OUT_ADDR_W];
        ow_sel_word = ow_sel_word | {
          ow_flags[port_index*BFLAG_W+:BFLAG_W], ow_data[port_index*STREAM_W+:STREAM_W]
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ow_s1_valid <= 1'b0;
    end else begin
      ow_s1_valid <= ow_take && !hd_bypass;
    end
  end

  always @(posedge clk) begin
    ow_s1_addr <= ow_sel_addr;
    ow_s1_word <= ow_sel_word;
  end

  // PRESENT BITS
  reg [ OUT_WORDS-1:0] present_q;
  reg [OUT_ADDR_W-1:0] rd_ptr_q;
  reg                  buf_rd_armed_q;  // some reserved word is not yet issued

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= {OUT_WORDS{1'b0}};
    end else begin
      if (ow_s1_valid) begin
        present_q[ow_s1_addr] <= 1'b1;
      end
      if (hd_issue) begin
        present_q[rd_ptr_q] <= 1'b0;
      end
    end
  end

  // OUTPUT BUFFER
  // The buffer reads at the head pointer in every cycle in which a reserved word is waiting,
  // which covers every issue, so the macro read enables come from one flop instead of the
  // issue decision. Only the read of an issue cycle is used.
  wire [BUF_W-1:0] buf_rd_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_armed_q <= 1'b0;
    end else begin
      buf_rd_armed_q <= (res_free_next != OUT_WORDS[COUNT_W-1:0]);
    end
  end

  emb_ram_1r1w #(
      .WIDTH (BUF_W),
      .DEPTH (OUT_WORDS),
      .ADDR_W(OUT_ADDR_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (ow_s1_valid),
      .wr_addr(ow_s1_addr),
      .wr_data(ow_s1_word),
      .rd_en  (buf_rd_armed_q),
      .rd_addr(rd_ptr_q),
      .rd_data(buf_rd_word)
  );

  // HEAD BAG
  wire [BAG_WORDS_W-1:0] hd_words;
  wire [     TAIL_W-1:0] hd_tail_bytes;
  wire [      TAG_W-1:0] hd_tag;
  wire [      TID_W-1:0] hd_ring;
  wire                   hd_mem;
  wire [     PORT_W-1:0] hd_port;
  wire [      BAG_W-1:0] hd_bag;
  wire [WORD_ADDR_W-1:0] hd_word_addr;
  reg  [BAG_WORDS_W-1:0] hd_word_q;  // next word of the head bag
  reg                    hd_started_q;  // memory bag whose bursts are queued

  assign {hd_words, hd_tail_bytes, hd_tag, hd_ring, hd_mem, hd_port, hd_bag, hd_word_addr} = pf_info;

  genvar sel;
  generate
    for (sel = 0; sel < NUM_PORTS; sel = sel + 1) begin : g_head_sel
      assign ow_head_sel[sel] = pf_valid && (hd_port == sel[PORT_W-1:0]);
    end
  endgenerate

  wire                   hd_last = (hd_word_q == hd_words - 1'b1);
  wire                   hd_first = (hd_word_q == {BAG_WORDS_W{1'b0}});

  // Burst split at the 4 KB boundary, which always falls on a word.
  wire [BAG_WORDS_W-1:0] hd_page_words = 7'd64 - {1'b0, hd_word_addr[5:0]};
  wire                   hd_split = hd_words > hd_page_words;
  wire [BAG_WORDS_W-1:0] hd_words_a = hd_split ? hd_page_words : hd_words;
  wire [    BEATS_W-1:0] hd_beats_total;
  wire [    BEATS_W-1:0] hd_beats_a;
  wire [    BEATS_W-1:0] hd_beats_b = hd_beats_total - hd_beats_a;
  wire                   hd_single;

  generate
    if (DATA_W == STREAM_W) begin : g_wide_beats
      assign hd_beats_total = {1'b0, hd_words};
      assign hd_beats_a     = {1'b0, hd_words_a};
      assign hd_single      = 1'b1;
    end else begin : g_narrow_beats
      wire hd_tail_half = hd_tail_bytes <= 7'd32;

      assign hd_beats_total = {hd_words, 1'b0} - {{(BEATS_W - 1) {1'b0}}, hd_tail_half};
      assign hd_beats_a     = hd_split ? {hd_words_a, 1'b0} : hd_beats_total;
      assign hd_single      = hd_last && hd_tail_half;
    end
  endgenerate

  wire hd_burst_end = hd_last || (hd_split && (hd_word_q == hd_words_a - 1'b1));
  wire hd_present = present_q[rd_ptr_q];

  // A read lands in its sink one cycle after issue, so the credit counts it.
  wire [STAGE_ADDR_W:0] st_level;
  wire [NUM_PORTS*(STAGE_ADDR_W+1)-1:0] wr_w_level;
  wire [NUM_PORTS-1:0] wr_bag_room;
  wire wr_rec_room;
  wire [NUM_PORTS-1:0] w_inflight;
  wire [NUM_PORTS-1:0] w_credit;
  reg s2_valid_q;
  reg s2_stream_q;
  reg [PORT_W-1:0] s2_port_q;
  reg s2_rec_q;
  wire                 st_credit = ({1'b0, st_level} + {{(STAGE_ADDR_W + 1) {1'b0}}, s2_valid_q && s2_stream_q})
      < STAGE_DEPTH;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_credit
      if (port == 0) begin : g_records
        assign w_inflight[port] = (s2_valid_q && !s2_stream_q && (s2_port_q == port[PORT_W-1:0]))
            || s2_rec_q;
      end else begin : g_bags
        assign w_inflight[port] = s2_valid_q && !s2_stream_q && (s2_port_q == port[PORT_W-1:0]);
      end
      assign w_credit[port] = ({1'b0, wr_w_level[port*(STAGE_ADDR_W+1)+:STAGE_ADDR_W+1]}
          + {{(STAGE_ADDR_W + 1) {1'b0}}, w_inflight[port]}) < STAGE_DEPTH;
    end
  endgenerate

  // Completion record holding register
  reg rec_valid_q;
  reg [ADDR_W-1:5] rec_addr_q;
  reg [CPL_W-1:0] rec_data_q;
  reg rec_prio_q;  // the record wins the next port 0 contest

  // Head issue
  wire hd_port0 = (hd_port == {PORT_W{1'b0}});
  wire hd_aw_want = pf_valid && hd_mem && !hd_started_q;
  wire hd_aw_push = hd_aw_want && (|(wr_bag_room & ow_head_sel))
      && !(hd_port0 && rec_prio_q && rec_valid_q);
  wire hd_sink_ready = hd_mem ? ((|(w_credit & ow_head_sel)) && (hd_started_q || hd_aw_push))
      : st_credit;

  // A stream word that arrives for the word the head waits on is not written
  // to the buffer. It enters the stream FIFO in the cycle it is accepted, or,
  // when the second stage pushes a stream word in that cycle, one cycle later
  // from the word register.
  assign hd_bypass = pf_valid && !hd_mem && !hd_present && st_credit && ow_take
      && (ow_sel_addr == rd_ptr_q);
  assign hd_direct = hd_bypass && !(s2_valid_q && s2_stream_q);
  assign hd_issue = (pf_valid && hd_present && hd_sink_ready) || hd_bypass;
  assign pf_pop = hd_issue && hd_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_word_q    <= {BAG_WORDS_W{1'b0}};
      hd_started_q <= 1'b0;
      rd_ptr_q     <= {OUT_ADDR_W{1'b0}};
    end else begin
      if (hd_issue) begin
        rd_ptr_q  <= rd_ptr_q + 1'b1;
        hd_word_q <= hd_last ? {BAG_WORDS_W{1'b0}} : hd_word_q + 1'b1;
      end
      if (hd_issue && hd_last) begin
        hd_started_q <= 1'b0;
      end else if (hd_aw_push) begin
        hd_started_q <= 1'b1;
      end
    end
  end

  // Completion record issue on port 0
  // A record waits while a port 0 bag has bursts queued and words to send,
  // because write data must follow the order of the bursts.
  wire rec_blocked = pf_valid && hd_mem && hd_port0 && (hd_started_q || hd_aw_push);
  wire rec_go = rec_valid_q && !rec_blocked && wr_rec_room && w_credit[0];
  wire [ADDR_W-1:0] rec_beat_addr;

  assign cpl_ready = init_done && !rec_valid_q;

  generate
    if (DATA_W == STREAM_W) begin : g_wide_record
      assign rec_beat_addr = {rec_addr_q[ADDR_W-1:6], 6'd0};
    end else begin : g_narrow_record
      assign rec_beat_addr = {rec_addr_q, 5'd0};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_prio_q  <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        rec_valid_q <= 1'b1;
      end else if (rec_go) begin
        rec_valid_q <= 1'b0;
      end
      if (rec_go) begin
        rec_prio_q <= 1'b0;
      end else if (hd_aw_push && hd_port0) begin
        rec_prio_q <= 1'b1;
      end
    end
  end

  // The record stays in its register until the cycle after issue, when its
  // write data is queued, so it needs no copy in the second stage.
  always @(posedge clk) begin
    if (cpl_valid && cpl_ready) begin
      rec_addr_q <= cpl_addr[ADDR_W-1:5];
      rec_data_q <= cpl_data;
    end
  end

  // SECOND STAGE, BUFFER DATA OUT
  reg              s2_last_q;
  reg              s2_first_q;
  reg [TAIL_W-1:0] s2_tail_bytes_q;
  reg [ TAG_W-1:0] s2_tag_q;
  reg [ TID_W-1:0] s2_ring_q;
  reg              s2_burst_end_q;
  reg              s2_single_q;
  reg              s2_rec_high_q;
  reg              s2_bypass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q  <= 1'b0;
      s2_stream_q <= 1'b0;
      s2_rec_q    <= 1'b0;
      s2_bypass_q <= 1'b0;
    end else begin
      s2_valid_q  <= hd_issue && !hd_direct;
      s2_stream_q <= !hd_mem;
      s2_rec_q    <= rec_go;
      s2_bypass_q <= hd_bypass && !hd_direct;
    end
  end

  always @(posedge clk) begin
    s2_port_q       <= hd_port;
    s2_last_q       <= hd_last;
    s2_first_q      <= hd_first;
    s2_tail_bytes_q <= hd_tail_bytes;
    s2_tag_q        <= hd_tag;
    s2_ring_q       <= hd_ring;
    s2_burst_end_q  <= hd_burst_end;
    s2_single_q     <= hd_single;
    s2_rec_high_q   <= (DATA_W == STREAM_W) && rec_addr_q[5];
  end

  wire [STREAM_KEEP_W-1:0] s2_tail_mask = {STREAM_KEEP_W{1'b1}} >> (7'd64 - s2_tail_bytes_q);
  wire [STREAM_KEEP_W-1:0] s2_keep = s2_last_q ? s2_tail_mask : {STREAM_KEEP_W{1'b1}};
  wire [BUF_W-1:0] s2_word = s2_bypass_q ? ow_s1_word : buf_rd_word;
  wire [BFLAG_W-1:0] s2_flags = s2_word[STREAM_W+:BFLAG_W];
  wire [TUSER_W-1:0] s2_tuser = {s2_first_q, s2_flags, s2_tag_q};

  // Head word taken straight from the slices
  wire [STREAM_KEEP_W-1:0] hd_tail_mask = {STREAM_KEEP_W{1'b1}} >> (7'd64 - hd_tail_bytes);
  wire [STREAM_KEEP_W-1:0] hd_keep = hd_last ? hd_tail_mask : {STREAM_KEEP_W{1'b1}};
  wire [TUSER_W-1:0] hd_tuser = {hd_first, ow_sel_word[STREAM_W+:BFLAG_W], hd_tag};

  // STREAM REGISTER
  wire st_push = (s2_valid_q && s2_stream_q) || hd_direct;
  wire [STREAM_ENTRY_W-1:0] st_entry;
  wire [STREAM_ENTRY_W-1:0] st_in_entry = hd_direct ?
      {hd_keep, hd_last, hd_ring, hd_tuser, ow_sel_word[STREAM_W-1:0]} :
      {s2_keep, s2_last_q, s2_ring_q, s2_tuser, s2_word[STREAM_W-1:0]};

  emb_fifo #(
      .WIDTH (STREAM_ENTRY_W),
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (st_push),
      .in_ready (st_in_ready),
      .in_data  (st_in_entry),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data (st_entry),
      .level    (st_level)
  );

  wire [STREAM_KEEP_W-1:0] st_keep;
  wire                     st_last;
  wire [        TID_W-1:0] st_ring;
  wire [      TUSER_W-1:0] st_user;

  // Sideband outputs are forced low while idle, so they are known from reset.
  assign {st_keep, st_last, st_ring, st_user, m_axis_tdata} = st_entry;
  assign m_axis_tkeep = m_axis_tvalid ? st_keep : {STREAM_KEEP_W{1'b0}};
  assign m_axis_tlast = m_axis_tvalid && st_last;
  assign m_axis_tid = m_axis_tvalid ? st_ring : {TID_W{1'b0}};
  assign m_axis_tuser = m_axis_tvalid ? st_user : {TUSER_W{1'b0}};

  wire st_bag_end = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  reg [31:0] stream_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_seq_q <= 32'd0;
    end else if (st_bag_end) begin
      stream_seq_q <= stream_seq_q + 32'd1;
    end
  end

  assign out_stream_seq = stream_seq_q;

  // WRITE ENGINES
  wire [NUM_PORTS-1:0] wr_bag_done;
  wire [NUM_PORTS*TAG_W-1:0] wr_bag_done_tag;
  wire [NUM_PORTS-1:0] wr_bag_done_err;
  wire [NUM_PORTS-1:0] wr_ev_valid;
  wire [NUM_PORTS-1:0] wr_ev_ready;
  wire [NUM_PORTS*EV_W-1:0] wr_ev_entry;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire w_bag = s2_valid_q && !s2_stream_q && (s2_port_q == port[PORT_W-1:0]);
      wire w_rec = (port == 0) && s2_rec_q;
      wire [STREAM_W-1:0] w_data = w_rec ? {rec_data_q, rec_data_q} : buf_rd_word[STREAM_W-1:0];
      /* verilator lint_off UNUSEDSIGNAL */
      // Only port 0 writes records.
      wire rec_room_port;
      wire cpl_done_port;
      wire cpl_done_err_port;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [STREAM_KEEP_W-1:0] w_strb = w_rec
          ? (s2_rec_high_q ? {{(CPL_BYTES) {1'b1}}, {(CPL_BYTES) {1'b0}}}
                           : {{(CPL_BYTES) {1'b0}}, {(CPL_BYTES) {1'b1}}})
          : s2_keep;

      emb_out_wr #(
          .HAS_RECORDS(port == 0)
      ) u_wr (
          .clk           (clk),
          .rst_n         (rst_n),
          .init_done     (init_done),
          .bag_push      (hd_aw_push && ow_head_sel[port]),
          .bag_room      (wr_bag_room[port]),
          .bag_addr      ({hd_word_addr, 6'd0}),
          .bag_beats_a   (hd_beats_a),
          .bag_beats_b   (hd_beats_b),
          .bag_tag       (hd_tag),
          .bag_number    (hd_bag),
          .rec_push      ((port == 0) && rec_go),
          .rec_room      (rec_room_port),
          .rec_addr      (rec_beat_addr),
          .w_push        (w_bag || w_rec),
          .w_in_ready    (wr_w_in_ready[port]),
          .w_data        (w_data),
          .w_strb        (w_strb),
          .w_single      (w_rec || s2_single_q),
          .w_last        (w_rec || s2_burst_end_q),
          .w_level       (wr_w_level[port*(STAGE_ADDR_W+1)+:STAGE_ADDR_W+1]),
          .opt_aw_push   (opt_aw_push[port]),
          .opt_aw_room   (opt_aw_room[port]),
          .opt_aw_addr   (opt_aw_addr[port*ADDR_W+:ADDR_W]),
          .opt_aw_beats_a(opt_aw_beats_a[port*AXI_LEN_W+:AXI_LEN_W]),
          .opt_aw_beats_b(opt_aw_beats_b[port*AXI_LEN_W+:AXI_LEN_W]),
          .opt_aw_entry  (opt_aw_entry[port*6+:6]),
          .opt_aw_final  (opt_aw_final[port]),
          .opt_w_push    (opt_w_push[port]),
          .opt_w_room    (opt_w_room[port]),
          .opt_w_data    (opt_w_data[port*DATA_W+:DATA_W]),
          .opt_w_strb    (opt_w_strb[port*STRB_W+:STRB_W]),
          .opt_w_last    (opt_w_last[port]),
          .opt_b_valid   (opt_b_valid[port]),
          .opt_b_entry   (opt_b_entry[port*6+:6]),
          .opt_b_final   (opt_b_final[port]),
          .opt_b_err     (opt_b_err[port]),
          .m_axi_awid    (m_axi_awid[port*AXI_ID_W+:AXI_ID_W]),
          .m_axi_awaddr  (m_axi_awaddr[port*ADDR_W+:ADDR_W]),
          .m_axi_awlen   (m_axi_awlen[port*AXI_LEN_W+:AXI_LEN_W]),
          .m_axi_awvalid (m_axi_awvalid[port]),
          .m_axi_awready (m_axi_awready[port]),
          .m_axi_wdata   (m_axi_wdata[port*DATA_W+:DATA_W]),
          .m_axi_wstrb   (m_axi_wstrb[port*STRB_W+:STRB_W]),
          .m_axi_wlast   (m_axi_wlast[port]),
          .m_axi_wvalid  (m_axi_wvalid[port]),
          .m_axi_wready  (m_axi_wready[port]),
          .m_axi_bid     (m_axi_bid[port*AXI_ID_W+:AXI_ID_W]),
          .m_axi_bresp   (m_axi_bresp[port*2+:2]),
          .m_axi_bvalid  (m_axi_bvalid[port]),
          .m_axi_bready  (m_axi_bready[port]),
          .winv_valid    (winv_valid[port]),
          .winv_addr     (winv_addr[port*ADDR_W+:ADDR_W]),
          .winv_bytes    (winv_bytes[port*BAG_BYTES_W+:BAG_BYTES_W]),
          .winv_done     (winv_done[port]),
          .bag_done      (wr_bag_done[port]),
          .bag_done_tag  (wr_bag_done_tag[port*TAG_W+:TAG_W]),
          .bag_done_err  (wr_bag_done_err[port]),
          .cpl_done      (cpl_done_port),
          .cpl_done_err  (cpl_done_err_port),
          .ev_valid      (wr_ev_valid[port]),
          .ev_ready      (wr_ev_ready[port]),
          .ev_entry      (wr_ev_entry[port*EV_W+:EV_W])
      );

      if (port == 0) begin : g_record_port
        assign wr_rec_room  = rec_room_port;
        assign cpl_done     = cpl_done_port;
        assign cpl_done_err = cpl_done_err_port;
      end

      // Fixed burst attributes
      assign m_axi_awsize[port*3+:3]  = AXI_SIZE[2:0];
      assign m_axi_awburst[port*2+:2] = 2'b01;
      assign m_axi_awlock[port]       = 1'b0;
      assign m_axi_awcache[port*4+:4] = 4'b0011;
      assign m_axi_awprot[port*3+:3]  = 3'b000;
      assign m_axi_awqos[port*4+:4]   = 4'b0000;
    end
  endgenerate

  // TAGS IN FLIGHT
  // A bag whose write failed stays counted until its error event is accepted, so the
  // job cannot retire before its status has taken the write error.
  reg [NUM_TAGS*LIVE_W-1:0] live_q;
  reg [NUM_TAGS*LIVE_W-1:0] live_next;
  reg [LIVE_W-1:0] live_drop;

  always @* begin
    live_next = live_q;
    for (tag_index = 0; tag_index < NUM_TAGS; tag_index = tag_index + 1) begin
      live_drop = {LIVE_W{1'b0}};
      if (st_bag_end && (m_axis_tuser[TUSER_TAG_LSB+:TAG_W] == tag_index[TAG_W-1:0])) begin
        live_drop = live_drop + 1'b1;
      end
      for (port_index = 0; port_index < NUM_PORTS; port_index = port_index + 1) begin
        if (wr_bag_done[port_index] && !wr_bag_done_err[port_index]
            && (wr_bag_done_tag[port_index*TAG_W+:TAG_W] == tag_index[TAG_W-1:0])) begin
          live_drop = live_drop + 1'b1;
        end
      end
      if (ev_valid && ev_ready && (ev_tag == tag_index[TAG_W-1:0])) begin
        live_drop = live_drop + 1'b1;
      end
      live_next[tag_index*LIVE_W+:LIVE_W] = live_q[tag_index*LIVE_W+:LIVE_W]
          + {{(LIVE_W - 1) {1'b0}}, res_fire && (res_tag == tag_index[TAG_W-1:0])} - live_drop;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {(NUM_TAGS * LIVE_W) {1'b0}};
    end else begin
      live_q <= live_next;
    end
  end

  genvar busy;
  generate
    for (busy = 0; busy < NUM_TAGS; busy = busy + 1) begin : g_busy
      assign out_tag_busy[busy] = |live_q[busy*LIVE_W+:LIVE_W];
    end
  endgenerate

  // ERROR EVENTS
  wire [NUM_PORTS-1:0] ev_grant;
  reg                  ev_valid_q;
  wire                 ev_load = !ev_valid_q || ev_ready;
  reg  [     EV_W-1:0] ev_entry_q;
  reg  [     EV_W-1:0] ev_sel;

  generate
    if (NUM_PORTS > 1) begin : g_ev_arb
      emb_rr_arb #(
          .N(NUM_PORTS)
      ) u_ev_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (wr_ev_valid),
          .take (ev_load),
          .grant(ev_grant)
      );
    end else begin : g_ev_single
      assign ev_grant = wr_ev_valid;
    end
  endgenerate

  assign wr_ev_ready = ev_load ? ev_grant : {NUM_PORTS{1'b0}};

  always @* begin
    ev_sel = {EV_W{1'b0}};
    for (port_index = 0; port_index < NUM_PORTS; port_index = port_index + 1) begin
      if (ev_grant[port_index]) begin
        ev_sel = ev_sel | wr_ev_entry[port_index*EV_W+:EV_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
    end else if (ev_load) begin
      ev_valid_q <= |wr_ev_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_entry_q <= {EV_W{1'b0}};
    end else if (ev_load) begin
      ev_entry_q <= ev_sel;
    end
  end

  assign ev_valid = ev_valid_q;
  // Every event here is a bag write error, which always faults. The log takes
  // the ring from the job table.
  assign {ev_tag, ev_bag} = ev_entry_q;
  assign ev_ring = {TID_W{1'b0}};
  assign ev_fault = 1'b1;
  assign ev_code = ERR_WRITE;
  assign ev_pos = {POS_W{1'b0}};
  assign ev_zero = 1'b0;

endmodule
