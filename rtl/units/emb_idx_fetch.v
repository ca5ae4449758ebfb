// Offset and index fetch with control read IDs and in-order commit.
module emb_idx_fetch (
    clk,
    rst_n,
    job_live,
    job_cut,
    job_gen,
    job_tag,
    job_nbags,
    job_off_base,
    job_idx_base,
    job_wgt_base,
    job_idx64,
    job_weighted,
    job_of_done,
    job_cf_done,
    off_stop,
    off_rd_ptr,
    o0_valid,
    o0_value,
    lim_k,
    lim_final,
    tail_p,
    of_done_pulse,
    of_done_ctx,
    off_end_slot,
    off_commit_ptr,
    off_wr_en,
    off_wr_slot,
    off_wr_data,
    cf_start_pulse,
    cf_done_pulse,
    cf_done_ctx,
    cf_ctx,
    p_base,
    p_end,
    commit_k,
    chunk_clean,
    buf_wr_idx_en,
    buf_wr_wgt_en,
    buf_wr_addr,
    buf_wr_idx_data,
    buf_wr_wgt_data,
    err_valid,
    err_ctx,
    err_gen,
    err_code,
    tag_busy,
    crd_req_valid,
    crd_req_ready,
    crd_req_addr,
    crd_req_len,
    crd_req_id,
    crd_ret_valid,
    crd_ret_id,
    crd_ret_data,
    crd_ret_resp,
    crd_ret_last
);

  `include "emb_defs.vh"

  localparam EPOS_W = 11;
  localparam ELEMS = 1024;
  localparam BANKS = BEAT_BYTES / 4;
  localparam BANK_W = BEAT_SHIFT - 2;
  localparam BANK_AW = 10 - BANK_W;
  localparam OFF_BEATS = 32;
  localparam OFF_IDS = 8;
  localparam CHK_IDS = 48;
  localparam CHK_ID_BASE = 16;
  localparam CHK_ID_W = 6;
  localparam CHUNK_MIN = 64;
  localparam CMT_DEPTH = 16;
  localparam REQ_W = ADDR_W + AXI_LEN_W + CTRL_ID_W;
  localparam CMT_W = 2 * CHK_ID_W + 2 + 32;

  input wire clk;
  input wire rst_n;
  input wire [1:0] job_live;
  input wire [1:0] job_cut;
  input wire [1:0] job_gen;
  input wire [2*TAG_W-1:0] job_tag;
  input wire [2*BAG_W-1:0] job_nbags;
  input wire [2*ADDR_W-1:0] job_off_base;
  input wire [2*ADDR_W-1:0] job_idx_base;
  input wire [2*ADDR_W-1:0] job_wgt_base;
  input wire [1:0] job_idx64;
  input wire [1:0] job_weighted;
  input wire [1:0] job_of_done;
  input wire [1:0] job_cf_done;
  input wire [1:0] off_stop;
  input wire [5:0] off_rd_ptr;
  input wire [1:0] o0_valid;
  input wire [2*32-1:0] o0_value;
  input wire [2*32-1:0] lim_k;
  input wire [1:0] lim_final;
  input wire [EPOS_W-1:0] tail_p;
  output reg of_done_pulse;
  output reg of_done_ctx;
  output reg [2*6-1:0] off_end_slot;
  output reg [5:0] off_commit_ptr;
  output wire off_wr_en;
  output wire [4:0] off_wr_slot;
  output wire [DATA_W-1:0] off_wr_data;
  output reg cf_start_pulse;
  output reg cf_done_pulse;
  output reg cf_done_ctx;
  output reg cf_ctx;
  output reg [2*EPOS_W-1:0] p_base;
  output reg [2*EPOS_W-1:0] p_end;
  output reg [2*32-1:0] commit_k;
  output wire [1:0] chunk_clean;
  output wire [BANKS-1:0] buf_wr_idx_en;
  output wire [BANKS-1:0] buf_wr_wgt_en;
  output wire [BANKS*BANK_AW-1:0] buf_wr_addr;
  output wire [BANKS*33-1:0] buf_wr_idx_data;
  output wire [BANKS*32-1:0] buf_wr_wgt_data;
  output wire err_valid;
  output wire err_ctx;
  output wire err_gen;
  output wire [ERR_CODE_W-1:0] err_code;
  output reg [NUM_TAGS-1:0] tag_busy;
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

  integer             i;

  // REQUEST QUEUE
  wire                rq_in_ready;
  reg                 rq_push;
  reg     [REQ_W-1:0] rq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // FIFO levels are not needed, space is checked through in_ready.
  wire    [      2:0] rq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  emb_fifo #(
      .WIDTH (REQ_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rq_push),
      .in_ready (rq_in_ready),
      .in_data  (rq_data),
      .out_valid(crd_req_valid),
      .out_ready(crd_req_ready),
      .out_data ({crd_req_addr, crd_req_len, crd_req_id}),
      .level    (rq_level)
  );

  // CONTROL ID STATE
  reg [OFF_IDS-1:0] oid_busy;
  reg [OFF_IDS-1:0] oid_done;
  reg [OFF_IDS*TAG_W-1:0] oid_tag;
  reg [CHK_IDS-1:0] cid_busy;
  reg [CHK_IDS-1:0] cid_done;
  reg [CHK_IDS*TAG_W-1:0] cid_tag;

  // free ID search, lowest and highest
  reg [2:0] oid_free;
  reg oid_any;
  reg [CHK_ID_W-1:0] cid_low;
  reg [CHK_ID_W-1:0] cid_high;
  reg cid_any;

  always @(*) begin
    oid_free = 3'd0;
    oid_any  = 1'b0;
    for (i = OFF_IDS - 1; i >= 0; i = i - 1) begin
      if (!oid_busy[i]) begin
        oid_free = i[2:0];
        oid_any  = 1'b1;
      end
    end
    cid_low  = {CHK_ID_W{1'b0}};
    cid_high = {CHK_ID_W{1'b0}};
    cid_any  = !(&cid_busy);
    for (i = CHK_IDS - 1; i >= 0; i = i - 1) begin
      if (!cid_busy[i]) cid_low = i[CHK_ID_W-1:0];
    end
    for (i = 0; i < CHK_IDS; i = i + 1) begin
      if (!cid_busy[i]) cid_high = i[CHK_ID_W-1:0];
    end
  end

  // OFFSET FETCHER
  localparam OF_IDLE = 2'd0;
  localparam OF_PREP = 2'd1;
  localparam OF_SIZE = 2'd2;
  localparam OF_RUN = 2'd3;

  reg [1:0] of_state;
  reg of_ctx;
  reg [ADDR_W-1:0] of_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat number of the last byte is used.
  reg [ADDR_W-1:0] of_last_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] of_left;
  reg [4:0] of_burst;
  reg of_hold;
  reg [5:0] off_alloc;

  wire [BAG_W-1:0] of_nbags = job_nbags[of_ctx*BAG_W+:BAG_W];
  wire [ADDR_W-1:0] of_base = job_off_base[of_ctx*ADDR_W+:ADDR_W];
  wire [             35:0] of_bytes = job_idx64[of_ctx] ? {({1'b0, of_nbags} + 33'd1), 3'b000} :
      {1'b0, ({1'b0, of_nbags} + 33'd1), 2'b00};
  wire of_stop = job_cut[of_ctx] || off_stop[of_ctx];
  wire [5:0] off_free = OFF_BEATS[5:0] - (off_alloc - off_rd_ptr);
  wire [12:0] of_to4k_bytes = 13'd4096 - {1'b0, of_addr[11:0]};
  wire [12:0] of_to4k = of_to4k_bytes >> BEAT_SHIFT;
  wire of_issue;
  wire ocm_in_ready;

  // CHUNK FETCHER
  localparam CF_IDLE = 3'd0;
  localparam CF_CALC1 = 3'd1;
  localparam CF_CALC2 = 3'd2;
  localparam CF_CALC3 = 3'd3;
  localparam CF_ISSUE_I = 3'd4;
  localparam CF_ISSUE_W = 3'd5;

  reg  [         2:0] cf_state;
  reg  [        31:0] cf_k;
  reg  [  EPOS_W-1:0] cf_alloc;
  reg  [    2*32-1:0] cf_end_k;
  reg  [        31:0] cf_avail;
  reg                 cf_final;
  reg  [  ADDR_W-1:0] cf_addr_i;
  reg  [  ADDR_W-1:0] cf_addr_w;
  reg  [        10:0] cf_avail_cap;
  reg  [         8:0] cf_room_i;
  reg  [        10:0] cf_to4k_i;
  reg  [         8:0] cf_room_w;
  reg  [        10:0] cf_to4k_w;
  reg  [        10:0] cf_space;
  reg  [  BANK_W-1:0] cf_lane_i;
  reg  [  BANK_W-1:0] cf_lane_w;
  reg  [         8:0] cf_n;
  reg  [CHK_ID_W-1:0] cf_id_i;
  reg  [CHK_ID_W-1:0] cf_id_w;
  reg  [CHK_ID_W-1:0] cf_free_low;
  reg  [CHK_ID_W-1:0] cf_free_high;
  reg                 cf_free_one;
  reg                 cf_free_two;

  wire                cf_w = job_weighted[cf_ctx];
  wire                cf_i64 = job_idx64[cf_ctx];
  wire                cf_cut = job_cut[cf_ctx];
  wire [        31:0] cf_lim = lim_k[cf_ctx*32+:32];
  wire [        10:0] cf_used = cf_alloc - tail_p;
  wire [         4:0] cf_epb_i = cf_i64 ? (BANKS[4:0] >> 1) : BANKS[4:0];
  /* verilator lint_off UNUSEDSIGNAL */
  // Bytes to the next 4 KB edge, used in element units.
  wire [        13:0] cf_gap_i = 14'd4096 - {2'b00, cf_addr_i[11:0]};
  wire [        13:0] cf_gap_w = 14'd4096 - {2'b00, cf_addr_w[11:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // minimum of the chunk limits
  reg  [        10:0] cf_edge;  // elements to the next burst or 4 KB edge
  reg  [        10:0] cf_min;
  always @(*) begin
    cf_edge = {2'b00, cf_room_i};
    if (cf_to4k_i < cf_edge) cf_edge = cf_to4k_i;
    if (cf_w && ({2'b00, cf_room_w} < cf_edge)) cf_edge = {2'b00, cf_room_w};
    if (cf_w && (cf_to4k_w < cf_edge)) cf_edge = cf_to4k_w;
    cf_min = cf_avail_cap;
    if (cf_edge < cf_min) cf_min = cf_edge;
    if (cf_space < cf_min) cf_min = cf_space;
  end

  // Small chunks go out only at a burst edge, at the end of the job or when nothing is in
  // flight, so a slowly growing offset limit does not fragment the requests.
  wire cf_quiet = (commit_k[cf_ctx*32+:32] == cf_k);
  wire cf_want = (cf_min != 11'd0) && ((cf_min >= CHUNK_MIN) || ((cf_min == cf_edge) && (cf_min <= cf_space)) ||
      (({21'd0, cf_min} == cf_avail) && (cf_final || cf_quiet)));
  // The free IDs are taken from CF_CALC2. Only cf_go allocates, and only in CF_CALC3, so
  // the IDs can only have been freed in between and the copy is safe to use.
  wire cf_ids_ok = cf_w ? cf_free_two : cf_free_one;
  wire cmt_in_ready;
  wire cf_go = (cf_state == CF_CALC3) && !cf_cut && cf_want && cf_ids_ok && cmt_in_ready;
  wire cf_end = (cf_state == CF_CALC3) && (cf_cut || (cf_final && (cf_avail == 32'd0)));
  wire cf_push_i = (cf_state == CF_ISSUE_I) && rq_in_ready;
  wire cf_push_w = (cf_state == CF_ISSUE_W) && rq_in_ready;
  wire cf_commit_push = (cf_push_i && !cf_w) || cf_push_w;

  // chunk beats
  /* verilator lint_off UNUSEDSIGNAL */
  // The spans are sized for the widest build, the top bits stay zero.
  wire [9:0] cf_span_i = {{(10 - BANK_W) {1'b0}}, cf_lane_i} + {1'b0, cf_n} - 10'd1;
  wire [9:0] cf_span_w = {{(10 - BANK_W) {1'b0}}, cf_lane_w} + {1'b0, cf_n} - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] cf_beats_i = cf_i64 ? cf_span_i[BANK_W-1+:5] : cf_span_i[BANK_W+:5];
  wire [4:0] cf_beats_w = cf_span_w[BANK_W+:5];
  wire [BANK_W-1:0] cf_hi_i = cf_i64 ? {1'b0, cf_span_i[BANK_W-2:0]} : cf_span_i[BANK_W-1:0];
  wire [BANK_W-1:0] cf_hi_w = cf_span_w[BANK_W-1:0];
  wire [9:0] cf_p0_i = cf_alloc[9:0] - {{(10 - BANK_W) {1'b0}}, cf_lane_i};
  wire [9:0] cf_p0_w = cf_alloc[9:0] - {{(10 - BANK_W) {1'b0}}, cf_lane_w};

  // REQUEST QUEUE ARBITRATION, CHUNKS FIRST
  assign of_issue = (of_state == OF_RUN) && !of_hold && !of_stop && (of_burst != 5'd0) &&
      ({1'b0, of_burst} <= off_free) && oid_any && ocm_in_ready && rq_in_ready &&
      !((cf_state == CF_ISSUE_I) || (cf_state == CF_ISSUE_W));

  always @(*) begin
    rq_push = 1'b0;
    rq_data = {REQ_W{1'b0}};
    if (cf_state == CF_ISSUE_I) begin
      rq_push = 1'b1;
      rq_data = {
        cf_addr_i[ADDR_W-1:BEAT_SHIFT],
        {BEAT_SHIFT{1'b0}},
        3'd0,
        cf_beats_i,
        cf_id_i + CHK_ID_BASE[CHK_ID_W-1:0]
      };
    end else if (cf_state == CF_ISSUE_W) begin
      rq_push = 1'b1;
      rq_data = {
        cf_addr_w[ADDR_W-1:BEAT_SHIFT],
        {BEAT_SHIFT{1'b0}},
        3'd0,
        cf_beats_w,
        cf_id_w + CHK_ID_BASE[CHK_ID_W-1:0]
      };
    end else if (of_issue) begin
      rq_push = 1'b1;
      rq_data = {of_addr, 3'd0, of_burst - 5'd1, {3'b001, oid_free}};
    end
  end

  // OFFSET COMMIT QUEUE
  wire ocm_out_valid;
  wire [8:0] ocm_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] ocm_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] ocm_head_id = ocm_out_data[8:6];
  wire r_off_last;
  wire [2:0] r_oid;
  wire ocm_pop = ocm_out_valid && (oid_done[ocm_head_id] || (r_off_last && (r_oid == ocm_head_id)));

  emb_fifo #(
      .WIDTH (9),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_off_commit (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (of_issue),
      .in_ready (ocm_in_ready),
      .in_data  ({oid_free, off_alloc + {1'b0, of_burst}}),
      .out_valid(ocm_out_valid),
      .out_ready(ocm_pop),
      .out_data (ocm_out_data),
      .level    (ocm_level)
  );

  // CHUNK COMMIT QUEUE
  wire                cmt_out_valid;
  wire [   CMT_W-1:0] cmt_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         4:0] cmt_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHK_ID_W-1:0] cmt_id_i = cmt_out_data[CMT_W-1-:CHK_ID_W];
  wire [CHK_ID_W-1:0] cmt_id_w = cmt_out_data[CMT_W-1-CHK_ID_W-:CHK_ID_W];
  wire                cmt_w = cmt_out_data[33];
  wire                cmt_ctx = cmt_out_data[32];
  wire [        31:0] cmt_k = cmt_out_data[31:0];
  wire                r_chk_last;
  wire [CHK_ID_W-1:0] r_cid;
  wire                cmt_done_i = cid_done[cmt_id_i] || (r_chk_last && (r_cid == cmt_id_i));
  wire                cmt_done_w = cid_done[cmt_id_w] || (r_chk_last && (r_cid == cmt_id_w));
  wire                cmt_pop = cmt_out_valid && cmt_done_i && (!cmt_w || cmt_done_w);

  emb_fifo #(
      .WIDTH (CMT_W),
      .DEPTH (CMT_DEPTH),
      .ADDR_W(4)
  ) u_chunk_commit (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cf_commit_push),
      .in_ready (cmt_in_ready),
      .in_data  ({cf_id_i, cf_id_w, cf_w, cf_ctx, cf_k + {23'd0, cf_n}}),
      .out_valid(cmt_out_valid),
      .out_ready(cmt_pop),
      .out_data (cmt_out_data),
      .level    (cmt_level)
  );

  assign chunk_clean[0] = (commit_k[31:0] == cf_end_k[31:0]);
  assign chunk_clean[1] = (commit_k[63:32] == cf_end_k[63:32]);

  // RETURN PATH
  emb_idx_ret u_ret (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_gen        (job_gen),
      .oid_wr_en      (of_issue),
      .oid_wr_id      (oid_free),
      .oid_wr_ctx     (of_ctx),
      .oid_wr_slot    (off_alloc[4:0]),
      .cid_wr_en      ((cf_state == CF_ISSUE_I) || (cf_state == CF_ISSUE_W)),
      .cid_wr_id      ((cf_state == CF_ISSUE_W) ? cf_id_w : cf_id_i),
      .cid_wr_ctx     (cf_ctx),
      .cid_wr_wgt     (cf_state == CF_ISSUE_W),
      .cid_wr_i64     ((cf_state == CF_ISSUE_I) && cf_i64),
      .cid_wr_p0      ((cf_state == CF_ISSUE_W) ? cf_p0_w : cf_p0_i),
      .cid_wr_lane_lo ((cf_state == CF_ISSUE_W) ? cf_lane_w : cf_lane_i),
      .cid_wr_lane_hi ((cf_state == CF_ISSUE_W) ? cf_hi_w : cf_hi_i),
      .cid_wr_last    ((cf_state == CF_ISSUE_W) ? cf_beats_w[3:0] : cf_beats_i[3:0]),
      .crd_ret_valid  (crd_ret_valid),
      .crd_ret_id     (crd_ret_id),
      .crd_ret_data   (crd_ret_data),
      .crd_ret_resp   (crd_ret_resp),
      .crd_ret_last   (crd_ret_last),
      .off_wr_en      (off_wr_en),
      .off_wr_slot    (off_wr_slot),
      .off_wr_data    (off_wr_data),
      .buf_wr_idx_en  (buf_wr_idx_en),
      .buf_wr_wgt_en  (buf_wr_wgt_en),
      .buf_wr_addr    (buf_wr_addr),
      .buf_wr_idx_data(buf_wr_idx_data),
      .buf_wr_wgt_data(buf_wr_wgt_data),
      .err_valid      (err_valid),
      .err_ctx        (err_ctx),
      .err_gen        (err_gen),
      .err_code       (err_code),
      .r_off_last     (r_off_last),
      .r_oid          (r_oid),
      .r_chk_last     (r_chk_last),
      .r_cid          (r_cid)
  );

  // ID TABLES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oid_busy <= {OFF_IDS{1'b0}};
      oid_done <= {OFF_IDS{1'b0}};
      oid_tag  <= {(OFF_IDS * TAG_W) {1'b0}};
      cid_busy <= {CHK_IDS{1'b0}};
      cid_done <= {CHK_IDS{1'b0}};
      cid_tag  <= {(CHK_IDS * TAG_W) {1'b0}};
    end else begin
      // burst ends
      if (r_off_last) oid_done[r_oid] <= 1'b1;
      if (r_chk_last) cid_done[r_cid] <= 1'b1;

      // release at commit
      if (ocm_pop) begin
        oid_busy[ocm_head_id] <= 1'b0;
        oid_done[ocm_head_id] <= 1'b0;
      end
      if (cmt_pop) begin
        cid_busy[cmt_id_i] <= 1'b0;
        cid_done[cmt_id_i] <= 1'b0;
        if (cmt_w) begin
          cid_busy[cmt_id_w] <= 1'b0;
          cid_done[cmt_id_w] <= 1'b0;
        end
      end

      // allocation
      if (of_issue) begin
        oid_busy[oid_free]             <= 1'b1;
        oid_tag[oid_free*TAG_W+:TAG_W] <= job_tag[of_ctx*TAG_W+:TAG_W];
      end
      // The tag is written with the busy bit, so the ID never reports its previous owner.
      if (cf_go) begin
        cid_busy[cf_free_low]             <= 1'b1;
        cid_tag[cf_free_low*TAG_W+:TAG_W] <= job_tag[cf_ctx*TAG_W+:TAG_W];
        if (cf_w) begin
          cid_busy[cf_free_high]             <= 1'b1;
          cid_tag[cf_free_high*TAG_W+:TAG_W] <= job_tag[cf_ctx*TAG_W+:TAG_W];
        end
      end
    end
  end

  // TAG BUSY
  reg [NUM_TAGS-1:0] busy_next;
  always @(*) begin
    busy_next = {NUM_TAGS{1'b0}};
    for (i = 0; i < OFF_IDS; i = i + 1) begin
      if (oid_busy[i]) busy_next[oid_tag[i*TAG_W+:TAG_W]] = 1'b1;
    end
    for (i = 0; i < CHK_IDS; i = i + 1) begin
      if (cid_busy[i]) busy_next[cid_tag[i*TAG_W+:TAG_W]] = 1'b1;
    end
  end

  // A request is counted from its allocation, so the tag stays busy through the queue.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy <= {NUM_TAGS{1'b0}};
    end else begin
      tag_busy <= busy_next |
          (of_issue ? ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << job_tag[of_ctx*TAG_W+:TAG_W]) : {NUM_TAGS{1'b0}}) |
          (cf_go ? ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << job_tag[cf_ctx*TAG_W+:TAG_W]) : {NUM_TAGS{1'b0}});
    end
  end

  // OFFSET FETCHER SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_state       <= OF_IDLE;
      of_ctx         <= 1'b0;
      of_addr        <= {ADDR_W{1'b0}};
      of_last_byte   <= {ADDR_W{1'b0}};
      of_left        <= 32'd0;
      of_burst       <= 5'd0;
      of_hold        <= 1'b0;
      off_alloc      <= 6'd0;
      off_end_slot   <= 12'd0;
      off_commit_ptr <= 6'd0;
      of_done_pulse  <= 1'b0;
      of_done_ctx    <= 1'b0;
    end else begin
      of_done_pulse <= 1'b0;
      of_hold       <= of_issue;
      if (ocm_pop) off_commit_ptr <= ocm_out_data[5:0];

      // burst size for the next request
      of_burst <= 5'd16;
      if (of_left < 32'd16) of_burst <= of_left[4:0];
      if ((of_to4k < 13'd16) && ({19'd0, of_to4k} < of_left)) of_burst <= of_to4k[4:0];

      case (of_state)
        OF_IDLE: begin
          if (job_live[of_ctx] && !job_of_done[of_ctx] && !of_done_pulse) begin
            if ((of_nbags == {BAG_W{1'b0}}) || of_stop) begin
              of_done_pulse             <= 1'b1;
              of_done_ctx               <= of_ctx;
              off_end_slot[of_ctx*6+:6] <= off_alloc;
              of_ctx                    <= !of_ctx;
            end else begin
              of_addr <= {of_base[ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
              of_last_byte <= of_base + {{(ADDR_W - 36) {1'b0}}, of_bytes} - {{(ADDR_W - 1) {1'b0}}, 1'b1};
              of_state <= OF_PREP;
            end
          end
        end
        OF_PREP: begin
          of_left  <= of_last_byte[BEAT_SHIFT+:32] - of_addr[BEAT_SHIFT+:32] + 32'd1;
          of_state <= OF_SIZE;
        end
        OF_SIZE: begin
          of_state <= OF_RUN;
        end
        default: begin
          if (of_issue) begin
            off_alloc <= off_alloc + {1'b0, of_burst};
            of_addr   <= of_addr + ({{(ADDR_W - 5) {1'b0}}, of_burst} << BEAT_SHIFT);
            of_left   <= of_left - {27'd0, of_burst};
          end
          if (of_stop || (of_issue && (of_left == {27'd0, of_burst})) || (of_left == 32'd0)) begin
            of_done_pulse             <= 1'b1;
            of_done_ctx               <= of_ctx;
            off_end_slot[of_ctx*6+:6] <= of_issue ? off_alloc + {1'b0, of_burst} : off_alloc;
            of_ctx                    <= !of_ctx;
            of_state                  <= OF_IDLE;
          end
        end
      endcase
    end
  end

  // CHUNK FETCHER SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_state       <= CF_IDLE;
      cf_ctx         <= 1'b0;
      cf_k           <= 32'd0;
      cf_alloc       <= {EPOS_W{1'b0}};
      cf_end_k       <= 64'd0;
      cf_avail       <= 32'd0;
      cf_final       <= 1'b0;
      cf_addr_i      <= {ADDR_W{1'b0}};
      cf_addr_w      <= {ADDR_W{1'b0}};
      cf_avail_cap   <= 11'd0;
      cf_room_i      <= 9'd0;
      cf_to4k_i      <= 11'd0;
      cf_room_w      <= 9'd0;
      cf_to4k_w      <= 11'd0;
      cf_space       <= 11'd0;
      cf_lane_i      <= {BANK_W{1'b0}};
      cf_lane_w      <= {BANK_W{1'b0}};
      cf_n           <= 9'd0;
      cf_id_i        <= {CHK_ID_W{1'b0}};
      cf_id_w        <= {CHK_ID_W{1'b0}};
      cf_free_low    <= {CHK_ID_W{1'b0}};
      cf_free_high   <= {CHK_ID_W{1'b0}};
      cf_free_one    <= 1'b0;
      cf_free_two    <= 1'b0;
      cf_start_pulse <= 1'b0;
      cf_done_pulse  <= 1'b0;
      cf_done_ctx    <= 1'b0;
      p_base         <= {(2 * EPOS_W) {1'b0}};
      p_end          <= {(2 * EPOS_W) {1'b0}};
      commit_k       <= 64'd0;
    end else begin
      cf_start_pulse <= 1'b0;
      cf_done_pulse  <= 1'b0;
      if (cmt_pop) commit_k[cmt_ctx*32+:32] <= cmt_k;

      case (cf_state)
        CF_IDLE: begin
          if (job_live[cf_ctx] && !job_cf_done[cf_ctx] && !cf_done_pulse &&
              (o0_valid[cf_ctx] || lim_final[cf_ctx] || job_cut[cf_ctx] ||
               (job_nbags[cf_ctx*BAG_W+:BAG_W] == {BAG_W{1'b0}}))) begin
            cf_start_pulse                <= 1'b1;
            p_base[cf_ctx*EPOS_W+:EPOS_W] <= cf_alloc;
            cf_k                          <= o0_valid[cf_ctx] ? o0_value[cf_ctx*32+:32] : 32'd0;
            commit_k[cf_ctx*32+:32]       <= o0_valid[cf_ctx] ? o0_value[cf_ctx*32+:32] : 32'd0;
            cf_state                      <= CF_CALC1;
          end
        end
        CF_CALC1: begin
          cf_avail <= o0_valid[cf_ctx] ? cf_lim - cf_k : 32'd0;
          cf_final <= lim_final[cf_ctx] || (job_nbags[cf_ctx*BAG_W+:BAG_W] == {BAG_W{1'b0}});
          cf_addr_i <= job_idx_base[cf_ctx*ADDR_W+:ADDR_W] +
              (cf_i64 ? {{(ADDR_W - 35) {1'b0}}, cf_k, 3'b000} : {{(ADDR_W - 34) {1'b0}}, cf_k, 2'b00});
          cf_addr_w <= job_wgt_base[cf_ctx*ADDR_W+:ADDR_W] + {{(ADDR_W - 34) {1'b0}}, cf_k, 2'b00};
          cf_state <= CF_CALC2;
        end
        CF_CALC2: begin
          cf_avail_cap <= (cf_avail > 32'd1023) ? 11'd1023 : cf_avail[10:0];
          if (cf_i64) begin
            cf_lane_i <= {1'b0, cf_addr_i[BEAT_SHIFT-1:3]};
            cf_room_i <= {cf_epb_i, 4'd0} - {{(12 - BEAT_SHIFT) {1'b0}}, cf_addr_i[BEAT_SHIFT-1:3]};
            cf_to4k_i <= cf_gap_i[13:3];
          end else begin
            cf_lane_i <= cf_addr_i[BEAT_SHIFT-1:2];
            cf_room_i <= {cf_epb_i, 4'd0} - {{(11 - BEAT_SHIFT) {1'b0}}, cf_addr_i[BEAT_SHIFT-1:2]};
            cf_to4k_i <= cf_gap_i[12:2];
          end
          cf_lane_w <= cf_addr_w[BEAT_SHIFT-1:2];
          cf_room_w <= {BANKS[4:0], 4'd0} - {{(11 - BEAT_SHIFT) {1'b0}}, cf_addr_w[BEAT_SHIFT-1:2]};
          cf_to4k_w <= cf_gap_w[12:2];
          cf_space <= ELEMS[10:0] - cf_used;
          cf_free_low <= cid_low;
          cf_free_high <= cid_high;
          cf_free_one <= cid_any;
          cf_free_two <= cid_any && (cid_low != cid_high);
          cf_state <= CF_CALC3;
        end
        CF_CALC3: begin
          if (cf_end) begin
            cf_done_pulse                <= 1'b1;
            cf_done_ctx                  <= cf_ctx;
            p_end[cf_ctx*EPOS_W+:EPOS_W] <= cf_alloc;
            cf_end_k[cf_ctx*32+:32]      <= cf_k;
            cf_ctx                       <= !cf_ctx;
            cf_state                     <= CF_IDLE;
          end else if (cf_go) begin
            cf_n     <= cf_min[8:0];
            cf_id_i  <= cf_free_low;
            cf_id_w  <= cf_free_high;
            cf_state <= CF_ISSUE_I;
          end else begin
            cf_state <= CF_CALC1;
          end
        end
        CF_ISSUE_I: begin
          if (cf_push_i) begin
            cf_state <= cf_w ? CF_ISSUE_W : CF_CALC1;
            if (!cf_w) begin
              cf_k     <= cf_k + {23'd0, cf_n};
              cf_alloc <= cf_alloc + {2'b00, cf_n};
            end
          end
        end
        default: begin
          if (cf_push_w) begin
            cf_state <= CF_CALC1;
            cf_k     <= cf_k + {23'd0, cf_n};
            cf_alloc <= cf_alloc + {2'b00, cf_n};
          end
        end
      endcase
    end
  end

endmodule
