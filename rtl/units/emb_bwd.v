// Gradient scatter: combining store of backward tokens, drained segment by segment.
module emb_bwd (
    clk,
    rst_n,
    bbg_valid,
    bbg_ready,
    bbg_tag,
    bbg_ring,
    bbg_addr,
    bbg_dim,
    btk_valid,
    btk_ready,
    btk_tag,
    btk_bag,
    btk_pos,
    btk_row,
    btk_scale,
    btk_skip,
    btk_bag_last,
    btk_end,
    btk_cut,
    cq_cancel,
    bwd_tag_busy,
    crd_req_valid,
    crd_req_ready,
    crd_req_addr,
    crd_req_len,
    crd_req_id,
    crd_ret_valid,
    crd_ret_id,
    crd_ret_data,
    crd_ret_resp,
    crd_ret_last,
    bop_valid,
    bop_ready,
    bop_head,
    bop_tag,
    bop_row,
    bop_bag,
    bop_pos,
    bop_sumsq,
    bop_data,
    bop_last,
    bop_end,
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

  localparam CHUNK_BITS = LANES * 32;
  localparam CHUNKS_W = CHUNK_W + 1;
  localparam INFO_W = 32 + BAG_W + POS_W;
  localparam HAZ_STAGES = 4;
  localparam PEND_W = 4;
  localparam EV_DEPTH = NUM_TAGS;  // one gradient error per job at most
  localparam EV_DEPTH_W = TAG_W;
  localparam EV_W = ERR_CODE_W + TAG_W + TID_W;

  input wire clk;
  input wire rst_n;

  // BAGS AND TOKENS FROM THE BACKWARD EXPANDER
  input wire bbg_valid;
  output wire bbg_ready;
  input wire [TAG_W-1:0] bbg_tag;
  input wire [TID_W-1:0] bbg_ring;
  input wire [ADDR_W-1:0] bbg_addr;
  input wire [DIM_W-1:0] bbg_dim;
  input wire btk_valid;
  output wire btk_ready;
  input wire [TAG_W-1:0] btk_tag;
  input wire [BAG_W-1:0] btk_bag;
  input wire [POS_W-1:0] btk_pos;
  input wire [31:0] btk_row;
  input wire [31:0] btk_scale;
  input wire btk_skip;
  input wire btk_bag_last;
  input wire btk_end;
  input wire btk_cut;

  // JOB STATUS
  input wire [NUM_TAGS-1:0] cq_cancel;
  output wire [NUM_TAGS-1:0] bwd_tag_busy;

  // GRADIENT READS
  output wire crd_req_valid;
  input wire crd_req_ready;
  output wire [ADDR_W-1:0] crd_req_addr;
  output wire [AXI_LEN_W-1:0] crd_req_len;
  output wire [CTRL_ID_W-1:0] crd_req_id;
  input wire crd_ret_valid;
  input wire [CTRL_ID_W-1:0] crd_ret_id;
  input wire [DATA_W-1:0] crd_ret_data;
  input wire [1:0] crd_ret_resp;
  input wire crd_ret_last;

  // COMBINED ROWS TO EMB_OPT
  output wire bop_valid;
  input wire bop_ready;
  output wire bop_head;
  output wire [TAG_W-1:0] bop_tag;
  output wire [31:0] bop_row;
  output wire [BAG_W-1:0] bop_bag;
  output wire [POS_W-1:0] bop_pos;
  output wire [31:0] bop_sumsq;
  output wire [DATA_W-1:0] bop_data;
  output wire bop_last;
  output wire bop_end;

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

  // TAG STATE
  reg [NUM_TAGS-1:0] tag_live;
  reg [NUM_TAGS-1:0] tag_faulted;
  wire [NUM_TAGS-1:0] tag_cut = cq_cancel | tag_faulted;

  // GRADIENT FETCH
  wire acc_valid;
  wire acc_ready;
  wire acc_err;
  wire [GBUF_ADDR_W-1:0] acc_base;
  wire [DIM_W-1:0] acc_dim;
  wire acc_next;
  wire rel_valid;
  wire gb_rd_en;
  wire [GBUF_ADDR_W-1:0] gb_rd_chunk;
  wire [CHUNK_BITS-1:0] gb_rd_data;
  wire gerr_valid;
  wire [ERR_CODE_W-1:0] gerr_code;
  wire [TAG_W-1:0] gerr_tag;
  wire [TID_W-1:0] gerr_ring;
  wire [NUM_TAGS-1:0] id_tag_busy;

  emb_bwd_grad u_grad (
      .clk          (clk),
      .rst_n        (rst_n),
      .bbg_valid    (bbg_valid),
      .bbg_ready    (bbg_ready),
      .bbg_tag      (bbg_tag),
      .bbg_ring     (bbg_ring),
      .bbg_addr     (bbg_addr),
      .bbg_dim      (bbg_dim),
      .crd_req_valid(crd_req_valid),
      .crd_req_ready(crd_req_ready),
      .crd_req_addr (crd_req_addr),
      .crd_req_len  (crd_req_len),
      .crd_req_id   (crd_req_id),
      .crd_ret_valid(crd_ret_valid),
      .crd_ret_id   (crd_ret_id),
      .crd_ret_data (crd_ret_data),
      .crd_ret_resp (crd_ret_resp),
      .crd_ret_last (crd_ret_last),
      .acc_valid    (acc_valid),
      .acc_ready    (acc_ready),
      .acc_err      (acc_err),
      .acc_base     (acc_base),
      .acc_dim      (acc_dim),
      .acc_next     (acc_next),
      .rel_valid    (rel_valid),
      .rd_en        (gb_rd_en),
      .rd_chunk     (gb_rd_chunk),
      .rd_data      (gb_rd_data),
      .err_valid    (gerr_valid),
      .err_code     (gerr_code),
      .err_tag      (gerr_tag),
      .err_ring     (gerr_ring),
      .id_tag_busy  (id_tag_busy)
  );

  // SEGMENT CAPACITY BY CHUNKS PER ROW
  wire [SEG_ROWS_W-1:0] segcap_rom[0:CHUNKS_MAX];
  genvar k;
  generate
    for (k = 0; k <= CHUNKS_MAX; k = k + 1) begin : g_segcap
      if (k == 0) begin : g_zero
        assign segcap_rom[k] = {SEG_ROWS_W{1'b0}};
      end else begin : g_cap
        localparam integer CAP = (STORE_WORDS / k > SEGCAP_MAX) ? SEGCAP_MAX : STORE_WORDS / k;
        assign segcap_rom[k] = CAP[SEG_ROWS_W-1:0];
      end
    end
  endgenerate

  // FILL STATE
  reg fill_half;
  reg [SEG_ROWS_W-1:0] fill_count;
  reg [TAG_W-1:0] fill_tag;
  reg [CHUNKS_W-1:0] fill_chunks;
  reg [DIM_W-1:0] fill_dim;
  reg close_pending;
  reg [PEND_W-1:0] half_pend[0:1];
  reg cl_valid;
  reg cl_half;
  reg [SEG_ROWS_W-1:0] cl_count;
  reg [CHUNKS_W-1:0] cl_chunks;
  reg [DIM_W-1:0] cl_dim;
  reg [TAG_W-1:0] cl_tag;
  reg cl_last;
  reg cl_drop;
  reg drain_half;
  wire drain_busy;

  // TAG CAM OF THE OPEN SEGMENT
  wire [SEGCAP_MAX-1:0] cam_match;
  integer i;

  wire cam_hit = |cam_match;

  // ACCEPT
  /* verilator lint_off UNUSEDSIGNAL */
  // Rounded-up chunk count, of which only the quotient bits are used.
  wire [DIM_W:0] acc_chunks_round = {1'b0, acc_dim} + (LANES[DIM_W:0] - 1'b1);
  wire [DIM_W:0] acc_chunks_full = acc_chunks_round >> LANE_W;
  wire [DIM_W:0] acc_tail_full = {1'b0, acc_dim} - ((acc_chunks_full - 1'b1) << LANE_W);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHUNKS_W-1:0] acc_chunks = acc_chunks_full[CHUNKS_W-1:0];
  wire [LANE_W:0] acc_tail = acc_tail_full[LANE_W:0];
  wire [SEG_ROWS_W-1:0] acc_segcap = segcap_rom[acc_chunks];

  wire other_half_free = !cl_valid && !(drain_busy && (drain_half != fill_half));
  wire close_go = other_half_free && (close_pending || (btk_valid && btk_end));
  wire a1_free;
  wire tok_skip = btk_skip || tag_cut[btk_tag] || acc_err;
  wire tok_new_row = !tok_skip && !cam_hit;

  // A new row that finds the segment full closes it and waits for the next segment, while
  // duplicates of the full segment's rows still combine into it.
  wire tok_overflow = btk_valid && !btk_end && !close_pending && acc_valid && acc_ready &&
                      tok_new_row && (fill_count == acc_segcap);
  wire tok_go = btk_valid && !btk_end && !close_pending && acc_valid && acc_ready && a1_free &&
                !(tok_new_row && (fill_count == acc_segcap));
  wire tok_alloc = tok_go && tok_new_row;

  assign btk_ready = tok_go || (close_go && !close_pending);
  assign acc_next  = tok_go && btk_bag_last;

  // PIPELINE TO THE ISSUE STAGE
  reg a1_valid;
  reg a1_skip;
  reg a1_hit;
  reg [SEGCAP_MAX-1:0] a1_match;
  reg [SEG_SLOT_W-1:0] a1_slot;
  reg a1_half;
  reg a1_bag_last;
  reg [31:0] a1_scale;
  reg [GBUF_ADDR_W-1:0] a1_gbase;
  reg [CHUNKS_W-1:0] a1_chunks;
  reg [LANE_W:0] a1_tail;
  reg a2_valid;
  reg a2_skip;
  reg a2_new;
  reg [SEG_SLOT_W-1:0] a2_slot;
  reg a2_half;
  reg a2_bag_last;
  reg [31:0] a2_scale;
  reg [GBUF_ADDR_W-1:0] a2_gbase;
  reg [CHUNKS_W-1:0] a2_chunks;
  reg [LANE_W:0] a2_tail;
  reg is_valid;
  reg is_skip;
  reg is_new;
  reg [STORE_ADDR_W-1:0] is_base;
  reg is_half;
  reg is_bag_last;
  reg [31:0] is_scale;
  reg [GBUF_ADDR_W-1:0] is_gchunk;  // gradient chunk of the operation at issue
  reg [CHUNKS_W-1:0] is_chunks;
  reg [LANE_W:0] is_tail;
  reg [CHUNKS_W-1:0] is_chunk;

  reg [SEG_SLOT_W-1:0] a1_enc;

  always @(*) begin
    a1_enc = {SEG_SLOT_W{1'b0}};
    for (i = 0; i < SEGCAP_MAX; i = i + 1) begin
      if (a1_match[i]) a1_enc = a1_enc | i[SEG_SLOT_W-1:0];
    end
  end

  wire [HAZ_STAGES*(STORE_ADDR_W+1)-1:0] haz_addr;
  wire [HAZ_STAGES-1:0] haz_valid;
  wire [STORE_ADDR_W-1:0] is_addr = is_base + {{(STORE_ADDR_W - CHUNKS_W) {1'b0}}, is_chunk};
  reg is_hazard;

  always @(*) begin
    is_hazard = 1'b0;
    for (i = 0; i < HAZ_STAGES; i = i + 1) begin
      if (haz_valid[i] && (haz_addr[i*(STORE_ADDR_W+1)+:STORE_ADDR_W+1] == {is_half, is_addr}))
        is_hazard = 1'b1;
    end
  end

  wire is_chunk_last = (is_chunk == is_chunks - 1'b1);
  wire is_op = is_valid && !is_skip && !is_hazard;
  wire is_fin = is_valid && (is_skip || (is_chunk_last && !is_hazard));
  wire is_take = a2_valid && (!is_valid || is_fin);
  wire a2_take = a1_valid && (!a2_valid || is_take);

  assign a1_free   = !a1_valid || a2_take;
  assign rel_valid = is_fin && is_bag_last;

  wire [STORE_ADDR_W-1:0] a2_base_product = a2_slot * a2_chunks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid    <= 1'b0;
      a1_skip     <= 1'b0;
      a1_hit      <= 1'b0;
      a1_match    <= {SEGCAP_MAX{1'b0}};
      a1_slot     <= {SEG_SLOT_W{1'b0}};
      a1_half     <= 1'b0;
      a1_bag_last <= 1'b0;
      a1_scale    <= 32'd0;
      a1_gbase    <= {GBUF_ADDR_W{1'b0}};
      a1_chunks   <= {CHUNKS_W{1'b0}};
      a1_tail     <= {(LANE_W + 1) {1'b0}};
      a2_valid    <= 1'b0;
      a2_skip     <= 1'b0;
      a2_new      <= 1'b0;
      a2_slot     <= {SEG_SLOT_W{1'b0}};
      a2_half     <= 1'b0;
      a2_bag_last <= 1'b0;
      a2_scale    <= 32'd0;
      a2_gbase    <= {GBUF_ADDR_W{1'b0}};
      a2_chunks   <= {CHUNKS_W{1'b0}};
      a2_tail     <= {(LANE_W + 1) {1'b0}};
      is_valid    <= 1'b0;
      is_skip     <= 1'b0;
      is_new      <= 1'b0;
      is_base     <= {STORE_ADDR_W{1'b0}};
      is_half     <= 1'b0;
      is_bag_last <= 1'b0;
      is_scale    <= 32'd0;
      is_gchunk   <= {GBUF_ADDR_W{1'b0}};
      is_chunks   <= {CHUNKS_W{1'b0}};
      is_tail     <= {(LANE_W + 1) {1'b0}};
      is_chunk    <= {CHUNKS_W{1'b0}};
    end else begin
      // issue stage
      if (is_op) begin
        is_chunk  <= is_chunk + 1'b1;
        is_gchunk <= is_gchunk + 1'b1;
      end
      if (is_fin) begin
        is_valid <= 1'b0;
      end
      if (is_take) begin
        is_valid    <= 1'b1;
        is_skip     <= a2_skip;
        is_new      <= a2_new;
        is_base     <= a2_base_product;
        is_half     <= a2_half;
        is_bag_last <= a2_bag_last;
        is_scale    <= a2_scale;
        is_gchunk   <= a2_gbase;
        is_chunks   <= a2_chunks;
        is_tail     <= a2_tail;
        is_chunk    <= {CHUNKS_W{1'b0}};
      end

      // slot encode
      if (is_take) begin
        a2_valid <= 1'b0;
      end
      if (a2_take) begin
        a2_valid    <= 1'b1;
        a2_skip     <= a1_skip;
        a2_new      <= !a1_hit;
        a2_slot     <= a1_hit ? a1_enc : a1_slot;
        a2_half     <= a1_half;
        a2_bag_last <= a1_bag_last;
        a2_scale    <= a1_scale;
        a2_gbase    <= a1_gbase;
        a2_chunks   <= a1_chunks;
        a2_tail     <= a1_tail;
      end

      // lookup result
      if (a2_take) begin
        a1_valid <= 1'b0;
      end
      if (tok_go) begin
        a1_valid    <= 1'b1;
        a1_skip     <= tok_skip;
        a1_hit      <= cam_hit;
        a1_match    <= cam_match;
        a1_slot     <= fill_count[SEG_SLOT_W-1:0];
        a1_half     <= fill_half;
        a1_bag_last <= btk_bag_last;
        a1_scale    <= btk_scale;
        a1_gbase    <= acc_base;
        a1_chunks   <= acc_chunks;
        a1_tail     <= acc_tail;
      end
    end
  end

  // COMBINING DATAPATH AND STORE
  wire st_rd_en;
  wire st_rd_half;
  wire [STORE_ADDR_W-1:0] st_rd_addr;
  wire [CHUNK_BITS-1:0] st_rd_data;
  wire st_wr_en;
  wire st_wr_half;
  wire [STORE_ADDR_W-1:0] st_wr_addr;
  wire [CHUNK_BITS-1:0] st_wr_data;
  wire cb_done_valid;
  wire cb_done_half;
  wire [LANE_W:0] is_elems = is_chunk_last ? is_tail : LANES[LANE_W:0];

  emb_bwd_comb u_comb (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid   (is_op),
      .op_half    (is_half),
      .op_addr    (is_addr),
      .op_chunk   (is_gchunk),
      .op_elems   (is_elems),
      .op_scale   (is_scale),
      .op_new     (is_new),
      .op_last    (is_chunk_last),
      .busy_addr  (haz_addr),
      .busy_valid (haz_valid),
      .gb_rd_en   (gb_rd_en),
      .gb_rd_chunk(gb_rd_chunk),
      .gb_rd_data (gb_rd_data),
      .st_rd_en   (st_rd_en),
      .st_rd_half (st_rd_half),
      .st_rd_addr (st_rd_addr),
      .st_rd_data (st_rd_data),
      .st_wr_en   (st_wr_en),
      .st_wr_half (st_wr_half),
      .st_wr_addr (st_wr_addr),
      .st_wr_data (st_wr_data),
      .done_valid (cb_done_valid),
      .done_half  (cb_done_half)
  );

  wire dr_rd_en;
  wire [STORE_ADDR_W-1:0] dr_rd_addr;
  wire dr_info_en;
  wire [SEG_SLOT_W-1:0] dr_info_addr;
  wire [CHUNK_BITS-1:0] half_rd_data[0:1];
  wire [INFO_W-1:0] half_info_data[0:1];
  reg [1:0] st_rd_half_q;  // half of the fill read, in the read and the data cycle

  // The row information is written a cycle after the allocation, so that the write enable and
  // the token fields reach the macros from flops.
  reg [1:0] info_wr_en;
  reg [SEG_SLOT_W-1:0] info_wr_addr;
  reg [INFO_W-1:0] info_wr_data;

  genvar h;

  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      wire fill_rd = st_rd_en && (st_rd_half == h);
      wire drain_rd = dr_rd_en && (drain_half == h);

      emb_bwd_store u_store (
          .clk        (clk),
          .rst_n      (rst_n),
          .rd_req     (fill_rd || drain_rd),
          .rd_req_addr(fill_rd ? st_rd_addr : dr_rd_addr),
          .rd_data    (half_rd_data[h]),
          .wr_req     (st_wr_en && (st_wr_half == h)),
          .wr_req_addr(st_wr_addr),
          .wr_data    (st_wr_data)
      );

      emb_ram_1r1w #(
          .WIDTH (INFO_W),
          .DEPTH (SEGCAP_MAX),
          .ADDR_W(SEG_SLOT_W)
      ) u_info (
          .clk    (clk),
          .wr_en  (info_wr_en[h]),
          .wr_addr(info_wr_addr),
          .wr_data(info_wr_data),
          .rd_en  (dr_info_en && (drain_half == h)),
          .rd_addr(dr_info_addr),
          .rd_data(half_info_data[h])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_rd_half_q <= 2'b00;
      info_wr_en   <= 2'b00;
      info_wr_addr <= {SEG_SLOT_W{1'b0}};
    end else begin
      st_rd_half_q <= {st_rd_half_q[0], st_rd_half};
      info_wr_en   <= {tok_alloc && fill_half, tok_alloc && !fill_half};
      if (tok_alloc) begin
        info_wr_addr <= fill_count[SEG_SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (tok_alloc) begin
      info_wr_data <= {btk_row, btk_bag, btk_pos};
    end
  end

  assign st_rd_data = half_rd_data[st_rd_half_q[1]];

  // SEGMENT CONTROL
  wire dr_start = cl_valid && (half_pend[cl_half] == {PEND_W{1'b0}}) && !drain_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_half     <= 1'b0;
      fill_count    <= {SEG_ROWS_W{1'b0}};
      fill_tag      <= {TAG_W{1'b0}};
      fill_chunks   <= {CHUNKS_W{1'b0}};
      fill_dim      <= {DIM_W{1'b0}};
      close_pending <= 1'b0;
      half_pend[0]  <= {PEND_W{1'b0}};
      half_pend[1]  <= {PEND_W{1'b0}};
      cl_valid      <= 1'b0;
      cl_half       <= 1'b0;
      cl_count      <= {SEG_ROWS_W{1'b0}};
      cl_chunks     <= {CHUNKS_W{1'b0}};
      cl_dim        <= {DIM_W{1'b0}};
      cl_tag        <= {TAG_W{1'b0}};
      cl_last       <= 1'b0;
      cl_drop       <= 1'b0;
      drain_half    <= 1'b0;
    end else begin
      if (tok_go && !tok_skip) begin
        fill_tag    <= btk_tag;
        fill_chunks <= acc_chunks;
        fill_dim    <= acc_dim;
      end
      if (tok_alloc) begin
        fill_count <= fill_count + 1'b1;
      end
      if (tok_overflow) begin
        close_pending <= 1'b1;
      end

      // tokens with store operations in flight, per half
      half_pend[0] <= half_pend[0] + {{(PEND_W - 1) {1'b0}}, tok_go && !tok_skip && !fill_half} -
                      {{(PEND_W - 1) {1'b0}}, cb_done_valid && !cb_done_half};
      half_pend[1] <= half_pend[1] + {{(PEND_W - 1) {1'b0}}, tok_go && !tok_skip && fill_half} -
                      {{(PEND_W - 1) {1'b0}}, cb_done_valid && cb_done_half};

      if (close_go) begin
        cl_valid      <= 1'b1;
        cl_half       <= fill_half;
        cl_count      <= fill_count;
        cl_chunks     <= fill_chunks;
        cl_dim        <= fill_dim;
        cl_tag        <= close_pending ? fill_tag : btk_tag;
        cl_last       <= !close_pending;
        cl_drop       <= !close_pending && btk_cut;
        fill_half     <= !fill_half;
        fill_count    <= {SEG_ROWS_W{1'b0}};
        close_pending <= 1'b0;
      end
      if (dr_start) begin
        cl_valid   <= 1'b0;
        drain_half <= cl_half;
      end
    end
  end

  // CAM ENTRIES
  emb_bwd_cam u_cam (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (close_go),
      .alloc     (tok_alloc),
      .alloc_slot(fill_count[SEG_SLOT_W-1:0]),
      .key       (btk_row),
      .match     (cam_match)
  );

  // DRAIN
  wire ev_pending;
  wire end_valid;
  wire [TAG_W-1:0] end_tag;

  emb_bwd_drain u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (dr_start),
      .start_count (cl_count),
      .start_chunks(cl_chunks),
      .start_dim   (cl_dim),
      .start_tag   (cl_tag),
      .start_last  (cl_last),
      .start_drop  (cl_drop),
      .busy        (drain_busy),
      .rd_en       (dr_rd_en),
      .rd_addr     (dr_rd_addr),
      .rd_data     (half_rd_data[drain_half]),
      .info_rd_en  (dr_info_en),
      .info_rd_addr(dr_info_addr),
      .info_rd_data(half_info_data[drain_half]),
      .tag_cut     (tag_cut),
      .end_hold    (ev_pending),
      .end_valid   (end_valid),
      .end_tag     (end_tag),
      .bop_valid   (bop_valid),
      .bop_ready   (bop_ready),
      .bop_head    (bop_head),
      .bop_tag     (bop_tag),
      .bop_row     (bop_row),
      .bop_bag     (bop_bag),
      .bop_pos     (bop_pos),
      .bop_sumsq   (bop_sumsq),
      .bop_data    (bop_data),
      .bop_last    (bop_last),
      .bop_end     (bop_end)
  );

  // ERROR EVENTS
  wire ev_push = gerr_valid && !tag_cut[gerr_tag];
  wire [EV_W-1:0] ev_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // One error per job and one job per tag, so the queue never refuses a push.
  wire ev_in_ready;
  wire [EV_DEPTH_W:0] ev_level;
  /* verilator lint_on UNUSEDSIGNAL */

  emb_fifo #(
      .WIDTH (EV_W),
      .DEPTH (EV_DEPTH),
      .ADDR_W(EV_DEPTH_W)
  ) u_ev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_push),
      .in_ready (ev_in_ready),
      .in_data  ({gerr_code, gerr_tag, gerr_ring}),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data (ev_data),
      .level    (ev_level)
  );

  assign {ev_code, ev_tag, ev_ring} = ev_data;
  assign ev_bag                     = {BAG_W{1'b0}};
  assign ev_pos                     = {POS_W{1'b0}};
  assign ev_fault                   = 1'b1;
  assign ev_zero                    = 1'b0;
  assign ev_pending                 = ev_valid;

  // TAG BUSY
  wire [NUM_TAGS-1:0] bbg_onehot = {{(NUM_TAGS - 1) {1'b0}}, bbg_valid && bbg_ready} << bbg_tag;
  wire [NUM_TAGS-1:0] btk_onehot = {{(NUM_TAGS - 1) {1'b0}}, btk_valid && btk_ready} << btk_tag;
  wire [NUM_TAGS-1:0] end_onehot = {{(NUM_TAGS - 1) {1'b0}}, end_valid} << end_tag;
  wire [NUM_TAGS-1:0] err_onehot = {{(NUM_TAGS - 1) {1'b0}}, ev_push} << gerr_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live    <= {NUM_TAGS{1'b0}};
      tag_faulted <= {NUM_TAGS{1'b0}};
    end else begin
      tag_live    <= (tag_live | bbg_onehot | btk_onehot) & ~end_onehot;
      tag_faulted <= (tag_faulted | err_onehot) & ~end_onehot;
    end
  end

  assign bwd_tag_busy = tag_live | bbg_onehot | btk_onehot | id_tag_busy;

endmodule
