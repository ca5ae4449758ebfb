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
  output wire btk_valid;
  input wire btk_ready;
  output wire [TAG_W-1:0] btk_tag;
  output wire [BAG_W-1:0] btk_bag;
  output wire [POS_W-1:0] btk_pos;
  output wire [31:0] btk_row;
  output wire [31:0] btk_scale;
  output wire btk_skip;
  output wire btk_bag_last;
  output wire btk_end;
  output wire btk_cut;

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
  reg [JOBS-1:0] sl_err;  // read error of a job not yet expanded
  reg [JOBS-1:0] sl_idx64;
  reg [JOBS-1:0] sl_weighted;
  reg [JOBS-1:0] sl_mean;
  reg [JOBS-1:0] sl_policy;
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
  integer s;

  // CURRENT JOB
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

  // DISPATCH
  wire bdsp_fire = bdsp_valid && bdsp_ready;
  wire bdsp_slot = sl_live[cur] ? ~cur : cur;
  wire [POOL_W-1:0] bdsp_pool = bdsp_cmd[CMD_MODE_LSB+MODE_POOL_LSB+:POOL_W];
  wire init_slot = sl_init[1];

  assign bdsp_ready = init_done && !(&sl_live) && !bxp_done_valid;

  // OFFSET READER OUTPUTS
  wire or_slot;
  wire or_rd_q;
  wire or_push;
  wire or_push_bad;
  wire or_push_slot;
  wire [31:0] or_push_n;
  wire [BADDR_W-1:0] or_beat;
  wire [JOBS-1:0] sl_or_wait;  // offsets not yet taken by the reader
  wire [JOBS-1:0] sl_p0_valid;
  wire [JOBS*32-1:0] or_p0;
  wire [JOBS*32-1:0] or_limit;
  wire [31:0] sl_p0[0:JOBS-1];
  wire [31:0] sl_limit[0:JOBS-1];

  // INDEX AND WEIGHT LIMITS STATE
  reg [JOBS-1:0] ix_have_q;
  reg [BADDR_W-1:0] ix_first_q[0:JOBS-1];
  reg [BADDR_W-1:0] ix_last_q[0:JOBS-1];
  reg [BADDR_W-1:0] wt_first_q[0:JOBS-1];
  reg [BADDR_W-1:0] wt_last_q[0:JOBS-1];

  // WALKER OUTPUTS
  wire wk_pop;
  wire wk_step;
  wire wk_oob;
  wire [BAG_W-1:0] wk_bag;
  wire [POS_W-1:0] wk_pos;
  wire wk_addr_init;
  wire [BADDR_W-1:0] wk_ibeat;
  wire [BADDR_W-1:0] wk_wbeat;
  wire job_ended;  // end token sent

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
  reg [BAG_W-1:0] bbg_sent[0:JOBS-1];
  wire bq_pop = wk_pop;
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
  wire [ JOBS*BAG_W-1:0] or_slot_nbags;
  wire [JOBS*ADDR_W-1:0] or_slot_off_base;

  genvar g;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_offs
      assign or_slot_nbags[g*BAG_W+:BAG_W] = sl_nbags[g];
      assign or_slot_off_base[g*ADDR_W+:ADDR_W] = sl_off_base[g];
      assign sl_p0[g] = or_p0[g*32+:32];
      assign sl_limit[g] = or_limit[g*32+:32];
    end
  endgenerate

  emb_bxp_offs u_offs (
      .clk          (clk),
      .rst_n        (rst_n),
      .cur_slot     (cur),
      .job_done     (bxp_done_valid),
      .bdsp_fire    (bdsp_fire),
      .bdsp_slot    (bdsp_slot),
      .slot_live    (sl_live),
      .slot_cut     (sl_cut),
      .slot_idx64   (sl_idx64),
      .slot_nbags   (or_slot_nbags),
      .slot_off_base(or_slot_off_base),
      .of_wr_en     (fw_en[0]),
      .of_wr_addr   ({fw_slot[5], fw_slot[3:0]}),
      .wr_data      (fw_data),
      .bq_room      (bq_room),
      .or_slot      (or_slot),
      .or_beat      (or_beat),
      .or_wait      (sl_or_wait),
      .or_rd_q      (or_rd_q),
      .or_push      (or_push),
      .or_push_bad  (or_push_bad),
      .or_push_slot (or_push_slot),
      .or_push_n    (or_push_n),
      .p0_valid     (sl_p0_valid),
      .p0           (or_p0),
      .limit        (or_limit)
  );

  // INDEX AND WEIGHT LIMITS
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte addresses of which only the beat number is used.
  wire [ADDR_W-1:0] lim_ibyte  [0:JOBS-1];
  wire [ADDR_W-1:0] lim_wbyte  [0:JOBS-1];
  wire [ADDR_W-1:0] first_ibyte[0:JOBS-1];
  wire [ADDR_W-1:0] first_wbyte[0:JOBS-1];
  /* verilator lint_on UNUSEDSIGNAL */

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

  // WALKER AND TOKENS
  wire next_live = sl_live[~cur];
  wire cut_drained = (bb_cnt[cur] == {(BQ_W + 1) {1'b0}}) && !fetch_busy && (rc_count == 6'd0);

  assign btk_tag = job_tag;

  emb_bxp_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .cur_slot     (cur),
      .job_live     (job_live),
      .job_init     (job_init),
      .job_cut      (job_cut),
      .job_done     (bxp_done_valid),
      .job_nbags    (job_nbags),
      .job_idx64    (job_idx64),
      .job_weighted (job_weighted),
      .job_mean     (job_mean),
      .job_policy   (job_policy),
      .job_rows     (job_rows),
      .first_valid  (sl_p0_valid[cur]),
      .first_pos    (sl_p0[cur]),
      .first_iaddr  (first_ibyte[cur]),
      .first_waddr  (first_wbyte[cur]),
      .next_live    (next_live),
      .next_nbags   (sl_nbags[~cur]),
      .ix_wr_en     (fw_en[1]),
      .wt_wr_en     (fw_en[2]),
      .wr_slot      (fw_slot),
      .wr_data      (fw_data),
      .bq_valid     (bq_level != {(BQ_W + 1) {1'b0}}),
      .bq_head_slot (bq_head_slot),
      .bq_head_bad  (bq_head_bad),
      .bq_head_n    (bq_head_n),
      .bq_head_recip(bq_head_recip),
      .ev_room      (ev_walker_room),
      .bags_sent    (bbg_sent[cur]),
      .cut_drained  (cut_drained),
      .wk_pop       (wk_pop),
      .wk_step      (wk_step),
      .wk_oob       (wk_oob),
      .wk_bag       (wk_bag),
      .wk_pos       (wk_pos),
      .wk_addr_init (wk_addr_init),
      .wk_ibeat     (wk_ibeat),
      .wk_wbeat     (wk_wbeat),
      .job_ended    (job_ended),
      .btk_valid    (btk_valid),
      .btk_ready    (btk_ready),
      .btk_bag      (btk_bag),
      .btk_pos      (btk_pos),
      .btk_row      (btk_row),
      .btk_scale    (btk_scale),
      .btk_skip     (btk_skip),
      .btk_bag_last (btk_bag_last),
      .btk_end      (btk_end),
      .btk_cut      (btk_cut)
  );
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
