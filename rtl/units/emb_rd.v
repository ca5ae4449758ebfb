// Slice read engine: token intake, ROB allocation, AR issue and R intake.
module emb_rd (
    clk,
    rst_n,
    init_done,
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
    sreq_table,
    sreq_version,
    sreq_class,
    slc_free_beats,
    orq_valid,
    orq_ready,
    orq_addr,
    orq_beats,
    orq_row_first,
    orq_row_last,
    orq_tag,
    orq_entry,
    orq_state,
    bwd_read_limit,
    cq_cancel,
    cq_cancel_abort,
    rd_tag_busy,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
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
    slt_write,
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
    rel_valid,
    rel_tag,
    rel_row,
    rel_opt,
    rel_beats,
    lkp_valid,
    lkp_ready,
    lkp_addr,
    lkp_beats,
    lkp_tag,
    lkp_table,
    lkp_version,
    lkp_class,
    lkp_nocache,
    iss_valid,
    iss_addr,
    iss_beats,
    iss_start,
    iss_row,
    iss_tag,
    iss_mshr_valid,
    iss_mshr,
    iss_lbeat,
    iss_credit,
    mshr_merged,
    drp_valid,
    drp_mshr,
    fil_valid,
    fil_mshr,
    fil_lbeat,
    fil_last,
    rwr_next,
    fnc_next_addr,
    fnc_next_last,
    fnc_stall,
    fnc_passed,
    fnc_delivered
);

  `include "emb_defs.vh"

  parameter PORT_INDEX = 0;
  parameter ROW_W = 8;

  localparam FREE_W = ROB_ADDR_W + 1;
  localparam ROW_IDS = (PORT_INDEX == 0) ? ROW_ID_LIMIT_P0 : NUM_IDS;
  localparam ID_CNT_W = AXI_ID_W + 1;
  localparam BUSY_W = ROW_W + 2;
  localparam TOK_W = KIND_W + 2 * ADDR_W + PIECE_BEATS_W + 1 + TAG_W + BAG_SLOT_W + 2 + 32 + POS_W + BFLAG_W
                     + TABLE_W + VER_W + CLASS_W;
  localparam TOK_DEPTH = 32;  // a whole bag of one-piece rows
  localparam TOK_ADDR_W = 5;
  localparam CTRL_PORT = (PORT_INDEX == 0);
  localparam ORQ_W = ADDR_W + PIECE_BEATS_W + 1 + TAG_W + ORQ_ENTRY_W + 1;
  localparam ORQ_ADDR_W = 1;
  localparam ISS_W = ADDR_W + PIECE_BEATS_W + ROB_ADDR_W + ROW_W + TAG_W + 1 + RC_MSHR_W + RC_LBEAT_W;
  localparam ISSQ_ADDR_W = 4;

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // SLICE REQUESTS
  input wire sreq_valid;
  output wire sreq_ready;
  input wire [KIND_W-1:0] sreq_kind;
  input wire [ADDR_W-1:0] sreq_addr;
  input wire [PIECE_BEATS_W-1:0] sreq_beats;
  input wire sreq_row_last;
  input wire [ROW_BEATS_W-1:0] sreq_row_beats;
  input wire [TAG_W-1:0] sreq_tag;
  input wire [BAG_SLOT_W-1:0] sreq_slot;
  input wire sreq_bag_first;
  input wire sreq_bag_last;
  input wire [31:0] sreq_weight;
  input wire [POS_W-1:0] sreq_pos;
  input wire [BFLAG_W-1:0] sreq_flags;
  input wire [TABLE_W-1:0] sreq_table;
  input wire [VER_W-1:0] sreq_version;
  input wire [CLASS_W-1:0] sreq_class;
  output reg [FREE_W-1:0] slc_free_beats;

  // OPTIMIZER READS
  input wire orq_valid;
  output wire orq_ready;
  input wire [ADDR_W-1:0] orq_addr;
  input wire [PIECE_BEATS_W-1:0] orq_beats;
  input wire orq_row_first;
  input wire orq_row_last;
  input wire [TAG_W-1:0] orq_tag;
  input wire [ORQ_ENTRY_W-1:0] orq_entry;
  input wire orq_state;
  input wire [BWD_LIMIT_W-1:0] bwd_read_limit;

  // JOB STATUS
  input wire [NUM_TAGS-1:0] cq_cancel;
  input wire [NUM_TAGS-1:0] cq_cancel_abort;
  output wire [NUM_TAGS-1:0] rd_tag_busy;

  // AXI READ CHANNELS
  output reg [AXI_ID_W-1:0] m_axi_arid;
  output reg [ADDR_W-1:0] m_axi_araddr;
  output reg [AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire [3:0] m_axi_arqos;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output reg m_axi_rready;

  // CONTROL READS
  input wire crd_req_valid;
  output wire crd_req_ready;
  input wire [ADDR_W-1:0] crd_req_addr;
  input wire [AXI_LEN_W-1:0] crd_req_len;
  input wire [CTRL_ID_W-1:0] crd_req_id;
  output wire crd_ret_valid;
  output wire [CTRL_ID_W-1:0] crd_ret_id;
  output wire [DATA_W-1:0] crd_ret_data;
  output wire [1:0] crd_ret_resp;
  output wire crd_ret_last;

  // ROB ALLOCATION
  output wire slt_write;
  output wire alc_valid;
  output wire [KIND_W-1:0] alc_kind;
  output wire alc_first;
  output wire alc_last;
  output wire [PIECE_BEATS_W-1:0] alc_beats;
  output wire [5:0] alc_offset;
  output wire [TAG_W-1:0] alc_tag;
  output wire [BAG_SLOT_W-1:0] alc_slot;
  output wire alc_bag_first;
  output wire alc_bag_last;
  output wire [31:0] alc_weight;
  output wire [POS_W-1:0] alc_pos;
  output wire [BFLAG_W-1:0] alc_flags;
  output wire alc_opt;
  output wire [ORQ_ENTRY_W-1:0] alc_entry;
  output wire alc_state;
  input wire [FREE_W-1:0] rob_free_beats;
  input wire [ROW_W:0] rob_free_rows;

  // CANCELLED PIECES
  output reg cnl_valid;
  output reg [ROW_W-1:0] cnl_row;
  output reg [PIECE_BEATS_W-1:0] cnl_beats;
  output reg cnl_abort;

  // R BEAT WRITES
  output reg rwr_valid;
  output reg [ROB_ADDR_W-1:0] rwr_addr;
  output reg [ROW_W-1:0] rwr_row;
  output reg [DATA_W-1:0] rwr_data;
  output reg [1:0] rwr_resp;

  // DELIVERED ROWS
  input wire rel_valid;
  input wire [TAG_W-1:0] rel_tag;
  input wire rel_row;
  input wire rel_opt;
  input wire [ROW_BEATS_W-1:0] rel_beats;

  // ROW CACHE LOOKUP
  output wire lkp_valid;
  input wire lkp_ready;
  output wire [ADDR_W-1:0] lkp_addr;
  output wire [PIECE_BEATS_W-1:0] lkp_beats;
  output wire [TAG_W-1:0] lkp_tag;
  output wire [TABLE_W-1:0] lkp_table;
  output wire [VER_W-1:0] lkp_version;
  output wire [CLASS_W-1:0] lkp_class;
  output wire lkp_nocache;

  // CACHE READS
  input wire iss_valid;
  input wire [ADDR_W-1:0] iss_addr;
  input wire [PIECE_BEATS_W-1:0] iss_beats;
  input wire [ROB_ADDR_W-1:0] iss_start;
  input wire [ROW_W-1:0] iss_row;
  input wire [TAG_W-1:0] iss_tag;
  input wire iss_mshr_valid;
  input wire [RC_MSHR_W-1:0] iss_mshr;
  input wire [RC_LBEAT_W-1:0] iss_lbeat;
  output reg iss_credit;
  input wire [MSHRS-1:0] mshr_merged;
  output reg drp_valid;
  output reg [RC_MSHR_W-1:0] drp_mshr;

  // FILL BEATS AND CACHE BEATS
  output reg fil_valid;
  output reg [RC_MSHR_W-1:0] fil_mshr;
  output reg [RC_LBEAT_W-1:0] fil_lbeat;
  output reg fil_last;
  output wire rwr_next;

  // ROW FENCE
  output wire [ADDR_W-1:0] fnc_next_addr;
  output wire [ADDR_W-1:0] fnc_next_last;
  input wire fnc_stall;
  output reg [FNC_CNT_W-1:0] fnc_passed;
  output reg [FNC_CNT_W-1:0] fnc_delivered;

  genvar tag;

  /* verilator lint_off UNUSEDSIGNAL */
  // The free ID list holds every ID, so it never fills.
  wire fid_in_ready;
  wire [AXI_ID_W:0] fid_level;
  wire [ORQ_ADDR_W:0] oq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // TOKEN INTAKE
  wire sreq_take = sreq_valid && sreq_ready;
  wire sreq_is_row = (sreq_kind == KIND_ROW);
  wire tok_in_ready;
  wire tok_valid;
  wire tok_pop;
  wire [TOK_W-1:0] tok_data;
  wire [KIND_W-1:0] tok_kind;
  wire [ADDR_W-1:0] tok_addr;
  wire [PIECE_BEATS_W-1:0] tok_beats;
  wire tok_row_last;
  wire [TAG_W-1:0] tok_tag;
  wire [BAG_SLOT_W-1:0] tok_slot;
  wire tok_bag_first;
  wire tok_bag_last;
  wire [31:0] tok_weight;
  wire [POS_W-1:0] tok_pos;
  wire [BFLAG_W-1:0] tok_flags;
  wire [TABLE_W-1:0] tok_table;
  wire [VER_W-1:0] tok_version;
  wire [CLASS_W-1:0] tok_class;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the row bounds of the next head go to the fence, and only the fence
  // reads them.
  wire [ADDR_W-1:0] tok_last;
  wire [TOK_W-1:0] tok_next_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sreq_ready = tok_in_ready;
  assign slt_write  = sreq_take && sreq_bag_first;

  // Last byte of the row's last beat, for the fence. A row of a stride of 64
  // bytes or more starts on a beat, and one of a smaller stride lies in one
  // beat, so the row's beats from its first beat cover it. The value is used
  // only for the first piece of a row.
  wire [ADDR_W-BEAT_SHIFT-1:0] sreq_last_beat = sreq_addr[ADDR_W-1:BEAT_SHIFT]
      + {{(ADDR_W - BEAT_SHIFT - ROW_BEATS_W) {1'b0}}, sreq_row_beats} - 1'b1;
  wire [ADDR_W-1:0] sreq_last = {sreq_last_beat, {BEAT_SHIFT{1'b1}}};

  // The queue holds a whole bag of one-piece rows while the ROB is full. Each slice has its
  // own request register in emb_idx, so a full queue holds up only this slice's bags.
  emb_rc_intake #(
      .WIDTH (TOK_W),
      .DEPTH (TOK_DEPTH),
      .ADDR_W(TOK_ADDR_W)
  ) u_tok_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_enable(init_done),
      .in_valid(sreq_take),
      .in_ready(tok_in_ready),
      .in_data({
        sreq_kind,
        sreq_addr,
        sreq_last,
        sreq_beats,
        sreq_row_last,
        sreq_tag,
        sreq_slot,
        sreq_bag_first,
        sreq_bag_last,
        sreq_weight,
        sreq_pos,
        sreq_flags,
        sreq_table,
        sreq_version,
        sreq_class
      }),
      .out_valid(tok_valid),
      .out_ready(tok_pop),
      .out_data(tok_data),
      .next_data(tok_next_data)
  );

  assign {tok_kind, tok_addr, tok_last, tok_beats, tok_row_last, tok_tag, tok_slot, tok_bag_first,
          tok_bag_last, tok_weight, tok_pos, tok_flags, tok_table, tok_version, tok_class} = tok_data;

  // Beats of pieces taken but not yet given ROB space.
  reg [FREE_W-1:0] rd_queued_beats_q;
  wire [FREE_W-1:0] rd_queued_add = (sreq_take && sreq_is_row) ? {{(FREE_W - PIECE_BEATS_W) {1'b0}}, sreq_beats} : {FREE_W{1'b0}};
  wire [FREE_W-1:0] rd_queued_sub;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_queued_beats_q <= {FREE_W{1'b0}};
      slc_free_beats    <= {FREE_W{1'b0}};
    end else begin
      rd_queued_beats_q <= rd_queued_beats_q + rd_queued_add - rd_queued_sub;
      slc_free_beats    <= (rob_free_beats > rd_queued_beats_q) ? rob_free_beats - rd_queued_beats_q : {FREE_W{1'b0}};
    end
  end

  // OPTIMIZER INTAKE
  wire orq_take = orq_valid && orq_ready;
  wire oq_in_ready;
  wire oq_valid;
  wire oq_pop;
  wire [ORQ_W-1:0] oq_data;
  wire [ADDR_W-1:0] oq_addr;
  wire [PIECE_BEATS_W-1:0] oq_beats;
  wire oq_row_last;
  wire [TAG_W-1:0] oq_tag;
  wire [ORQ_ENTRY_W-1:0] oq_entry;
  wire oq_state;

  assign orq_ready = oq_in_ready && init_done;

  emb_fifo #(
      .WIDTH (ORQ_W),
      .DEPTH (ORQ_DEPTH),
      .ADDR_W(ORQ_ADDR_W)
  ) u_orq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (orq_take),
      .in_ready (oq_in_ready),
      .in_data  ({orq_addr, orq_beats, orq_row_last, orq_tag, orq_entry, orq_state}),
      .out_valid(oq_valid),
      .out_ready(oq_pop),
      .out_data (oq_data),
      .level    (oq_level)
  );

  assign {oq_addr, oq_beats, oq_row_last, oq_tag, oq_entry, oq_state} = oq_data;

  // BACKWARD SHARE
  // ROB beats held by optimizer reads, from allocation to delivery. While the
  // slice has forward rows, an optimizer row starts only below the limit, or
  // with none held, so a backward job always keeps one row in the slice.
  // Forward rows already in the ROB count too, because a gap in the forward
  // tokens would otherwise let optimizer rows fill the space they free.
  reg [FREE_W-1:0] rd_opt_beats_q;
  wire opt_room = (rd_opt_beats_q == {FREE_W{1'b0}}) || (rd_opt_beats_q < bwd_read_limit);
  wire fwd_in_rob = ((rob_free_beats + rd_opt_beats_q) != ROB_BEATS[FREE_W-1:0]);

  // SOURCE SELECT
  // Forward rows and optimizer reads take turns row by row while the optimizer
  // is under its share. A forward row held by the fence never blocks optimizer
  // reads, because the write that clears it may wait for one of them.
  reg rd_alc_open_q;  // a row has pieces allocated and its last piece is still to come
  reg rd_alc_opt_q;  // the open row is an optimizer read
  reg rd_opt_turn_q;  // the last row started was forward, so an optimizer read goes next
  wire tok_is_row = (tok_kind == KIND_ROW);
  wire fnc_check_valid = tok_valid && tok_is_row && !rd_alc_open_q;
  wire fwd_fenced = fnc_check_valid && fnc_stall;
  wire fwd_want = tok_valid && !fwd_fenced;
  wire opt_go = fwd_want ? (rd_opt_turn_q && opt_room) : (opt_room || !fwd_in_rob);
  wire sel_opt = rd_alc_open_q ? rd_alc_opt_q : (oq_valid && opt_go);
  wire sel_valid = sel_opt ? oq_valid : tok_valid;
  wire sel_is_row = sel_opt || tok_is_row;
  wire [ADDR_W-1:0] sel_addr = sel_opt ? oq_addr : tok_addr;
  wire [PIECE_BEATS_W-1:0] sel_beats = sel_opt ? oq_beats : tok_beats;
  wire sel_row_last = sel_opt ? oq_row_last : tok_row_last;
  wire [TAG_W-1:0] sel_tag = sel_opt ? oq_tag : tok_tag;

  // ROB ALLOCATION
  wire alc_beats_ok = ({{(FREE_W - PIECE_BEATS_W) {1'b0}}, sel_beats} <= rob_free_beats);
  wire alc_rows_ok = rd_alc_open_q || (rob_free_rows != {(ROW_W + 1) {1'b0}});

  // The fence answers from a flop for the token that heads the queue in the
  // next cycle. Only the first piece of a forward row heeds the answer.
  assign fnc_next_addr = tok_next_data[TOK_W-KIND_W-1-:ADDR_W];
  assign fnc_next_last = tok_next_data[TOK_W-KIND_W-ADDR_W-1-:ADDR_W];

  assign alc_valid = sel_valid && alc_rows_ok && (sel_opt || !fwd_fenced)
                     && (!sel_is_row || (alc_beats_ok && lkp_ready));
  assign tok_pop = alc_valid && !sel_opt;
  assign oq_pop = alc_valid && sel_opt;
  assign alc_kind = sel_opt ? KIND_ROW : tok_kind;
  assign alc_first = !rd_alc_open_q;
  assign alc_last = sel_row_last || !sel_is_row;
  assign alc_beats = sel_is_row ? sel_beats : {PIECE_BEATS_W{1'b0}};
  assign alc_offset = {{(6 - BEAT_SHIFT) {1'b0}}, sel_addr[BEAT_SHIFT-1:0]};
  assign alc_tag = sel_tag;
  assign alc_slot = tok_slot;
  assign alc_bag_first = tok_bag_first;
  assign alc_bag_last = tok_bag_last;
  assign alc_weight = tok_weight;
  assign alc_pos = tok_pos;
  assign alc_flags = tok_flags;
  assign alc_opt = sel_opt;
  assign alc_entry = oq_entry;
  assign alc_state = oq_state;
  assign rd_queued_sub = tok_pop ? {{(FREE_W - PIECE_BEATS_W) {1'b0}}, alc_beats} : {FREE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_alc_open_q <= 1'b0;
      rd_alc_opt_q  <= 1'b0;
      rd_opt_turn_q <= 1'b0;
    end else if (alc_valid) begin
      rd_alc_open_q <= !alc_last;
      rd_alc_opt_q  <= sel_opt;
      if (alc_first) begin
        rd_opt_turn_q <= !sel_opt;
      end
    end
  end

  wire [FREE_W-1:0] opt_alc_beats = (alc_valid && sel_opt) ? {{(FREE_W - PIECE_BEATS_W) {1'b0}}, alc_beats} : {FREE_W{1'b0}};
  wire [FREE_W-1:0] opt_rel_beats = (rel_valid && rel_opt) ? {{(FREE_W - ROW_BEATS_W) {1'b0}}, rel_beats} : {FREE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_opt_beats_q <= {FREE_W{1'b0}};
    end else begin
      rd_opt_beats_q <= rd_opt_beats_q + opt_alc_beats - opt_rel_beats;
    end
  end

  // CACHE LOOKUP
  // Optimizer reads go through the lookup pipeline only to keep their place in
  // the issue order. They never hit, merge or allocate.
  assign lkp_valid   = alc_valid && sel_is_row;
  assign lkp_nocache = sel_opt;
  assign lkp_addr    = sel_addr;
  assign lkp_beats   = sel_beats;
  assign lkp_tag     = sel_tag;
  assign lkp_table   = tok_table;
  assign lkp_version = tok_version;
  assign lkp_class   = tok_class;

  // FENCE COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fnc_passed    <= {FNC_CNT_W{1'b0}};
      fnc_delivered <= {FNC_CNT_W{1'b0}};
    end else begin
      if (lkp_valid && alc_first && !sel_opt) begin
        fnc_passed <= fnc_passed + 1'b1;
      end
      if (rel_valid && rel_row) begin
        fnc_delivered <= fnc_delivered + 1'b1;
      end
    end
  end

  // ISSUE QUEUE
  // emb_rc sends every read it decides from a flop and holds a credit for each
  // entry, so the queue never overflows. A read that finds the queue empty is
  // offered to the AR arbiter in the cycle it arrives.
  /* verilator lint_off UNUSEDSIGNAL */
  // Credits keep the queue from filling.
  wire isq_in_ready;
  wire [ISSQ_ADDR_W:0] isq_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire isq_valid;
  wire [ISS_W-1:0] isq_data;
  wire head_pop;
  wire head_valid = isq_valid || iss_valid;
  wire head_direct = !isq_valid && iss_valid;
  wire [ISS_W-1:0] iss_data = {iss_addr, iss_beats, iss_start, iss_row, iss_tag, iss_mshr_valid, iss_mshr, iss_lbeat};
  wire [ADDR_W-1:0] head_addr;
  wire [PIECE_BEATS_W-1:0] head_beats;
  wire [ROB_ADDR_W-1:0] head_start;
  wire [ROW_W-1:0] head_row;
  wire [TAG_W-1:0] head_tag;
  wire head_mshr_valid;
  wire [RC_MSHR_W-1:0] head_mshr;
  wire [RC_LBEAT_W-1:0] head_lbeat;

  emb_fifo #(
      .WIDTH (ISS_W),
      .DEPTH (RC_ISSQ),
      .ADDR_W(ISSQ_ADDR_W)
  ) u_iss_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (iss_valid && !(head_direct && head_pop)),
      .in_ready (isq_in_ready),
      .in_data  (iss_data),
      .out_valid(isq_valid),
      .out_ready(head_pop && isq_valid),
      .out_data (isq_data),
      .level    (isq_level)
  );

  assign {head_addr, head_beats, head_start, head_row, head_tag, head_mshr_valid, head_mshr, head_lbeat} =
      isq_valid ? isq_data : iss_data;

  // Pieces of a cancelled job are dropped here, before they take an ID. A piece
  // whose MSHR already has merged pieces is read, because they wait for its
  // fill. The merged flags are emb_rc's own flops, and merges into an MSHR stop
  // in the cycle its tag is cancelled, so the drop sees every merge.
  wire head_cancel = cq_cancel[head_tag] && !(head_mshr_valid && mshr_merged[head_mshr]);
  wire head_drop = head_valid && head_cancel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnl_valid  <= 1'b0;
      cnl_row    <= {ROW_W{1'b0}};
      cnl_beats  <= {PIECE_BEATS_W{1'b0}};
      cnl_abort  <= 1'b0;
      drp_valid  <= 1'b0;
      drp_mshr   <= {RC_MSHR_W{1'b0}};
      iss_credit <= 1'b0;
    end else begin
      cnl_valid  <= head_drop;
      drp_valid  <= head_drop && head_mshr_valid;
      iss_credit <= head_pop;
      if (head_drop) begin
        cnl_row   <= head_row;
        cnl_beats <= head_beats;
        cnl_abort <= cq_cancel_abort[head_tag];
        drp_mshr  <= head_mshr;
      end
    end
  end

  // FREE ID LIST
  // The list is filled with every row ID during the initialization sweep.
  reg  [ID_CNT_W-1:0] rd_fill_q;
  wire                rd_fill_active = (rd_fill_q != ROW_IDS[ID_CNT_W-1:0]);
  wire                fid_valid;
  wire                fid_pop;
  wire [AXI_ID_W-1:0] fid_head;
  reg                 r0_valid;
  reg  [AXI_ID_W-1:0] r0_id;
  reg  [  DATA_W-1:0] r0_data;
  reg  [         1:0] r0_resp;
  reg                 r0_last;
  wire                r0_ctrl = CTRL_PORT && (r0_id >= CTRL_ID_BASE);
  wire                r0_row = r0_valid && !r0_ctrl;
  wire                fid_push = rd_fill_active || (r0_row && r0_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fill_q <= {ID_CNT_W{1'b0}};
    end else if (rd_fill_active) begin
      rd_fill_q <= rd_fill_q + 1'b1;
    end
  end

  emb_fifo #(
      .WIDTH (AXI_ID_W),
      .DEPTH (NUM_IDS),
      .ADDR_W(AXI_ID_W)
  ) u_fid_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fid_push),
      .in_ready (fid_in_ready),
      .in_data  (rd_fill_active ? rd_fill_q[AXI_ID_W-1:0] : r0_id),
      .out_valid(fid_valid),
      .out_ready(fid_pop),
      .out_data (fid_head),
      .level    (fid_level)
  );

  // AR ARBITRATION
  wire [1:0] ar_req;
  wire [1:0] ar_grant;
  wire       ar_free = !m_axi_arvalid || m_axi_arready;
  wire       ar_load = ar_free && (|ar_req);
  wire       row_take = ar_load && ar_grant[0];
  wire       crd_take = ar_load && ar_grant[1];

  assign ar_req[0] = init_done && !rd_fill_active && head_valid && !head_cancel && fid_valid;
  assign ar_req[1] = CTRL_PORT && init_done && crd_req_valid;
  assign head_pop = head_drop || row_take;
  assign fid_pop = row_take;
  assign crd_req_ready = CTRL_PORT && ar_free && ar_grant[1];

  emb_rr_arb #(
      .N(2)
  ) u_ar_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ar_req),
      .take (ar_load),
      .grant(ar_grant)
  );

  // AR REGISTER
  assign m_axi_arsize  = AXI_SIZE[2:0];
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_arid    <= {AXI_ID_W{1'b0}};
      m_axi_araddr  <= {ADDR_W{1'b0}};
      m_axi_arlen   <= {AXI_LEN_W{1'b0}};
    end else if (ar_free) begin
      m_axi_arvalid <= ar_load;
      if (row_take) begin
        m_axi_arid   <= fid_head;
        m_axi_araddr <= head_addr;
        m_axi_arlen  <= {{(AXI_LEN_W - PIECE_BEATS_W) {1'b0}}, head_beats - 1'b1};
      end else if (crd_take) begin
        m_axi_arid   <= CTRL_ID_BASE | {{(AXI_ID_W - CTRL_ID_W) {1'b0}}, crd_req_id};
        m_axi_araddr <= crd_req_addr;
        m_axi_arlen  <= crd_req_len;
      end
    end
  end

  // ID TABLE
  // Next ROB beat and row of every outstanding row read, written at issue.
  reg [ROB_ADDR_W-1:0] id_beat_q [0:NUM_IDS-1];
  reg [     ROW_W-1:0] id_row_q  [0:NUM_IDS-1];
  reg                  id_fill_q [0:NUM_IDS-1];
  reg [ RC_MSHR_W-1:0] id_mshr_q [0:NUM_IDS-1];
  reg [RC_LBEAT_W-1:0] id_lbeat_q[0:NUM_IDS-1];

  always @(posedge clk) begin
    if (row_take) begin
      id_beat_q[fid_head]  <= head_start;
      id_row_q[fid_head]   <= head_row;
      id_fill_q[fid_head]  <= head_mshr_valid;
      id_mshr_q[fid_head]  <= head_mshr;
      id_lbeat_q[fid_head] <= head_lbeat;
    end
    if (r0_row) begin
      id_beat_q[r0_id]  <= id_beat_q[r0_id] + 1'b1;
      id_lbeat_q[r0_id] <= id_lbeat_q[r0_id] + 1'b1;
    end
  end

  // R INTAKE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
      r0_valid     <= 1'b0;
      r0_id        <= {AXI_ID_W{1'b0}};
      r0_resp      <= 2'b00;
      r0_last      <= 1'b0;
    end else begin
      m_axi_rready <= init_done;
      r0_valid     <= m_axi_rvalid && m_axi_rready;
      if (m_axi_rvalid && m_axi_rready) begin
        r0_id   <= m_axi_rid;
        r0_resp <= m_axi_rresp;
        r0_last <= m_axi_rlast;
      end
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r0_data <= m_axi_rdata;
    end
  end

  // ROB WRITE REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rwr_valid <= 1'b0;
      rwr_addr  <= {ROB_ADDR_W{1'b0}};
      rwr_row   <= {ROW_W{1'b0}};
      rwr_resp  <= 2'b00;
      fil_valid <= 1'b0;
      fil_mshr  <= {RC_MSHR_W{1'b0}};
      fil_lbeat <= {RC_LBEAT_W{1'b0}};
      fil_last  <= 1'b0;
    end else begin
      rwr_valid <= r0_row;
      fil_valid <= r0_row && id_fill_q[r0_id];
      if (r0_row) begin
        rwr_addr  <= id_beat_q[r0_id];
        rwr_row   <= id_row_q[r0_id];
        rwr_resp  <= r0_resp;
        fil_mshr  <= id_mshr_q[r0_id];
        fil_lbeat <= id_lbeat_q[r0_id];
        fil_last  <= r0_last;
      end
    end
  end

  always @(posedge clk) begin
    if (r0_row) begin
      rwr_data <= r0_data;
    end
  end

  // An R beat owns the ROB write port, and the cache only writes in the cycles it leaves.
  assign rwr_next = r0_row;

  // CONTROL RETURNS
  generate
    if (CTRL_PORT) begin : g_crd_ret
      assign crd_ret_valid = r0_valid && r0_ctrl;
      assign crd_ret_id    = r0_id[CTRL_ID_W-1:0];
      assign crd_ret_data  = r0_data;
      assign crd_ret_resp  = r0_resp;
      assign crd_ret_last  = r0_last;
    end else begin : g_no_crd_ret
      assign crd_ret_valid = 1'b0;
      assign crd_ret_id    = {CTRL_ID_W{1'b0}};
      assign crd_ret_data  = {DATA_W{1'b0}};
      assign crd_ret_resp  = 2'b00;
      assign crd_ret_last  = 1'b0;
    end
  endgenerate

  // TAG BUSY
  // A row counts from its first token, or the first piece of an optimizer read,
  // until emb_rob has delivered it.
  reg sreq_row_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sreq_row_open_q <= 1'b0;
    end else if (sreq_take) begin
      sreq_row_open_q <= sreq_is_row && !sreq_row_last;
    end
  end

  generate
    for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin : g_tag_busy
      reg  [BUSY_W-1:0] busy_rows_q;
      wire              busy_fwd = sreq_take && !sreq_row_open_q && (sreq_tag == tag);
      wire              busy_opt = orq_take && orq_row_first && (orq_tag == tag);
      wire              busy_dec = rel_valid && (rel_tag == tag);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_rows_q <= {BUSY_W{1'b0}};
        end else begin
          busy_rows_q <= busy_rows_q + {{(BUSY_W - 1) {1'b0}}, busy_fwd} + {{(BUSY_W - 1) {1'b0}}, busy_opt}
                       - {{(BUSY_W - 1) {1'b0}}, busy_dec};
        end
      end

      assign rd_tag_busy[tag] = (busy_rows_q != {BUSY_W{1'b0}}) || busy_fwd || busy_opt;
    end
  endgenerate

endmodule
