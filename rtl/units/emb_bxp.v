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

  // JOB REGISTERS
  reg job_live;
  reg job_init;  // cycle after dispatch, beat limits computed
  reg job_cut;
  reg job_ended;  // end token sent
  reg [TAG_W-1:0] job_tag;
  reg [RING_W-1:0] job_ring;
  reg [BAG_W-1:0] job_nbags;
  reg [ADDR_W-1:0] job_off_base;
  reg [ADDR_W-1:0] job_idx_base;
  reg [ADDR_W-1:0] job_wgt_base;
  reg [ADDR_W-1:0] job_grad_base;
  reg [31:0] job_grad_stride;
  reg job_idx64;
  reg job_weighted;
  reg job_mean;
  reg [ROWS_W-1:0] job_rows;
  reg [DIM_W-1:0] job_dim;
  reg job_policy;

  wire bdsp_fire = bdsp_valid && bdsp_ready;
  wire [POOL_W-1:0] bdsp_pool = bdsp_cmd[CMD_MODE_LSB+MODE_POOL_LSB+:POOL_W];
  wire [2:0] job_ishift = job_idx64 ? 3'd3 : 3'd2;
  wire [ADDR_W-1:0] job_isize = job_idx64 ? 48'd8 : 48'd4;

  assign bdsp_ready = init_done && !job_live;

  // OFFSET READER STATE
  reg or_active;
  reg or_rd_q;
  reg [BAG_W:0] or_elem;
  reg [ADDR_W-1:0] or_addr;
  reg [31:0] or_prev;
  reg [31:0] or_limit;
  reg or_p0_valid;
  reg [31:0] or_p0;
  reg [OF_BEATS-1:0] of_valid;
  reg [BADDR_W-1:0] of_last;

  // INDEX AND WEIGHT BUFFER STATE
  reg [IX_BEATS-1:0] ix_valid;
  reg [WT_BEATS-1:0] wt_valid;
  reg ix_have_q;
  reg [BADDR_W-1:0] ix_first_q;
  reg [BADDR_W-1:0] ix_last_q;
  reg [BADDR_W-1:0] wt_first_q;
  reg [BADDR_W-1:0] wt_last_q;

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
  reg [BAG_W-1:0] bbg_sent;
  reg [BAG_W-1:0] bag_closed;
  reg fl_active;  // flush of bags that emb_bwd holds for a cut job
  reg [BAG_W-1:0] fl_left;

  wire [BADDR_W-1:0] or_beat = or_addr[ADDR_W-1:BEAT_SHIFT];
  wire [BADDR_W-1:0] wk_ibeat = wk_iaddr[ADDR_W-1:BEAT_SHIFT];
  wire [BADDR_W-1:0] wk_wbeat = wk_waddr[ADDR_W-1:BEAT_SHIFT];

  // FETCH
  wire [2:0] fw_en;
  wire [4:0] fw_slot;
  wire [DATA_W-1:0] fw_data;
  wire fe_valid;
  wire [ERR_CODE_W-1:0] fe_code;
  wire fetch_busy;

  emb_bxp_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_start    (job_init),
      .job_cut      (job_cut),
      .of_have      (job_nbags != {BAG_W{1'b0}}),
      .of_first     (job_off_base[ADDR_W-1:BEAT_SHIFT]),
      .of_last      (of_last),
      .of_free      (or_beat),
      .ix_have      (ix_have_q),
      .ix_first     (ix_first_q),
      .ix_last      (ix_last_q),
      .ix_free      (wk_ibeat),
      .wt_have      (ix_have_q && job_weighted),
      .wt_first     (wt_first_q),
      .wt_last      (wt_last_q),
      .wt_free      (wk_wbeat),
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
      .fetch_busy   (fetch_busy)
  );

  // STREAM BUFFERS
  wire or_rd_en;
  wire wk_rd_en;
  wire [DATA_W-1:0] of_rd_data;
  wire [DATA_W-1:0] ix_rd_data;
  wire [DATA_W-1:0] wt_rd_data;

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (OF_BEATS),
      .ADDR_W(4)
  ) u_of_ram (
      .clk    (clk),
      .wr_en  (fw_en[0]),
      .wr_addr(fw_slot[3:0]),
      .wr_data(fw_data),
      .rd_en  (or_rd_en),
      .rd_addr(or_beat[3:0]),
      .rd_data(of_rd_data)
  );

  // The walker keeps using the index and weight words while an out-of-range index waits for
  // room in the error queue, so these two RAMs hold their read word.
  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (IX_BEATS),
      .ADDR_W(5),
      .HOLD  (1)
  ) u_ix_ram (
      .clk    (clk),
      .wr_en  (fw_en[1]),
      .wr_addr(fw_slot),
      .wr_data(fw_data),
      .rd_en  (wk_rd_en),
      .rd_addr(wk_ibeat[4:0]),
      .rd_data(ix_rd_data)
  );

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (WT_BEATS),
      .ADDR_W(4),
      .HOLD  (1)
  ) u_wt_ram (
      .clk    (clk),
      .wr_en  (fw_en[2]),
      .wr_addr(fw_slot[3:0]),
      .wr_data(fw_data),
      .rd_en  (wk_rd_en && job_weighted),
      .rd_addr(wk_wbeat[3:0]),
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

  assign {ev_code, ev_bag, ev_pos, ev_fault, ev_zero} = ev_data;
  assign ev_tag = job_tag;
  assign ev_ring = {{(TID_W - RING_W) {1'b0}}, job_ring};

  // Control read errors can arrive at any time, so the walker leaves them one place.
  wire ev_fe_push = fe_valid && job_live && !job_cut;
  wire ev_walker_room = !ev_fe_push && (ev_level < 3'd3);

  // RECIPROCAL PIPELINE
  reg or_push;
  reg or_push_bad;
  reg [31:0] or_push_n;
  reg [RECIP_LAT-1:0] rc_valid;
  reg [RECIP_LAT-1:0] rc_bad;
  reg [32*RECIP_LAT-1:0] rc_n;
  reg [5:0] rc_count;
  wire [31:0] rc_recip;

  emb_recip_u32 u_recip (
      .clk  (clk),
      .en   (1'b1),
      .n    (or_push_n),
      .recip(rc_recip)
  );

  wire rc_out = rc_valid[RECIP_LAT-1];
  wire rc_out_bad = rc_bad[RECIP_LAT-1];
  wire [31:0] rc_out_n = rc_n[32*(RECIP_LAT-1)+:32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid <= {RECIP_LAT{1'b0}};
      rc_bad   <= {RECIP_LAT{1'b0}};
      rc_count <= 6'd0;
    end else begin
      rc_valid <= {rc_valid[RECIP_LAT-2:0], or_push};
      rc_bad   <= {rc_bad[RECIP_LAT-2:0], or_push_bad};
      rc_count <= rc_count + {5'd0, or_push} - {5'd0, rc_out};
    end
  end

  always @(posedge clk) begin
    rc_n <= {rc_n[32*(RECIP_LAT-1)-1:0], or_push_n};
  end

  // BAG QUEUE AND BAG ITEMS
  reg [BQ_ENTRY_W-1:0] bq_mem[0:BQ_DEPTH-1];
  reg [BQ_W-1:0] bq_wr;
  reg [BQ_W-1:0] bq_rd;
  reg [BQ_W:0] bq_level;
  reg [ADDR_W-1:0] bb_mem[0:BQ_DEPTH-1];
  reg [BQ_W-1:0] bb_wr;
  reg [BQ_W-1:0] bb_rd;
  reg [BQ_W:0] bb_level;
  reg [ADDR_W-1:0] bg_addr;
  wire bq_pop;
  wire bb_push = rc_out && !rc_out_bad && (rc_out_n != 32'd0) && !job_cut;
  wire [BQ_ENTRY_W-1:0] bq_head = bq_mem[bq_rd];
  wire bq_head_bad = bq_head[BQ_ENTRY_W-1];
  wire [31:0] bq_head_n = bq_head[63:32];
  wire [31:0] bq_head_recip = bq_head[31:0];
  wire [6:0] bq_pending = {1'b0, rc_count} + {6'd0, or_rd_q} + {6'd0, or_push};
  wire bq_room = ({2'd0, bq_level} + bq_pending < BQ_DEPTH[6:0]) &&
                 ({2'd0, bb_level} + bq_pending < BQ_DEPTH[6:0]);

  // Bag items already queued still go out after a cut, and skip tokens close them.
  assign bbg_valid = (bb_level != {(BQ_W + 1) {1'b0}});
  assign bbg_tag   = job_tag;
  assign bbg_ring  = {{(TID_W - RING_W) {1'b0}}, job_ring};
  assign bbg_addr  = bb_mem[bb_rd];
  assign bbg_dim   = job_dim;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_wr    <= {BQ_W{1'b0}};
      bq_rd    <= {BQ_W{1'b0}};
      bq_level <= {(BQ_W + 1) {1'b0}};
      bb_wr    <= {BQ_W{1'b0}};
      bb_rd    <= {BQ_W{1'b0}};
      bb_level <= {(BQ_W + 1) {1'b0}};
      bg_addr  <= {ADDR_W{1'b0}};
      bbg_sent <= {BAG_W{1'b0}};
    end else begin
      if (rc_out && !job_cut) begin
        bq_wr <= bq_wr + 1'b1;
      end
      if (bq_pop) begin
        bq_rd <= bq_rd + 1'b1;
      end
      bq_level <= bq_level + {{BQ_W{1'b0}}, rc_out && !job_cut} - {{BQ_W{1'b0}}, bq_pop};
      if (rc_out && !rc_out_bad) begin
        bg_addr <= bg_addr + {16'd0, job_grad_stride};
      end
      if (bb_push) begin
        bb_wr <= bb_wr + 1'b1;
      end
      if (bbg_valid && bbg_ready) begin
        bb_rd    <= bb_rd + 1'b1;
        bbg_sent <= bbg_sent + 1'b1;
      end
      bb_level <= bb_level + {{BQ_W{1'b0}}, bb_push} - {{BQ_W{1'b0}}, bbg_valid && bbg_ready};
      if (job_init) begin
        bg_addr  <= job_grad_base;
        bbg_sent <= {BAG_W{1'b0}};
      end
      if (bxp_done_valid) begin
        bq_wr    <= {BQ_W{1'b0}};
        bq_rd    <= {BQ_W{1'b0}};
        bq_level <= {(BQ_W + 1) {1'b0}};
        bb_wr    <= {BQ_W{1'b0}};
        bb_rd    <= {BQ_W{1'b0}};
        bb_level <= {(BQ_W + 1) {1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rc_out) begin
      bq_mem[bq_wr] <= {rc_out_bad, rc_out_n, rc_recip};
    end
    if (bb_push) begin
      bb_mem[bb_wr] <= bg_addr;
    end
  end

  // OFFSET READER
  reg [BEAT_SHIFT-1:2] or_lane_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte addresses of which only the beat number is used.
  wire [ADDR_W-1:0] or_next_addr = or_addr + job_isize;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BADDR_W-1:0] or_next_beat = or_next_addr[ADDR_W-1:BEAT_SHIFT];
  wire or_go = or_active && !or_rd_q && !job_cut && of_valid[or_beat[3:0]] && bq_room;
  wire [31:0] or_lo = of_rd_data[{or_lane_q[BEAT_SHIFT-1:2], 5'd0}+:32];
  wire [31:0] or_hi = of_rd_data[{or_lane_q[BEAT_SHIFT-1:3], 6'd32}+:32];
  wire or_bad = job_idx64 ? (or_hi != 32'd0) : or_lo[31];
  wire or_first = (or_elem == {(BAG_W + 1) {1'b0}});
  wire or_last_elem = (or_elem == {1'b0, job_nbags});

  assign or_rd_en = or_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_active   <= 1'b0;
      or_rd_q     <= 1'b0;
      or_elem     <= {(BAG_W + 1) {1'b0}};
      or_addr     <= {ADDR_W{1'b0}};
      or_lane_q   <= {(BEAT_SHIFT - 2) {1'b0}};
      or_prev     <= 32'd0;
      or_limit    <= 32'd0;
      or_p0       <= 32'd0;
      or_p0_valid <= 1'b0;
      of_valid    <= {OF_BEATS{1'b0}};
      or_push     <= 1'b0;
      or_push_bad <= 1'b0;
      or_push_n   <= 32'd0;
    end else begin
      or_push     <= 1'b0;
      or_push_bad <= 1'b0;
      if (fw_en[0]) begin
        of_valid[fw_slot[3:0]] <= 1'b1;
      end
      if (or_go) begin
        or_rd_q   <= 1'b1;
        or_lane_q <= or_addr[BEAT_SHIFT-1:2];
      end
      if (or_rd_q) begin
        or_rd_q <= 1'b0;
        or_elem <= or_elem + 1'b1;
        or_addr <= or_addr + job_isize;
        if (or_last_elem || (or_next_beat != or_beat)) begin
          of_valid[or_beat[3:0]] <= 1'b0;
        end
        if (or_last_elem || or_bad || (!or_first && (or_lo < or_prev))) begin
          or_active <= 1'b0;
        end
        if (or_bad || (!or_first && (or_lo < or_prev))) begin
          or_push     <= 1'b1;
          or_push_bad <= 1'b1;
        end else if (or_first) begin
          or_p0       <= or_lo;
          or_p0_valid <= 1'b1;
          or_prev     <= or_lo;
          or_limit    <= or_lo;
        end else begin
          or_push   <= 1'b1;
          or_push_n <= or_lo - or_prev;
          or_prev   <= or_lo;
          or_limit  <= or_lo;
        end
      end
      if (job_init) begin
        or_active   <= (job_nbags != {BAG_W{1'b0}});
        or_elem     <= {(BAG_W + 1) {1'b0}};
        or_addr     <= job_off_base;
        or_p0_valid <= 1'b0;
      end
      if (bxp_done_valid) begin
        or_active   <= 1'b0;
        or_p0_valid <= 1'b0;
        of_valid    <= {OF_BEATS{1'b0}};
      end
    end
  end

  // INDEX AND WEIGHT LIMITS
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte addresses of which only the beat number is used.
  wire [ADDR_W-1:0] lim_ibyte = job_idx_base + ({16'd0, or_limit - 32'd1} << job_ishift);
  wire [ADDR_W-1:0] lim_wbyte = job_wgt_base + ({16'd0, or_limit - 32'd1} << 2);
  wire [ADDR_W-1:0] first_ibyte = job_idx_base + ({16'd0, or_p0} << job_ishift);
  wire [ADDR_W-1:0] first_wbyte = job_wgt_base + ({16'd0, or_p0} << 2);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ix_have_q  <= 1'b0;
      ix_first_q <= {BADDR_W{1'b0}};
      ix_last_q  <= {BADDR_W{1'b0}};
      wt_first_q <= {BADDR_W{1'b0}};
      wt_last_q  <= {BADDR_W{1'b0}};
    end else begin
      ix_have_q  <= or_p0_valid && (or_limit > or_p0) && job_live && !job_init;
      ix_first_q <= first_ibyte[ADDR_W-1:BEAT_SHIFT];
      ix_last_q  <= lim_ibyte[ADDR_W-1:BEAT_SHIFT];
      wt_first_q <= first_wbyte[ADDR_W-1:BEAT_SHIFT];
      wt_last_q  <= lim_wbyte[ADDR_W-1:BEAT_SHIFT];
    end
  end

  // WALKER
  wire wk_beats_ready = ix_valid[wk_ibeat[4:0]] && (!job_weighted || wt_valid[wk_wbeat[3:0]]);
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
  wire wk_pop = !wk_have && !wk_rd_q && !job_cut && !wk_all_bags &&
                (bq_level != {(BQ_W + 1) {1'b0}}) &&
                (bq_head_bad ? ev_walker_room : wk_addr_init);

  assign wk_rd_en = wk_go;
  assign bq_pop   = wk_pop;

  // TOKEN REGISTER AND WALK
  wire end_go = job_live && !job_init && !job_ended && !btk_valid && !wk_rd_q && !fl_active &&
                ((!job_cut && wk_all_bags && !wk_have && wk_addr_init) ||
                 (job_cut && (bb_level == {(BQ_W + 1) {1'b0}}) && (bbg_sent == bag_closed) &&
                  !fetch_busy && (rc_count == 6'd0)));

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
      ix_valid     <= {IX_BEATS{1'b0}};
      wt_valid     <= {WT_BEATS{1'b0}};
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
      if (fw_en[1]) begin
        ix_valid[fw_slot] <= 1'b1;
      end
      if (fw_en[2]) begin
        wt_valid[fw_slot[3:0]] <= 1'b1;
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
      if (!wk_addr_init && or_p0_valid && !job_init) begin
        wk_addr_init <= 1'b1;
        wk_iaddr     <= first_ibyte;
        wk_waddr     <= first_wbyte;
        wk_pos       <= or_p0;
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
          ix_valid[wk_ibeat[4:0]] <= 1'b0;
        end
        if (job_weighted && (wk_waddr_next[ADDR_W-1:BEAT_SHIFT] != wk_wbeat)) begin
          wt_valid[wk_wbeat[3:0]] <= 1'b0;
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
      if (job_cut && !fl_active && !wk_rd_q && !job_ended && (fl_left == {BAG_W{1'b0}}) &&
          (bbg_sent != bag_closed) && !btk_valid) begin
        fl_active <= 1'b1;
        fl_left   <= bbg_sent - bag_closed;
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

      if (bdsp_fire) begin
        job_ended <= 1'b0;
      end
      if (job_init) begin
        wk_have      <= 1'b0;
        wk_bag       <= {BAG_W{1'b0}};
        wk_addr_init <= (job_nbags == {BAG_W{1'b0}});
        bag_closed   <= {BAG_W{1'b0}};
      end
      if (bxp_done_valid) begin
        wk_have      <= 1'b0;
        wk_addr_init <= 1'b0;
        ix_valid     <= {IX_BEATS{1'b0}};
        wt_valid     <= {WT_BEATS{1'b0}};
      end
    end
  end

  // EVENTS
  always @(*) begin
    ev_push = 1'b0;
    ev_push_data = {EV_W{1'b0}};
    if (ev_fe_push) begin
      ev_push = 1'b1;
      ev_push_data = {fe_code, {BAG_W{1'b0}}, {POS_W{1'b0}}, 1'b1, 1'b0};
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
  wire [ADDR_W-1:0] or_last_byte =
      job_off_base + (({16'd0, job_nbags} + 48'd1) << job_ishift) - 48'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire job_fault_now = ev_fe_push || (wk_pop && bq_head_bad) ||
                       (wk_step && wk_oob && (job_policy == POLICY_FAULT));
  wire done_go = job_live && !job_init && job_ended && !fetch_busy && (rc_count == 6'd0) && !ev_valid &&
                 !bxp_done_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_live        <= 1'b0;
      job_init        <= 1'b0;
      job_cut         <= 1'b0;
      job_tag         <= {TAG_W{1'b0}};
      job_ring        <= {RING_W{1'b0}};
      job_nbags       <= {BAG_W{1'b0}};
      job_off_base    <= {ADDR_W{1'b0}};
      job_idx_base    <= {ADDR_W{1'b0}};
      job_wgt_base    <= {ADDR_W{1'b0}};
      job_grad_base   <= {ADDR_W{1'b0}};
      job_grad_stride <= 32'd0;
      job_idx64       <= 1'b0;
      job_weighted    <= 1'b0;
      job_mean        <= 1'b0;
      job_rows        <= {ROWS_W{1'b0}};
      job_dim         <= {DIM_W{1'b0}};
      job_policy      <= POLICY_ZERO;
      of_last         <= {BADDR_W{1'b0}};
      bxp_done_valid  <= 1'b0;
      bxp_done_tag    <= {TAG_W{1'b0}};
      bxp_done_bags   <= {BAG_W{1'b0}};
    end else begin
      job_init       <= bdsp_fire;
      bxp_done_valid <= done_go;
      if (bdsp_fire) begin
        job_live        <= 1'b1;
        job_cut         <= 1'b0;
        job_tag         <= bdsp_tag;
        job_ring        <= bdsp_ring;
        job_nbags       <= bdsp_cmd[CMD_NBAGS_LSB+:BAG_W];
        job_off_base    <= bdsp_cmd[CMD_OFFS_LSB+:ADDR_W];
        job_idx_base    <= bdsp_cmd[CMD_IDX_LSB+:ADDR_W];
        job_wgt_base    <= bdsp_cmd[CMD_WGT_LSB+:ADDR_W];
        job_grad_base   <= bdsp_cmd[CMD_OUT_LSB+:ADDR_W];
        job_grad_stride <= bdsp_cmd[CMD_OSTRIDE_LSB+:32];
        job_idx64       <= bdsp_cmd[CMD_FLAGS_LSB+FLAG_IDX64];
        job_weighted    <= (bdsp_pool == POOL_WSUM);
        job_mean        <= (bdsp_pool == POOL_MEAN);
        job_rows        <= bdsp_rows;
        job_dim         <= bdsp_dim;
        job_policy      <= bdsp_policy;
      end
      if (job_init) begin
        of_last <= or_last_byte[ADDR_W-1:BEAT_SHIFT];
      end
      if (job_live && !job_init && (cq_cancel[job_tag] || job_fault_now)) begin
        job_cut <= 1'b1;
      end
      if (done_go) begin
        bxp_done_tag  <= job_tag;
        bxp_done_bags <= wk_bag;
      end
      if (bxp_done_valid) begin
        job_live <= 1'b0;
      end
    end
  end


  assign bxp_tag_busy = ({NUM_TAGS{job_live}} & ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << job_tag)) |
                        ({NUM_TAGS{bdsp_fire}} & ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << bdsp_tag));

endmodule
