// Slice reorder buffer: row queue, beat storage and in-order whole-row delivery.
module emb_rob (
    clk,
    rst_n,
    slt_write,
    slt_slot,
    slt_bag,
    slt_bag_len,
    slt_out_addr,
    slt_fmt,
    slt_scale,
    slt_dim,
    slt_policy,
    slt_pool,
    slt_ofmt,
    alc_valid,
    alc_kind,
    alc_first,
    alc_last,
    alc_beats,
    alc_offset,
    alc_tag,
    alc_slot,
    alc_bag_first,
    alc_bag_last,
    alc_weight,
    alc_pos,
    alc_flags,
    alc_opt,
    alc_entry,
    alc_state,
    alc_start,
    alc_row,
    rob_free_beats,
    rob_free_rows,
    cnl_valid,
    cnl_row,
    cnl_beats,
    cnl_abort,
    rwr_valid,
    rwr_addr,
    rwr_row,
    rwr_data,
    rwr_resp,
    cwr_valid,
    cwr_addr,
    cwr_row,
    cwr_data,
    cwr_resp,
    rel_valid,
    rel_tag,
    rel_row,
    rel_opt,
    rel_beats,
    dlv_valid,
    dlv_ready,
    dlv_data,
    dlv_kind,
    dlv_meta,
    dlv_row_first,
    dlv_row_last,
    dlv_offset,
    dlv_cut,
    dlv_flags,
    dlv_tag,
    dlv_slot,
    dlv_bag_first,
    dlv_bag_last,
    dlv_weight,
    dlv_bag_len,
    dlv_out_addr,
    dlv_fmt,
    dlv_scale,
    dlv_dim,
    dlv_pool,
    dlv_ofmt,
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

  parameter ROW_W = 8;

  localparam ROWS = 1 << ROW_W;
  localparam FREE_W = ROB_ADDR_W + 1;
  localparam META_W = BEAT_SHIFT + ROW_BEATS_W;
  localparam META_FP16_BYTES = 4;
  localparam META_FP32_BYTES = 8;
  localparam RQ_W = KIND_W + BFLAG_W + TAG_W + BAG_SLOT_W + 2 + 32 + POS_W + ROB_ADDR_W + ROW_BEATS_W + 6 + 1 + ROW_BEATS_W + 1
                    + 1 + ORQ_ENTRY_W + 1;
  localparam RI_W = ROW_W + RQ_W;
  localparam SB_W = KIND_W + 3 + 6 + 1 + BFLAG_W + TAG_W + BAG_SLOT_W + 2 + 32 + BAG_W + OUT_ADDR_W + FMT_W + 1 + DIM_W + POOL_W + OFMT_W;
  localparam OUT_W = DATA_W + SB_W;
  localparam OPT_SB_W = ORQ_ENTRY_W + 12 + TAG_W;
  localparam OUT_DEPTH = 4;
  localparam EV_W = ERR_CODE_W + TAG_W + BAG_W + POS_W + 2;

  input wire clk;
  input wire rst_n;

  // BAG SLOT FIELDS
  input wire slt_write;
  input wire [BAG_SLOT_W-1:0] slt_slot;
  input wire [BAG_W-1:0] slt_bag;
  input wire [BAG_W-1:0] slt_bag_len;
  input wire [OUT_ADDR_W-1:0] slt_out_addr;
  input wire [FMT_W-1:0] slt_fmt;
  input wire slt_scale;
  input wire [DIM_W-1:0] slt_dim;
  input wire slt_policy;
  input wire [POOL_W-1:0] slt_pool;
  input wire [OFMT_W-1:0] slt_ofmt;

  // ALLOCATION
  input wire alc_valid;
  input wire [KIND_W-1:0] alc_kind;
  input wire alc_first;
  input wire alc_last;
  input wire [PIECE_BEATS_W-1:0] alc_beats;
  input wire [5:0] alc_offset;
  input wire [TAG_W-1:0] alc_tag;
  input wire [BAG_SLOT_W-1:0] alc_slot;
  input wire alc_bag_first;
  input wire alc_bag_last;
  input wire [31:0] alc_weight;
  input wire [POS_W-1:0] alc_pos;
  input wire [BFLAG_W-1:0] alc_flags;
  input wire alc_opt;
  input wire [ORQ_ENTRY_W-1:0] alc_entry;
  input wire alc_state;
  output wire [ROB_ADDR_W-1:0] alc_start;
  output wire [ROW_W-1:0] alc_row;
  output reg [FREE_W-1:0] rob_free_beats;
  output reg [ROW_W:0] rob_free_rows;

  // CANCELLED PIECES
  input wire cnl_valid;
  input wire [ROW_W-1:0] cnl_row;
  input wire [PIECE_BEATS_W-1:0] cnl_beats;
  input wire cnl_abort;

  // BEAT WRITES FROM R AND FROM THE CACHE
  input wire rwr_valid;
  input wire [ROB_ADDR_W-1:0] rwr_addr;
  input wire [ROW_W-1:0] rwr_row;
  input wire [DATA_W-1:0] rwr_data;
  input wire [1:0] rwr_resp;
  input wire cwr_valid;
  input wire [ROB_ADDR_W-1:0] cwr_addr;
  input wire [ROW_W-1:0] cwr_row;
  input wire [DATA_W-1:0] cwr_data;
  input wire [1:0] cwr_resp;

  // DELIVERED ROWS
  output wire rel_valid;
  output wire [TAG_W-1:0] rel_tag;
  output wire rel_row;
  output wire rel_opt;
  output wire [ROW_BEATS_W-1:0] rel_beats;

  // DELIVERY
  output wire dlv_valid;
  input wire dlv_ready;
  output wire [DATA_W-1:0] dlv_data;
  output wire [KIND_W-1:0] dlv_kind;
  output wire dlv_meta;
  output wire dlv_row_first;
  output wire dlv_row_last;
  output wire [5:0] dlv_offset;
  output wire dlv_cut;
  output wire [BFLAG_W-1:0] dlv_flags;
  output wire [TAG_W-1:0] dlv_tag;
  output wire [BAG_SLOT_W-1:0] dlv_slot;
  output wire dlv_bag_first;
  output wire dlv_bag_last;
  output wire [31:0] dlv_weight;
  output wire [BAG_W-1:0] dlv_bag_len;
  output wire [OUT_ADDR_W-1:0] dlv_out_addr;
  output wire [FMT_W-1:0] dlv_fmt;
  output wire dlv_scale;
  output wire [DIM_W-1:0] dlv_dim;
  output wire [POOL_W-1:0] dlv_pool;
  output wire [OFMT_W-1:0] dlv_ofmt;

  // OPTIMIZER DELIVERY, NO READY
  output wire odl_valid;
  output wire [DATA_W-1:0] odl_data;
  output wire [ORQ_ENTRY_W-1:0] odl_entry;
  output wire odl_state;
  output wire odl_first;
  output wire odl_last;
  output wire [5:0] odl_offset;
  output wire [1:0] odl_resp;
  output wire odl_cut;
  output wire [TAG_W-1:0] odl_tag;

  // ERROR EVENTS
  output reg ev_valid;
  input wire ev_ready;
  output wire [ERR_CODE_W-1:0] ev_code;
  output wire [TAG_W-1:0] ev_tag;
  output wire [TID_W-1:0] ev_ring;
  output wire [BAG_W-1:0] ev_bag;
  output wire [POS_W-1:0] ev_pos;
  output wire ev_fault;
  output wire ev_zero;

  integer slot;

  // WRITE PORT
  // The cache writes only in cycles without an R beat, and both come from flops.
  wire wr_valid = rwr_valid || cwr_valid;
  wire [ROB_ADDR_W-1:0] wr_addr = rwr_valid ? rwr_addr : cwr_addr;
  wire [ROW_W-1:0] wr_row = rwr_valid ? rwr_row : cwr_row;
  wire [DATA_W-1:0] wr_data = rwr_valid ? rwr_data : cwr_data;
  wire [1:0] wr_resp = rwr_valid ? rwr_resp : cwr_resp;

  /* verilator lint_off UNUSEDSIGNAL */
  // Room in these queues is reserved before they are written, and the bound checker asserts it.
  wire head_in_ready;
  wire out_in_ready;
  wire ev_fifo_valid;  // equal to ev_valid
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] ev_level;

  // BAG SLOT TABLE
  reg [BAG_W-1:0] slot_bag_q[0:BAG_SLOTS-1];
  reg [BAG_W-1:0] slot_bag_len_q[0:BAG_SLOTS-1];
  reg [OUT_ADDR_W-1:0] slot_out_addr_q[0:BAG_SLOTS-1];
  reg [FMT_W-1:0] slot_fmt_q[0:BAG_SLOTS-1];
  reg slot_scale_q[0:BAG_SLOTS-1];
  reg [DIM_W-1:0] slot_dim_q[0:BAG_SLOTS-1];
  reg slot_policy_q[0:BAG_SLOTS-1];
  reg [POOL_W-1:0] slot_pool_q[0:BAG_SLOTS-1];
  reg [OFMT_W-1:0] slot_ofmt_q[0:BAG_SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < BAG_SLOTS; slot = slot + 1) begin
        slot_bag_q[slot]      <= {BAG_W{1'b0}};
        slot_bag_len_q[slot]  <= {BAG_W{1'b0}};
        slot_out_addr_q[slot] <= {OUT_ADDR_W{1'b0}};
        slot_fmt_q[slot]      <= {FMT_W{1'b0}};
        slot_scale_q[slot]    <= 1'b0;
        slot_dim_q[slot]      <= {DIM_W{1'b0}};
        slot_policy_q[slot]   <= 1'b0;
        slot_pool_q[slot]     <= {POOL_W{1'b0}};
        slot_ofmt_q[slot]     <= {OFMT_W{1'b0}};
      end
    end else if (slt_write) begin
      slot_bag_q[slt_slot]      <= slt_bag;
      slot_bag_len_q[slt_slot]  <= slt_bag_len;
      slot_out_addr_q[slt_slot] <= slt_out_addr;
      slot_fmt_q[slt_slot]      <= slt_fmt;
      slot_scale_q[slt_slot]    <= slt_scale;
      slot_dim_q[slt_slot]      <= slt_dim;
      slot_policy_q[slt_slot]   <= slt_policy;
      slot_pool_q[slt_slot]     <= slt_pool;
      slot_ofmt_q[slt_slot]     <= slt_ofmt;
    end
  end

  // ALLOCATION
  reg  [ ROB_ADDR_W-1:0] rob_tail_q;
  reg  [        ROW_W:0] rob_closed_q;  // rows written to the row queue, with a wrap bit
  reg  [ ROB_ADDR_W-1:0] open_start_q;
  reg  [ROW_BEATS_W-1:0] open_beats_q;
  reg  [            5:0] open_offset_q;
  reg                    open_bag_first_q;
  wire                   rob_pop;
  wire [ROW_BEATS_W-1:0] head_beats;
  wire [ROW_BEATS_W-1:0] alc_add = {{(ROW_BEATS_W - PIECE_BEATS_W) {1'b0}}, alc_beats};
  wire [ ROB_ADDR_W-1:0] row_start = alc_first ? rob_tail_q : open_start_q;
  wire [ROW_BEATS_W-1:0] row_beats = (alc_first ? {ROW_BEATS_W{1'b0}} : open_beats_q) + alc_add;
  wire [            5:0] row_offset = alc_first ? alc_offset : open_offset_q;
  wire                   row_bag_first = alc_first ? alc_bag_first : open_bag_first_q;

  assign alc_start = rob_tail_q;
  assign alc_row   = rob_closed_q[ROW_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_tail_q       <= {ROB_ADDR_W{1'b0}};
      rob_closed_q     <= {(ROW_W + 1) {1'b0}};
      open_start_q     <= {ROB_ADDR_W{1'b0}};
      open_beats_q     <= {ROW_BEATS_W{1'b0}};
      open_offset_q    <= 6'd0;
      open_bag_first_q <= 1'b0;
    end else if (alc_valid) begin
      rob_tail_q       <= rob_tail_q + {{(ROB_ADDR_W - PIECE_BEATS_W) {1'b0}}, alc_beats};
      open_start_q     <= row_start;
      open_beats_q     <= row_beats;
      open_offset_q    <= row_offset;
      open_bag_first_q <= row_bag_first;
      if (alc_last) begin
        rob_closed_q <= rob_closed_q + 1'b1;
      end
    end
  end

  // FREE SPACE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_free_beats <= ROB_BEATS[FREE_W-1:0];
      rob_free_rows  <= ROWS[ROW_W:0];
    end else begin
      rob_free_beats <= rob_free_beats
                      - (alc_valid ? {{(FREE_W - PIECE_BEATS_W) {1'b0}}, alc_beats} : {FREE_W{1'b0}})
                      + (rob_pop ? {{(FREE_W - ROW_BEATS_W) {1'b0}}, head_beats} : {FREE_W{1'b0}});
      rob_free_rows  <= rob_free_rows - {{ROW_W{1'b0}}, alc_valid && alc_first} + {{ROW_W{1'b0}}, rob_pop};
    end
  end

  // SCALE AND BIAS POSITION
  wire [FMT_W-1:0] alc_fmt = slot_fmt_q[alc_slot];
  wire [DIM_W-1:0] alc_dim = slot_dim_q[alc_slot];
  wire alc_quant = !alc_opt && ((alc_fmt == FMT_INT8) || (alc_fmt == FMT_INT4));
  wire [META_W-1:0] meta_dim = {{(META_W - DIM_W) {1'b0}}, alc_dim};
  wire [META_W-1:0] meta_codes = (alc_fmt == FMT_INT8) ? meta_dim : ((meta_dim + 1'b1) >> 1);
  wire [META_W-1:0] meta_byte = meta_codes + {{(META_W - 6) {1'b0}}, row_offset};
  wire [ROW_BEATS_W-1:0] meta_beat = meta_byte[BEAT_SHIFT+:ROW_BEATS_W];
  wire [BEAT_SHIFT:0] meta_size = slot_scale_q[alc_slot] ? META_FP32_BYTES[BEAT_SHIFT:0] : META_FP16_BYTES[BEAT_SHIFT:0];
  wire [BEAT_SHIFT:0] meta_end = {1'b0, meta_byte[BEAT_SHIFT-1:0]} + meta_size;
  wire meta_two = (meta_end > BEAT_BYTES[BEAT_SHIFT:0]);

  // ROW QUEUE
  // The row RAM's write and read enable leave from flops, because each drives
  // every macro of the RAM. A row entry is written a cycle after its last
  // piece is allocated, and a fetch is decided a cycle ahead. Every row
  // counted in rob_closed_q is written by the end of the cycle, so it can be
  // read in the next.
  reg [ROW_W:0] rq_fetch_q;
  reg rq_write_q;
  reg [ROW_W-1:0] rq_write_row_q;
  reg rq_fetch_en_q;  // the row RAM is read in this cycle
  reg rq_inflight_q;
  reg [ROW_W-1:0] rq_inflight_row_q;
  wire [RQ_W-1:0] rq_wdata = {
    alc_kind,
    alc_flags,
    alc_tag,
    alc_slot,
    row_bag_first,
    alc_bag_last,
    alc_weight,
    alc_pos,
    row_start,
    row_beats,
    row_offset,
    alc_quant,
    meta_beat,
    meta_two,
    alc_opt,
    alc_entry,
    alc_state
  };
  reg [RQ_W-1:0] rq_write_data_q;
  wire [RQ_W-1:0] rq_rdata;
  wire [2:0] ri_level;
  wire [2:0] ri_level_next = ri_level + {2'b00, rq_inflight_q} - {2'b00, rob_pop};
  wire [ROW_W:0] rq_fetch_next = rq_fetch_q + {{ROW_W{1'b0}}, rq_fetch_en_q};
  wire rq_fetch_go = (rq_fetch_next != rob_closed_q) && ({1'b0, ri_level_next} + {3'b000, rq_fetch_en_q} < 4'd4);

  emb_ram_1r1w #(
      .WIDTH (RQ_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W)
  ) u_row_ram (
      .clk    (clk),
      .wr_en  (rq_write_q),
      .wr_addr(rq_write_row_q),
      .wr_data(rq_write_data_q),
      .rd_en  (rq_fetch_en_q),
      .rd_addr(rq_fetch_q[ROW_W-1:0]),
      .rd_data(rq_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_fetch_q        <= {(ROW_W + 1) {1'b0}};
      rq_write_q        <= 1'b0;
      rq_write_row_q    <= {ROW_W{1'b0}};
      rq_fetch_en_q     <= 1'b0;
      rq_inflight_q     <= 1'b0;
      rq_inflight_row_q <= {ROW_W{1'b0}};
    end else begin
      rq_write_q     <= alc_valid && alc_last;
      rq_write_row_q <= rob_closed_q[ROW_W-1:0];
      rq_fetch_en_q  <= rq_fetch_go;
      rq_fetch_q     <= rq_fetch_next;
      rq_inflight_q  <= rq_fetch_en_q;
      if (rq_fetch_en_q) begin
        rq_inflight_row_q <= rq_fetch_q[ROW_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (alc_valid && alc_last) begin
      rq_write_data_q <= rq_wdata;
    end
  end

  // HEAD ROWS
  wire head_valid;
  wire [RI_W-1:0] head_data;
  wire [ROW_W-1:0] head_row;
  wire [KIND_W-1:0] head_kind;
  wire [BFLAG_W-1:0] head_flags;
  wire [TAG_W-1:0] head_tag;
  wire [BAG_SLOT_W-1:0] head_slot;
  wire head_bag_first;
  wire head_bag_last;
  wire [31:0] head_weight;
  wire [POS_W-1:0] head_pos;
  wire [ROB_ADDR_W-1:0] head_start;
  wire [5:0] head_offset;
  wire head_quant;
  wire [ROW_BEATS_W-1:0] head_meta_beat;
  wire head_meta_two;
  wire head_opt;
  wire [ORQ_ENTRY_W-1:0] head_entry;
  wire head_state;

  emb_fifo #(
      .WIDTH (RI_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_head_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rq_inflight_q),
      .in_ready (head_in_ready),
      .in_data  ({rq_inflight_row_q, rq_rdata}),
      .out_valid(head_valid),
      .out_ready(rob_pop),
      .out_data (head_data),
      .level    (ri_level)
  );

  assign {head_row, head_kind, head_flags, head_tag, head_slot, head_bag_first, head_bag_last,
          head_weight, head_pos, head_start, head_beats, head_offset, head_quant, head_meta_beat,
          head_meta_two, head_opt, head_entry, head_state} = head_data;

  // HEAD ROW STATE
  wire head_done;
  wire head_error;
  wire head_decerr;
  wire head_cut;
  wire head_abort;

  emb_rob_track #(
      .ROW_W(ROW_W)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .alc_valid (alc_valid),
      .alc_first (alc_first),
      .alc_row   (alc_row),
      .alc_beats (alc_beats),
      .wr_valid  (wr_valid),
      .wr_row    (wr_row),
      .wr_resp   (wr_resp),
      .cnl_valid (cnl_valid),
      .cnl_row   (cnl_row),
      .cnl_beats (cnl_beats),
      .cnl_abort (cnl_abort),
      .qry_row   (head_row),
      .qry_done  (head_done),
      .qry_error (head_error),
      .qry_decerr(head_decerr),
      .qry_cut   (head_cut),
      .qry_abort (head_abort)
  );

  // DELIVERY SEQUENCER
  reg seq_data_q;  // meta beats of the head row are done
  reg seq_meta_q;  // second meta beat
  reg [ROW_BEATS_W-1:0] seq_beat_q;
  reg s1_valid_q;
  reg s1_opt_q;
  wire [2:0] out_level;
  wire ev_in_ready;
  wire rd_block;
  wire head_is_row = (head_kind == KIND_ROW);
  wire head_bad = head_error || head_cut;
  wire head_event = head_error && !head_cut && !head_opt;
  wire head_policy = slot_policy_q[head_slot];
  wire seq_in_data = seq_data_q || !head_quant;
  wire seq_last = seq_in_data && (seq_beat_q == head_beats - 1'b1);
  wire [ROW_BEATS_W-1:0] seq_offset = seq_in_data ? seq_beat_q : head_meta_beat + {{(ROW_BEATS_W - 1) {1'b0}}, seq_meta_q};
  wire [ROB_ADDR_W-1:0] seq_addr = head_start + {{(ROB_ADDR_W - ROW_BEATS_W) {1'b0}}, seq_offset};
  // Optimizer reads leave on their own output, which has no ready, so they
  // need no room in the delivery queue.
  wire seq_space = head_opt || (({1'b0, out_level} + {3'b000, s1_valid_q && !s1_opt_q}) < OUT_DEPTH[3:0]);
  wire emit_token = head_valid && seq_space && (!head_is_row || (head_done && head_bad && (!head_event || ev_in_ready)));
  wire emit_read = head_valid && seq_space && head_is_row && head_done && !head_bad && !rd_block;

  assign rob_pop   = emit_token || (emit_read && seq_last);
  assign rel_valid = rob_pop;
  assign rel_tag   = head_tag;
  assign rel_row   = head_is_row && !head_opt;
  assign rel_opt   = head_opt;
  assign rel_beats = head_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_data_q <= 1'b0;
      seq_meta_q <= 1'b0;
      seq_beat_q <= {ROW_BEATS_W{1'b0}};
    end else if (rob_pop) begin
      seq_data_q <= 1'b0;
      seq_meta_q <= 1'b0;
      seq_beat_q <= {ROW_BEATS_W{1'b0}};
    end else if (emit_read) begin
      if (seq_in_data) begin
        seq_beat_q <= seq_beat_q + 1'b1;
      end else if (seq_meta_q || !head_meta_two) begin
        seq_data_q <= 1'b1;
      end else begin
        seq_meta_q <= 1'b1;
      end
    end
  end

  // Under the fault policy an errored row closes its bag, and a cancelled
  // piece always does.
  wire [BFLAG_W-1:0] bad_flags = {{(BFLAG_W - 1) {1'b0}}, 1'b1} << ((head_cut && head_abort) ? BFLAG_ABORTED : BFLAG_ERROR);
  wire [SB_W-1:0] item_sideband = {
    head_is_row ? (head_bad ? KIND_ZERO : KIND_ROW) : head_kind,
    emit_read && !seq_in_data,
    !emit_read || (seq_in_data && (seq_beat_q == {ROW_BEATS_W{1'b0}})),
    !emit_read || seq_last,
    emit_read ? head_offset : 6'd0,
    head_is_row && (head_cut || (head_error && (head_policy == POLICY_FAULT))),
    head_flags | ((head_is_row && head_bad) ? bad_flags : {BFLAG_W{1'b0}}),
    head_tag,
    head_slot,
    head_bag_first,
    head_bag_last,
    head_weight,
    slot_bag_len_q[head_slot],
    slot_out_addr_q[head_slot],
    slot_fmt_q[head_slot],
    slot_scale_q[head_slot],
    slot_dim_q[head_slot],
    slot_pool_q[head_slot],
    slot_ofmt_q[head_slot]
  };

  // A failed optimizer read is one item with the response of its first failed
  // beat. A cut one reports SLVERR.
  wire [1:0] opt_bad_resp = (head_decerr && !head_cut) ? RESP_DECERR : RESP_SLVERR;
  wire [OPT_SB_W-1:0] opt_sideband = {
    head_entry,
    head_state,
    !emit_read || (seq_beat_q == {ROW_BEATS_W{1'b0}}),
    !emit_read || seq_last,
    head_offset,
    emit_read ? RESP_OKAY : opt_bad_resp,
    head_cut,
    head_tag
  };

  // BEAT STORAGE
  wire [DATA_W-1:0] store_rdata;

  emb_rob_store u_store (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_addr (seq_addr),
      .rd_block(rd_block),
      .rd_en   (emit_read),
      .rd_data (store_rdata)
  );

  // READ STAGE
  reg s1_read_q;
  reg [SB_W-1:0] s1_sideband_q;
  reg [OPT_SB_W-1:0] s1_opt_sideband_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q        <= 1'b0;
      s1_opt_q          <= 1'b0;
      s1_read_q         <= 1'b0;
      s1_sideband_q     <= {SB_W{1'b0}};
      s1_opt_sideband_q <= {OPT_SB_W{1'b0}};
    end else begin
      s1_valid_q <= emit_token || emit_read;
      s1_opt_q   <= head_opt;
      s1_read_q  <= emit_read;
      if ((emit_token || emit_read) && !head_opt) begin
        s1_sideband_q <= item_sideband;
      end
      if ((emit_token || emit_read) && head_opt) begin
        s1_opt_sideband_q <= opt_sideband;
      end
    end
  end

  // OPTIMIZER OUTPUT
  assign odl_valid = s1_valid_q && s1_opt_q;
  assign odl_data = s1_read_q ? store_rdata : {DATA_W{1'b0}};
  assign {odl_entry, odl_state, odl_first, odl_last, odl_offset, odl_resp, odl_cut, odl_tag} = s1_opt_sideband_q;

  // DELIVERY QUEUE
  // The head item sits in a register, so dlv_* leave from flops. emb_deq's
  // dlv_ready looks at the item, and it only moves this register.
  reg out_head_valid_q;
  reg [OUT_W-1:0] out_head_q;
  wire [OUT_W-1:0] out_data;
  wire [OUT_W-1:0] out_fifo_data;
  wire out_fifo_valid;
  wire [2:0] out_fifo_level;
  wire out_in = s1_valid_q && !s1_opt_q;
  wire [OUT_W-1:0] out_in_data = {s1_read_q ? store_rdata : {DATA_W{1'b0}}, s1_sideband_q};
  wire out_head_free = !out_head_valid_q || dlv_ready;
  wire out_load_in = out_head_free && !out_fifo_valid && out_in;

  emb_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH - 1),
      .ADDR_W(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_in && !out_load_in),
      .in_ready (out_in_ready),
      .in_data  (out_in_data),
      .out_valid(out_fifo_valid),
      .out_ready(out_head_free),
      .out_data (out_fifo_data),
      .level    (out_fifo_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head_valid_q <= 1'b0;
    end else if (out_head_free) begin
      out_head_valid_q <= out_fifo_valid || out_in;
    end
  end

  always @(posedge clk) begin
    if (out_head_free) begin
      out_head_q <= out_fifo_valid ? out_fifo_data : out_in_data;
    end
  end

  assign out_level = out_fifo_level + {2'b00, out_head_valid_q};
  assign dlv_valid = out_head_valid_q;
  assign out_data = out_head_q;

  assign {dlv_data, dlv_kind, dlv_meta, dlv_row_first, dlv_row_last, dlv_offset, dlv_cut, dlv_flags,
          dlv_tag, dlv_slot, dlv_bag_first, dlv_bag_last, dlv_weight, dlv_bag_len, dlv_out_addr,
          dlv_fmt, dlv_scale, dlv_dim, dlv_pool, dlv_ofmt} = out_data;

  // ERROR EVENTS
  // ev_valid is a flop of its own that follows the queue count, so the event
  // arbiter's ready only moves the queue.
  wire [EV_W-1:0] ev_data;
  wire ev_push = emit_token && head_is_row && head_event;
  wire [1:0] ev_level_next = ev_level + {1'b0, ev_push} - {1'b0, ev_valid && ev_ready};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
    end else begin
      ev_valid <= (ev_level_next != 2'd0);
    end
  end

  emb_fifo #(
      .WIDTH (EV_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_ev_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ev_push),
      .in_ready(ev_in_ready),
      .in_data({
        head_decerr ? ERR_ROW_DECERR : ERR_ROW_SLVERR,
        head_tag,
        slot_bag_q[head_slot],
        head_pos,
        head_policy == POLICY_FAULT,
        head_policy == POLICY_ZERO
      }),
      .out_valid(ev_fifo_valid),
      .out_ready(ev_ready),
      .out_data(ev_data),
      .level(ev_level)
  );

  assign {ev_code, ev_tag, ev_bag, ev_pos, ev_fault, ev_zero} = ev_data;
  assign ev_ring = {TID_W{1'b0}};

endmodule
