// Forward expander: offset and index fetch, bounds checks, bag steering.
module emb_idx (
    clk,
    rst_n,
    init_done,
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
    idx_done_valid,
    idx_done_tag,
    idx_done_bags,
    idx_tag_busy,
    cq_cancel,
    cq_cancel_abort,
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
    sreq_valid,
    sreq_ready,
    sreq_kind,
    sreq_addr,
    sreq_beats,
    sreq_row_last,
    sreq_row_beats,
    sreq_tag,
    sreq_slot,
    sreq_bag_first,
    sreq_bag_last,
    sreq_weight,
    sreq_pos,
    sreq_flags,
    sreq_bag,
    sreq_bag_len,
    sreq_out_addr,
    sreq_fmt,
    sreq_scale,
    sreq_dim,
    sreq_policy,
    sreq_pool,
    sreq_ofmt,
    sreq_table,
    sreq_version,
    sreq_class,
    slc_free_beats,
    red_slot_free,
    red_slot_id,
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

  localparam FREE_W = ROB_ADDR_W + 1;
  localparam EPOS_W = 11;  // element ring position with wrap bit
  localparam ENTRIES = IDX_BAGS;
  localparam ENTRY_W = IDX_BAG_W;
  localparam JOBS = IDX_JOBS;
  localparam JOB_W = IDX_JOB_W;
  localparam EV_W = ERR_CODE_W + TAG_W + TID_W + BAG_W + POS_W + 2;

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // DISPATCH
  input wire dsp_valid;
  output wire dsp_ready;
  input wire [TAG_W-1:0] dsp_tag;
  input wire [RING_W-1:0] dsp_ring;
  /* verilator lint_off UNUSEDSIGNAL */
  // Backward, table and cookie fields of the command are not used by the forward expander.
  input wire [CMD_W-1:0] dsp_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ADDR_W-1:0] dsp_base;
  input wire [ROWS_W-1:0] dsp_rows;
  input wire [DIM_W-1:0] dsp_dim;
  /* verilator lint_off UNUSEDSIGNAL */
  // Strides are 8, 16, 32 or multiples of 64, so the low bits are not needed.
  input wire [STRIDE_W-1:0] dsp_stride;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [FMT_W-1:0] dsp_fmt;
  input wire dsp_scale;
  input wire dsp_policy;
  input wire [CLASS_W-1:0] dsp_class;
  input wire [VER_W-1:0] dsp_version;
  /* verilator lint_off UNUSEDSIGNAL */
  // The epoch stamp travels in the job table of emb_cq, not with the tokens.
  input wire [EPOCH_W-1:0] dsp_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  // JOB STATUS
  output reg idx_done_valid;
  output reg [TAG_W-1:0] idx_done_tag;
  output reg [BAG_W-1:0] idx_done_bags;
  output wire [NUM_TAGS-1:0] idx_tag_busy;
  input wire [NUM_TAGS-1:0] cq_cancel;
  input wire [NUM_TAGS-1:0] cq_cancel_abort;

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

  // SLICE REQUESTS
  output wire [NUM_PORTS-1:0] sreq_valid;
  input wire [NUM_PORTS-1:0] sreq_ready;
  output wire [NUM_PORTS*KIND_W-1:0] sreq_kind;
  output wire [NUM_PORTS*ADDR_W-1:0] sreq_addr;
  output wire [NUM_PORTS*PIECE_BEATS_W-1:0] sreq_beats;
  output wire [NUM_PORTS-1:0] sreq_row_last;
  output wire [NUM_PORTS*ROW_BEATS_W-1:0] sreq_row_beats;
  output reg [NUM_PORTS*TAG_W-1:0] sreq_tag;
  output wire [NUM_PORTS*BAG_SLOT_W-1:0] sreq_slot;
  output wire [NUM_PORTS-1:0] sreq_bag_first;
  output wire [NUM_PORTS-1:0] sreq_bag_last;
  output wire [NUM_PORTS*32-1:0] sreq_weight;
  output wire [NUM_PORTS*POS_W-1:0] sreq_pos;
  output wire [NUM_PORTS*BFLAG_W-1:0] sreq_flags;
  output wire [NUM_PORTS*BAG_W-1:0] sreq_bag;
  output wire [NUM_PORTS*BAG_W-1:0] sreq_bag_len;
  output wire [NUM_PORTS*OUT_ADDR_W-1:0] sreq_out_addr;
  output reg [NUM_PORTS*FMT_W-1:0] sreq_fmt;
  output reg [NUM_PORTS-1:0] sreq_scale;
  output reg [NUM_PORTS*DIM_W-1:0] sreq_dim;
  output reg [NUM_PORTS-1:0] sreq_policy;
  output reg [NUM_PORTS*POOL_W-1:0] sreq_pool;
  output reg [NUM_PORTS*OFMT_W-1:0] sreq_ofmt;
  output reg [NUM_PORTS*TABLE_W-1:0] sreq_table;
  output reg [NUM_PORTS*VER_W-1:0] sreq_version;
  output reg [NUM_PORTS*CLASS_W-1:0] sreq_class;
  input wire [NUM_PORTS*FREE_W-1:0] slc_free_beats;
  input wire [NUM_PORTS-1:0] red_slot_free;
  input wire [NUM_PORTS*BAG_SLOT_W-1:0] red_slot_id;

  // BAG RESERVATIONS
  output wire res_valid;
  input wire res_ready;
  output wire [BAG_WORDS_W-1:0] res_words;
  output wire [BAG_BYTES_W-1:0] res_bytes;
  output wire [TAG_W-1:0] res_tag;
  output wire [TID_W-1:0] res_ring;
  output wire [PORT_W-1:0] res_port;
  output wire res_mem;
  output wire [ADDR_W-1:0] res_mem_addr;
  output wire res_first;
  input wire [OUT_ADDR_W-1:0] res_addr;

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

  // JOB TABLE, ONE CONTEXT PER JOB FROM DISPATCH TO ITS DONE PULSE
  reg [JOBS-1:0] job_live;
  reg [JOBS-1:0] job_new;  // dispatched last cycle, cancel not sampled yet
  reg [JOBS-1:0] job_gen;
  reg [JOBS*TAG_W-1:0] job_tag;
  reg [JOBS*TID_W-1:0] job_ring;
  reg [JOBS*BAG_W-1:0] job_nbags;
  reg [JOBS*ADDR_W-1:0] job_off_base;
  reg [JOBS*ADDR_W-1:0] job_idx_base;
  reg [JOBS*ADDR_W-1:0] job_wgt_base;
  reg [JOBS*ADDR_W-1:0] job_out_base;
  reg [JOBS*32-1:0] job_ostride;
  reg [JOBS-1:0] job_idx64;
  reg [JOBS-1:0] job_weighted;
  reg [JOBS-1:0] job_out_mem;
  reg [JOBS*POOL_W-1:0] job_pool;
  reg [JOBS*OFMT_W-1:0] job_ofmt;
  reg [JOBS*ADDR_W-1:0] job_tbase;
  reg [JOBS*ROWS_W-1:0] job_rows;
  reg [JOBS*DIM_W-1:0] job_dim;
  reg [JOBS*FMT_W-1:0] job_fmt;
  reg [JOBS-1:0] job_scale;
  reg [JOBS-1:0] job_policy;
  reg [JOBS*TABLE_W-1:0] job_table;
  reg [JOBS*VER_W-1:0] job_version;
  reg [JOBS*CLASS_W-1:0] job_class;
  reg [JOBS*14-1:0] job_units;  // stride in 64-byte units, 1 for short strides
  reg [JOBS*3-1:0] job_shift;
  reg [JOBS-1:0] job_small;  // stride of 8, 16 or 32 bytes
  reg [JOBS*13-1:0] job_row_bytes;
  reg [JOBS*ROW_BEATS_W-1:0] job_row_beats;
  reg [JOBS-1:0] job_short;
  reg [JOBS-1:0] job_pair;  // more chunks than one slot's accumulators
  reg [JOBS*BAG_WORDS_W-1:0] job_res_words;
  reg [JOBS*BAG_BYTES_W-1:0] job_res_bytes;

  reg [JOBS-1:0] job_cut;
  reg [JOBS-1:0] job_abort;
  reg [JOBS-1:0] job_of_done;
  reg [JOBS-1:0] job_er_done;
  reg [JOBS-1:0] job_cf_started;
  reg [JOBS-1:0] job_cf_done;
  reg [JOBS-1:0] job_walked;  // every bag reserved, the walker has moved on
  reg [JOBS-1:0] job_ctrl_pend;
  reg [JOBS*ERR_CODE_W-1:0] job_ctrl_code;
  reg [JOBS*BAG_W-1:0] job_bags;
  reg [JOBS*6-1:0] job_tokens;  // tokens between issue and the slice queues' heads

  reg [JOB_W-1:0] ctx_in;
  reg [JOB_W-1:0] ex_ctx;
  reg [JOB_W-1:0] dn_ctx;
  reg ex_run;

  // DISPATCH DECODE
  wire dsp_fire = dsp_valid && dsp_ready;
  wire [7:0] dsp_flags = dsp_cmd[CMD_FLAGS_LSB+:8];
  wire [POOL_W-1:0] dsp_pool = dsp_cmd[CMD_MODE_LSB+MODE_POOL_LSB+:POOL_W];
  wire [OFMT_W-1:0] dsp_ofmt = dsp_cmd[CMD_MODE_LSB+MODE_OFMT_LSB+:OFMT_W];
  wire dsp_small = (dsp_stride[STRIDE_W-1:6] == {(STRIDE_W - 6) {1'b0}});
  wire [3:0] dsp_meta = dsp_scale ? 4'd8 : 4'd4;
  reg [12:0] dsp_row_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat count bits of the rounded sizes are used.
  wire [13:0] dsp_beats_round = {1'b0, dsp_row_bytes} + (BEAT_BYTES[13:0] - 14'd1);
  wire [  ROW_BEATS_W-1:0] dsp_row_beats =
      dsp_small ? {{(ROW_BEATS_W - 1) {1'b0}}, 1'b1} : dsp_beats_round[BEAT_SHIFT+:ROW_BEATS_W];
  wire [DIM_W:0] dsp_chunks_round = {1'b0, dsp_dim} + (LANES[DIM_W:0] - 1'b1);
  wire [DIM_W:0] dsp_chunks = dsp_chunks_round >> LANE_W;
  wire dsp_short = (dsp_chunks < 3) && (dsp_row_beats < 3);
  wire dsp_pair = (dsp_chunks > ACC_SLOT_CHUNKS[DIM_W:0]);
  wire [BAG_BYTES_W-1:0] dsp_res_bytes =
      (dsp_ofmt == OFMT_FP32) ? {dsp_dim, 2'b00} : {1'b0, dsp_dim, 1'b0};
  wire [BAG_BYTES_W-1:0] dsp_res_round = dsp_res_bytes + 13'd63;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] dsp_shift;

  always @(*) begin
    case (dsp_fmt)
      FMT_FP32: dsp_row_bytes = {dsp_dim, 2'b00};
      FMT_FP16, FMT_BF16: dsp_row_bytes = {1'b0, dsp_dim, 1'b0};
      FMT_INT8: dsp_row_bytes = {2'b00, dsp_dim} + {9'd0, dsp_meta};
      default:
      dsp_row_bytes = {3'b000, dsp_dim[DIM_W-1:1]} + {12'd0, dsp_dim[0]} + {9'd0, dsp_meta};
    endcase
  end

  assign dsp_shift = !dsp_small ? 3'd6 : dsp_stride[5] ? 3'd5 : dsp_stride[4] ? 3'd4 : 3'd3;
  // A context is free once its job is done, but only three jobs may wait for or be in the
  // walker, which is enough look-ahead to hide two round trips and leaves the ring weights
  // in charge of the dispatch order.
  reg [2:0] unwalked;
  integer u;

  always @(*) begin
    unwalked = 3'd0;
    for (u = 0; u < JOBS; u = u + 1) begin
      unwalked = unwalked + {2'd0, job_live[u] && !job_walked[u]};
    end
  end

  assign dsp_ready = init_done && !job_live[ctx_in] && (unwalked < IDX_AHEAD[2:0]);

  // SUBMODULE WIRING
  wire of_done_pulse;
  wire [JOB_W-1:0] of_done_ctx;
  wire cf_start_pulse;
  wire cf_done_pulse;
  wire [JOB_W-1:0] cf_ctx;
  wire [JOB_W-1:0] cf_done_ctx;
  wire [JOB_W-1:0] er_done_ctx;
  wire er_done_pulse;
  wire [JOBS-1:0] off_stop;
  wire [5:0] off_rd_ptr;
  wire [5:0] off_commit_ptr;
  wire [JOBS*6-1:0] off_end_slot;
  wire off_wr_en;
  wire [4:0] off_wr_slot;
  wire [DATA_W-1:0] off_wr_data;
  wire [JOBS-1:0] o0_valid;
  wire [JOBS*32-1:0] o0_value;
  wire [JOBS*32-1:0] lim_k;
  wire [JOBS-1:0] lim_final;
  wire [JOBS*EPOS_W-1:0] p_base;
  wire [JOBS*EPOS_W-1:0] p_end;
  wire [JOBS*32-1:0] commit_k;
  wire [JOBS-1:0] chunk_clean;
  wire [EPOS_W-1:0] tail_p;
  wire [BEAT_BYTES/4-1:0] buf_wr_idx_en;
  wire [BEAT_BYTES/4-1:0] buf_wr_wgt_en;
  wire [(BEAT_BYTES/4)*(10-(BEAT_SHIFT-2))-1:0] buf_wr_addr;
  wire [(BEAT_BYTES/4)*33-1:0] buf_wr_idx_data;
  wire [(BEAT_BYTES/4)*32-1:0] buf_wr_wgt_data;
  wire [IDX_LANES-1:0] buf_rd_en;
  wire [IDX_LANES*10-1:0] buf_rd_p;
  wire [IDX_LANES*33-1:0] buf_rd_idx;
  wire [IDX_LANES*32-1:0] buf_rd_wgt;
  wire err_valid;
  wire [JOB_W-1:0] err_ctx;
  wire err_gen;
  wire [ERR_CODE_W-1:0] err_code;
  wire bagq_valid;
  wire [34:0] bagq_data;
  wire bagq_pop;
  wire [IDX_LANES-1:0] s0_valid;
  wire [IDX_LANES*2-1:0] s0_kind;
  wire [IDX_LANES*ENTRY_W-1:0] s0_entry;
  wire [IDX_LANES*32-1:0] s0_k;
  wire [IDX_LANES-1:0] s0_first;
  wire [IDX_LANES-1:0] s0_last;
  wire [IDX_LANES*JOB_W-1:0] s0_ctx;
  wire [IDX_LANES*PORT_W-1:0] s0_slice;
  wire [NUM_PORTS-1:0] row_credit;
  wire [NUM_PORTS-1:0] ld_valid;
  wire [NUM_PORTS*ENTRY_W-1:0] ld_entry;
  wire [NUM_PORTS-1:0] ld_last;
  wire [NUM_PORTS-1:0] cl_valid;
  wire [NUM_PORTS*ENTRY_W-1:0] cl_entry;
  wire [NUM_PORTS-1:0] pop_valid;
  wire [NUM_PORTS*JOB_W-1:0] pop_ctx;
  wire [JOBS-1:0] reg_ctx_busy;
  wire [NUM_PORTS*JOB_W-1:0] o_ctx;
  wire [ENTRIES*BAG_SLOT_W-1:0] ent_slot;
  wire [ENTRIES*BAG_W-1:0] ent_bag;
  wire [ENTRIES*BAG_W-1:0] ent_len;
  wire [ENTRIES*OUT_ADDR_W-1:0] ent_out_addr;
  wire [ENTRIES-1:0] ent_sent;
  wire [ENTRIES-1:0] ent_ended;
  wire [JOBS-1:0] ent_ctx_open;
  wire walk_end;
  wire [BAG_W-1:0] bags_reserved;
  wire bo_req;
  wire [BAG_W-1:0] bo_bag;
  wire bo_grant;
  wire ix_req;
  wire ix_fault;
  wire [BAG_W-1:0] ix_bag;
  wire [POS_W-1:0] ix_pos;
  wire [JOB_W-1:0] ix_ctx;
  wire ix_grant;

  // EVENT QUEUE SIGNALS
  wire ev_in_ready;
  wire ev_out_valid;
  wire [EV_W-1:0] ev_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Event space is checked through in_ready.
  wire [2:0] ev_level;
  /* verilator lint_on UNUSEDSIGNAL */
  reg ev_ctrl_any;
  reg [JOB_W-1:0] ev_ctrl_ctx;
  wire ev_ctrl_take = ev_ctrl_any && ev_in_ready;
  reg ev_push;
  reg [EV_W-1:0] ev_push_data;
  integer c;

  always @(*) begin
    ev_ctrl_any = |job_ctrl_pend;
    ev_ctrl_ctx = {JOB_W{1'b0}};
    for (c = JOBS - 1; c >= 0; c = c - 1) begin
      if (job_ctrl_pend[c]) ev_ctrl_ctx = c[JOB_W-1:0];
    end
  end

  // EXPANDING JOB
  wire ex_cut = job_cut[ex_ctx];
  wire ex_start = !ex_run && job_live[ex_ctx] && !job_walked[ex_ctx] && job_cf_started[ex_ctx];

  // JOB DONE, IN DISPATCH ORDER
  // A job is done once its last token has been taken by its slice and nothing of it is left
  // in the fetch, the row pipeline or the event queue.
  wire done_fire = job_live[dn_ctx] && job_walked[dn_ctx] && !ent_ctx_open[dn_ctx] &&
      (job_tokens[dn_ctx*6+:6] == 6'd0) && !reg_ctx_busy[dn_ctx] && job_er_done[dn_ctx] &&
      job_cf_done[dn_ctx] && chunk_clean[dn_ctx] && !ev_out_valid && !job_ctrl_pend[dn_ctx];
  wire [JOBS-1:0] done_hit = done_fire ? ({{(JOBS - 1) {1'b0}}, 1'b1} << dn_ctx) : {JOBS{1'b0}};
  wire tail_hold = |(job_live & job_cut & ~done_hit);

  // SELF FAULTS AND CANCELS
  wire ctrl_accept = err_valid && job_live[err_ctx] && (job_gen[err_ctx] == err_gen) &&
      !job_cut[err_ctx];
  wire bo_fault = bo_req && bo_grant;
  wire ix_fault_taken = ix_req && ix_fault && ix_grant;
  reg [JOBS-1:0] self_fault;
  reg [JOBS-1:0] cancel_hit;
  reg [JOBS-1:0] cut_start;
  reg [JOBS-1:0] cut_abort;

  always @(*) begin
    for (c = 0; c < JOBS; c = c + 1) begin
      cancel_hit[c] = job_live[c] && !job_new[c] && cq_cancel[job_tag[c*TAG_W+:TAG_W]];
      self_fault[c] = (ctrl_accept && (err_ctx == c[JOB_W-1:0])) ||
          ((ex_ctx == c[JOB_W-1:0]) && ex_run && bo_fault) ||
          (ix_fault_taken && (ix_ctx == c[JOB_W-1:0]));
      cut_start[c] = !job_cut[c] && (cancel_hit[c] || self_fault[c]);
      cut_abort[c] = cancel_hit[c] && cq_cancel_abort[job_tag[c*TAG_W+:TAG_W]] && !self_fault[c];
    end
  end

  // TOKENS IN FLIGHT PER JOB
  // Issued tokens are counted a cycle late, from a register, to keep the counters off the end
  // of the issue stage. In that cycle the token's bag is still open, which holds the job's done.
  reg [JOBS*6-1:0] tokens_next;
  reg [IDX_LANES-1:0] tok_valid_q;
  reg [IDX_LANES*JOB_W-1:0] tok_ctx_q;
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= {IDX_LANES{1'b0}};
      tok_ctx_q   <= {(IDX_LANES * JOB_W) {1'b0}};
    end else begin
      tok_valid_q <= s0_valid;
      tok_ctx_q   <= s0_ctx;
    end
  end

  always @(*) begin
    tokens_next = job_tokens;
    for (c = 0; c < JOBS; c = c + 1) begin
      for (t = 0; t < IDX_LANES; t = t + 1) begin
        if (tok_valid_q[t] && (tok_ctx_q[t*JOB_W+:JOB_W] == c[JOB_W-1:0])) begin
          tokens_next[c*6+:6] = tokens_next[c*6+:6] + 6'd1;
        end
      end
      for (t = 0; t < NUM_PORTS; t = t + 1) begin
        if (pop_valid[t] && (pop_ctx[t*JOB_W+:JOB_W] == c[JOB_W-1:0])) begin
          tokens_next[c*6+:6] = tokens_next[c*6+:6] - 6'd1;
        end
      end
    end
  end

  // JOB TABLE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_live       <= {JOBS{1'b0}};
      job_new        <= {JOBS{1'b0}};
      job_gen        <= {JOBS{1'b0}};
      job_cut        <= {JOBS{1'b0}};
      job_abort      <= {JOBS{1'b0}};
      job_of_done    <= {JOBS{1'b0}};
      job_er_done    <= {JOBS{1'b0}};
      job_cf_started <= {JOBS{1'b0}};
      job_cf_done    <= {JOBS{1'b0}};
      job_walked     <= {JOBS{1'b0}};
      job_ctrl_pend  <= {JOBS{1'b0}};
      job_ctrl_code  <= {(JOBS * ERR_CODE_W) {1'b0}};
      job_bags       <= {(JOBS * BAG_W) {1'b0}};
      job_tokens     <= {(JOBS * 6) {1'b0}};
      job_tag        <= {(JOBS * TAG_W) {1'b0}};
      job_ring       <= {(JOBS * TID_W) {1'b0}};
      job_nbags      <= {(JOBS * BAG_W) {1'b0}};
      job_off_base   <= {(JOBS * ADDR_W) {1'b0}};
      job_idx_base   <= {(JOBS * ADDR_W) {1'b0}};
      job_wgt_base   <= {(JOBS * ADDR_W) {1'b0}};
      job_out_base   <= {(JOBS * ADDR_W) {1'b0}};
      job_ostride    <= {(JOBS * 32) {1'b0}};
      job_idx64      <= {JOBS{1'b0}};
      job_weighted   <= {JOBS{1'b0}};
      job_out_mem    <= {JOBS{1'b0}};
      job_pool       <= {(JOBS * POOL_W) {1'b0}};
      job_ofmt       <= {(JOBS * OFMT_W) {1'b0}};
      job_tbase      <= {(JOBS * ADDR_W) {1'b0}};
      job_rows       <= {(JOBS * ROWS_W) {1'b0}};
      job_dim        <= {(JOBS * DIM_W) {1'b0}};
      job_fmt        <= {(JOBS * FMT_W) {1'b0}};
      job_scale      <= {JOBS{1'b0}};
      job_policy     <= {JOBS{1'b0}};
      job_table      <= {(JOBS * TABLE_W) {1'b0}};
      job_version    <= {(JOBS * VER_W) {1'b0}};
      job_class      <= {(JOBS * CLASS_W) {1'b0}};
      job_units      <= {(JOBS * 14) {1'b0}};
      job_shift      <= {(JOBS * 3) {1'b0}};
      job_small      <= {JOBS{1'b0}};
      job_row_bytes  <= {(JOBS * 13) {1'b0}};
      job_row_beats  <= {(JOBS * ROW_BEATS_W) {1'b0}};
      job_short      <= {JOBS{1'b0}};
      job_pair       <= {JOBS{1'b0}};
      job_res_words  <= {(JOBS * BAG_WORDS_W) {1'b0}};
      job_res_bytes  <= {(JOBS * BAG_BYTES_W) {1'b0}};
      ctx_in         <= {JOB_W{1'b0}};
    end else begin
      job_new    <= {JOBS{1'b0}};
      job_tokens <= tokens_next;

      // stage progress
      if (of_done_pulse) job_of_done[of_done_ctx] <= 1'b1;
      if (er_done_pulse) job_er_done[er_done_ctx] <= 1'b1;
      if (cf_start_pulse) job_cf_started[cf_ctx] <= 1'b1;
      if (cf_done_pulse) job_cf_done[cf_done_ctx] <= 1'b1;
      if (walk_end) begin
        job_walked[ex_ctx]            <= 1'b1;
        job_bags[ex_ctx*BAG_W+:BAG_W] <= bags_reserved;
      end

      // cuts, the first cause decides the bag flag
      job_cut   <= job_cut | cut_start;
      job_abort <= (job_abort & ~cut_start) | (cut_abort & cut_start);

      // control read errors wait for the event port
      if (ctrl_accept) begin
        job_ctrl_pend[err_ctx] <= 1'b1;
        job_ctrl_code[err_ctx*ERR_CODE_W+:ERR_CODE_W] <= err_code;
      end
      if (ev_ctrl_take) job_ctrl_pend[ev_ctrl_ctx] <= 1'b0;

      if (done_fire) job_live[dn_ctx] <= 1'b0;

      // new job
      if (dsp_fire) begin
        ctx_in <= ctx_in + 1'b1;
        job_live[ctx_in] <= 1'b1;
        job_new[ctx_in] <= 1'b1;
        job_gen[ctx_in] <= !job_gen[ctx_in];
        job_cut[ctx_in] <= 1'b0;
        job_abort[ctx_in] <= 1'b0;
        job_of_done[ctx_in] <= 1'b0;
        job_er_done[ctx_in] <= 1'b0;
        job_cf_started[ctx_in] <= 1'b0;
        job_cf_done[ctx_in] <= 1'b0;
        job_walked[ctx_in] <= 1'b0;
        job_ctrl_pend[ctx_in] <= 1'b0;
        job_tag[ctx_in*TAG_W+:TAG_W] <= dsp_tag;
        job_ring[ctx_in*TID_W+:TID_W] <= {{(TID_W - RING_W) {1'b0}}, dsp_ring};
        job_nbags[ctx_in*BAG_W+:BAG_W] <= dsp_cmd[CMD_NBAGS_LSB+:BAG_W];
        job_off_base[ctx_in*ADDR_W+:ADDR_W] <= dsp_cmd[CMD_OFFS_LSB+:ADDR_W];
        job_idx_base[ctx_in*ADDR_W+:ADDR_W] <= dsp_cmd[CMD_IDX_LSB+:ADDR_W];
        job_wgt_base[ctx_in*ADDR_W+:ADDR_W] <= dsp_cmd[CMD_WGT_LSB+:ADDR_W];
        job_out_base[ctx_in*ADDR_W+:ADDR_W] <= dsp_cmd[CMD_OUT_LSB+:ADDR_W];
        job_ostride[ctx_in*32+:32] <= dsp_cmd[CMD_OSTRIDE_LSB+:32];
        job_idx64[ctx_in] <= dsp_flags[FLAG_IDX64];
        job_weighted[ctx_in] <= (dsp_pool == POOL_WSUM);
        job_out_mem[ctx_in] <= dsp_flags[FLAG_OUT_MEM];
        job_pool[ctx_in*POOL_W+:POOL_W] <= dsp_pool;
        job_ofmt[ctx_in*OFMT_W+:OFMT_W] <= dsp_ofmt;
        job_tbase[ctx_in*ADDR_W+:ADDR_W] <= dsp_base;
        job_rows[ctx_in*ROWS_W+:ROWS_W] <= dsp_rows;
        job_dim[ctx_in*DIM_W+:DIM_W] <= dsp_dim;
        job_fmt[ctx_in*FMT_W+:FMT_W] <= dsp_fmt;
        job_scale[ctx_in] <= dsp_scale;
        job_policy[ctx_in] <= dsp_policy;
        job_table[ctx_in*TABLE_W+:TABLE_W] <= dsp_cmd[CMD_TABLE_LSB+:TABLE_W];
        job_version[ctx_in*VER_W+:VER_W] <= dsp_version;
        job_class[ctx_in*CLASS_W+:CLASS_W] <= dsp_class;
        job_units[ctx_in*14+:14] <= dsp_small ? 14'd1 : dsp_stride[STRIDE_W-1:6];
        job_shift[ctx_in*3+:3] <= dsp_shift;
        job_small[ctx_in] <= dsp_small;
        job_row_bytes[ctx_in*13+:13] <= dsp_row_bytes;
        job_row_beats[ctx_in*ROW_BEATS_W+:ROW_BEATS_W] <= dsp_row_beats;
        job_short[ctx_in] <= dsp_short;
        job_pair[ctx_in] <= dsp_pair;
        job_res_words[ctx_in*BAG_WORDS_W+:BAG_WORDS_W] <= dsp_res_round[6+:BAG_WORDS_W];
        job_res_bytes[ctx_in*BAG_BYTES_W+:BAG_BYTES_W] <= dsp_res_bytes;
      end
    end
  end

  // EXPANDER AND DONE SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_ctx         <= {JOB_W{1'b0}};
      dn_ctx         <= {JOB_W{1'b0}};
      ex_run         <= 1'b0;
      idx_done_valid <= 1'b0;
      idx_done_tag   <= {TAG_W{1'b0}};
      idx_done_bags  <= {BAG_W{1'b0}};
    end else begin
      idx_done_valid <= 1'b0;
      if (ex_start) ex_run <= 1'b1;
      if (walk_end) begin
        ex_run <= 1'b0;
        ex_ctx <= ex_ctx + 1'b1;
      end
      if (done_fire) begin
        dn_ctx         <= dn_ctx + 1'b1;
        idx_done_valid <= 1'b1;
        idx_done_tag   <= job_tag[dn_ctx*TAG_W+:TAG_W];
        idx_done_bags  <= job_bags[dn_ctx*BAG_W+:BAG_W];
      end
    end
  end

  // ERROR EVENTS
  assign bo_grant = ev_in_ready && !ev_ctrl_any;
  assign ix_grant = ev_in_ready && !ev_ctrl_any && !bo_req;

  always @(*) begin
    ev_push      = 1'b0;
    ev_push_data = {EV_W{1'b0}};
    if (ev_ctrl_any) begin
      ev_push = 1'b1;
      ev_push_data = {
        job_ctrl_code[ev_ctrl_ctx*ERR_CODE_W+:ERR_CODE_W],
        job_tag[ev_ctrl_ctx*TAG_W+:TAG_W],
        job_ring[ev_ctrl_ctx*TID_W+:TID_W],
        {BAG_W{1'b0}},
        {POS_W{1'b0}},
        1'b1,
        1'b0
      };
    end else if (bo_req) begin
      ev_push = 1'b1;
      ev_push_data = {
        ERR_BAD_OFFSETS,
        job_tag[ex_ctx*TAG_W+:TAG_W],
        job_ring[ex_ctx*TID_W+:TID_W],
        bo_bag,
        {POS_W{1'b0}},
        1'b1,
        1'b0
      };
    end else if (ix_req) begin
      ev_push = 1'b1;
      ev_push_data = {
        ERR_INDEX_RANGE,
        job_tag[ix_ctx*TAG_W+:TAG_W],
        job_ring[ix_ctx*TID_W+:TID_W],
        ix_bag,
        ix_pos,
        ix_fault,
        !ix_fault
      };
    end
  end

  emb_fifo #(
      .WIDTH (EV_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_ev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_push),
      .in_ready (ev_in_ready),
      .in_data  (ev_push_data),
      .out_valid(ev_out_valid),
      .out_ready(ev_ready),
      .out_data (ev_out_data),
      .level    (ev_level)
  );

  assign ev_valid = ev_out_valid;
  assign {ev_code, ev_tag, ev_ring, ev_bag, ev_pos, ev_fault, ev_zero} = ev_out_data;

  // JOB FIELDS OF THE TOKEN IN EACH SLICE REQUEST REGISTER
  reg [JOB_W-1:0] oc;

  always @(*) begin
    for (c = 0; c < NUM_PORTS; c = c + 1) begin
      oc = o_ctx[c*JOB_W+:JOB_W];
      sreq_tag[c*TAG_W+:TAG_W] = job_tag[oc*TAG_W+:TAG_W];
      sreq_fmt[c*FMT_W+:FMT_W] = job_fmt[oc*FMT_W+:FMT_W];
      sreq_scale[c] = job_scale[oc];
      sreq_dim[c*DIM_W+:DIM_W] = job_dim[oc*DIM_W+:DIM_W];
      sreq_policy[c] = job_policy[oc];
      sreq_pool[c*POOL_W+:POOL_W] = job_pool[oc*POOL_W+:POOL_W];
      sreq_ofmt[c*OFMT_W+:OFMT_W] = job_ofmt[oc*OFMT_W+:OFMT_W];
      sreq_table[c*TABLE_W+:TABLE_W] = job_table[oc*TABLE_W+:TABLE_W];
      sreq_version[c*VER_W+:VER_W] = job_version[oc*VER_W+:VER_W];
      sreq_class[c*CLASS_W+:CLASS_W] = job_class[oc*CLASS_W+:CLASS_W];
    end
  end

  // FETCH AND RETURN
  emb_idx_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_live       (job_live),
      .job_cut        (job_cut),
      .job_gen        (job_gen),
      .job_tag        (job_tag),
      .job_nbags      (job_nbags),
      .job_off_base   (job_off_base),
      .job_idx_base   (job_idx_base),
      .job_wgt_base   (job_wgt_base),
      .job_idx64      (job_idx64),
      .job_weighted   (job_weighted),
      .job_of_done    (job_of_done),
      .job_cf_done    (job_cf_done),
      .off_stop       (off_stop),
      .off_rd_ptr     (off_rd_ptr),
      .o0_valid       (o0_valid),
      .o0_value       (o0_value),
      .lim_k          (lim_k),
      .lim_final      (lim_final),
      .tail_p         (tail_p),
      .of_done_pulse  (of_done_pulse),
      .of_done_ctx    (of_done_ctx),
      .off_end_slot   (off_end_slot),
      .off_commit_ptr (off_commit_ptr),
      .off_wr_en      (off_wr_en),
      .off_wr_slot    (off_wr_slot),
      .off_wr_data    (off_wr_data),
      .cf_start_pulse (cf_start_pulse),
      .cf_done_pulse  (cf_done_pulse),
      .cf_done_ctx    (cf_done_ctx),
      .cf_ctx         (cf_ctx),
      .p_base         (p_base),
      .p_end          (p_end),
      .commit_k       (commit_k),
      .chunk_clean    (chunk_clean),
      .buf_wr_idx_en  (buf_wr_idx_en),
      .buf_wr_wgt_en  (buf_wr_wgt_en),
      .buf_wr_addr    (buf_wr_addr),
      .buf_wr_idx_data(buf_wr_idx_data),
      .buf_wr_wgt_data(buf_wr_wgt_data),
      .err_valid      (err_valid),
      .err_ctx        (err_ctx),
      .err_gen        (err_gen),
      .err_code       (err_code),
      .tag_busy       (idx_tag_busy),
      .crd_req_valid  (crd_req_valid),
      .crd_req_ready  (crd_req_ready),
      .crd_req_addr   (crd_req_addr),
      .crd_req_len    (crd_req_len),
      .crd_req_id     (crd_req_id),
      .crd_ret_valid  (crd_ret_valid),
      .crd_ret_id     (crd_ret_id),
      .crd_ret_data   (crd_ret_data),
      .crd_ret_resp   (crd_ret_resp),
      .crd_ret_last   (crd_ret_last)
  );

  // OFFSET STREAM
  emb_idx_offs u_offs (
      .clk           (clk),
      .rst_n         (rst_n),
      .dsp_fire      (dsp_fire),
      .dsp_ctx       (ctx_in),
      .job_live      (job_live),
      .job_cut       (job_cut),
      .job_nbags     (job_nbags),
      .job_off_base  (job_off_base),
      .job_idx64     (job_idx64),
      .job_of_done   (job_of_done),
      .job_er_done   (job_er_done),
      .off_end_slot  (off_end_slot),
      .off_commit_ptr(off_commit_ptr),
      .off_wr_en     (off_wr_en),
      .off_wr_slot   (off_wr_slot),
      .off_wr_data   (off_wr_data),
      .off_rd_ptr    (off_rd_ptr),
      .off_stop      (off_stop),
      .o0_valid      (o0_valid),
      .o0_value      (o0_value),
      .lim_k         (lim_k),
      .lim_final     (lim_final),
      .er_done_pulse (er_done_pulse),
      .er_done_ctx   (er_done_ctx),
      .bagq_valid    (bagq_valid),
      .bagq_data     (bagq_data),
      .bagq_pop      (bagq_pop)
  );

  // INDEX AND WEIGHT BUFFER
  emb_idx_sbuf u_sbuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_idx_en  (buf_wr_idx_en),
      .wr_wgt_en  (buf_wr_wgt_en),
      .wr_addr    (buf_wr_addr),
      .wr_idx_data(buf_wr_idx_data),
      .wr_wgt_data(buf_wr_wgt_data),
      .rd_en      (buf_rd_en),
      .rd_p       (buf_rd_p),
      .rd_idx     (buf_rd_idx),
      .rd_wgt     (buf_rd_wgt)
  );

  // BAGS, STEERING AND ISSUE
  emb_idx_bag u_bag (
      .clk           (clk),
      .rst_n         (rst_n),
      .ex_start      (ex_start),
      .ex_run        (ex_run),
      .ex_ctx        (ex_ctx),
      .ex_nbags      (job_nbags[ex_ctx*BAG_W+:BAG_W]),
      .ex_pair       (job_pair[ex_ctx]),
      .ex_tag        (job_tag[ex_ctx*TAG_W+:TAG_W]),
      .ex_ring       (job_ring[ex_ctx*TID_W+:TID_W]),
      .ex_out_mem    (job_out_mem[ex_ctx]),
      .ex_out_base   (job_out_base[ex_ctx*ADDR_W+:ADDR_W]),
      .ex_ostride    (job_ostride[ex_ctx*32+:32]),
      .ex_res_words  (job_res_words[ex_ctx*BAG_WORDS_W+:BAG_WORDS_W]),
      .ex_res_bytes  (job_res_bytes[ex_ctx*BAG_BYTES_W+:BAG_BYTES_W]),
      .ex_cut        (ex_cut),
      .ex_p_base     (p_base[ex_ctx*EPOS_W+:EPOS_W]),
      .job_short     (job_short),
      .job_cut       (job_cut),
      .commit_k      (commit_k),
      .bagq_valid    (bagq_valid),
      .bagq_data     (bagq_data),
      .bagq_pop      (bagq_pop),
      .slc_free_beats(slc_free_beats),
      .red_slot_free (red_slot_free),
      .red_slot_id   (red_slot_id),
      .res_valid     (res_valid),
      .res_ready     (res_ready),
      .res_words     (res_words),
      .res_bytes     (res_bytes),
      .res_tag       (res_tag),
      .res_ring      (res_ring),
      .res_port      (res_port),
      .res_mem       (res_mem),
      .res_mem_addr  (res_mem_addr),
      .res_first     (res_first),
      .res_addr      (res_addr),
      .row_credit    (row_credit),
      .ld_valid      (ld_valid),
      .ld_entry      (ld_entry),
      .ld_last       (ld_last),
      .cl_valid      (cl_valid),
      .cl_entry      (cl_entry),
      .s0_valid      (s0_valid),
      .s0_kind       (s0_kind),
      .s0_entry      (s0_entry),
      .s0_k          (s0_k),
      .s0_first      (s0_first),
      .s0_last       (s0_last),
      .s0_ctx        (s0_ctx),
      .s0_slice      (s0_slice),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_p      (buf_rd_p),
      .ent_slot      (ent_slot),
      .ent_bag       (ent_bag),
      .ent_len       (ent_len),
      .ent_out_addr  (ent_out_addr),
      .ent_sent      (ent_sent),
      .ent_ended     (ent_ended),
      .ent_ctx_open  (ent_ctx_open),
      .tail_hold     (tail_hold),
      .tail_jump     (done_fire),
      .tail_jump_p   (p_end[dn_ctx*EPOS_W+:EPOS_W]),
      .tail_p        (tail_p),
      .walk_end      (walk_end),
      .bags_reserved (bags_reserved),
      .bo_req        (bo_req),
      .bo_bag        (bo_bag),
      .bo_grant      (bo_grant)
  );

  // ROW ADDRESS, PIECES AND SLICE REQUESTS
  emb_idx_row u_row (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_valid      (s0_valid),
      .s0_kind       (s0_kind),
      .s0_entry      (s0_entry),
      .s0_k          (s0_k),
      .s0_first      (s0_first),
      .s0_last       (s0_last),
      .s0_ctx        (s0_ctx),
      .s0_slice      (s0_slice),
      .buf_rd_idx    (buf_rd_idx),
      .buf_rd_wgt    (buf_rd_wgt),
      .job_rows      (job_rows),
      .job_tbase     (job_tbase),
      .job_units     (job_units),
      .job_shift     (job_shift),
      .job_small     (job_small),
      .job_row_bytes (job_row_bytes),
      .job_row_beats (job_row_beats),
      .job_policy    (job_policy),
      .job_weighted  (job_weighted),
      .job_cut       (job_cut),
      .job_abort     (job_abort),
      .ent_slot      (ent_slot),
      .ent_bag       (ent_bag),
      .ent_len       (ent_len),
      .ent_out_addr  (ent_out_addr),
      .ent_sent      (ent_sent),
      .ent_ended     (ent_ended),
      .row_credit    (row_credit),
      .ld_valid      (ld_valid),
      .ld_entry      (ld_entry),
      .ld_last       (ld_last),
      .cl_valid      (cl_valid),
      .cl_entry      (cl_entry),
      .pop_valid     (pop_valid),
      .pop_ctx       (pop_ctx),
      .reg_ctx_busy  (reg_ctx_busy),
      .ix_req        (ix_req),
      .ix_fault      (ix_fault),
      .ix_bag        (ix_bag),
      .ix_pos        (ix_pos),
      .ix_ctx        (ix_ctx),
      .ix_grant      (ix_grant),
      .o_valid       (sreq_valid),
      .o_ctx         (o_ctx),
      .sreq_ready    (sreq_ready),
      .sreq_kind     (sreq_kind),
      .sreq_addr     (sreq_addr),
      .sreq_beats    (sreq_beats),
      .sreq_row_last (sreq_row_last),
      .sreq_row_beats(sreq_row_beats),
      .sreq_slot     (sreq_slot),
      .sreq_bag_first(sreq_bag_first),
      .sreq_bag_last (sreq_bag_last),
      .sreq_weight   (sreq_weight),
      .sreq_pos      (sreq_pos),
      .sreq_flags    (sreq_flags),
      .sreq_bag      (sreq_bag),
      .sreq_bag_len  (sreq_bag_len),
      .sreq_out_addr (sreq_out_addr)
  );

endmodule
