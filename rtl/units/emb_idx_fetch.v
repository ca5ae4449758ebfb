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
  output reg [BANKS-1:0] buf_wr_idx_en;
  output reg [BANKS-1:0] buf_wr_wgt_en;
  output reg [BANKS*BANK_AW-1:0] buf_wr_addr;
  output reg [BANKS*33-1:0] buf_wr_idx_data;
  output reg [BANKS*32-1:0] buf_wr_wgt_data;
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
  reg [OFF_IDS-1:0] oid_ctx;
  reg [OFF_IDS-1:0] oid_gen;
  reg [OFF_IDS*TAG_W-1:0] oid_tag;
  reg [OFF_IDS*5-1:0] oid_slot;
  reg [OFF_IDS*4-1:0] oid_cnt;
  reg [CHK_IDS-1:0] cid_busy;
  reg [CHK_IDS-1:0] cid_done;
  reg [CHK_IDS-1:0] cid_wgt;
  reg [CHK_IDS-1:0] cid_ctx;
  reg [CHK_IDS-1:0] cid_gen;
  reg [CHK_IDS-1:0] cid_i64;
  reg [CHK_IDS*TAG_W-1:0] cid_tag;
  reg [CHK_IDS*10-1:0] cid_p0;  // ring position of lane 0 of the first beat
  reg [CHK_IDS*BANK_W-1:0] cid_lane_lo;
  reg [CHK_IDS*BANK_W-1:0] cid_lane_hi;
  reg [CHK_IDS*4-1:0] cid_last;
  reg [CHK_IDS*4-1:0] cid_cnt;

  // free ID search, lowest and highest
  reg [2:0] oid_free;
  reg oid_any;
  reg [CHK_ID_W-1:0] cid_low;
  reg [CHK_ID_W-1:0] cid_high;
  reg [6:0] cid_free_count;

  always @(*) begin
    oid_free = 3'd0;
    oid_any  = 1'b0;
    for (i = OFF_IDS - 1; i >= 0; i = i - 1) begin
      if (!oid_busy[i]) begin
        oid_free = i[2:0];
        oid_any  = 1'b1;
      end
    end
    cid_low = {CHK_ID_W{1'b0}};
    cid_high = {CHK_ID_W{1'b0}};
    cid_free_count = 7'd0;
    for (i = CHK_IDS - 1; i >= 0; i = i - 1) begin
      if (!cid_busy[i]) cid_low = i[CHK_ID_W-1:0];
    end
    for (i = 0; i < CHK_IDS; i = i + 1) begin
      if (!cid_busy[i]) begin
        cid_high = i[CHK_ID_W-1:0];
        cid_free_count = cid_free_count + 7'd1;
      end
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
  wire cf_ids_ok = cf_w ? (cid_free_count >= 7'd2) : (cid_free_count != 7'd0);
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
  reg r_off_last;  // last beat of an offset burst written this cycle
  reg [2:0] r_oid;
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
  reg                 r_chk_last;
  reg  [CHK_ID_W-1:0] r_cid;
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

  // RETURN INPUT REGISTER
  reg                 r_valid;
  reg                 r_is_off;
  reg  [  DATA_W-1:0] r_data;
  reg  [         1:0] r_resp;
  reg  [         3:0] r_cnt;
  reg  [         4:0] r_slot;
  reg                 r_ctx;
  reg                 r_gen;
  reg                 r_wgt;
  reg                 r_i64;
  reg  [         9:0] r_p0;
  reg  [  BANK_W-1:0] r_lane_lo;
  reg  [  BANK_W-1:0] r_lane_hi;
  reg  [         3:0] r_lastbeat;

  wire                ret_off = (crd_ret_id < CHK_ID_BASE[CTRL_ID_W-1:0]);
  wire [         2:0] ret_oid = crd_ret_id[2:0];
  wire [CHK_ID_W-1:0] ret_cid = crd_ret_id - CHK_ID_BASE[CTRL_ID_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid    <= 1'b0;
      r_is_off   <= 1'b0;
      r_resp     <= 2'b00;
      r_cnt      <= 4'd0;
      r_slot     <= 5'd0;
      r_ctx      <= 1'b0;
      r_gen      <= 1'b0;
      r_wgt      <= 1'b0;
      r_i64      <= 1'b0;
      r_p0       <= 10'd0;
      r_lane_lo  <= {BANK_W{1'b0}};
      r_lane_hi  <= {BANK_W{1'b0}};
      r_lastbeat <= 4'd0;
      r_oid      <= 3'd0;
      r_cid      <= {CHK_ID_W{1'b0}};
      r_off_last <= 1'b0;
      r_chk_last <= 1'b0;
    end else begin
      r_valid    <= crd_ret_valid;
      r_off_last <= crd_ret_valid && crd_ret_last && ret_off;
      r_chk_last <= crd_ret_valid && crd_ret_last && !ret_off;
      if (crd_ret_valid) begin
        r_is_off <= ret_off;
        r_resp   <= crd_ret_resp;
        r_oid    <= ret_oid;
        r_cid    <= ret_cid;
        if (ret_off) begin
          r_cnt  <= oid_cnt[ret_oid*4+:4];
          r_slot <= oid_slot[ret_oid*5+:5] + {1'b0, oid_cnt[ret_oid*4+:4]};
          r_ctx  <= oid_ctx[ret_oid];
          r_gen  <= oid_gen[ret_oid];
        end else begin
          r_cnt      <= cid_cnt[ret_cid*4+:4];
          r_ctx      <= cid_ctx[ret_cid];
          r_gen      <= cid_gen[ret_cid];
          r_wgt      <= cid_wgt[ret_cid];
          r_i64      <= cid_i64[ret_cid];
          r_p0       <= cid_p0[ret_cid*10+:10];
          r_lane_lo  <= cid_lane_lo[ret_cid*BANK_W+:BANK_W];
          r_lane_hi  <= cid_lane_hi[ret_cid*BANK_W+:BANK_W];
          r_lastbeat <= cid_last[ret_cid*4+:4];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (crd_ret_valid) r_data <= crd_ret_data;
  end

  // OFFSET BEAT WRITE
  assign off_wr_en   = r_valid && r_is_off;
  assign off_wr_slot = r_slot;
  assign off_wr_data = r_data;

  // INDEX AND WEIGHT BEAT WRITE, ROTATED ONTO THE BANKS
  wire [9:0] r_pb = r_p0 + (r_i64 && !r_wgt ? ({6'd0, r_cnt} << (BANK_W - 1)) : ({6'd0, r_cnt} << BANK_W));
  reg [BANK_W-1:0] bank_lane;
  reg [BANK_W:0] bank_pos;
  reg bank_ok;
  reg [63:0] bank_v64;
  reg [31:0] bank_v32;

  always @(*) begin
    buf_wr_idx_en   = {BANKS{1'b0}};
    buf_wr_wgt_en   = {BANKS{1'b0}};
    buf_wr_addr     = {(BANKS * BANK_AW) {1'b0}};
    buf_wr_idx_data = {(BANKS * 33) {1'b0}};
    buf_wr_wgt_data = {(BANKS * 32) {1'b0}};
    for (i = 0; i < BANKS; i = i + 1) begin
      bank_lane = i[BANK_W-1:0] - r_pb[BANK_W-1:0];
      bank_ok = (r_wgt || !r_i64 || !bank_lane[BANK_W-1]) &&
          ((r_cnt != 4'd0) || (bank_lane >= r_lane_lo)) &&
          ((r_cnt != r_lastbeat) || (bank_lane <= r_lane_hi));
      bank_pos = {1'b0, r_pb[BANK_W-1:0]} + {1'b0, bank_lane};
      buf_wr_addr[i*BANK_AW+:BANK_AW] = r_pb[9:BANK_W] + {{(BANK_AW - 1) {1'b0}}, bank_pos[BANK_W]};
      bank_v64 = r_data[{bank_lane[BANK_W-2:0], 6'd0}+:64];
      bank_v32 = r_data[{bank_lane, 5'd0}+:32];
      buf_wr_idx_data[i*33+:33] = r_i64 ? {(|bank_v64[63:32]), bank_v64[31:0]} : {bank_v32[31], bank_v32};
      buf_wr_wgt_data[i*32+:32] = bank_v32;
      buf_wr_idx_en[i] = r_valid && !r_is_off && !r_wgt && bank_ok;
      buf_wr_wgt_en[i] = r_valid && !r_is_off && r_wgt && bank_ok;
    end
  end

  // CONTROL READ ERRORS
  assign err_valid = r_valid && r_resp[1];
  assign err_ctx   = r_ctx;
  assign err_gen   = r_gen;
  assign err_code  = r_resp[0] ? ERR_CTRL_DECERR : ERR_CTRL_SLVERR;

  // ID TABLES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oid_busy    <= {OFF_IDS{1'b0}};
      oid_done    <= {OFF_IDS{1'b0}};
      oid_ctx     <= {OFF_IDS{1'b0}};
      oid_gen     <= {OFF_IDS{1'b0}};
      oid_tag     <= {(OFF_IDS * TAG_W) {1'b0}};
      oid_slot    <= {(OFF_IDS * 5) {1'b0}};
      oid_cnt     <= {(OFF_IDS * 4) {1'b0}};
      cid_busy    <= {CHK_IDS{1'b0}};
      cid_done    <= {CHK_IDS{1'b0}};
      cid_wgt     <= {CHK_IDS{1'b0}};
      cid_ctx     <= {CHK_IDS{1'b0}};
      cid_gen     <= {CHK_IDS{1'b0}};
      cid_i64     <= {CHK_IDS{1'b0}};
      cid_tag     <= {(CHK_IDS * TAG_W) {1'b0}};
      cid_p0      <= {(CHK_IDS * 10) {1'b0}};
      cid_lane_lo <= {(CHK_IDS * BANK_W) {1'b0}};
      cid_lane_hi <= {(CHK_IDS * BANK_W) {1'b0}};
      cid_last    <= {(CHK_IDS * 4) {1'b0}};
      cid_cnt     <= {(CHK_IDS * 4) {1'b0}};
    end else begin
      // beat counters
      if (crd_ret_valid && ret_off) begin
        oid_cnt[ret_oid*4+:4] <= crd_ret_last ? 4'd0 : oid_cnt[ret_oid*4+:4] + 4'd1;
      end
      if (crd_ret_valid && !ret_off) begin
        cid_cnt[ret_cid*4+:4] <= crd_ret_last ? 4'd0 : cid_cnt[ret_cid*4+:4] + 4'd1;
      end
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
        oid_ctx[oid_free]              <= of_ctx;
        oid_gen[oid_free]              <= job_gen[of_ctx];
        oid_tag[oid_free*TAG_W+:TAG_W] <= job_tag[of_ctx*TAG_W+:TAG_W];
        oid_slot[oid_free*5+:5]        <= off_alloc[4:0];
      end
      if (cf_go) begin
        cid_busy[cid_low] <= 1'b1;
        if (cf_w) cid_busy[cid_high] <= 1'b1;
      end
      if (cf_state == CF_ISSUE_I) begin
        cid_wgt[cf_id_i]                    <= 1'b0;
        cid_ctx[cf_id_i]                    <= cf_ctx;
        cid_gen[cf_id_i]                    <= job_gen[cf_ctx];
        cid_i64[cf_id_i]                    <= cf_i64;
        cid_tag[cf_id_i*TAG_W+:TAG_W]       <= job_tag[cf_ctx*TAG_W+:TAG_W];
        cid_p0[cf_id_i*10+:10]              <= cf_p0_i;
        cid_lane_lo[cf_id_i*BANK_W+:BANK_W] <= cf_lane_i;
        cid_lane_hi[cf_id_i*BANK_W+:BANK_W] <= cf_hi_i;
        cid_last[cf_id_i*4+:4]              <= cf_beats_i[3:0];
      end
      if (cf_state == CF_ISSUE_W) begin
        cid_wgt[cf_id_w]                    <= 1'b1;
        cid_ctx[cf_id_w]                    <= cf_ctx;
        cid_gen[cf_id_w]                    <= job_gen[cf_ctx];
        cid_i64[cf_id_w]                    <= 1'b0;
        cid_tag[cf_id_w*TAG_W+:TAG_W]       <= job_tag[cf_ctx*TAG_W+:TAG_W];
        cid_p0[cf_id_w*10+:10]              <= cf_p0_w;
        cid_lane_lo[cf_id_w*BANK_W+:BANK_W] <= cf_lane_w;
        cid_lane_hi[cf_id_w*BANK_W+:BANK_W] <= cf_hi_w;
        cid_last[cf_id_w*4+:4]              <= cf_beats_w[3:0];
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
            cf_id_i  <= cid_low;
            cf_id_w  <= cid_high;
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
