// Backward expander: offsets, indices and weights of backward jobs into combining tokens.
module emb_bxp (
    clk,
    rst_n,
    init_done,
    bdsp_valid,
    bdsp_ready,
    bdsp_tag,
    bdsp_ring,
    bdsp_cmd,
    bdsp_base,
    bdsp_rows,
    bdsp_dim,
    bdsp_stride,
    bdsp_fmt,
    bdsp_scale,
    bdsp_policy,
    bdsp_class,
    bdsp_version,
    bdsp_epoch,
    bxp_done_valid,
    bxp_done_tag,
    bxp_done_bags,
    bxp_tag_busy,
    cq_cancel,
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

  localparam BADDR_W = ADDR_W - BEAT_SHIFT;
  localparam JOBS = 2;  // job being expanded and the next one
  localparam OF_BEATS = 16;
  localparam IX_BEATS = 32;
  localparam WT_BEATS = 16;
  localparam RECIP_LAT = 27;  // emb_recip_u32 latency
  localparam BQ_DEPTH = 16;
  localparam BQ_W = 4;
  localparam BQ_ENTRY_W = 1 + 32 + 32;
  localparam EV_DEPTH = 4;
  localparam EV_DEPTH_W = 2;
  localparam EV_W = ERR_CODE_W + BAG_W + POS_W + 2;

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // DISPATCH
  input wire bdsp_valid;
  output wire bdsp_ready;
  input wire [TAG_W-1:0] bdsp_tag;
  input wire [RING_W-1:0] bdsp_ring;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields of the backward command that the expander reads are used.
  input wire [CMD_W-1:0] bdsp_cmd;
  input wire [ADDR_W-1:0] bdsp_base;
  input wire [ROWS_W-1:0] bdsp_rows;
  input wire [DIM_W-1:0] bdsp_dim;
  input wire [STRIDE_W-1:0] bdsp_stride;
  input wire [FMT_W-1:0] bdsp_fmt;
  input wire bdsp_scale;
  input wire bdsp_policy;
  input wire [CLASS_W-1:0] bdsp_class;
  input wire [VER_W-1:0] bdsp_version;
  input wire [EPOCH_W-1:0] bdsp_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  // JOB STATUS
  output reg bxp_done_valid;
  output reg [TAG_W-1:0] bxp_done_tag;
  output reg [BAG_W-1:0] bxp_done_bags;
  output wire [NUM_TAGS-1:0] bxp_tag_busy;
  input wire [NUM_TAGS-1:0] cq_cancel;

  // CONTROL READS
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

  // BAGS AND TOKENS TO EMB_BWD
  output wire bbg_valid;
  input wire bbg_ready;
  output wire [TAG_W-1:0] bbg_tag;
  output wire [TID_W-1:0] bbg_ring;
  output wire [ADDR_W-1:0] bbg_addr;
  output wire [DIM_W-1:0] bbg_dim;
  output reg btk_valid;
  input wire btk_ready;
  output wire [TAG_W-1:0] btk_tag;
  output reg [BAG_W-1:0] btk_bag;
  output reg [POS_W-1:0] btk_pos;
  output reg [31:0] btk_row;
  output reg [31:0] btk_scale;
  output reg btk_skip;
  output reg btk_bag_last;
  output reg btk_end;
  output reg btk_cut;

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

  // JOB SLOTS
  // A second job is taken while one is expanded, so its offsets and indices are read ahead.
  reg cur;  // slot of the job being expanded
  reg [JOBS-1:0] sl_live;
  reg [JOBS-1:0] sl_init;  // cycle after dispatch, beat limits computed
  reg [JOBS-1:0] sl_cut;
  reg [JOBS-1:0] sl_or_wait;  // offsets not yet taken by the reader
  reg [JOBS-1:0] sl_err;  // read error of a job not yet expanded
  reg [JOBS-1:0] sl_idx64;
  reg [JOBS-1:0] sl_weighted;
  reg [JOBS-1:0] sl_mean;
  reg [JOBS-1:0] sl_policy;
  reg [JOBS-1:0] sl_p0_valid;
  reg [ERR_CODE_W-1:0] sl_err_code[0:JOBS-1];
  reg [TAG_W-1:0] sl_tag[0:JOBS-1];
  reg [RING_W-1:0] sl_ring[0:JOBS-1];
  reg [BAG_W-1:0] sl_nbags[0:JOBS-1];
  reg [ADDR_W-1:0] sl_off_base[0:JOBS-1];
  reg [ADDR_W-1:0] sl_idx_base[0:JOBS-1];
  reg [ADDR_W-1:0] sl_wgt_base[0:JOBS-1];
  reg [ADDR_W-1:0] sl_grad_base[0:JOBS-1];
  reg [31:0] sl_grad_stride[0:JOBS-1];
  reg [ROWS_W-1:0] sl_rows[0:JOBS-1];
  reg [DIM_W-1:0] sl_dim[0:JOBS-1];
  reg [BADDR_W-1:0] sl_of_last[0:JOBS-1];
  reg [31:0] sl_p0[0:JOBS-1];
  reg [31:0] sl_limit[0:JOBS-1];
  integer s;

  // CURRENT JOB
  reg job_ended;  // end token sent
  wire job_live = sl_live[cur];
  wire job_init = sl_init[cur];
  wire job_cut = sl_cut[cur];
  wire [TAG_W-1:0] job_tag = sl_tag[cur];
  wire [RING_W-1:0] job_ring = sl_ring[cur];
  wire [BAG_W-1:0] job_nbags = sl_nbags[cur];
  wire job_idx64 = sl_idx64[cur];
  wire job_weighted = sl_weighted[cur];
  wire job_mean = sl_mean[cur];
  wire job_policy = sl_policy[cur];
  wire [ROWS_W-1:0] job_rows = sl_rows[cur];
  wire [ADDR_W-1:0] job_isize = job_idx64 ? 48'd8 : 48'd4;

  // DISPATCH
  wire bdsp_fire = bdsp_valid && bdsp_ready;
  wire bdsp_slot = sl_live[cur] ? ~cur : cur;
  wire [POOL_W-1:0] bdsp_pool = bdsp_cmd[CMD_MODE_LSB+MODE_POOL_LSB+:POOL_W];
  wire init_slot = sl_init[1];

  assign bdsp_ready = init_done && !(&sl_live) && !bxp_done_valid;

  // OFFSET READER STATE
  reg or_slot;
  reg or_active;
  reg or_rd_q;
  reg [BAG_W:0] or_elem;
  reg [ADDR_W-1:0] or_addr;
  reg [31:0] or_prev;
  reg [JOBS*OF_BEATS-1:0] of_valid;
  wire or_idx64 = sl_idx64[or_slot];
  wire [ADDR_W-1:0] or_isize = or_idx64 ? 48'd8 : 48'd4;

  // INDEX AND WEIGHT BUFFER STATE
  reg [JOBS*IX_BEATS-1:0] ix_valid;
  reg [JOBS*WT_BEATS-1:0] wt_valid;
  reg [JOBS-1:0] ix_have_q;
  reg [BADDR_W-1:0] ix_first_q[0:JOBS-1];
  reg [BADDR_W-1:0] ix_last_q[0:JOBS-1];
  reg [BADDR_W-1:0] wt_first_q[0:JOBS-1];
  reg [BADDR_W-1:0] wt_last_q[0:JOBS-1];

  // WALKER STATE
  reg wk_have;
  reg wk_rd_q;
  reg [31:0] wk_left;
  reg [BAG_W-1:0] wk_bag;
  reg [POS_W-1:0] wk_pos;
  reg [31:0] wk_recip;
  reg [ADDR_W-1:0] wk_iaddr;
  reg [ADDR_W-1:0] wk_waddr;
  reg wk_addr_init;
  reg [BAG_W-1:0] bbg_sent[0:JOBS-1];
  reg [BAG_W-1:0] bag_closed;
  reg fl_active;  // flush of bags that emb_bwd holds for a cut job
  reg [BAG_W-1:0] fl_left;

  wire [BADDR_W-1:0] or_beat = or_addr[ADDR_W-1:BEAT_SHIFT];
  wire [BADDR_W-1:0] wk_ibeat = wk_iaddr[ADDR_W-1:BEAT_SHIFT];
  wire [BADDR_W-1:0] wk_wbeat = wk_waddr[ADDR_W-1:BEAT_SHIFT];

  // FETCH
  wire [2:0] fw_en;
  wire [5:0] fw_slot;
  wire [DATA_W-1:0] fw_data;
  wire fe_valid;
  wire [ERR_CODE_W-1:0] fe_code;
  wire fe_job;
  wire [JOBS-1:0] fetch_busy_job;
  wire fetch_busy = fetch_busy_job[cur];
  reg [JOBS-1:0] fch_of_have;
  reg [JOBS*BADDR_W-1:0] fch_of_first;
  reg [JOBS*BADDR_W-1:0] fch_of_last;
  reg [JOBS*BADDR_W-1:0] fch_of_free;
  reg [JOBS*BADDR_W-1:0] fch_ix_first;
  reg [JOBS*BADDR_W-1:0] fch_ix_last;
  reg [JOBS*BADDR_W-1:0] fch_ix_free;
  reg [JOBS*BADDR_W-1:0] fch_wt_first;
  reg [JOBS*BADDR_W-1:0] fch_wt_last;
  reg [JOBS*BADDR_W-1:0] fch_wt_free;

  // Before its walker has the first index address, a job's buffers count as empty from the
  // first beat.
  always @(*) begin
    for (s = 0; s < JOBS; s = s + 1) begin
      fch_of_have[s] = sl_live[s] && (sl_nbags[s] != {BAG_W{1'b0}});
      fch_of_first[s*BADDR_W+:BADDR_W] = sl_off_base[s][ADDR_W-1:BEAT_SHIFT];
      fch_of_last[s*BADDR_W+:BADDR_W] = sl_of_last[s];
      fch_of_free[s*BADDR_W+:BADDR_W] =
          ((or_slot == s[0]) && !sl_or_wait[s]) ? or_beat : sl_off_base[s][ADDR_W-1:BEAT_SHIFT];
      fch_ix_first[s*BADDR_W+:BADDR_W] = ix_first_q[s];
      fch_ix_last[s*BADDR_W+:BADDR_W] = ix_last_q[s];
      fch_ix_free[s*BADDR_W+:BADDR_W] = ((cur == s[0]) && wk_addr_init) ? wk_ibeat : ix_first_q[s];
      fch_wt_first[s*BADDR_W+:BADDR_W] = wt_first_q[s];
      fch_wt_last[s*BADDR_W+:BADDR_W] = wt_last_q[s];
      fch_wt_free[s*BADDR_W+:BADDR_W] = ((cur == s[0]) && wk_addr_init) ? wk_wbeat : wt_first_q[s];
    end
  end

  emb_bxp_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .cur_slot     (cur),
      .job_start    (sl_init),
      .job_cut      (sl_cut),
      .of_have      (fch_of_have),
      .of_first     (fch_of_first),
      .of_last      (fch_of_last),
      .of_free      (fch_of_free),
      .ix_have      (ix_have_q),
      .ix_first     (fch_ix_first),
      .ix_last      (fch_ix_last),
      .ix_free      (fch_ix_free),
      .wt_have      (ix_have_q & sl_weighted),
      .wt_first     (fch_wt_first),
      .wt_last      (fch_wt_last),
      .wt_free      (fch_wt_free),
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
      .wr_en        (fw_en),
      .wr_slot      (fw_slot),
      .wr_data      (fw_data),
      .err_valid    (fe_valid),
      .err_code     (fe_code),
      .err_job      (fe_job),
      .fetch_busy   (fetch_busy_job)
  );

  // STREAM BUFFERS
  // Each buffer has one half per job slot, and the slot is the top address bit.
  wire or_rd_en;
  wire wk_rd_en;
  wire [DATA_W-1:0] of_rd_data;
  wire [DATA_W-1:0] ix_rd_data;
  wire [DATA_W-1:0] wt_rd_data;

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (JOBS * OF_BEATS),
      .ADDR_W(5)
  ) u_of_ram (
      .clk    (clk),
      .wr_en  (fw_en[0]),
      .wr_addr({fw_slot[5], fw_slot[3:0]}),
      .wr_data(fw_data),
      .rd_en  (or_rd_en),
      .rd_addr({or_slot, or_beat[3:0]}),
      .rd_data(of_rd_data)
  );

  // The walker keeps using the index and weight words while an out-of-range index waits for
  // room in the error queue, so these two RAMs hold their read word.
  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (JOBS * IX_BEATS),
      .ADDR_W(6),
      .HOLD  (1)
  ) u_ix_ram (
      .clk    (clk),
      .wr_en  (fw_en[1]),
      .wr_addr(fw_slot),
      .wr_data(fw_data),
      .rd_en  (wk_rd_en),
      .rd_addr({cur, wk_ibeat[4:0]}),
      .rd_data(ix_rd_data)
  );

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (JOBS * WT_BEATS),
      .ADDR_W(5),
      .HOLD  (1)
  ) u_wt_ram (
      .clk    (clk),
      .wr_en  (fw_en[2]),
      .wr_addr({fw_slot[5], fw_slot[3:0]}),
      .wr_data(fw_data),
      .rd_en  (wk_rd_en && job_weighted),
      .rd_addr({cur, wk_wbeat[3:0]}),
      .rd_data(wt_rd_data)
  );

  // ERROR EVENT QUEUE
  /* verilator lint_off UNUSEDSIGNAL */
  // Pushes are limited by the level, so the queue never refuses one.
  wire ev_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EV_DEPTH_W:0] ev_level;
  reg ev_push;
  reg [EV_W-1:0] ev_push_data;
  wire [EV_W-1:0] ev_data;

  emb_fifo #(
      .WIDTH (EV_W),
      .DEPTH (EV_DEPTH),
      .ADDR_W(EV_DEPTH_W)
  ) u_ev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_push),
      .in_ready (ev_in_ready),
      .in_data  (ev_push_data),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data (ev_data),
      .level    (ev_level)
  );

  // The queue is empty when the current job changes, so its entries take the current tag.
  assign {ev_code, ev_bag, ev_pos, ev_fault, ev_zero} = ev_data;
  assign ev_tag = job_tag;
  assign ev_ring = {{(TID_W - RING_W) {1'b0}}, job_ring};

  // A read error of the next job is held in its slot and logged when that job becomes current,
  // so its record follows every record of the job before it.
  wire fe_cur_push = fe_valid && (fe_job == cur) && job_live && !job_cut;
  wire fe_next_hold = fe_valid && (fe_job != cur) && sl_live[fe_job] && !sl_cut[fe_job];
  wire pend_push = sl_err[cur] && job_live && !job_init;

  // Control read errors can arrive at any time, so the walker leaves them one place.
  wire ev_fe_push = fe_cur_push || pend_push;
  wire ev_walker_room = !ev_fe_push && (ev_level < 3'd3);

  // RECIPROCAL PIPELINE
  reg or_push;
  reg or_push_bad;
  reg or_push_slot;
  reg [31:0] or_push_n;
  reg [RECIP_LAT-1:0] rc_valid;
  reg [RECIP_LAT-1:0] rc_bad;
  reg [RECIP_LAT-1:0] rc_slot;
  reg [32*RECIP_LAT-1:0] rc_n;
  reg [5:0] rc_cnt[0:JOBS-1];
  wire [31:0] rc_recip;

  emb_recip_u32 u_recip (
      .clk  (clk),
      .en   (1'b1),
      .n    (or_push_n),
      .recip(rc_recip)
  );

  wire rc_out = rc_valid[RECIP_LAT-1];
  wire rc_out_bad = rc_bad[RECIP_LAT-1];
  wire rc_out_slot = rc_slot[RECIP_LAT-1];
  wire [31:0] rc_out_n = rc_n[32*(RECIP_LAT-1)+:32];
  wire [5:0] rc_count = rc_cnt[cur];
  wire [6:0] rc_total = {1'b0, rc_cnt[0]} + {1'b0, rc_cnt[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid <= {RECIP_LAT{1'b0}};
      rc_bad   <= {RECIP_LAT{1'b0}};
      rc_slot  <= {RECIP_LAT{1'b0}};
      for (s = 0; s < JOBS; s = s + 1) begin
        rc_cnt[s] <= 6'd0;
      end
    end else begin
      rc_valid <= {rc_valid[RECIP_LAT-2:0], or_push};
      rc_bad   <= {rc_bad[RECIP_LAT-2:0], or_push_bad};
      rc_slot  <= {rc_slot[RECIP_LAT-2:0], or_push_slot};
      for (s = 0; s < JOBS; s = s + 1) begin
        rc_cnt[s] <= rc_cnt[s] + {5'd0, or_push && (or_push_slot == s[0])} -
                     {5'd0, rc_out && (rc_out_slot == s[0])};
      end
    end
  end

  always @(posedge clk) begin
    rc_n <= {rc_n[32*(RECIP_LAT-1)-1:0], or_push_n};
  end

  // BAG QUEUE AND BAG ITEMS
  // Entries of the two jobs follow each other in dispatch order, each marked with its slot.
  reg [BQ_ENTRY_W:0] bq_mem[0:BQ_DEPTH-1];
  reg [BQ_W-1:0] bq_wr;
  reg [BQ_W-1:0] bq_rd;
  reg [BQ_W:0] bq_level;
  reg [BQ_W:0] bq_cnt[0:JOBS-1];
  reg [ADDR_W:0] bb_mem[0:BQ_DEPTH-1];
  reg [BQ_W-1:0] bb_wr;
  reg [BQ_W-1:0] bb_rd;
  reg [BQ_W:0] bb_level;
  reg [BQ_W:0] bb_cnt[0:JOBS-1];
  reg [ADDR_W-1:0] bg_addr[0:JOBS-1];
  wire bq_pop;
  wire rc_keep = rc_out && !sl_cut[rc_out_slot];
  wire bb_push = rc_keep && !rc_out_bad && (rc_out_n != 32'd0);
  wire [BQ_ENTRY_W:0] bq_head = bq_mem[bq_rd];
  wire bq_head_slot = bq_head[BQ_ENTRY_W];
  wire bq_head_bad = bq_head[BQ_ENTRY_W-1];
  wire [31:0] bq_head_n = bq_head[63:32];
  wire [31:0] bq_head_recip = bq_head[31:0];
  wire [7:0] bq_pending = {1'b0, rc_total} + {7'd0, or_rd_q} + {7'd0, or_push};
  wire bq_room = ({3'd0, bq_level} + bq_pending < BQ_DEPTH[7:0]) &&
                 ({3'd0, bb_level} + bq_pending < BQ_DEPTH[7:0]);

  // A cut job's entries left in the bag queue are dropped when it ends.
  wire [BQ_W:0] bq_drop = bxp_done_valid ? bq_cnt[cur] : {(BQ_W + 1) {1'b0}};

  // Bag items already queued still go out after a cut, and skip tokens close them.
  wire [ADDR_W:0] bb_head = bb_mem[bb_rd];
  wire bb_head_slot = bb_head[ADDR_W];
  wire bbg_fire = bbg_valid && bbg_ready;

  assign bbg_valid = (bb_level != {(BQ_W + 1) {1'b0}});
  assign bbg_tag   = sl_tag[bb_head_slot];
  assign bbg_ring  = {{(TID_W - RING_W) {1'b0}}, sl_ring[bb_head_slot]};
  assign bbg_addr  = bb_head[ADDR_W-1:0];
  assign bbg_dim   = sl_dim[bb_head_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_wr    <= {BQ_W{1'b0}};
      bq_rd    <= {BQ_W{1'b0}};
      bq_level <= {(BQ_W + 1) {1'b0}};
      bb_wr    <= {BQ_W{1'b0}};
      bb_rd    <= {BQ_W{1'b0}};
      bb_level <= {(BQ_W + 1) {1'b0}};
      for (s = 0; s < JOBS; s = s + 1) begin
        bq_cnt[s]   <= {(BQ_W + 1) {1'b0}};
        bb_cnt[s]   <= {(BQ_W + 1) {1'b0}};
        bg_addr[s]  <= {ADDR_W{1'b0}};
        bbg_sent[s] <= {BAG_W{1'b0}};
      end
    end else begin
      if (rc_keep) begin
        bq_wr <= bq_wr + 1'b1;
      end
      bq_rd <= bq_rd + {{(BQ_W - 1) {1'b0}}, bq_pop} + bq_drop[BQ_W-1:0];
      bq_level <= bq_level + {{BQ_W{1'b0}}, rc_keep} - {{BQ_W{1'b0}}, bq_pop} - bq_drop;
      if (bb_push) begin
        bb_wr <= bb_wr + 1'b1;
      end
      if (bbg_fire) begin
        bb_rd <= bb_rd + 1'b1;
      end
      bb_level <= bb_level + {{BQ_W{1'b0}}, bb_push} - {{BQ_W{1'b0}}, bbg_fire};

      for (s = 0; s < JOBS; s = s + 1) begin
        bq_cnt[s] <= bq_cnt[s] + {{BQ_W{1'b0}}, rc_keep && (rc_out_slot == s[0])} -
                     {{BQ_W{1'b0}}, bq_pop && (cur == s[0])} -
                     ((cur == s[0]) ? bq_drop : {(BQ_W + 1) {1'b0}});
        bb_cnt[s] <= bb_cnt[s] + {{BQ_W{1'b0}}, bb_push && (rc_out_slot == s[0])} -
                     {{BQ_W{1'b0}}, bbg_fire && (bb_head_slot == s[0])};
        if (rc_out && !rc_out_bad && (rc_out_slot == s[0])) begin
          bg_addr[s] <= bg_addr[s] + {16'd0, sl_grad_stride[s]};
        end
        if (bbg_fire && (bb_head_slot == s[0])) begin
          bbg_sent[s] <= bbg_sent[s] + 1'b1;
        end
        if (sl_init[s]) begin
          bg_addr[s]  <= sl_grad_base[s];
          bbg_sent[s] <= {BAG_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rc_out) begin
      bq_mem[bq_wr] <= {rc_out_slot, rc_out_bad, rc_out_n, rc_recip};
    end
    if (bb_push) begin
      bb_mem[bb_wr] <= {rc_out_slot, bg_addr[rc_out_slot]};
    end
  end

  // OFFSET READER
  // The reader moves on to the next job once the current one's offsets are read or it is cut.
  reg [BEAT_SHIFT-1:2] or_lane_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte addresses of which only the beat number is used.
  wire [ADDR_W-1:0] or_next_addr = or_addr + or_isize;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BADDR_W-1:0] or_next_beat = or_next_addr[ADDR_W-1:BEAT_SHIFT];
  wire [4:0] or_vbeat = {or_slot, or_beat[3:0]};
  wire or_go = or_active && !or_rd_q && !sl_cut[or_slot] && of_valid[or_vbeat] && bq_room;
  wire [31:0] or_lo = of_rd_data[{or_lane_q[BEAT_SHIFT-1:2], 5'd0}+:32];
  wire [31:0] or_hi = of_rd_data[{or_lane_q[BEAT_SHIFT-1:3], 6'd32}+:32];
  wire or_bad = or_idx64 ? (or_hi != 32'd0) : or_lo[31];
  wire or_first = (or_elem == {(BAG_W + 1) {1'b0}});
  wire or_last_elem = (or_elem == {1'b0, sl_nbags[or_slot]});
  wire or_free = !or_rd_q && (!or_active || sl_cut[or_slot] || !sl_live[or_slot]);
  wire or_next_slot = sl_or_wait[cur] ? cur : ~cur;
  wire or_start = or_free && sl_or_wait[or_next_slot] && sl_live[or_next_slot];

  assign or_rd_en = or_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_slot      <= 1'b0;
      or_active    <= 1'b0;
      or_rd_q      <= 1'b0;
      or_elem      <= {(BAG_W + 1) {1'b0}};
      or_addr      <= {ADDR_W{1'b0}};
      or_lane_q    <= {(BEAT_SHIFT - 2) {1'b0}};
      or_prev      <= 32'd0;
      of_valid     <= {(JOBS * OF_BEATS) {1'b0}};
      or_push      <= 1'b0;
      or_push_bad  <= 1'b0;
      or_push_slot <= 1'b0;
      or_push_n    <= 32'd0;
      sl_p0_valid  <= {JOBS{1'b0}};
      sl_or_wait   <= {JOBS{1'b0}};
      for (s = 0; s < JOBS; s = s + 1) begin
        sl_p0[s]    <= 32'd0;
        sl_limit[s] <= 32'd0;
      end
    end else begin
      or_push     <= 1'b0;
      or_push_bad <= 1'b0;

      // The finished job's half is cleared first, so that beats and reads of the other job in
      // the same cycle keep their own updates.
      if (bxp_done_valid) begin
        of_valid <= of_valid & (cur ? {{OF_BEATS{1'b0}}, {OF_BEATS{1'b1}}} :
                                      {{OF_BEATS{1'b1}}, {OF_BEATS{1'b0}}});
      end
      if (fw_en[0]) begin
        of_valid[{fw_slot[5], fw_slot[3:0]}] <= 1'b1;
      end
      if (or_go) begin
        or_rd_q   <= 1'b1;
        or_lane_q <= or_addr[BEAT_SHIFT-1:2];
      end
      if (or_rd_q) begin
        or_rd_q      <= 1'b0;
        or_elem      <= or_elem + 1'b1;
        or_addr      <= or_addr + or_isize;
        or_push_slot <= or_slot;
        if (or_last_elem || (or_next_beat != or_beat)) begin
          of_valid[or_vbeat] <= 1'b0;
        end
        if (or_last_elem || or_bad || (!or_first && (or_lo < or_prev))) begin
          or_active <= 1'b0;
        end
        if (or_bad || (!or_first && (or_lo < or_prev))) begin
          or_push     <= 1'b1;
          or_push_bad <= 1'b1;
        end else if (or_first) begin
          sl_p0[or_slot]       <= or_lo;
          sl_p0_valid[or_slot] <= 1'b1;
          sl_limit[or_slot]    <= or_lo;
          or_prev              <= or_lo;
        end else begin
          or_push           <= 1'b1;
          or_push_n         <= or_lo - or_prev;
          or_prev           <= or_lo;
          sl_limit[or_slot] <= or_lo;
        end
      end
      if (bdsp_fire) begin
        sl_or_wait[bdsp_slot]  <= 1'b1;
        sl_p0_valid[bdsp_slot] <= 1'b0;
      end
      if (bxp_done_valid) begin
        sl_p0_valid[cur] <= 1'b0;
        sl_or_wait[cur]  <= 1'b0;
        if (or_slot == cur) begin
          or_active <= 1'b0;
        end
      end
      if (or_start) begin
        or_slot                  <= or_next_slot;
        or_active                <= (sl_nbags[or_next_slot] != {BAG_W{1'b0}});
        or_elem                  <= {(BAG_W + 1) {1'b0}};
        or_addr                  <= sl_off_base[or_next_slot];
        sl_or_wait[or_next_slot] <= 1'b0;
      end
    end
  end

  // INDEX AND WEIGHT LIMITS
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte addresses of which only the beat number is used.
  wire [ADDR_W-1:0] lim_ibyte  [0:JOBS-1];
  wire [ADDR_W-1:0] lim_wbyte  [0:JOBS-1];
  wire [ADDR_W-1:0] first_ibyte[0:JOBS-1];
  wire [ADDR_W-1:0] first_wbyte[0:JOBS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_limit
      wire [2:0] ishift = sl_idx64[g] ? 3'd3 : 3'd2;
      assign lim_ibyte[g]   = sl_idx_base[g] + ({16'd0, sl_limit[g] - 32'd1} << ishift);
      assign lim_wbyte[g]   = sl_wgt_base[g] + ({16'd0, sl_limit[g] - 32'd1} << 2);
      assign first_ibyte[g] = sl_idx_base[g] + ({16'd0, sl_p0[g]} << ishift);
      assign first_wbyte[g] = sl_wgt_base[g] + ({16'd0, sl_p0[g]} << 2);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ix_have_q <= {JOBS{1'b0}};
      for (s = 0; s < JOBS; s = s + 1) begin
        ix_first_q[s] <= {BADDR_W{1'b0}};
        ix_last_q[s]  <= {BADDR_W{1'b0}};
        wt_first_q[s] <= {BADDR_W{1'b0}};
        wt_last_q[s]  <= {BADDR_W{1'b0}};
      end
    end else begin
      for (s = 0; s < JOBS; s = s + 1) begin
        ix_have_q[s]  <= sl_p0_valid[s] && (sl_limit[s] > sl_p0[s]) && sl_live[s] && !sl_init[s];
        ix_first_q[s] <= first_ibyte[s][ADDR_W-1:BEAT_SHIFT];
        ix_last_q[s]  <= lim_ibyte[s][ADDR_W-1:BEAT_SHIFT];
        wt_first_q[s] <= first_wbyte[s][ADDR_W-1:BEAT_SHIFT];
        wt_last_q[s]  <= lim_wbyte[s][ADDR_W-1:BEAT_SHIFT];
      end
    end
  end

  // WALKER
  wire [5:0] wk_ivbeat = {cur, wk_ibeat[4:0]};
  wire [4:0] wk_wvbeat = {cur, wk_wbeat[3:0]};
  wire wk_beats_ready = ix_valid[wk_ivbeat] && (!job_weighted || wt_valid[wk_wvbeat]);
  wire btk_free = !btk_valid || btk_ready;
  wire wk_all_bags = (wk_bag == job_nbags);
  wire wk_go = wk_have && !wk_rd_q && !job_cut && wk_addr_init && wk_beats_ready && btk_free;
  reg [BEAT_SHIFT-1:2] wk_ilane_q;
  reg [BEAT_SHIFT-1:2] wk_wlane_q;
  wire [31:0] wk_lo = ix_rd_data[{wk_ilane_q[BEAT_SHIFT-1:2], 5'd0}+:32];
  wire [31:0] wk_hi = ix_rd_data[{wk_ilane_q[BEAT_SHIFT-1:3], 6'd32}+:32];
  wire [31:0] wk_weight = wt_rd_data[{wk_wlane_q[BEAT_SHIFT-1:2], 5'd0}+:32];
  wire wk_neg = job_idx64 ? wk_hi[31] : wk_lo[31];
  wire wk_oob = wk_neg || (job_idx64 && (wk_hi != 32'd0)) || (wk_lo >= job_rows);
  wire [ADDR_W-1:0] wk_iaddr_next = wk_iaddr + job_isize;
  wire [ADDR_W-1:0] wk_waddr_next = wk_waddr + 48'd4;
  wire wk_ev_ok = ev_walker_room;
  wire wk_step = wk_rd_q && !job_cut && (!wk_oob || wk_ev_ok);
  wire wk_pop = job_live && !wk_have && !wk_rd_q && !job_cut && !wk_all_bags &&
                (bq_level != {(BQ_W + 1) {1'b0}}) && (bq_head_slot == cur) &&
                (bq_head_bad ? ev_walker_room : wk_addr_init);

  assign wk_rd_en = wk_go;
  assign bq_pop   = wk_pop;

  // TOKEN REGISTER AND WALK
  wire [BAG_W-1:0] bbg_sent_cur = bbg_sent[cur];
  wire end_go = job_live && !job_init && !job_ended && !btk_valid && !wk_rd_q && !fl_active &&
                ((!job_cut && wk_all_bags && !wk_have && wk_addr_init) ||
                 (job_cut && (bb_cnt[cur] == {(BQ_W + 1) {1'b0}}) && (bbg_sent_cur == bag_closed) &&
                  !fetch_busy && (rc_count == 6'd0)));
  wire next_live = sl_live[~cur];

  assign btk_tag = job_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_have      <= 1'b0;
      wk_rd_q      <= 1'b0;
      wk_left      <= 32'd0;
      wk_bag       <= {BAG_W{1'b0}};
      wk_pos       <= {POS_W{1'b0}};
      wk_recip     <= 32'd0;
      wk_iaddr     <= {ADDR_W{1'b0}};
      wk_waddr     <= {ADDR_W{1'b0}};
      wk_ilane_q   <= {(BEAT_SHIFT - 2) {1'b0}};
      wk_wlane_q   <= {(BEAT_SHIFT - 2) {1'b0}};
      wk_addr_init <= 1'b0;
      ix_valid     <= {(JOBS * IX_BEATS) {1'b0}};
      wt_valid     <= {(JOBS * WT_BEATS) {1'b0}};
      btk_valid    <= 1'b0;
      btk_bag      <= {BAG_W{1'b0}};
      btk_pos      <= {POS_W{1'b0}};
      btk_row      <= 32'd0;
      btk_scale    <= 32'd0;
      btk_skip     <= 1'b0;
      btk_bag_last <= 1'b0;
      btk_end      <= 1'b0;
      btk_cut      <= 1'b0;
      bag_closed   <= {BAG_W{1'b0}};
      fl_active    <= 1'b0;
      fl_left      <= {BAG_W{1'b0}};
      job_ended    <= 1'b0;
    end else begin
      // finished job's half first, as for the offsets
      if (bxp_done_valid) begin
        ix_valid <= ix_valid & (cur ? {{IX_BEATS{1'b0}}, {IX_BEATS{1'b1}}} :
                                      {{IX_BEATS{1'b1}}, {IX_BEATS{1'b0}}});
        wt_valid <= wt_valid & (cur ? {{WT_BEATS{1'b0}}, {WT_BEATS{1'b1}}} :
                                      {{WT_BEATS{1'b1}}, {WT_BEATS{1'b0}}});
      end
      if (fw_en[1]) begin
        ix_valid[fw_slot] <= 1'b1;
      end
      if (fw_en[2]) begin
        wt_valid[{fw_slot[5], fw_slot[3:0]}] <= 1'b1;
      end
      if (btk_valid && btk_ready) begin
        btk_valid <= 1'b0;
        if (btk_bag_last) begin
          bag_closed <= bag_closed + 1'b1;
        end
        if (btk_end) begin
          job_ended <= 1'b1;
        end
      end

      // addresses of the first index, once offsets[0] is known
      if (!wk_addr_init && job_live && sl_p0_valid[cur] && !job_init) begin
        wk_addr_init <= 1'b1;
        wk_iaddr     <= first_ibyte[cur];
        wk_waddr     <= first_wbyte[cur];
        wk_pos       <= sl_p0[cur];
      end

      // next bag
      if (wk_pop) begin
        if (!bq_head_bad) begin
          if (bq_head_n == 32'd0) begin
            wk_bag <= wk_bag + 1'b1;
          end else begin
            wk_have  <= 1'b1;
            wk_left  <= bq_head_n;
            wk_recip <= bq_head_recip;
          end
        end
      end

      // index read
      if (wk_go) begin
        wk_rd_q    <= 1'b1;
        wk_ilane_q <= wk_iaddr[BEAT_SHIFT-1:2];
        wk_wlane_q <= wk_waddr[BEAT_SHIFT-1:2];
      end
      if (wk_rd_q && job_cut) begin
        wk_rd_q <= 1'b0;
      end
      if (wk_step) begin
        wk_rd_q  <= 1'b0;
        wk_pos   <= wk_pos + 1'b1;
        wk_left  <= wk_left - 32'd1;
        wk_iaddr <= wk_iaddr_next;
        wk_waddr <= wk_waddr_next;
        if (wk_iaddr_next[ADDR_W-1:BEAT_SHIFT] != wk_ibeat) begin
          ix_valid[wk_ivbeat] <= 1'b0;
        end
        if (job_weighted && (wk_waddr_next[ADDR_W-1:BEAT_SHIFT] != wk_wbeat)) begin
          wt_valid[wk_wvbeat] <= 1'b0;
        end
        if ((wk_left == 32'd1) && !(wk_oob && (job_policy == POLICY_FAULT))) begin
          wk_have <= 1'b0;
          wk_bag  <= wk_bag + 1'b1;
        end
        if (!wk_oob || (job_policy == POLICY_ZERO)) begin
          btk_valid    <= 1'b1;
          btk_bag      <= wk_bag;
          btk_pos      <= wk_pos;
          btk_row      <= wk_lo;
          btk_scale    <= job_weighted ? wk_weight : job_mean ? wk_recip : BWD_SCALE_ONE;
          btk_skip     <= wk_oob;
          btk_bag_last <= (wk_left == 32'd1);
          btk_end      <= 1'b0;
          btk_cut      <= 1'b0;
        end
      end

      // bags that emb_bwd holds for a cut job are closed by skip tokens
      if (job_live && job_cut && !fl_active && !wk_rd_q && !job_ended &&
          (fl_left == {BAG_W{1'b0}}) &&
          (bbg_sent_cur != bag_closed) && !btk_valid) begin
        fl_active <= 1'b1;
        fl_left   <= bbg_sent_cur - bag_closed;
      end
      if (fl_active && btk_free) begin
        btk_valid    <= 1'b1;
        btk_skip     <= 1'b1;
        btk_bag_last <= 1'b1;
        btk_end      <= 1'b0;
        btk_cut      <= 1'b0;
        fl_left      <= fl_left - 1'b1;
        if (fl_left == {{(BAG_W - 1) {1'b0}}, 1'b1}) begin
          fl_active <= 1'b0;
        end
      end

      // job end marker
      if (end_go) begin
        btk_valid    <= 1'b1;
        btk_skip     <= 1'b0;
        btk_bag_last <= 1'b0;
        btk_end      <= 1'b1;
        btk_cut      <= job_cut;
      end

      // a job dispatched while none is live starts here
      if (job_init) begin
        wk_have      <= 1'b0;
        wk_bag       <= {BAG_W{1'b0}};
        wk_addr_init <= (job_nbags == {BAG_W{1'b0}});
        bag_closed   <= {BAG_W{1'b0}};
      end

      // job end, and the next job takes the walker
      if (bxp_done_valid) begin
        job_ended    <= 1'b0;
        wk_have      <= 1'b0;
        wk_bag       <= {BAG_W{1'b0}};
        bag_closed   <= {BAG_W{1'b0}};
        wk_addr_init <= next_live && (sl_nbags[~cur] == {BAG_W{1'b0}});
      end
    end
  end

  // EVENTS
  always @(*) begin
    ev_push = 1'b0;
    ev_push_data = {EV_W{1'b0}};
    if (ev_fe_push) begin
      ev_push = 1'b1;
      ev_push_data = {
        pend_push ? sl_err_code[cur] : fe_code, {BAG_W{1'b0}}, {POS_W{1'b0}}, 1'b1, 1'b0
      };
    end else if (wk_pop && bq_head_bad) begin
      ev_push = 1'b1;
      ev_push_data = {ERR_BAD_OFFSETS, wk_bag, {POS_W{1'b0}}, 1'b1, 1'b0};
    end else if (wk_step && wk_oob) begin
      ev_push = 1'b1;
      ev_push_data = {
        ERR_INDEX_RANGE, wk_bag, wk_pos, job_policy == POLICY_FAULT, job_policy == POLICY_ZERO
      };
    end
  end

  // JOB CONTROL
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte address of which only the beat number is used.
  wire [2:0] init_ishift = sl_idx64[init_slot] ? 3'd3 : 3'd2;
  wire [ADDR_W-1:0] or_last_byte =
      sl_off_base[init_slot] + (({16'd0, sl_nbags[init_slot]} + 48'd1) << init_ishift) - 48'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire job_fault_now = fe_cur_push || (wk_pop && bq_head_bad) ||
                       (wk_step && wk_oob && (job_policy == POLICY_FAULT));
  wire done_go = job_live && !job_init && job_ended && !fetch_busy && (rc_count == 6'd0) &&
                 !ev_valid && !sl_err[cur] && !bxp_done_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur         <= 1'b0;
      sl_live     <= {JOBS{1'b0}};
      sl_init     <= {JOBS{1'b0}};
      sl_cut      <= {JOBS{1'b0}};
      sl_err      <= {JOBS{1'b0}};
      sl_idx64    <= {JOBS{1'b0}};
      sl_weighted <= {JOBS{1'b0}};
      sl_mean     <= {JOBS{1'b0}};
      sl_policy   <= {JOBS{POLICY_ZERO}};
      for (s = 0; s < JOBS; s = s + 1) begin
        sl_err_code[s]    <= ERR_CTRL_SLVERR;
        sl_tag[s]         <= {TAG_W{1'b0}};
        sl_ring[s]        <= {RING_W{1'b0}};
        sl_nbags[s]       <= {BAG_W{1'b0}};
        sl_off_base[s]    <= {ADDR_W{1'b0}};
        sl_idx_base[s]    <= {ADDR_W{1'b0}};
        sl_wgt_base[s]    <= {ADDR_W{1'b0}};
        sl_grad_base[s]   <= {ADDR_W{1'b0}};
        sl_grad_stride[s] <= 32'd0;
        sl_rows[s]        <= {ROWS_W{1'b0}};
        sl_dim[s]         <= {DIM_W{1'b0}};
        sl_of_last[s]     <= {BADDR_W{1'b0}};
      end
      bxp_done_valid <= 1'b0;
      bxp_done_tag   <= {TAG_W{1'b0}};
      bxp_done_bags  <= {BAG_W{1'b0}};
    end else begin
      sl_init        <= {JOBS{1'b0}};
      bxp_done_valid <= done_go;
      if (bdsp_fire) begin
        sl_init[bdsp_slot]        <= 1'b1;
        sl_live[bdsp_slot]        <= 1'b1;
        sl_cut[bdsp_slot]         <= 1'b0;
        sl_err[bdsp_slot]         <= 1'b0;
        sl_tag[bdsp_slot]         <= bdsp_tag;
        sl_ring[bdsp_slot]        <= bdsp_ring;
        sl_nbags[bdsp_slot]       <= bdsp_cmd[CMD_NBAGS_LSB+:BAG_W];
        sl_off_base[bdsp_slot]    <= bdsp_cmd[CMD_OFFS_LSB+:ADDR_W];
        sl_idx_base[bdsp_slot]    <= bdsp_cmd[CMD_IDX_LSB+:ADDR_W];
        sl_wgt_base[bdsp_slot]    <= bdsp_cmd[CMD_WGT_LSB+:ADDR_W];
        sl_grad_base[bdsp_slot]   <= bdsp_cmd[CMD_OUT_LSB+:ADDR_W];
        sl_grad_stride[bdsp_slot] <= bdsp_cmd[CMD_OSTRIDE_LSB+:32];
        sl_idx64[bdsp_slot]       <= bdsp_cmd[CMD_FLAGS_LSB+FLAG_IDX64];
        sl_weighted[bdsp_slot]    <= (bdsp_pool == POOL_WSUM);
        sl_mean[bdsp_slot]        <= (bdsp_pool == POOL_MEAN);
        sl_rows[bdsp_slot]        <= bdsp_rows;
        sl_dim[bdsp_slot]         <= bdsp_dim;
        sl_policy[bdsp_slot]      <= bdsp_policy;
      end
      if (|sl_init) begin
        sl_of_last[init_slot] <= or_last_byte[ADDR_W-1:BEAT_SHIFT];
      end

      // cuts: cancel of either job, faults of the current one
      for (s = 0; s < JOBS; s = s + 1) begin
        if (sl_live[s] && !sl_init[s] &&
            (cq_cancel[sl_tag[s]] || ((cur == s[0]) && job_fault_now))) begin
          sl_cut[s] <= 1'b1;
        end
      end
      if (fe_next_hold) begin
        sl_cut[fe_job]      <= 1'b1;
        sl_err[fe_job]      <= 1'b1;
        sl_err_code[fe_job] <= fe_code;
      end
      if (pend_push) begin
        sl_err[cur] <= 1'b0;
      end

      if (done_go) begin
        bxp_done_tag  <= job_tag;
        bxp_done_bags <= wk_bag;
      end
      if (bxp_done_valid) begin
        sl_live[cur] <= 1'b0;
        if (next_live) begin
          cur <= ~cur;
        end
      end
    end
  end

  assign bxp_tag_busy =
      ({NUM_TAGS{sl_live[0]}} & ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << sl_tag[0])) |
      ({NUM_TAGS{sl_live[1]}} & ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << sl_tag[1])) |
      ({NUM_TAGS{bdsp_fire}} & ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << bdsp_tag));

endmodule
