// Optimizer with the hazard table, row and state reads, invalidation, row fence and write-back.
module emb_opt (
    clk,
    rst_n,
    bdsp_valid,
    bdsp_ready,
    bdsp_tag,
    bdsp_ring,
    bdsp_cmd,
    bdsp_base,
    bdsp_dim,
    bdsp_stride,
    bdsp_fmt,
    bdsp_policy,
    bdsp_version,
    cq_cancel,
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
    orq_valid,
    orq_ready,
    orq_addr,
    orq_beats,
    orq_row_first,
    orq_row_last,
    orq_tag,
    orq_entry,
    orq_state,
    odl_valid,
    odl_data,
    odl_entry,
    odl_state,
    odl_first,
    odl_last,
    odl_offset,
    odl_resp,
    odl_cut,
    odl_tag,
    inv_valid,
    inv_table,
    inv_version,
    inv_addr,
    inv_bytes,
    inv_state_valid,
    inv_state_addr,
    inv_ready,
    wfn_set_valid,
    wfn_set_entry,
    wfn_set_addr,
    wfn_set_last,
    wfn_set_state_valid,
    wfn_set_state,
    wfn_clr_valid,
    wfn_clr_entry,
    fnc_passed,
    fnc_delivered,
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
    opt_tag_busy,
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

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;
  localparam BYTES_W = 13;
  localparam GBEATS_W = 8;
  localparam LANE_SHIFT = BEAT_SHIFT - 2;  // log2 of FP32 elements per beat
  localparam BUF_ADDR_W = (NUM_PORTS == 1) ? 9 : 8;
  localparam RECIP_LATENCY = 27;
  localparam REQ_ADDR_W = 3;
  localparam INV_ADDR_W = 3;
  localparam EV_DEPTH = 4;
  localparam EV_ADDR_W = 2;
  localparam EV_W = ERR_CODE_W + TAG_W + TID_W + BAG_W + POS_W + 1;
  localparam COUNT_W = 7;

  input wire clk;
  input wire rst_n;

  // BACKWARD DISPATCH SNOOP
  input wire bdsp_valid;
  input wire bdsp_ready;
  input wire [TAG_W-1:0] bdsp_tag;
  input wire [RING_W-1:0] bdsp_ring;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the table, mode, learning rate, epsilon and state base are read.
  input wire [CMD_W-1:0] bdsp_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ADDR_W-1:0] bdsp_base;
  input wire [DIM_W-1:0] bdsp_dim;
  input wire [STRIDE_W-1:0] bdsp_stride;
  input wire [FMT_W-1:0] bdsp_fmt;
  input wire bdsp_policy;
  input wire [VER_W-1:0] bdsp_version;
  input wire [NUM_TAGS-1:0] cq_cancel;

  // COMBINED ROWS FROM EMB_BWD
  input wire bop_valid;
  output wire bop_ready;
  input wire bop_head;
  input wire [TAG_W-1:0] bop_tag;
  input wire [31:0] bop_row;
  input wire [BAG_W-1:0] bop_bag;
  input wire [POS_W-1:0] bop_pos;
  input wire [31:0] bop_sumsq;
  input wire [DATA_W-1:0] bop_data;
  input wire bop_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // A job end item is taken like any item without a row.
  input wire bop_end;
  /* verilator lint_on UNUSEDSIGNAL */

  // ROW AND STATE READS, PER SLICE
  output wire [NUM_PORTS-1:0] orq_valid;
  input wire [NUM_PORTS-1:0] orq_ready;
  output wire [NUM_PORTS*ADDR_W-1:0] orq_addr;
  output wire [NUM_PORTS*PIECE_BEATS_W-1:0] orq_beats;
  output wire [NUM_PORTS-1:0] orq_row_first;
  output wire [NUM_PORTS-1:0] orq_row_last;
  output wire [NUM_PORTS*TAG_W-1:0] orq_tag;
  output wire [NUM_PORTS*ENTRY_W-1:0] orq_entry;
  output wire [NUM_PORTS-1:0] orq_state;
  input wire [NUM_PORTS-1:0] odl_valid;
  input wire [NUM_PORTS*DATA_W-1:0] odl_data;
  input wire [NUM_PORTS*ENTRY_W-1:0] odl_entry;
  input wire [NUM_PORTS-1:0] odl_state;
  input wire [NUM_PORTS-1:0] odl_first;
  input wire [NUM_PORTS-1:0] odl_last;
  input wire [NUM_PORTS*6-1:0] odl_offset;
  input wire [NUM_PORTS*2-1:0] odl_resp;
  input wire [NUM_PORTS-1:0] odl_cut;
  /* verilator lint_off UNUSEDSIGNAL */
  // The entry identifies the row.
  input wire [NUM_PORTS*TAG_W-1:0] odl_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // CACHE INVALIDATION
  output wire inv_valid;
  output wire [TABLE_W-1:0] inv_table;
  output wire [VER_W-1:0] inv_version;
  output wire [ADDR_W-1:0] inv_addr;
  output wire [BYTES_W-1:0] inv_bytes;
  output wire inv_state_valid;
  output wire [ADDR_W-1:0] inv_state_addr;
  input wire [NUM_PORTS-1:0] inv_ready;

  // ROW FENCE
  output wire wfn_set_valid;
  output wire [ENTRY_W-1:0] wfn_set_entry;
  output wire [ADDR_W-1:0] wfn_set_addr;
  output wire [ADDR_W-1:0] wfn_set_last;
  output wire wfn_set_state_valid;
  output wire [ADDR_W-1:0] wfn_set_state;
  output wire wfn_clr_valid;
  output wire [ENTRY_W-1:0] wfn_clr_entry;
  input wire [NUM_PORTS*16-1:0] fnc_passed;
  input wire [NUM_PORTS*16-1:0] fnc_delivered;

  // WRITES THROUGH EMB_OUT
  output wire [NUM_PORTS-1:0] opt_aw_push;
  input wire [NUM_PORTS-1:0] opt_aw_room;
  output wire [NUM_PORTS*ADDR_W-1:0] opt_aw_addr;
  output wire [NUM_PORTS*AXI_LEN_W-1:0] opt_aw_beats_a;
  output wire [NUM_PORTS*AXI_LEN_W-1:0] opt_aw_beats_b;
  output wire [NUM_PORTS*ENTRY_W-1:0] opt_aw_entry;
  output wire [NUM_PORTS-1:0] opt_aw_final;
  output wire [NUM_PORTS-1:0] opt_w_push;
  input wire [NUM_PORTS-1:0] opt_w_room;
  output wire [NUM_PORTS*DATA_W-1:0] opt_w_data;
  output wire [NUM_PORTS*STRB_W-1:0] opt_w_strb;
  output wire [NUM_PORTS-1:0] opt_w_last;
  input wire [NUM_PORTS-1:0] opt_b_valid;
  input wire [NUM_PORTS*ENTRY_W-1:0] opt_b_entry;
  input wire [NUM_PORTS-1:0] opt_b_final;
  input wire [NUM_PORTS-1:0] opt_b_err;

  // JOB STATUS AND ERRORS
  output wire [NUM_TAGS-1:0] opt_tag_busy;
  output wire ev_valid;
  input wire ev_ready;
  output wire [ERR_CODE_W-1:0] ev_code;
  output wire [TAG_W-1:0] ev_tag;
  output wire [TID_W-1:0] ev_ring;
  output wire [BAG_W-1:0] ev_bag;
  output wire [POS_W-1:0] ev_pos;
  output wire ev_fault;
  output wire ev_zero;

  genvar t;
  integer i;

  // JOB FIELDS
  reg [NUM_TAGS*32-1:0] job_lr_q;
  reg [NUM_TAGS*32-1:0] job_eps_q;
  reg [NUM_TAGS*32-1:0] job_inv_dim_q;
  reg [NUM_TAGS*ADDR_W-1:0] job_state_base_q;
  reg [NUM_TAGS*ADDR_W-1:0] job_base_q;
  reg [NUM_TAGS*STRIDE_W-1:0] job_stride_q;
  reg [NUM_TAGS*FMT_W-1:0] job_fmt_q;
  reg [NUM_TAGS*TABLE_W-1:0] job_table_q;
  reg [NUM_TAGS*VER_W-1:0] job_version_q;
  reg [NUM_TAGS*TID_W-1:0] job_ring_q;
  reg [NUM_TAGS*GBEATS_W-1:0] job_gbeats_q;
  reg [NUM_TAGS*BYTES_W-1:0] job_bytes_q;
  reg [NUM_TAGS-1:0] job_adagrad_q;
  reg [NUM_TAGS-1:0] job_policy_q;
  reg [NUM_TAGS-1:0] job_ready_q;  // 1 / dim has arrived
  wire snoop = bdsp_valid && bdsp_ready;
  wire [31:0] recip_out;
  reg [RECIP_LATENCY*(TAG_W+1)-1:0] recip_line;
  wire recip_valid;
  wire [TAG_W-1:0] recip_tag;
  wire [DIM_W:0] snoop_gbeats_sum = {1'b0, bdsp_dim} + ((1 << LANE_SHIFT) - 1);
  /* verilator lint_off UNUSEDSIGNAL */
  // A row holds at most 128 gradient beats.
  wire [DIM_W:0] snoop_gbeats_wide = snoop_gbeats_sum >> LANE_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GBEATS_W-1:0] snoop_gbeats = snoop_gbeats_wide[GBEATS_W-1:0];
  wire snoop_fp32 = (bdsp_fmt == FMT_FP32);

  emb_recip_u32 u_recip_dim (
      .clk  (clk),
      .en   (1'b1),
      .n    ({{(32 - DIM_W) {1'b0}}, bdsp_dim}),
      .recip(recip_out)
  );

  assign {recip_valid, recip_tag} = recip_line[(RECIP_LATENCY-1)*(TAG_W+1)+:TAG_W+1];

  // A dispatch clears the ready bit of its tag even if a 1 / dim result for
  // that tag arrives in the same cycle.
  wire [NUM_TAGS-1:0] snoop_hot = snoop ? ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << bdsp_tag)
      : {NUM_TAGS{1'b0}};
  wire [NUM_TAGS-1:0] recip_hot = recip_valid ? ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << recip_tag)
      : {NUM_TAGS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_line  <= {(RECIP_LATENCY * (TAG_W + 1)) {1'b0}};
      job_ready_q <= {NUM_TAGS{1'b0}};
    end else begin
      recip_line  <= {recip_line[(RECIP_LATENCY-1)*(TAG_W+1)-1:0], snoop, bdsp_tag};
      job_ready_q <= (job_ready_q | recip_hot) & ~snoop_hot;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM_TAGS; i = i + 1) begin
      if (snoop && (bdsp_tag == i[TAG_W-1:0])) begin
        job_lr_q[i*32+:32] <= bdsp_cmd[CMD_LR_LSB+:32];
        job_eps_q[i*32+:32] <= bdsp_cmd[CMD_EPS_LSB+:32];
        job_state_base_q[i*ADDR_W+:ADDR_W] <= bdsp_cmd[CMD_STATE_LSB+:ADDR_W];
        job_base_q[i*ADDR_W+:ADDR_W] <= bdsp_base;
        job_stride_q[i*STRIDE_W+:STRIDE_W] <= bdsp_stride;
        job_fmt_q[i*FMT_W+:FMT_W] <= bdsp_fmt;
        job_table_q[i*TABLE_W+:TABLE_W] <= bdsp_cmd[CMD_TABLE_LSB+:TABLE_W];
        job_version_q[i*VER_W+:VER_W] <= bdsp_version;
        job_ring_q[i*TID_W+:TID_W] <= {{(TID_W - RING_W) {1'b0}}, bdsp_ring};
        job_gbeats_q[i*GBEATS_W+:GBEATS_W] <= snoop_gbeats;
        job_bytes_q[i*BYTES_W+:BYTES_W] <= snoop_fp32 ? {bdsp_dim, 2'b00} : {1'b0, bdsp_dim, 1'b0};
        job_adagrad_q[i] <= bdsp_cmd[CMD_MODE_LSB+MODE_OPT_BIT] == OPT_ADAGRAD;
        job_policy_q[i] <= bdsp_policy;
      end
      if (recip_valid && (recip_tag == i[TAG_W-1:0])) begin
        job_inv_dim_q[i*32+:32] <= recip_out;
      end
    end
  end

  // HAZARD TABLE AND ADMISSION
  wire hdr_valid_q;
  wire [TAG_W-1:0] hdr_tag_q;
  wire [BAG_W-1:0] hdr_bag_q;
  wire [POS_W-1:0] hdr_pos_q;
  wire [31:0] hdr_sumsq_q;
  wire drop_q;
  wire [TAG_W-1:0] drop_tag_q;
  wire admit;
  wire [ENTRY_W-1:0] free_entry;
  wire start_valid;
  wire [ENTRY_W-1:0] start_entry;
  wire [TAG_W-1:0] start_tag;
  wire [31:0] start_row;
  wire [PORT_W-1:0] start_port;
  wire grad_write;
  wire [PORT_W-1:0] grad_port;
  wire [BUF_ADDR_W-1:0] grad_addr;
  wire [ENTRIES*TAG_W-1:0] ent_tag_q;
  wire [ENTRIES*BUF_ADDR_W-1:0] ent_base_q;
  wire [ENTRIES-1:0] ent_grad_q;
  wire [ENTRIES-1:0] ent_row_q;
  wire [ENTRIES-1:0] ent_step_pend_q;
  wire [ENTRIES-1:0] ent_step_q;
  wire [ENTRIES-1:0] ent_rerr_q;
  wire [ENTRIES-1:0] ent_cut_q;
  wire [ENTRIES-1:0] ent_inv_q;
  wire [ENTRIES-1:0] ent_drained_q;
  wire ev_room;
  wire [ENTRY_W-1:0] rel_entry;
  wire rel_valid_q;
  wire rel_log_q;
  wire rel_werr_q;
  wire [1:0] rel_resp_q;
  wire [TAG_W-1:0] rel_tag_q;

  // ADDRESS STAGES AND READS
  wire [1:0] ad_pending;
  wire [NUM_PORTS*(REQ_ADDR_W+1)-1:0] rd_level;
  wire [INV_ADDR_W:0] inv_level;
  wire ad2_valid_q;
  wire [ENTRY_W-1:0] ad2_entry_q;
  wire [ADDR_W-1:0] ad2_addr_q;
  wire [ADDR_W-1:0] ad2_state_addr_q;
  wire [NUM_PORTS-1:0] ord_valid;
  wire [NUM_PORTS*ENTRY_W-1:0] ord_head;
  wire [NUM_PORTS-1:0] ord_pop;
  wire [NUM_PORTS-1:0] dl_valid_q;
  wire [NUM_PORTS*DATA_W-1:0] dl_data_q;
  wire [NUM_PORTS*ENTRY_W-1:0] dl_entry_q;
  wire [NUM_PORTS-1:0] dl_state_q;
  wire [NUM_PORTS-1:0] dl_last_q;
  wire [NUM_PORTS*6-1:0] dl_offset_q;
  wire [NUM_PORTS*2-1:0] dl_resp_q;
  wire [NUM_PORTS-1:0] dl_cut_q;
  wire [NUM_PORTS-1:0] row_wr_en;
  wire [NUM_PORTS*BUF_ADDR_W-1:0] row_wr_addr;
  wire [NUM_PORTS*DATA_W-1:0] row_wr_data;
  wire inv_complete;
  wire [ENTRY_W-1:0] inv_entry_q;
  wire [ENTRIES-1:0] fn_drained;

  // STEP AND WRITE-BACK
  wire [ENTRY_W-1:0] st_pick;
  wire st_out_valid;
  wire [ENTRY_W-1:0] st_out_entry;
  wire sel_take;
  wire [ENTRY_W-1:0] sel_entry;
  wire sel_log;
  wire free_valid;
  wire [PORT_W-1:0] free_port;
  wire [ENTRY_W-1:0] free_row_entry;
  wire upd_done_valid;
  wire [ENTRY_W-1:0] upd_done_entry;

  emb_opt_haz u_haz (
      .clk            (clk),
      .rst_n          (rst_n),
      .bop_valid      (bop_valid),
      .bop_ready      (bop_ready),
      .bop_head       (bop_head),
      .bop_tag        (bop_tag),
      .bop_row        (bop_row),
      .bop_bag        (bop_bag),
      .bop_pos        (bop_pos),
      .bop_sumsq      (bop_sumsq),
      .bop_last       (bop_last),
      .cq_cancel      (cq_cancel),
      .job_ready      (job_ready_q),
      .hdr_table      (job_table_q[hdr_tag_q*TABLE_W+:TABLE_W]),
      .hdr_gbeats     (job_gbeats_q[hdr_tag_q*GBEATS_W+:GBEATS_W]),
      .hdr_valid_q    (hdr_valid_q),
      .hdr_tag_q      (hdr_tag_q),
      .hdr_bag_q      (hdr_bag_q),
      .hdr_pos_q      (hdr_pos_q),
      .hdr_sumsq_q    (hdr_sumsq_q),
      .drop_q         (drop_q),
      .drop_tag_q     (drop_tag_q),
      .admit          (admit),
      .free_entry     (free_entry),
      .rd_level       (rd_level),
      .inv_level      (inv_level),
      .ad_pending     (ad_pending),
      .start_valid    (start_valid),
      .start_entry    (start_entry),
      .start_tag      (start_tag),
      .start_row      (start_row),
      .start_port     (start_port),
      .grad_write     (grad_write),
      .grad_port      (grad_port),
      .grad_addr      (grad_addr),
      .ent_tag_q      (ent_tag_q),
      .ent_base_q     (ent_base_q),
      .ent_grad_q     (ent_grad_q),
      .ent_row_q      (ent_row_q),
      .ent_step_pend_q(ent_step_pend_q),
      .ent_step_q     (ent_step_q),
      .ent_rerr_q     (ent_rerr_q),
      .ent_cut_q      (ent_cut_q),
      .ent_inv_q      (ent_inv_q),
      .ent_drained_q  (ent_drained_q),
      .st_pick        (st_pick),
      .st_out_valid   (st_out_valid),
      .st_out_entry   (st_out_entry),
      .dl_valid_q     (dl_valid_q),
      .dl_entry_q     (dl_entry_q),
      .dl_state_q     (dl_state_q),
      .dl_last_q      (dl_last_q),
      .dl_cut_q       (dl_cut_q),
      .dl_resp_q      (dl_resp_q),
      .inv_complete   (inv_complete),
      .inv_entry_q    (inv_entry_q),
      .fn_drained     (fn_drained),
      .sel_take       (sel_take),
      .sel_entry      (sel_entry),
      .sel_log        (sel_log),
      .upd_done_valid (upd_done_valid),
      .upd_done_entry (upd_done_entry),
      .free_valid     (free_valid),
      .free_port      (free_port),
      .free_row_entry (free_row_entry),
      .opt_b_valid    (opt_b_valid),
      .opt_b_entry    (opt_b_entry),
      .opt_b_err      (opt_b_err),
      .opt_b_final    (opt_b_final),
      .ev_room        (ev_room),
      .rel_entry      (rel_entry),
      .rel_valid_q    (rel_valid_q),
      .rel_log_q      (rel_log_q),
      .rel_werr_q     (rel_werr_q),
      .rel_resp_q     (rel_resp_q),
      .rel_tag_q      (rel_tag_q),
      .wfn_clr_valid  (wfn_clr_valid),
      .wfn_clr_entry  (wfn_clr_entry)
  );

  emb_opt_addr u_addr (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid),
      .start_entry     (start_entry),
      .start_tag       (start_tag),
      .start_row       (start_row),
      .start_port      (start_port),
      .job_base        (job_base_q),
      .job_stride      (job_stride_q),
      .job_state_base  (job_state_base_q),
      .job_bytes       (job_bytes_q),
      .job_adagrad     (job_adagrad_q),
      .job_table       (job_table_q),
      .job_version     (job_version_q),
      .ad_pending      (ad_pending),
      .rd_level        (rd_level),
      .inv_level       (inv_level),
      .ad2_valid_q     (ad2_valid_q),
      .ad2_entry_q     (ad2_entry_q),
      .ad2_addr_q      (ad2_addr_q),
      .ad2_state_addr_q(ad2_state_addr_q),
      .ord_valid       (ord_valid),
      .ord_head        (ord_head),
      .ord_pop         (ord_pop),
      .orq_valid       (orq_valid),
      .orq_ready       (orq_ready),
      .orq_addr        (orq_addr),
      .orq_beats       (orq_beats),
      .orq_row_first   (orq_row_first),
      .orq_row_last    (orq_row_last),
      .orq_tag         (orq_tag),
      .orq_entry       (orq_entry),
      .orq_state       (orq_state),
      .odl_valid       (odl_valid),
      .odl_data        (odl_data),
      .odl_entry       (odl_entry),
      .odl_state       (odl_state),
      .odl_first       (odl_first),
      .odl_last        (odl_last),
      .odl_offset      (odl_offset),
      .odl_resp        (odl_resp),
      .odl_cut         (odl_cut),
      .ent_base        (ent_base_q),
      .dl_valid_q      (dl_valid_q),
      .dl_data_q       (dl_data_q),
      .dl_entry_q      (dl_entry_q),
      .dl_state_q      (dl_state_q),
      .dl_last_q       (dl_last_q),
      .dl_offset_q     (dl_offset_q),
      .dl_resp_q       (dl_resp_q),
      .dl_cut_q        (dl_cut_q),
      .row_wr_en       (row_wr_en),
      .row_wr_addr     (row_wr_addr),
      .row_wr_data     (row_wr_data),
      .inv_valid       (inv_valid),
      .inv_table       (inv_table),
      .inv_version     (inv_version),
      .inv_addr        (inv_addr),
      .inv_bytes       (inv_bytes),
      .inv_state_valid (inv_state_valid),
      .inv_state_addr  (inv_state_addr),
      .inv_ready       (inv_ready),
      .inv_complete    (inv_complete),
      .inv_entry_q     (inv_entry_q),
      .wfn_set_valid   (wfn_set_valid),
      .wfn_set_entry   (wfn_set_entry),
      .wfn_set_addr    (wfn_set_addr),
      .wfn_set_last    (wfn_set_last),
      .wfn_set_state_valid(wfn_set_state_valid),
      .wfn_set_state   (wfn_set_state),
      .fnc_passed      (fnc_passed),
      .fnc_delivered   (fnc_delivered),
      .fn_drained      (fn_drained)
  );

  emb_opt_wb u_wb (
      .clk              (clk),
      .rst_n            (rst_n),
      .admit            (admit),
      .free_entry       (free_entry),
      .hdr_sumsq        (hdr_sumsq_q),
      .rec_wr_en        (ad2_valid_q),
      .rec_wr_entry     (ad2_entry_q),
      .rec_wr_addr      (ad2_addr_q),
      .rec_wr_state_addr(ad2_state_addr_q),
      .job_lr           (job_lr_q),
      .job_eps          (job_eps_q),
      .job_inv_dim      (job_inv_dim_q),
      .job_fmt          (job_fmt_q),
      .job_gbeats       (job_gbeats_q),
      .job_bytes        (job_bytes_q),
      .job_adagrad      (job_adagrad_q),
      .job_ready        (job_ready_q),
      .cq_cancel        (cq_cancel),
      .ent_tag          (ent_tag_q),
      .ent_base         (ent_base_q),
      .ent_grad         (ent_grad_q),
      .ent_row          (ent_row_q),
      .ent_step_pend    (ent_step_pend_q),
      .ent_step         (ent_step_q),
      .ent_rerr         (ent_rerr_q),
      .ent_cut          (ent_cut_q),
      .ent_inv          (ent_inv_q),
      .ent_drained      (ent_drained_q),
      .dl_valid         (dl_valid_q),
      .dl_data          (dl_data_q),
      .dl_entry         (dl_entry_q),
      .dl_state         (dl_state_q),
      .dl_offset        (dl_offset_q),
      .ord_valid        (ord_valid),
      .ord_head         (ord_head),
      .ord_pop          (ord_pop),
      .st_pick          (st_pick),
      .st_out_valid     (st_out_valid),
      .st_out_entry     (st_out_entry),
      .sel_take         (sel_take),
      .sel_entry        (sel_entry),
      .sel_log          (sel_log),
      .grad_write       (grad_write),
      .grad_port        (grad_port),
      .grad_addr        (grad_addr),
      .grad_data        (bop_data),
      .row_wr_en        (row_wr_en),
      .row_wr_addr      (row_wr_addr),
      .row_wr_data      (row_wr_data),
      .free_valid       (free_valid),
      .free_port        (free_port),
      .free_row_entry   (free_row_entry),
      .upd_done_valid   (upd_done_valid),
      .upd_done_entry   (upd_done_entry),
      .opt_aw_push      (opt_aw_push),
      .opt_aw_room      (opt_aw_room),
      .opt_aw_addr      (opt_aw_addr),
      .opt_aw_beats_a   (opt_aw_beats_a),
      .opt_aw_beats_b   (opt_aw_beats_b),
      .opt_aw_entry     (opt_aw_entry),
      .opt_aw_final     (opt_aw_final),
      .opt_w_push       (opt_w_push),
      .opt_w_room       (opt_w_room),
      .opt_w_data       (opt_w_data),
      .opt_w_strb       (opt_w_strb),
      .opt_w_last       (opt_w_last)
  );

  // ERROR EVENTS
  wire [BAG_W+POS_W-1:0] log_rd_data;
  wire [EV_ADDR_W:0] ev_level;
  wire evq_in_ready_unused;
  wire [EV_W-1:0] evq_data;
  wire rel_event = rel_valid_q && (rel_log_q || rel_werr_q);
  wire [ERR_CODE_W-1:0] rel_code = rel_werr_q ? ERR_WRITE
      : (rel_resp_q == RESP_DECERR) ? ERR_ROW_DECERR : ERR_ROW_SLVERR;
  wire rel_fault = rel_werr_q || (job_policy_q[rel_tag_q] == POLICY_FAULT);

  assign ev_room = ev_level < EV_DEPTH - 1;

  emb_ram_1r1w #(
      .WIDTH (BAG_W + POS_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_log_fields (
      .clk    (clk),
      .wr_en  (admit),
      .wr_addr(free_entry),
      .wr_data({hdr_bag_q, hdr_pos_q}),
      .rd_en  (1'b1),
      .rd_addr(rel_entry),
      .rd_data(log_rd_data)
  );

  emb_fifo #(
      .WIDTH (EV_W),
      .DEPTH (EV_DEPTH),
      .ADDR_W(EV_ADDR_W)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_event),
      .in_ready (evq_in_ready_unused),
      .in_data  ({rel_code, rel_tag_q, job_ring_q[rel_tag_q*TID_W+:TID_W], log_rd_data, rel_fault}),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data (evq_data),
      .level    (ev_level)
  );

  assign {ev_code, ev_tag, ev_ring, ev_bag, ev_pos, ev_fault} = evq_data;
  // Only a read error under the zero policy goes without the fault bit.
  assign ev_zero = !ev_fault;

  // TAG BUSY
  // Rows count from admission to release, and records until they leave.
  wire bop_take = bop_valid && bop_ready;

  generate
    for (t = 0; t < NUM_TAGS; t = t + 1) begin : g_busy
      reg [COUNT_W-1:0] rows_q;
      reg [2:0] events_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rows_q   <= {COUNT_W{1'b0}};
          events_q <= 3'd0;
        end else begin
          rows_q <= rows_q + {{(COUNT_W - 1) {1'b0}}, admit && (hdr_tag_q == t[TAG_W-1:0])}
              - {{(COUNT_W - 1) {1'b0}}, rel_valid_q && (rel_tag_q == t[TAG_W-1:0])};
          events_q <= events_q + {2'b00, rel_event && (rel_tag_q == t[TAG_W-1:0])}
              - {2'b00, ev_valid && ev_ready && (ev_tag == t[TAG_W-1:0])};
        end
      end

      assign opt_tag_busy[t] = (bop_take && (bop_tag == t[TAG_W-1:0]))
          || (hdr_valid_q && (hdr_tag_q == t[TAG_W-1:0]))
          || (drop_q && (drop_tag_q == t[TAG_W-1:0])) || (|rows_q) || (|events_q);
    end
  endgenerate

endmodule
