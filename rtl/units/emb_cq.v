// Command rings, weighted round-robin dispatch, drain and abort.
module emb_cq (
    clk,
    rst_n,
    init_done,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_strb,
    rb_hit,
    rb_err,
    rb_rdata,
    ring_enable,
    ring_weight,
    epoch,
    epoch_slot,
    commit_apply,
    desc_rd_en,
    desc_rd_table,
    desc_rd_grant,
    desc_rd_data,
    desc_rd_valid,
    desc_rd_version,
    cnt_inc_valid,
    cnt_inc_fwd,
    cnt_inc_bwd,
    cnt_inc_table,
    cnt_inc_version,
    cnt_dec_valid,
    cnt_dec_fwd,
    cnt_dec_bwd,
    cnt_dec_table,
    cnt_dec_version,
    cnt_dec_slot,
    commit_tables,
    status_idle,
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
    lk_tag,
    lk_ring,
    lk_table,
    lk_cookie,
    acc_valid,
    acc_tag,
    acc_code,
    acc_fault,
    acc_zero,
    dsp_valid,
    dsp_ready,
    dsp_tag,
    dsp_ring,
    dsp_cmd,
    dsp_base,
    dsp_rows,
    dsp_dim,
    dsp_stride,
    dsp_fmt,
    dsp_scale,
    dsp_policy,
    dsp_class,
    dsp_version,
    dsp_epoch,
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
    idx_done_valid,
    idx_done_tag,
    idx_done_bags,
    idx_tag_busy,
    bxp_done_valid,
    bxp_done_tag,
    bxp_done_bags,
    bxp_tag_busy,
    bwd_tag_busy,
    opt_tag_busy,
    cq_cancel,
    cq_cancel_abort,
    rd_tag_busy,
    out_tag_busy,
    out_first_seq,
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
    cpl_valid,
    cpl_ready,
    cpl_addr,
    cpl_data,
    cpl_done,
    cpl_done_err
);

  `include "emb_defs.vh"

  localparam DESC_W = 119;
  localparam EPOCH_SLOT_W = 5;
  localparam WEIGHT_W = 8;
  localparam SIZE_W = 4;
  localparam CERR_W = RING_W + TAG_W + 8 + 32 + RING_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire rb_valid;
  input wire rb_write;
  input wire [APB_ADDR_W-1:0] rb_addr;
  input wire [APB_DATA_W-1:0] rb_wdata;
  input wire [3:0] rb_strb;
  output wire rb_hit;
  output wire rb_err;
  output wire [APB_DATA_W-1:0] rb_rdata;
  input wire [NUM_RINGS-1:0] ring_enable;
  input wire [NUM_RINGS*WEIGHT_W-1:0] ring_weight;
  input wire [EPOCH_W-1:0] epoch;
  input wire [EPOCH_SLOT_W-1:0] epoch_slot;
  input wire commit_apply;
  output wire desc_rd_en;
  output wire [TABLE_W-1:0] desc_rd_table;
  input wire desc_rd_grant;
  input wire [DESC_W-1:0] desc_rd_data;
  input wire desc_rd_valid;
  input wire [VER_W-1:0] desc_rd_version;
  output wire cnt_inc_valid;
  output wire cnt_inc_fwd;
  output wire cnt_inc_bwd;
  output wire [TABLE_W-1:0] cnt_inc_table;
  output wire [VER_W-1:0] cnt_inc_version;
  output wire cnt_dec_valid;
  output wire cnt_dec_fwd;
  output wire cnt_dec_bwd;
  output wire [TABLE_W-1:0] cnt_dec_table;
  output wire [VER_W-1:0] cnt_dec_version;
  output wire [EPOCH_SLOT_W-1:0] cnt_dec_slot;
  input wire [NUM_TABLES-1:0] commit_tables;
  output wire status_idle;
  output wire [NUM_RINGS-1:0] int_cpl;
  output wire [NUM_RINGS-1:0] int_fetch;
  output wire [NUM_RINGS-1:0] int_stop;
  output wire own_ev_valid;
  input wire own_ev_ready;
  output wire [ERR_CODE_W-1:0] own_ev_code;
  output wire [RING_W-1:0] own_ev_ring;
  output wire [TAG_W-1:0] own_ev_tag;
  output wire [7:0] own_ev_table;
  output wire [31:0] own_ev_cookie;
  output wire [BAG_W-1:0] own_ev_bag;
  output wire own_drop;
  input wire [TAG_W-1:0] lk_tag;
  output wire [RING_W-1:0] lk_ring;
  output wire [7:0] lk_table;
  output wire [31:0] lk_cookie;
  input wire acc_valid;
  input wire [TAG_W-1:0] acc_tag;
  input wire [ERR_CODE_W-1:0] acc_code;
  input wire acc_fault;
  input wire acc_zero;
  output wire dsp_valid;
  input wire dsp_ready;
  output wire [TAG_W-1:0] dsp_tag;
  output wire [RING_W-1:0] dsp_ring;
  output wire [CMD_W-1:0] dsp_cmd;
  output wire [ADDR_W-1:0] dsp_base;
  output wire [ROWS_W-1:0] dsp_rows;
  output wire [DIM_W-1:0] dsp_dim;
  output wire [STRIDE_W-1:0] dsp_stride;
  output wire [FMT_W-1:0] dsp_fmt;
  output wire dsp_scale;
  output wire dsp_policy;
  output wire [CLASS_W-1:0] dsp_class;
  output wire [VER_W-1:0] dsp_version;
  output wire [EPOCH_W-1:0] dsp_epoch;
  output wire bdsp_valid;
  input wire bdsp_ready;
  output wire [TAG_W-1:0] bdsp_tag;
  output wire [RING_W-1:0] bdsp_ring;
  output wire [CMD_W-1:0] bdsp_cmd;
  output wire [ADDR_W-1:0] bdsp_base;
  output wire [ROWS_W-1:0] bdsp_rows;
  output wire [DIM_W-1:0] bdsp_dim;
  output wire [STRIDE_W-1:0] bdsp_stride;
  output wire [FMT_W-1:0] bdsp_fmt;
  output wire bdsp_scale;
  output wire bdsp_policy;
  output wire [CLASS_W-1:0] bdsp_class;
  output wire [VER_W-1:0] bdsp_version;
  output wire [EPOCH_W-1:0] bdsp_epoch;
  input wire idx_done_valid;
  input wire [TAG_W-1:0] idx_done_tag;
  input wire [BAG_W-1:0] idx_done_bags;
  input wire [NUM_TAGS-1:0] idx_tag_busy;
  input wire bxp_done_valid;
  input wire [TAG_W-1:0] bxp_done_tag;
  input wire [BAG_W-1:0] bxp_done_bags;
  input wire [NUM_TAGS-1:0] bxp_tag_busy;
  input wire [NUM_TAGS-1:0] bwd_tag_busy;
  input wire [NUM_TAGS-1:0] opt_tag_busy;
  output wire [NUM_TAGS-1:0] cq_cancel;
  output wire [NUM_TAGS-1:0] cq_cancel_abort;
  input wire [NUM_PORTS*NUM_TAGS-1:0] rd_tag_busy;
  input wire [NUM_TAGS-1:0] out_tag_busy;
  input wire [NUM_TAGS*32-1:0] out_first_seq;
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
  output wire cpl_valid;
  input wire cpl_ready;
  output wire [ADDR_W-1:0] cpl_addr;
  output wire [CPL_W-1:0] cpl_data;
  input wire cpl_done;
  input wire cpl_done_err;

  integer r;

  // RING REGISTERS
  reg [NUM_RINGS*ADDR_W-1:0] ring_cmd_base_q;
  reg [NUM_RINGS*ADDR_W-1:0] ring_cpl_base_q;
  reg [NUM_RINGS*SIZE_W-1:0] ring_size_q;
  reg [NUM_RINGS*RING_IDX_W-1:0] ring_pi_q;
  reg [NUM_RINGS*RING_IDX_W-1:0] ring_ci_q;
  reg [NUM_RINGS-1:0] ring_stopped_q;
  reg [NUM_RINGS-1:0] ring_ferr_q;
  reg [NUM_RINGS-1:0] ring_arm_q;  // report idle after a drain or abort

  wire [NUM_RINGS-1:0] head_valid;
  wire [NUM_RINGS-1:0] head_barrier;
  wire [NUM_RINGS-1:0] head_bwd;
  wire [NUM_RINGS*8-1:0] head_table;
  wire [NUM_RINGS-1:0] fetch_idle;
  wire [NUM_RINGS-1:0] head_bad;
  wire [NUM_TAGS-1:0] tag_free;
  wire [NUM_RINGS-1:0] ring_cq_room;
  wire [NUM_RINGS-1:0] ring_cq_empty;
  wire [NUM_RINGS-1:0] ring_jobs_idle;
  wire [NUM_RINGS*RING_IDX_W-1:0] ring_cpl_pi;

  // REGISTER DECODE
  wire [9:0] dec_ring_full = rb_addr[15:6] - REG_RING_BASE[15:6];
  wire dec_in = (rb_addr[15:6] >= REG_RING_BASE[15:6]) && ({22'd0, dec_ring_full} < NUM_RINGS);
  wire [RING_W-1:0] dec_ring = dec_ring_full[RING_W-1:0];
  wire [5:0] dec_reg = rb_addr[5:0];
  wire dec_base = dec_in && ((dec_reg == RREG_CMD_LO) || (dec_reg == RREG_CMD_HI) ||
      (dec_reg == RREG_CPL_LO) || (dec_reg == RREG_CPL_HI) || (dec_reg == RREG_SIZE));
  wire dec_pi = dec_in && (dec_reg == RREG_PI);
  wire dec_ci = dec_in && (dec_reg == RREG_CI);
  wire dec_cpl_pi = dec_in && (dec_reg == RREG_CPL_PI);
  wire dec_cmd = dec_in && (dec_reg == RREG_CMD);
  wire dec_rstatus = dec_in && (dec_reg == RREG_RSTATUS);

  reg stage_holds_ring;  // a command of the decoded ring is on its way to dispatch
  wire dec_ring_idle = ring_cq_empty[dec_ring] && fetch_idle[dec_ring] && !stage_holds_ring;

  assign rb_hit = dec_base || dec_pi || dec_ci || dec_cpl_pi || dec_cmd || dec_rstatus;
  assign rb_err = rb_write && (dec_cpl_pi || dec_rstatus || (dec_base && ring_enable[dec_ring]) ||
      (dec_ci && (ring_enable[dec_ring] || !dec_ring_idle)));

  wire wr_ok = rb_valid && rb_write && rb_hit && !rb_err;
  wire [31:0] strb_mask = {{8{rb_strb[3]}}, {8{rb_strb[2]}}, {8{rb_strb[1]}}, {8{rb_strb[0]}}};
  wire cmd_drain = wr_ok && dec_cmd && rb_strb[0] && rb_wdata[0];
  wire cmd_abort = wr_ok && dec_cmd && rb_strb[0] && rb_wdata[1];
  wire cmd_resume = wr_ok && dec_cmd && rb_strb[0] && rb_wdata[2];
  wire [NUM_RINGS-1:0] dec_onehot = {{(NUM_RINGS - 1) {1'b0}}, 1'b1} << dec_ring;
  wire [NUM_RINGS-1:0] abort_ring = cmd_abort ? dec_onehot : {NUM_RINGS{1'b0}};
  wire [NUM_RINGS-1:0] apb_stop = (cmd_drain || cmd_abort) ? dec_onehot : {NUM_RINGS{1'b0}};
  wire [NUM_RINGS-1:0] ferr_onehot = head_valid & head_bad;  // failed command at the head
  wire [NUM_RINGS-1:0] stop_now = apb_stop | ferr_onehot;
  wire [NUM_RINGS-1:0] ring_drop = abort_ring | ferr_onehot |
      ((wr_ok && (dec_base || dec_ci)) ? dec_onehot : {NUM_RINGS{1'b0}});
  wire [31:0] dec_old = (dec_reg == RREG_CMD_LO) ? ring_cmd_base_q[dec_ring*ADDR_W+:32] :
      (dec_reg == RREG_CMD_HI) ? {16'd0, ring_cmd_base_q[dec_ring*ADDR_W+32+:16]} :
      (dec_reg == RREG_CPL_LO) ? ring_cpl_base_q[dec_ring*ADDR_W+:32] :
      (dec_reg == RREG_CPL_HI) ? {16'd0, ring_cpl_base_q[dec_ring*ADDR_W+32+:16]} :
      (dec_reg == RREG_SIZE) ? {28'd0, ring_size_q[dec_ring*SIZE_W+:SIZE_W]} :
      (dec_reg == RREG_PI) ? {16'd0, ring_pi_q[dec_ring*RING_IDX_W+:RING_IDX_W]} :
      {16'd0, ring_ci_q[dec_ring*RING_IDX_W+:RING_IDX_W]};
  wire [31:0] dec_new = (dec_old & ~strb_mask) | (rb_wdata & strb_mask);

  // DISPATCH STAGES
  reg s1_valid_q;
  reg [RING_W-1:0] s1_ring_q;
  reg s1_move_q;
  reg d2_valid_q;
  reg [RING_W-1:0] d2_ring_q;
  reg d2_move_q;
  reg [RING_IDX_W-1:0] d2_index_q;
  reg [CMD_W-1:0] d2_cmd_q;
  reg [DESC_W-1:0] d2_desc_q;
  reg [VER_W-1:0] d2_version_q;
  reg [STATUS_W-1:0] d2_status_q;
  reg d2_fwd_q;
  reg d2_bwd_q;
  reg [TAG_W-1:0] d2_tag_q;

  always @* begin
    stage_holds_ring = (s1_valid_q && (s1_ring_q == dec_ring)) || (d2_valid_q && (d2_ring_q == dec_ring));
  end

  // BACKWARD FENCES
  // A backward job on a table with a commit pending waits at the head of its
  // ring. One that reached the stages before the commit was written is dropped
  // from them and taken again, as is one that finds the backward expander busy,
  // so the single offer stage never holds the other rings.
  reg bdsp_ready_q;
  wire [TABLE_W-1:0] d2_table = d2_cmd_q[CMD_TABLE_LSB+:TABLE_W];
  wire d2_bwd_hold = d2_bwd_q && (commit_tables[d2_table] || !bdsp_ready);
  wire d2_fire = d2_valid_q && init_done && (!d2_fwd_q || dsp_ready) && !d2_bwd_hold &&
      !apb_stop[d2_ring_q];

  // RING STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_cmd_base_q <= {NUM_RINGS * ADDR_W{1'b0}};
      ring_cpl_base_q <= {NUM_RINGS * ADDR_W{1'b0}};
      ring_size_q     <= {NUM_RINGS * SIZE_W{1'b0}};
      ring_pi_q       <= {NUM_RINGS * RING_IDX_W{1'b0}};
      ring_ci_q       <= {NUM_RINGS * RING_IDX_W{1'b0}};
      // Flags that the ring loop below updates are reset by the same loop, so that its index
      // also has a reset value and elaboration infers no register for it.
      for (r = 0; r < NUM_RINGS; r = r + 1) begin
        ring_stopped_q[r] <= 1'b0;
        ring_ferr_q[r]    <= 1'b0;
        ring_arm_q[r]     <= 1'b0;
      end
    end else begin
      if (wr_ok) begin
        case (dec_reg)
          RREG_CMD_LO: ring_cmd_base_q[dec_ring*ADDR_W+:32] <= {dec_new[31:6], 6'd0};
          RREG_CMD_HI: ring_cmd_base_q[dec_ring*ADDR_W+32+:16] <= dec_new[15:0];
          RREG_CPL_LO: ring_cpl_base_q[dec_ring*ADDR_W+:32] <= {dec_new[31:5], 5'd0};
          RREG_CPL_HI: ring_cpl_base_q[dec_ring*ADDR_W+32+:16] <= dec_new[15:0];
          RREG_SIZE: ring_size_q[dec_ring*SIZE_W+:SIZE_W] <= dec_new[SIZE_W-1:0];
          RREG_PI: ring_pi_q[dec_ring*RING_IDX_W+:RING_IDX_W] <= dec_new[RING_IDX_W-1:0];
          RREG_CI: ring_ci_q[dec_ring*RING_IDX_W+:RING_IDX_W] <= dec_new[RING_IDX_W-1:0];
          default: ;
        endcase
      end
      if (d2_fire) begin
        ring_ci_q[d2_ring_q*RING_IDX_W+:RING_IDX_W] <= ring_ci_q[d2_ring_q*RING_IDX_W+:RING_IDX_W] + 1'b1;
      end

      // Drain, abort and resume act in bit order, so abort with resume restarts at once.
      for (r = 0; r < NUM_RINGS; r = r + 1) begin
        if (stop_now[r]) begin
          ring_stopped_q[r] <= 1'b1;
        end
        if (apb_stop[r]) begin
          ring_arm_q[r] <= 1'b1;
        end else if (ring_arm_q[r] && ring_stopped_q[r] && ring_jobs_idle[r]) begin
          ring_arm_q[r] <= 1'b0;
        end
        if (ferr_onehot[r]) begin
          ring_ferr_q[r] <= 1'b1;
        end
        if (cmd_resume && dec_onehot[r]) begin
          ring_stopped_q[r] <= 1'b0;
          ring_ferr_q[r]    <= 1'b0;
          ring_arm_q[r]     <= 1'b0;
        end
      end
    end
  end

  genvar ring;
  generate
    for (ring = 0; ring < NUM_RINGS; ring = ring + 1) begin : g_int
      assign int_fetch[ring] = ferr_onehot[ring];
      assign int_stop[ring]  = ring_arm_q[ring] && ring_stopped_q[ring] && ring_jobs_idle[ring] &&
          !apb_stop[ring] && !(cmd_resume && dec_onehot[ring]);
    end
  endgenerate

  // COMMAND PREFETCH
  wire fetch_rd_en;
  wire [RING_W-1:0] fetch_rd_ring;
  wire [CMD_W-1:0] fetch_rd_data;

  emb_cq_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .ring_cmd_base(ring_cmd_base_q),
      .ring_size    (ring_size_q),
      .ring_pi      (ring_pi_q),
      .ring_ci      (ring_ci_q),
      .ring_fetch_en(ring_enable & ~ring_stopped_q & ~stop_now),
      .ring_drop    (ring_drop),
      .pop_valid    (d2_fire),
      .pop_ring     (d2_ring_q),
      .head_valid   (head_valid),
      .head_barrier (head_barrier),
      .head_bwd     (head_bwd),
      .head_table   (head_table),
      .head_bad     (head_bad),
      .fetch_idle   (fetch_idle),
      .rd_en        (fetch_rd_en),
      .rd_ring      (fetch_rd_ring),
      .rd_data      (fetch_rd_data),
      .crd_req_valid(crd_req_valid),
      .crd_req_ready(crd_req_ready),
      .crd_req_addr (crd_req_addr),
      .crd_req_len  (crd_req_len),
      .crd_req_id   (crd_req_id),
      .crd_ret_valid(crd_ret_valid),
      .crd_ret_id   (crd_ret_id),
      .crd_ret_data (crd_ret_data),
      .crd_ret_resp (crd_ret_resp),
      .crd_ret_last (crd_ret_last)
  );

  // WEIGHTED ROUND-ROBIN
  // The arbiter stays on its ring for up to weight dispatches, then takes the
  // next ring after it that can dispatch, which may be the same ring again.
  reg [RING_W-1:0] wrr_ring_q;
  reg [WEIGHT_W-1:0] wrr_count_q;
  reg [NUM_RINGS-1:0] can_dispatch;
  reg [RING_W-1:0] wrr_next;
  reg wrr_found;
  reg [RING_W-1:0] wrr_probe;
  reg [NUM_RINGS-1:0] head_fenced;
  reg [7:0] fence_table;

  always @* begin
    for (r = 0; r < NUM_RINGS; r = r + 1) begin
      fence_table = head_table[r*8+:8];
      head_fenced[r] = head_bwd[r] &&
          (!bdsp_ready_q || (({24'd0, fence_table} < NUM_TABLES) && commit_tables[fence_table[TABLE_W-1:0]]));
      can_dispatch[r] = init_done && ring_enable[r] && !ring_stopped_q[r] && !stop_now[r] &&
          head_valid[r] && !head_bad[r] && (|tag_free) && ring_cq_room[r] &&
          (!head_barrier[r] || ring_jobs_idle[r]) && !head_fenced[r];
    end
    wrr_next  = wrr_ring_q;
    wrr_found = 1'b0;
    for (r = 1; r <= NUM_RINGS; r = r + 1) begin
      wrr_probe = wrr_ring_q + r[RING_W-1:0];
      if (!wrr_found && can_dispatch[wrr_probe]) begin
        wrr_next  = wrr_probe;
        wrr_found = 1'b1;
      end
    end
  end

  wire [WEIGHT_W-1:0] wrr_weight_raw = ring_weight[wrr_ring_q*WEIGHT_W+:WEIGHT_W];
  wire [WEIGHT_W-1:0] wrr_weight = (wrr_weight_raw == {WEIGHT_W{1'b0}}) ? 8'd1 : wrr_weight_raw;
  wire wrr_stay = can_dispatch[wrr_ring_q] && (wrr_count_q < wrr_weight);
  wire [RING_W-1:0] sel_ring = wrr_stay ? wrr_ring_q : wrr_next;
  wire sel_fire = !s1_valid_q && !d2_valid_q && desc_rd_grant && !commit_apply && (|can_dispatch);

  assign fetch_rd_en   = sel_fire;
  assign fetch_rd_ring = sel_ring;
  assign desc_rd_en    = sel_fire;
  assign desc_rd_table = head_table[sel_ring*8+:TABLE_W];

  // DISPATCH CHECKS
  wire [7:0] ck_opcode = fetch_rd_data[CMD_OPCODE_LSB+:8];
  wire [7:0] ck_flags = fetch_rd_data[CMD_FLAGS_LSB+:8];
  wire [7:0] ck_table = fetch_rd_data[CMD_TABLE_LSB+:8];
  wire [3:0] ck_mode = fetch_rd_data[CMD_MODE_LSB+:4];
  wire [POOL_W-1:0] ck_pool = ck_mode[MODE_POOL_LSB+:POOL_W];
  wire [OFMT_W-1:0] ck_ofmt = ck_mode[MODE_OFMT_LSB+:OFMT_W];
  wire ck_idx64 = ck_flags[FLAG_IDX64];
  wire ck_out_mem = ck_flags[FLAG_OUT_MEM];
  wire [2:0] ck_offs_low = fetch_rd_data[CMD_OFFS_LSB+:3];
  wire [2:0] ck_idx_low = fetch_rd_data[CMD_IDX_LSB+:3];
  wire [1:0] ck_wgt_low = fetch_rd_data[CMD_WGT_LSB+:2];
  wire [5:0] ck_out_low = fetch_rd_data[CMD_OUT_LSB+:6];
  wire [31:0] ck_ostride = fetch_rd_data[CMD_OSTRIDE_LSB+:32];
  wire [DIM_W-1:0] ck_dim = desc_rd_data[80+:DIM_W];
  wire [12:0] ck_bag_bytes = (ck_ofmt == OFMT_FP32) ? {ck_dim, 2'b00} : {1'b0, ck_dim, 1'b0};
  wire [FMT_W-1:0] ck_fmt = desc_rd_data[111+:FMT_W];
  wire ck_adagrad = fetch_rd_data[CMD_MODE_LSB+MODE_OPT_BIT];
  wire [1:0] ck_state_low = fetch_rd_data[CMD_STATE_LSB+:2];
  wire ck_bwd = (ck_opcode == OP_BWD);
  wire ck_unsupported = (ck_opcode != OP_NOP) && (ck_opcode != OP_FWD) && !ck_bwd;
  wire ck_nop = (ck_opcode == OP_NOP);
  wire ck_bad_table = ({24'd0, ck_table} >= NUM_TABLES) || !desc_rd_valid;
  wire ck_bad_index = ck_idx64 ? ((ck_offs_low != 3'd0) || (ck_idx_low != 3'd0)) :
      ((ck_offs_low[1:0] != 2'd0) || (ck_idx_low[1:0] != 2'd0));
  wire ck_bad_weights = (ck_pool == POOL_WSUM) && (!ck_flags[FLAG_WEIGHTS] || (ck_wgt_low != 2'd0));
  wire ck_bad_forward = ck_bad_index || ck_bad_weights || (ck_ofmt == 2'd3) ||
      (ck_out_mem && ((ck_out_low != 6'd0) || (ck_ostride[5:0] != 6'd0) ||
      (ck_ostride < {19'd0, ck_bag_bytes})));
  wire ck_bwd_unsupported = (ck_fmt == FMT_INT8) || (ck_fmt == FMT_INT4) || (ck_pool == POOL_MAX);
  wire ck_bad_backward = ck_bad_index || ck_bad_weights || (ck_out_low != 6'd0) ||
      (ck_ostride[5:0] != 6'd0) || (ck_ostride < {19'd0, ck_dim, 2'b00}) ||
      (ck_adagrad && (ck_state_low != 2'd0));
  wire ck_bad_command = ck_bwd ? ck_bad_backward : ck_bad_forward;
  wire [STATUS_W-1:0] ck_status = ck_unsupported ? ST_UNSUPPORTED : ck_nop ? ST_OK :
      ck_bad_table ? ST_BAD_TABLE : (ck_bwd && ck_bwd_unsupported) ? ST_UNSUPPORTED :
      ck_bad_command ? ST_BAD_COMMAND : ST_OK;
  wire ck_pass = !ck_unsupported && !ck_nop && !ck_bad_table && !ck_bad_command;
  wire ck_fwd = ck_pass && !ck_bwd;
  wire ck_bwd_go = ck_pass && ck_bwd && !ck_bwd_unsupported;

  reg [TAG_W-1:0] free_tag;

  always @* begin
    free_tag = {TAG_W{1'b0}};
    for (r = NUM_TAGS - 1; r >= 0; r = r - 1) begin
      if (tag_free[r]) begin
        free_tag = r[TAG_W-1:0];
      end
    end
  end

  // A commit or a stop of the ring empties the stages, so a held job never
  // carries stamps from before a commit that applied while it waited.
  wire s1_kill = commit_apply || stop_now[s1_ring_q];
  wire d2_kill = commit_apply || stop_now[d2_ring_q] || d2_bwd_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_ring_q    <= {RING_W{1'b0}};
      s1_move_q    <= 1'b0;
      d2_valid_q   <= 1'b0;
      d2_ring_q    <= {RING_W{1'b0}};
      d2_move_q    <= 1'b0;
      d2_index_q   <= {RING_IDX_W{1'b0}};
      d2_cmd_q     <= {CMD_W{1'b0}};
      d2_desc_q    <= {DESC_W{1'b0}};
      d2_version_q <= {VER_W{1'b0}};
      d2_status_q  <= {STATUS_W{1'b0}};
      d2_fwd_q     <= 1'b0;
      d2_bwd_q     <= 1'b0;
      d2_tag_q     <= {TAG_W{1'b0}};
      bdsp_ready_q <= 1'b0;
      wrr_ring_q   <= {RING_W{1'b0}};
      wrr_count_q  <= {WEIGHT_W{1'b0}};
    end else begin
      bdsp_ready_q <= bdsp_ready;
      s1_valid_q   <= sel_fire;
      if (sel_fire) begin
        s1_ring_q <= sel_ring;
        s1_move_q <= !wrr_stay;
      end
      if (s1_valid_q && !s1_kill) begin
        d2_valid_q   <= 1'b1;
        d2_ring_q    <= s1_ring_q;
        d2_move_q    <= s1_move_q;
        d2_index_q   <= ring_ci_q[s1_ring_q*RING_IDX_W+:RING_IDX_W];
        d2_cmd_q     <= fetch_rd_data;
        d2_desc_q    <= desc_rd_data;
        d2_version_q <= ck_bad_table ? {VER_W{1'b0}} : desc_rd_version;
        d2_status_q  <= ck_status;
        d2_fwd_q     <= ck_fwd;
        d2_bwd_q     <= ck_bwd_go;
        d2_tag_q     <= free_tag;
      end else if (d2_fire || d2_kill) begin
        d2_valid_q <= 1'b0;
      end
      if (d2_fire) begin
        if (d2_move_q) begin
          wrr_ring_q  <= d2_ring_q;
          wrr_count_q <= 8'd1;
        end else if (wrr_count_q != 8'hFF) begin
          wrr_count_q <= wrr_count_q + 1'b1;
        end
      end
    end
  end

  // DISPATCH
  assign dsp_valid       = d2_valid_q && d2_fwd_q && d2_fire;
  assign dsp_tag         = d2_tag_q;
  assign dsp_ring        = d2_ring_q;
  assign dsp_cmd         = d2_cmd_q;
  assign dsp_base        = d2_desc_q[0+:ADDR_W];
  assign dsp_rows        = d2_desc_q[48+:ROWS_W];
  assign dsp_dim         = d2_desc_q[80+:DIM_W];
  assign dsp_stride      = d2_desc_q[91+:STRIDE_W];
  assign dsp_fmt         = d2_desc_q[111+:FMT_W];
  assign dsp_scale       = d2_desc_q[114];
  assign dsp_policy      = d2_desc_q[115];
  assign dsp_class       = d2_desc_q[116+:CLASS_W];
  assign dsp_version     = d2_version_q;
  assign dsp_epoch       = epoch;

  assign bdsp_valid      = d2_valid_q && d2_bwd_q && d2_fire;
  assign bdsp_tag        = dsp_tag;
  assign bdsp_ring       = dsp_ring;
  assign bdsp_cmd        = dsp_cmd;
  assign bdsp_base       = dsp_base;
  assign bdsp_rows       = dsp_rows;
  assign bdsp_dim        = dsp_dim;
  assign bdsp_stride     = dsp_stride;
  assign bdsp_fmt        = dsp_fmt;
  assign bdsp_scale      = dsp_scale;
  assign bdsp_policy     = dsp_policy;
  assign bdsp_class      = dsp_class;
  assign bdsp_version    = dsp_version;
  assign bdsp_epoch      = dsp_epoch;

  assign cnt_inc_valid   = d2_fire;
  assign cnt_inc_fwd     = d2_fwd_q;
  assign cnt_inc_bwd     = d2_bwd_q;
  assign cnt_inc_table   = d2_cmd_q[CMD_TABLE_LSB+:TABLE_W];
  assign cnt_inc_version = d2_version_q;

  // JOBS AND COMPLETIONS
  wire cerr_valid;
  wire [RING_W-1:0] cerr_ring;
  wire [TAG_W-1:0] cerr_tag;
  wire [7:0] cerr_table;
  wire [31:0] cerr_cookie;
  wire [RING_IDX_W-1:0] cerr_index;

  emb_cq_job u_job (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .alloc_valid     (d2_fire),
      .alloc_tag       (d2_tag_q),
      .alloc_ring      (d2_ring_q),
      .alloc_index     (d2_index_q),
      .alloc_table     (d2_cmd_q[CMD_TABLE_LSB+:8]),
      .alloc_version   (d2_version_q),
      .alloc_epoch     (epoch),
      .alloc_epoch_slot(epoch_slot),
      .alloc_cookie    (d2_cmd_q[CMD_COOKIE_LSB+:32]),
      .alloc_status    (d2_status_q),
      .alloc_fwd       (d2_fwd_q),
      .alloc_bwd       (d2_bwd_q),
      .alloc_out_mem   (d2_cmd_q[CMD_FLAGS_LSB+FLAG_OUT_MEM]),
      .alloc_irq       (d2_cmd_q[CMD_FLAGS_LSB+FLAG_IRQ]),
      .tag_free        (tag_free),
      .ring_cq_room    (ring_cq_room),
      .ring_cq_empty   (ring_cq_empty),
      .ring_jobs_idle  (ring_jobs_idle),
      .all_idle        (status_idle),
      .idx_done_valid  (idx_done_valid),
      .idx_done_tag    (idx_done_tag),
      .idx_done_bags   (idx_done_bags),
      .idx_tag_busy    (idx_tag_busy),
      .bxp_done_valid  (bxp_done_valid),
      .bxp_done_tag    (bxp_done_tag),
      .bxp_done_bags   (bxp_done_bags),
      .bxp_tag_busy    (bxp_tag_busy),
      .bwd_tag_busy    (bwd_tag_busy),
      .opt_tag_busy    (opt_tag_busy),
      .rd_tag_busy     (rd_tag_busy),
      .out_tag_busy    (out_tag_busy),
      .out_first_seq   (out_first_seq),
      .acc_valid       (acc_valid),
      .acc_tag         (acc_tag),
      .acc_code        (acc_code),
      .acc_fault       (acc_fault),
      .acc_zero        (acc_zero),
      .abort_ring      (abort_ring),
      .cancel          (cq_cancel),
      .cancel_abort    (cq_cancel_abort),
      .lk_tag          (lk_tag),
      .lk_ring         (lk_ring),
      .lk_table        (lk_table),
      .lk_cookie       (lk_cookie),
      .ring_size       (ring_size_q),
      .ring_cpl_base   (ring_cpl_base_q),
      .cpl_pi_set      ((wr_ok && dec_ci) ? dec_onehot : {NUM_RINGS{1'b0}}),
      .cpl_pi_value    (dec_new[RING_IDX_W-1:0]),
      .cpl_pi          (ring_cpl_pi),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl_addr        (cpl_addr),
      .cpl_data        (cpl_data),
      .cpl_done        (cpl_done),
      .cpl_done_err    (cpl_done_err),
      .ret_valid       (cnt_dec_valid),
      .ret_fwd         (cnt_dec_fwd),
      .ret_bwd         (cnt_dec_bwd),
      .ret_table       (cnt_dec_table),
      .ret_version     (cnt_dec_version),
      .ret_epoch_slot  (cnt_dec_slot),
      .int_cpl         (int_cpl),
      .cerr_valid      (cerr_valid),
      .cerr_ring       (cerr_ring),
      .cerr_tag        (cerr_tag),
      .cerr_table      (cerr_table),
      .cerr_cookie     (cerr_cookie),
      .cerr_index      (cerr_index)
  );

  // OWN ERROR EVENTS
  // A ring reports one fetch error per failed command, and the failed command
  // is always its next one (CI). Completion write errors queue in a small FIFO,
  // and one that finds it full is counted as a dropped record.
  reg [NUM_RINGS-1:0] fe_pend_q;
  reg [NUM_RINGS*RING_IDX_W-1:0] fe_index_q;
  reg [RING_W-1:0] fe_ring;
  wire ce_in_ready;
  wire ce_out_valid;
  wire [CERR_W-1:0] ce_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // The FIFO level is checked by the bound assertions only.
  wire [2:0] ce_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fe_sel = |fe_pend_q;

  always @* begin
    fe_ring = {RING_W{1'b0}};
    for (r = NUM_RINGS - 1; r >= 0; r = r - 1) begin
      if (fe_pend_q[r]) begin
        fe_ring = r[RING_W-1:0];
      end
    end
  end

  wire [NUM_RINGS-1:0] fe_clear = (own_ev_ready && fe_sel) ?
      ({{(NUM_RINGS - 1) {1'b0}}, 1'b1} << fe_ring) : {NUM_RINGS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NUM_RINGS; r = r + 1) begin
        fe_pend_q[r]                         <= 1'b0;
        fe_index_q[r*RING_IDX_W+:RING_IDX_W] <= {RING_IDX_W{1'b0}};
      end
    end else begin
      fe_pend_q <= fe_pend_q & ~fe_clear;
      for (r = 0; r < NUM_RINGS; r = r + 1) begin
        if (ferr_onehot[r] && !fe_pend_q[r]) begin
          fe_pend_q[r] <= 1'b1;
          fe_index_q[r*RING_IDX_W+:RING_IDX_W] <= ring_ci_q[r*RING_IDX_W+:RING_IDX_W];
        end
      end
    end
  end

  emb_fifo #(
      .WIDTH (CERR_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_cerr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cerr_valid),
      .in_ready (ce_in_ready),
      .in_data  ({cerr_ring, cerr_tag, cerr_table, cerr_cookie, cerr_index}),
      .out_valid(ce_out_valid),
      .out_ready(own_ev_ready && !fe_sel),
      .out_data (ce_head),
      .level    (ce_level)
  );

  assign own_ev_valid = fe_sel || ce_out_valid;
  assign own_ev_code = fe_sel ? ERR_CMD_FETCH : ERR_WRITE;
  assign own_ev_ring = fe_sel ? fe_ring : ce_head[CERR_W-1-:RING_W];
  assign own_ev_tag = fe_sel ? {TAG_W{1'b0}} : ce_head[CERR_W-1-RING_W-:TAG_W];
  assign own_ev_table = fe_sel ? 8'd0 : ce_head[32+RING_IDX_W+:8];
  assign own_ev_cookie = fe_sel ? 32'd0 : ce_head[RING_IDX_W+:32];
  assign own_ev_bag = {
    {(BAG_W - RING_IDX_W) {1'b0}},
    fe_sel ? fe_index_q[fe_ring*RING_IDX_W+:RING_IDX_W] : ce_head[0+:RING_IDX_W]
  };
  assign own_drop = (cerr_valid && !ce_in_ready) || (|(ferr_onehot & fe_pend_q & ~fe_clear));

  // READ DATA
  reg [31:0] rd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= 32'd0;
    end else begin
      rd_data_q <= 32'd0;
      if (rb_valid && !rb_write && rb_hit) begin
        case (dec_reg)
          RREG_CPL_PI: rd_data_q <= {16'd0, ring_cpl_pi[dec_ring*RING_IDX_W+:RING_IDX_W]};
          RREG_CMD: rd_data_q <= 32'd0;
          RREG_RSTATUS:
          rd_data_q <= {
            29'd0, ring_ferr_q[dec_ring], !ring_jobs_idle[dec_ring], ring_stopped_q[dec_ring]
          };
          default: rd_data_q <= dec_old;
        endcase
      end
    end
  end

  assign rb_rdata = rd_data_q;

endmodule
