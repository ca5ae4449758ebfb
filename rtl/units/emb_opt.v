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
    inv_ready,
    wfn_set_valid,
    wfn_set_entry,
    wfn_set_addr,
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
  localparam KEY_W = TABLE_W + 32;
  localparam LANE_SHIFT = BEAT_SHIFT - 2;  // log2 of FP32 elements per beat
  localparam BUF_ADDR_W = (NUM_PORTS == 1) ? 9 : 8;
  localparam BUF_BEATS = 1 << BUF_ADDR_W;
  localparam RECIP_LATENCY = 27;
  localparam REQ_ADDR_W = 3;
  localparam ORDER_ADDR_W = 6;
  localparam INV_DEPTH = 8;
  localparam INV_ADDR_W = 3;
  localparam INV_W = ENTRY_W + TABLE_W + VER_W + ADDR_W + BYTES_W;
  localparam EV_DEPTH = 4;
  localparam EV_ADDR_W = 2;
  localparam EV_W = ERR_CODE_W + TAG_W + TID_W + BAG_W + POS_W + 1;
  localparam REC_W = ADDR_W + ADDR_W;
  localparam COUNT_W = 7;
  localparam SLOT_W = 6;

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
  output reg inv_valid;
  output reg [TABLE_W-1:0] inv_table;
  output reg [VER_W-1:0] inv_version;
  output reg [ADDR_W-1:0] inv_addr;
  output reg [BYTES_W-1:0] inv_bytes;
  input wire [NUM_PORTS-1:0] inv_ready;

  // ROW FENCE
  output reg wfn_set_valid;
  output reg [ENTRY_W-1:0] wfn_set_entry;
  output reg [ADDR_W-1:0] wfn_set_addr;
  output reg wfn_clr_valid;
  output reg [ENTRY_W-1:0] wfn_clr_entry;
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

  genvar p;
  genvar t;
  integer i;
  integer k;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_line  <= {(RECIP_LATENCY * (TAG_W + 1)) {1'b0}};
      job_ready_q <= {NUM_TAGS{1'b0}};
    end else begin
      recip_line <= {recip_line[(RECIP_LATENCY-1)*(TAG_W+1)-1:0], snoop, bdsp_tag};
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        if (snoop && (bdsp_tag == i[TAG_W-1:0])) begin
          job_ready_q[i] <= 1'b0;
        end else if (recip_valid && (recip_tag == i[TAG_W-1:0])) begin
          job_ready_q[i] <= 1'b1;
        end
      end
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

  // HAZARD TABLE
  reg  [           ENTRIES-1:0] ent_valid_q;
  reg  [     ENTRIES*KEY_W-1:0] ent_key_q;
  reg  [     ENTRIES*TAG_W-1:0] ent_tag_q;
  reg  [ENTRIES*BUF_ADDR_W-1:0] ent_base_q;
  reg  [           ENTRIES-1:0] ent_grad_q;  // gradient beats written
  reg  [           ENTRIES-1:0] ent_row_q;  // row read delivered
  reg  [           ENTRIES-1:0] ent_step_pend_q;  // state read delivered, step not started
  reg  [           ENTRIES-1:0] ent_step_q;  // step size computed
  reg  [           ENTRIES-1:0] ent_rerr_q;  // a read failed
  reg  [         ENTRIES*2-1:0] ent_resp_q;  // response of the first failed read
  reg  [           ENTRIES-1:0] ent_cut_q;
  reg  [           ENTRIES-1:0] ent_inv_q;  // invalidated in every slice
  reg  [           ENTRIES-1:0] ent_drained_q;  // forward rows ahead of the fence delivered
  reg  [           ENTRIES-1:0] ent_done_q;  // written or discarded, ready to release
  reg  [           ENTRIES-1:0] ent_log_q;  // release logs a read error
  reg  [           ENTRIES-1:0] ent_werr_q;  // a write failed
  reg  [        ENTRIES*32-1:0] ent_state_value_q;
  reg  [           ENTRIES-1:0] ent_tail_q;  // youngest update of its row
  reg  [           ENTRIES-1:0] ent_chain_q;  // an update of the same row waits behind it
  reg  [   ENTRIES*ENTRY_W-1:0] ent_next_q;  // the entry that waits
  reg  [           ENTRIES-1:0] ent_launch_q;  // ready to read, its predecessor is released
  reg  [    ENTRIES*SLOT_W-1:0] ent_slot_q;  // buffer slot of its port

  // Release of the entry leaving this cycle, declared here for the chain check
  wire                          rel_take;
  reg  [           ENTRY_W-1:0] rel_entry;

  // ADMISSION
  reg                           hdr_valid_q;
  reg  [             TAG_W-1:0] hdr_tag_q;
  reg  [                  31:0] hdr_row_q;
  reg  [             BAG_W-1:0] hdr_bag_q;
  reg  [             POS_W-1:0] hdr_pos_q;
  reg  [                  31:0] hdr_sumsq_q;
  reg                           open_q;  // gradient beats of the admitted row follow
  reg                           drop_q;  // gradient beats of a cancelled row follow
  reg  [             TAG_W-1:0] drop_tag_q;
  reg  [            PORT_W-1:0] open_port_q;
  reg  [        BUF_ADDR_W-1:0] open_ptr_q;
  reg  [           ENTRY_W-1:0] open_entry_q;

  wire [             KEY_W-1:0] hdr_key = {job_table_q[hdr_tag_q*TABLE_W+:TABLE_W], hdr_row_q};
  wire [          GBEATS_W-1:0] hdr_gbeats = job_gbeats_q[hdr_tag_q*GBEATS_W+:GBEATS_W];
  wire [            PORT_W-1:0] hdr_port;
  wire [           ENTRIES-1:0] hdr_match;
  reg  [           ENTRY_W-1:0] hdr_prev;
  reg  [           ENTRY_W-1:0] free_entry;
  wire                          free_any = !(&ent_valid_q);

  // Port of a row, a fold of its index
  function [PORT_W-1:0] row_port;
    input [31:0] row;
    integer bit_index;
    begin
      row_port = {PORT_W{1'b0}};
      if (NUM_PORTS > 1) begin
        for (bit_index = 0; bit_index < 32; bit_index = bit_index + PORT_W) begin
          row_port = row_port ^ row[bit_index+:PORT_W];
        end
      end
    end
  endfunction

  assign hdr_port = row_port(hdr_row_q);

  // An update of a row that is still in flight is admitted behind the
  // youngest one, so the rows that follow it are not held up.
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_match
      assign hdr_match[e] = ent_valid_q[e] && ent_tail_q[e]
          && (ent_key_q[e*KEY_W+:KEY_W] == hdr_key);
    end
  endgenerate

  always @(*) begin
    free_entry = {ENTRY_W{1'b0}};
    hdr_prev   = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!ent_valid_q[i]) free_entry = i[ENTRY_W-1:0];
      if (hdr_match[i]) hdr_prev = i[ENTRY_W-1:0];
    end
  end

  // A predecessor that leaves in the admission cycle no longer holds the row.
  wire hdr_park = (|hdr_match) && !(rel_take && (rel_entry == hdr_prev));

  // Per-port buffer ring, reserved at admission
  localparam END_W = BUF_ADDR_W + 1;
  localparam SLOTS = 1 << SLOT_W;
  wire [NUM_PORTS*END_W-1:0] buf_tail;
  wire [NUM_PORTS*END_W-1:0] buf_head;
  wire [BUF_ADDR_W:0] hdr_used = buf_tail[hdr_port*END_W+:END_W] - buf_head[hdr_port*END_W+:END_W];
  wire hdr_buf_room = ({1'b0, hdr_used} + {{(BUF_ADDR_W + 2 - GBEATS_W) {1'b0}}, hdr_gbeats})
      <= BUF_BEATS[BUF_ADDR_W+1:0];
  wire [NUM_PORTS*(SLOT_W+1)-1:0] slot_tail;
  wire [NUM_PORTS*(SLOT_W+1)-1:0] slot_head;
  wire [SLOT_W:0] hdr_slots = slot_tail[hdr_port*(SLOT_W+1)+:SLOT_W+1]
      - slot_head[hdr_port*(SLOT_W+1)+:SLOT_W+1];
  wire hdr_slot_room = !hdr_slots[SLOT_W];

  // Every admission and launch goes through the address stages to the read
  // and invalidation queues, which count the stages as taken.
  wire [NUM_PORTS*(REQ_ADDR_W+1)-1:0] rd_level;
  wire [INV_ADDR_W:0] inv_level;
  reg [1:0] ad_pending;
  wire hdr_req_room = (rd_level[hdr_port*(REQ_ADDR_W+1)+:REQ_ADDR_W+1] + {2'b00, ad_pending}) < 4'd8;
  wire inv_room = ({1'b0, inv_level} + {2'b00, ad_pending}) < INV_DEPTH;
  wire hdr_cancel = cq_cancel[hdr_tag_q];
  wire hdr_drop = hdr_valid_q && hdr_cancel;
  wire admit = hdr_valid_q && !hdr_cancel && job_ready_q[hdr_tag_q] && free_any && hdr_buf_room
      && hdr_slot_room && hdr_req_room && inv_room;
  wire admit_go = admit && !hdr_park;

  // LAUNCH
  // A waiting update starts its read once its predecessor is released. New
  // admissions go first, and they come at most every other cycle.
  reg [ENTRY_W-1:0] launch_entry;
  wire [TAG_W-1:0] launch_tag = ent_tag_q[launch_entry*TAG_W+:TAG_W];
  wire [31:0] launch_row = ent_key_q[launch_entry*KEY_W+:32];
  wire [PORT_W-1:0] launch_port = row_port(launch_row);
  wire launch_req_room = (rd_level[launch_port*(REQ_ADDR_W+1)+:REQ_ADDR_W+1] + {2'b00, ad_pending})
      < 4'd8;
  wire launch = (|ent_launch_q) && !admit && launch_req_room && inv_room;

  always @(*) begin
    launch_entry = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (ent_launch_q[i]) launch_entry = i[ENTRY_W-1:0];
    end
  end

  // The first gradient beat is taken in the admission cycle.
  wire in_beats = open_q || drop_q;
  assign bop_ready = in_beats || !hdr_valid_q || admit;
  wire bop_take = bop_valid && bop_ready;
  wire bop_take_head = bop_take && !in_beats && !hdr_valid_q && bop_head;
  wire grad_write = bop_take && (open_q || admit);
  wire [PORT_W-1:0] grad_port = open_q ? open_port_q : hdr_port;
  wire [BUF_ADDR_W-1:0] grad_addr = open_q ? open_ptr_q : buf_tail[hdr_port*END_W+:BUF_ADDR_W];
  wire [ENTRY_W-1:0] grad_entry = open_q ? open_entry_q : free_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q  <= 1'b0;
      hdr_tag_q    <= {TAG_W{1'b0}};
      hdr_row_q    <= 32'd0;
      hdr_bag_q    <= {BAG_W{1'b0}};
      hdr_pos_q    <= {POS_W{1'b0}};
      hdr_sumsq_q  <= 32'd0;
      open_q       <= 1'b0;
      drop_q       <= 1'b0;
      drop_tag_q   <= {TAG_W{1'b0}};
      open_port_q  <= {PORT_W{1'b0}};
      open_ptr_q   <= {BUF_ADDR_W{1'b0}};
      open_entry_q <= {ENTRY_W{1'b0}};
    end else begin
      if (bop_take_head) begin
        hdr_valid_q <= 1'b1;
        hdr_tag_q   <= bop_tag;
        hdr_row_q   <= bop_row;
        hdr_bag_q   <= bop_bag;
        hdr_pos_q   <= bop_pos;
        hdr_sumsq_q <= bop_sumsq;
      end else if (admit || hdr_drop) begin
        hdr_valid_q <= 1'b0;
      end

      if (admit) begin
        open_q       <= !(bop_take && bop_last);
        open_port_q  <= hdr_port;
        open_ptr_q   <= grad_addr + {{(BUF_ADDR_W - 1) {1'b0}}, bop_take};
        open_entry_q <= free_entry;
      end else if (grad_write) begin
        open_ptr_q <= open_ptr_q + 1'b1;
        if (bop_last) begin
          open_q <= 1'b0;
        end
      end

      if (hdr_drop) begin
        drop_q     <= 1'b1;
        drop_tag_q <= hdr_tag_q;
      end else if (bop_take && drop_q && bop_last) begin
        drop_q <= 1'b0;
      end
    end
  end

  // ADDRESS STAGES
  reg                    ad0_valid_q;
  reg  [    ENTRY_W-1:0] ad0_entry_q;
  reg  [      TAG_W-1:0] ad0_tag_q;
  reg  [           31:0] ad0_row_q;
  reg  [     PORT_W-1:0] ad0_port_q;
  reg                    ad1_valid_q;
  reg  [    ENTRY_W-1:0] ad1_entry_q;
  reg  [      TAG_W-1:0] ad1_tag_q;
  reg  [           31:0] ad1_row_q;
  reg  [     PORT_W-1:0] ad1_port_q;
  reg  [16+STRIDE_W-1:0] ad1_low_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Row addresses wrap at 2^48.
  reg  [16+STRIDE_W-1:0] ad1_high_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                    ad2_valid_q;
  reg  [    ENTRY_W-1:0] ad2_entry_q;
  reg  [      TAG_W-1:0] ad2_tag_q;
  reg  [     PORT_W-1:0] ad2_port_q;
  reg  [     ADDR_W-1:0] ad2_addr_q;
  reg  [     ADDR_W-1:0] ad2_state_addr_q;
  wire [   STRIDE_W-1:0] ad0_stride = job_stride_q[ad0_tag_q*STRIDE_W+:STRIDE_W];

  always @(*) begin
    ad_pending = {1'b0, ad0_valid_q} + {1'b0, ad1_valid_q} + {1'b0, ad2_valid_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad0_valid_q <= 1'b0;
      ad1_valid_q <= 1'b0;
      ad2_valid_q <= 1'b0;
    end else begin
      ad0_valid_q <= admit_go || launch;
      ad1_valid_q <= ad0_valid_q;
      ad2_valid_q <= ad1_valid_q;
    end
  end

  always @(posedge clk) begin
    ad0_entry_q <= admit ? free_entry : launch_entry;
    ad0_tag_q <= admit ? hdr_tag_q : launch_tag;
    ad0_row_q <= admit ? hdr_row_q : launch_row;
    ad0_port_q <= admit ? hdr_port : launch_port;
    ad1_entry_q <= ad0_entry_q;
    ad1_tag_q <= ad0_tag_q;
    ad1_row_q <= ad0_row_q;
    ad1_port_q <= ad0_port_q;
    ad1_low_q <= ad0_row_q[15:0] * ad0_stride;
    ad1_high_q <= ad0_row_q[31:16] * ad0_stride;
    ad2_entry_q <= ad1_entry_q;
    ad2_tag_q <= ad1_tag_q;
    ad2_port_q <= ad1_port_q;
    ad2_addr_q       <= job_base_q[ad1_tag_q*ADDR_W+:ADDR_W]
        + {{(ADDR_W - 16 - STRIDE_W) {1'b0}}, ad1_low_q}
        + {ad1_high_q[ADDR_W-17:0], 16'd0};
    ad2_state_addr_q <= job_state_base_q[ad1_tag_q*ADDR_W+:ADDR_W]
        + {{(ADDR_W - 34) {1'b0}}, ad1_row_q, 2'b00};
  end

  // Row record for the write and the error log
  wire [REC_W-1:0] rec_rd_data;
  wire [31:0] sumsq_rd_data;
  wire [BAG_W+POS_W-1:0] log_rd_data;
  reg [ENTRY_W-1:0] sel_entry;
  reg [ENTRY_W-1:0] st_pick;

  emb_ram_1r1w #(
      .WIDTH (REC_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_records (
      .clk    (clk),
      .wr_en  (ad2_valid_q),
      .wr_addr(ad2_entry_q),
      .wr_data({ad2_addr_q, ad2_state_addr_q}),
      .rd_en  (1'b1),
      .rd_addr(sel_entry),
      .rd_data(rec_rd_data)
  );

  emb_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_sumsq (
      .clk    (clk),
      .wr_en  (admit),
      .wr_addr(free_entry),
      .wr_data(hdr_sumsq_q),
      .rd_en  (1'b1),
      .rd_addr(st_pick),
      .rd_data(sumsq_rd_data)
  );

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

  // ADAGRAD STEP
  // The step size of a row is computed as soon as its state word arrives,
  // one row per cycle, so it is ready when the row itself is delivered.
  reg                st_valid_q;
  reg  [ENTRY_W-1:0] st_entry_q;
  reg  [  TAG_W-1:0] st_tag_q;
  reg  [       31:0] st_state_q;
  wire               st_out_valid;
  wire [ENTRY_W-1:0] st_out_entry;
  wire [       31:0] st_out_coef;
  wire [       31:0] st_out_state;
  wire [       63:0] step_rd_data;

  always @(*) begin
    st_pick = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (ent_step_pend_q[i]) st_pick = i[ENTRY_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= 1'b0;
    end else begin
      st_valid_q <= |ent_step_pend_q;
    end
  end

  always @(posedge clk) begin
    st_entry_q <= st_pick;
    st_tag_q   <= ent_tag_q[st_pick*TAG_W+:TAG_W];
    st_state_q <= ent_state_value_q[st_pick*32+:32];
  end

  emb_opt_step u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (st_valid_q),
      .in_entry  (st_entry_q),
      .in_state  (st_state_q),
      .in_sumsq  (sumsq_rd_data),
      .in_inv_dim(job_inv_dim_q[st_tag_q*32+:32]),
      .in_eps    (job_eps_q[st_tag_q*32+:32]),
      .in_lr     (job_lr_q[st_tag_q*32+:32]),
      .out_valid (st_out_valid),
      .out_entry (st_out_entry),
      .out_coef  (st_out_coef),
      .out_state (st_out_state)
  );

  emb_ram_1r1w #(
      .WIDTH (64),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_steps (
      .clk    (clk),
      .wr_en  (st_out_valid),
      .wr_addr(st_out_entry),
      .wr_data({st_out_coef, st_out_state}),
      .rd_en  (1'b1),
      .rd_addr(sel_entry),
      .rd_data(step_rd_data)
  );

  // READ ISSUE
  wire [NUM_PORTS*ENTRY_W-1:0] ord_head;
  wire [NUM_PORTS-1:0] ord_valid;
  wire [NUM_PORTS-1:0] ord_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each order queue has a place for every entry.
  wire [NUM_PORTS-1:0] ord_room_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire [ORDER_ADDR_W:0] ord_level_unused;

      emb_opt_rd u_rd (
          .clk           (clk),
          .rst_n         (rst_n),
          .req_push      (ad2_valid_q && (ad2_port_q == p[PORT_W-1:0])),
          .req_entry     (ad2_entry_q),
          .req_tag       (ad2_tag_q),
          .req_addr      (ad2_addr_q),
          .req_bytes     (job_bytes_q[ad2_tag_q*BYTES_W+:BYTES_W]),
          .req_state     (job_adagrad_q[ad2_tag_q]),
          .req_state_addr(ad2_state_addr_q),
          .req_level     (rd_level[p*(REQ_ADDR_W+1)+:REQ_ADDR_W+1]),
          .orq_valid     (orq_valid[p]),
          .orq_ready     (orq_ready[p]),
          .orq_addr      (orq_addr[p*ADDR_W+:ADDR_W]),
          .orq_beats     (orq_beats[p*PIECE_BEATS_W+:PIECE_BEATS_W]),
          .orq_row_first (orq_row_first[p]),
          .orq_row_last  (orq_row_last[p]),
          .orq_tag       (orq_tag[p*TAG_W+:TAG_W]),
          .orq_entry     (orq_entry[p*ENTRY_W+:ENTRY_W]),
          .orq_state     (orq_state[p])
      );

      // Rows of one port are delivered in read order, so one queue per port
      // holds the order in which they are updated.
      emb_fifo #(
          .WIDTH (ENTRY_W),
          .DEPTH (ENTRIES),
          .ADDR_W(ORDER_ADDR_W)
      ) u_order (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (ad2_valid_q && (ad2_port_q == p[PORT_W-1:0])),
          .in_ready (ord_room_unused[p]),
          .in_data  (ad2_entry_q),
          .out_valid(ord_valid[p]),
          .out_ready(ord_pop[p]),
          .out_data (ord_head[p*ENTRY_W+:ENTRY_W]),
          .level    (ord_level_unused)
      );
    end
  endgenerate

  // DELIVERIES
  // Deliveries are registered, then written to the row buffer of their port.
  reg [NUM_PORTS-1:0] dl_valid_q;
  reg [NUM_PORTS*DATA_W-1:0] dl_data_q;
  reg [NUM_PORTS*ENTRY_W-1:0] dl_entry_q;
  reg [NUM_PORTS-1:0] dl_state_q;
  reg [NUM_PORTS-1:0] dl_first_q;
  reg [NUM_PORTS-1:0] dl_last_q;
  reg [NUM_PORTS*6-1:0] dl_offset_q;
  reg [NUM_PORTS*2-1:0] dl_resp_q;
  reg [NUM_PORTS-1:0] dl_cut_q;
  reg [NUM_PORTS*BUF_ADDR_W-1:0] dl_count_q;
  reg [NUM_PORTS-1:0] row_wr_en;
  reg [NUM_PORTS*BUF_ADDR_W-1:0] row_wr_addr;
  reg [NUM_PORTS*DATA_W-1:0] row_wr_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_valid_q <= {NUM_PORTS{1'b0}};
      dl_count_q <= {(NUM_PORTS * BUF_ADDR_W) {1'b0}};
    end else begin
      dl_valid_q <= odl_valid;
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        if (dl_valid_q[i] && !dl_state_q[i]) begin
          dl_count_q[i*BUF_ADDR_W+:BUF_ADDR_W] <= dl_first_q[i] ? {{(BUF_ADDR_W - 1) {1'b0}}, 1'b1}
              : dl_count_q[i*BUF_ADDR_W+:BUF_ADDR_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    dl_data_q   <= odl_data;
    dl_entry_q  <= odl_entry;
    dl_state_q  <= odl_state;
    dl_first_q  <= odl_first;
    dl_last_q   <= odl_last;
    dl_offset_q <= odl_offset;
    dl_resp_q   <= odl_resp;
    dl_cut_q    <= odl_cut;
  end

  // A row shorter than a beat may start inside it, and is moved to byte 0.
  always @(*) begin
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      row_wr_en[i] = dl_valid_q[i] && !dl_state_q[i] && (dl_resp_q[i*2+:2] == RESP_OKAY)
          && !dl_cut_q[i];
      row_wr_addr[i*BUF_ADDR_W+:BUF_ADDR_W] = ent_base_q[dl_entry_q[i*ENTRY_W+:ENTRY_W]*BUF_ADDR_W+:BUF_ADDR_W]
          + (dl_first_q[i] ? {BUF_ADDR_W{1'b0}} : dl_count_q[i*BUF_ADDR_W+:BUF_ADDR_W]);
      row_wr_data[i*DATA_W+:DATA_W] = dl_first_q[i]
          ? dl_data_q[i*DATA_W+:DATA_W] >> {dl_offset_q[i*6+:BEAT_SHIFT], 3'b000}
          : dl_data_q[i*DATA_W+:DATA_W];
    end
  end

  // INVALIDATION
  wire                 invq_valid;
  wire                 invq_pop;
  wire [    INV_W-1:0] invq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Admission counts the queue level, so a push always finds room.
  wire                 invq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  ENTRY_W-1:0] inv_entry_q;
  reg  [NUM_PORTS-1:0] inv_got_q;
  reg                  inv_gap_q;
  wire [NUM_PORTS-1:0] inv_got = inv_got_q | inv_ready;
  wire                 inv_complete = inv_valid && (&inv_got);

  emb_fifo #(
      .WIDTH (INV_W),
      .DEPTH (INV_DEPTH),
      .ADDR_W(INV_ADDR_W)
  ) u_inv_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ad2_valid_q),
      .in_ready(invq_in_ready),
      .in_data({
        ad2_entry_q,
        job_table_q[ad2_tag_q*TABLE_W+:TABLE_W],
        job_version_q[ad2_tag_q*VER_W+:VER_W],
        ad2_addr_q,
        job_bytes_q[ad2_tag_q*BYTES_W+:BYTES_W]
      }),
      .out_valid(invq_valid),
      .out_ready(invq_pop),
      .out_data(invq_data),
      .level(inv_level)
  );

  assign invq_pop = invq_valid && !inv_valid && !inv_gap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid   <= 1'b0;
      inv_table   <= {TABLE_W{1'b0}};
      inv_version <= {VER_W{1'b0}};
      inv_addr    <= {ADDR_W{1'b0}};
      inv_bytes   <= {BYTES_W{1'b0}};
      inv_entry_q <= {ENTRY_W{1'b0}};
      inv_got_q   <= {NUM_PORTS{1'b0}};
      inv_gap_q   <= 1'b0;
    end else begin
      inv_gap_q <= inv_complete;
      if (invq_pop) begin
        inv_valid <= 1'b1;
        {inv_entry_q, inv_table, inv_version, inv_addr, inv_bytes} <= invq_data;
        inv_got_q <= {NUM_PORTS{1'b0}};
      end else if (inv_complete) begin
        inv_valid <= 1'b0;
        inv_got_q <= {NUM_PORTS{1'b0}};
      end else if (inv_valid) begin
        inv_got_q <= inv_got;
      end
    end
  end

  // FENCE
  // The slices see a set from the next cycle. Two cycles after the set, the
  // entry joins the group whose fnc_passed snapshot is taken next.
  reg [             1:0] fn_delay_valid_q;
  reg [   2*ENTRY_W-1:0] fn_delay_entry_q;
  reg [     ENTRIES-1:0] fn_pending_q;
  reg [     ENTRIES-1:0] fn_waiting_q;
  reg                    fn_busy_q;
  reg [NUM_PORTS*16-1:0] fn_snap_q;
  reg [     ENTRIES-1:0] fn_arrive;
  reg                    fn_reached;

  always @(*) begin
    fn_arrive = {ENTRIES{1'b0}};
    if (fn_delay_valid_q[1]) begin
      fn_arrive[fn_delay_entry_q[ENTRY_W+:ENTRY_W]] = 1'b1;
    end
    fn_reached = 1'b1;
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if ((fnc_delivered[i*16+:16] - fn_snap_q[i*16+:16]) >= 16'h8000) begin
        fn_reached = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfn_set_valid    <= 1'b0;
      wfn_set_entry    <= {ENTRY_W{1'b0}};
      wfn_set_addr     <= {ADDR_W{1'b0}};
      fn_delay_valid_q <= 2'b00;
      fn_delay_entry_q <= {(2 * ENTRY_W) {1'b0}};
      fn_pending_q     <= {ENTRIES{1'b0}};
      fn_waiting_q     <= {ENTRIES{1'b0}};
      fn_busy_q        <= 1'b0;
      fn_snap_q        <= {(NUM_PORTS * 16) {1'b0}};
    end else begin
      wfn_set_valid    <= ad2_valid_q;
      wfn_set_entry    <= ad2_entry_q;
      wfn_set_addr     <= ad2_addr_q;
      fn_delay_valid_q <= {fn_delay_valid_q[0], wfn_set_valid};
      fn_delay_entry_q <= {fn_delay_entry_q[0+:ENTRY_W], wfn_set_entry};
      if (!fn_busy_q) begin
        if (|(fn_pending_q | fn_arrive)) begin
          fn_busy_q    <= 1'b1;
          fn_snap_q    <= fnc_passed;
          fn_waiting_q <= fn_pending_q | fn_arrive;
          fn_pending_q <= {ENTRIES{1'b0}};
        end
      end else begin
        fn_pending_q <= fn_pending_q | fn_arrive;
        if (fn_reached) begin
          fn_busy_q    <= 1'b0;
          fn_waiting_q <= {ENTRIES{1'b0}};
        end
      end
    end
  end

  wire [  ENTRIES-1:0] fn_drained = (fn_busy_q && fn_reached) ? fn_waiting_q : {ENTRIES{1'b0}};

  // UPDATE ORDER
  // The head row of each port goes to the update path once its reads, its
  // gradient, its invalidation and its fence wait are complete.
  wire [NUM_PORTS-1:0] sel_request;
  wire [NUM_PORTS-1:0] sel_grant;
  wire                 upd_room;
  reg                  sel_take;
  reg  [   PORT_W-1:0] sel_port;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_head
      wire [ENTRY_W-1:0] head = ord_head[p*ENTRY_W+:ENTRY_W];
      wire [  TAG_W-1:0] head_tag = ent_tag_q[head*TAG_W+:TAG_W];
      assign sel_request[p] = ord_valid[p] && ent_row_q[head] && ent_grad_q[head]
          && (ent_step_q[head] || !job_adagrad_q[head_tag]) && ent_inv_q[head]
          && ent_drained_q[head] && job_ready_q[head_tag];
    end
  endgenerate

  generate
    if (NUM_PORTS > 1) begin : g_sel_arb
      emb_rr_arb #(
          .N(NUM_PORTS)
      ) u_sel_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (sel_request),
          .take (upd_room),
          .grant(sel_grant)
      );
    end else begin : g_sel_single
      assign sel_grant = sel_request;
    end
  endgenerate

  always @(*) begin
    sel_take  = upd_room && (|sel_request);
    sel_port  = {PORT_W{1'b0}};
    sel_entry = ord_head[0+:ENTRY_W];
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (sel_grant[i]) begin
        sel_port  = i[PORT_W-1:0];
        sel_entry = ord_head[i*ENTRY_W+:ENTRY_W];
      end
    end
  end

  assign ord_pop = sel_take ? sel_grant : {NUM_PORTS{1'b0}};

  wire [TAG_W-1:0] sel_tag = ent_tag_q[sel_entry*TAG_W+:TAG_W];
  wire sel_discard = ent_rerr_q[sel_entry] || ent_cut_q[sel_entry] || cq_cancel[sel_tag];
  wire sel_log = ent_rerr_q[sel_entry] && !ent_cut_q[sel_entry] && !cq_cancel[sel_tag];

  reg is_valid_q;
  reg [ENTRY_W-1:0] is_entry_q;
  reg [PORT_W-1:0] is_port_q;
  reg [TAG_W-1:0] is_tag_q;
  reg is_discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_valid_q <= 1'b0;
    end else begin
      is_valid_q <= sel_take;
    end
  end

  always @(posedge clk) begin
    is_entry_q   <= sel_entry;
    is_port_q    <= sel_port;
    is_tag_q     <= sel_tag;
    is_discard_q <= sel_discard;
  end

  wire [ADDR_W-1:0] is_addr;
  wire [ADDR_W-1:0] is_state_addr;
  wire [31:0] is_step;
  wire [31:0] is_state;
  wire [31:0] is_lr = job_lr_q[is_tag_q*32+:32];
  wire is_adagrad = job_adagrad_q[is_tag_q];
  wire [PORT_W-1:0] free_port;
  wire [ENTRY_W-1:0] free_row_entry;
  wire free_valid;
  wire upd_done_valid;
  wire [ENTRY_W-1:0] upd_done_entry;

  assign {is_addr, is_state_addr} = rec_rd_data;
  assign {is_step, is_state} = step_rd_data;

  emb_opt_upd #(
      .BUF_ADDR_W(BUF_ADDR_W)
  ) u_upd (
      .clk           (clk),
      .rst_n         (rst_n),
      .grad_wr_en    (grad_write),
      .grad_wr_port  (grad_port),
      .grad_wr_addr  (grad_addr),
      .grad_wr_data  (bop_data),
      .row_wr_en     (row_wr_en),
      .row_wr_addr   (row_wr_addr),
      .row_wr_data   (row_wr_data),
      .iss_valid     (is_valid_q),
      .iss_room      (upd_room),
      .iss_entry     (is_entry_q),
      .iss_port      (is_port_q),
      .iss_discard   (is_discard_q),
      .iss_adagrad   (is_adagrad),
      .iss_fmt       (job_fmt_q[is_tag_q*FMT_W+:FMT_W]),
      .iss_gbeats    (job_gbeats_q[is_tag_q*GBEATS_W+:GBEATS_W]),
      .iss_base      (ent_base_q[is_entry_q*BUF_ADDR_W+:BUF_ADDR_W]),
      .iss_addr      (is_addr),
      .iss_bytes     (job_bytes_q[is_tag_q*BYTES_W+:BYTES_W]),
      .iss_state_addr(is_state_addr),
      .iss_coef      (is_adagrad ? is_step : {!is_lr[31], is_lr[30:0]}),
      .iss_state     (is_state),
      .free_valid    (free_valid),
      .free_port     (free_port),
      .free_entry    (free_row_entry),
      .done_valid    (upd_done_valid),
      .done_entry    (upd_done_entry),
      .opt_aw_push   (opt_aw_push),
      .opt_aw_room   (opt_aw_room),
      .opt_aw_addr   (opt_aw_addr),
      .opt_aw_beats_a(opt_aw_beats_a),
      .opt_aw_beats_b(opt_aw_beats_b),
      .opt_aw_entry  (opt_aw_entry),
      .opt_aw_final  (opt_aw_final),
      .opt_w_push    (opt_w_push),
      .opt_w_room    (opt_w_room),
      .opt_w_data    (opt_w_data),
      .opt_w_strb    (opt_w_strb),
      .opt_w_last    (opt_w_last)
  );

  // BUFFER SPACE
  // Rows leave the buffers in update order, which differs from admission
  // order once a row waits behind its predecessor. Each admission takes a
  // slot holding the end of its space, and the head pointer follows the
  // slots in admission order as they are freed.
  wire [SLOT_W-1:0] free_slot = ent_slot_q[free_row_entry*SLOT_W+:SLOT_W];

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_space
      reg [END_W-1:0] tail_q;
      reg [END_W-1:0] head_q;
      reg [SLOT_W:0] slot_tail_q;
      reg [SLOT_W:0] slot_head_q;
      reg [SLOTS-1:0] freed_q;
      reg [END_W-1:0] end_q[0:SLOTS-1];
      wire take = admit && (hdr_port == p[PORT_W-1:0]);
      wire [END_W-1:0] tail_next = tail_q + {{(END_W - GBEATS_W) {1'b0}}, hdr_gbeats};
      wire step = (slot_tail_q != slot_head_q) && freed_q[slot_head_q[SLOT_W-1:0]];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tail_q      <= {END_W{1'b0}};
          head_q      <= {END_W{1'b0}};
          slot_tail_q <= {(SLOT_W + 1) {1'b0}};
          slot_head_q <= {(SLOT_W + 1) {1'b0}};
          freed_q     <= {SLOTS{1'b0}};
        end else begin
          if (take) begin
            tail_q                           <= tail_next;
            slot_tail_q                      <= slot_tail_q + 1'b1;
            freed_q[slot_tail_q[SLOT_W-1:0]] <= 1'b0;
          end
          if (free_valid && (free_port == p[PORT_W-1:0])) begin
            freed_q[free_slot] <= 1'b1;
          end
          if (step) begin
            head_q      <= end_q[slot_head_q[SLOT_W-1:0]];
            slot_head_q <= slot_head_q + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (take) begin
          end_q[slot_tail_q[SLOT_W-1:0]] <= tail_next;
        end
      end

      assign buf_tail[p*END_W+:END_W]          = tail_q;
      assign buf_head[p*END_W+:END_W]          = head_q;
      assign slot_tail[p*(SLOT_W+1)+:SLOT_W+1] = slot_tail_q;
      assign slot_head[p*(SLOT_W+1)+:SLOT_W+1] = slot_head_q;
    end
  endgenerate

  // RELEASE
  // One entry leaves per cycle, the lowest that is done. Its error record is
  // queued in the same step, so the event queue must have room.
  wire [EV_ADDR_W:0] ev_level;
  reg                rel_any;
  assign rel_take = rel_any && (ev_level < EV_DEPTH - 1);
  reg             rel_valid_q;
  reg             rel_log_q;  // read error
  reg             rel_werr_q;  // write error
  reg [      1:0] rel_resp_q;
  reg [TAG_W-1:0] rel_tag_q;

  always @(*) begin
    rel_any   = |ent_done_q;
    rel_entry = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (ent_done_q[i]) rel_entry = i[ENTRY_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q   <= 1'b0;
      rel_log_q     <= 1'b0;
      rel_werr_q    <= 1'b0;
      rel_resp_q    <= 2'b00;
      rel_tag_q     <= {TAG_W{1'b0}};
      wfn_clr_valid <= 1'b0;
      wfn_clr_entry <= {ENTRY_W{1'b0}};
    end else begin
      rel_valid_q   <= rel_take;
      rel_log_q     <= ent_log_q[rel_entry];
      rel_werr_q    <= ent_werr_q[rel_entry];
      rel_resp_q    <= ent_resp_q[rel_entry*2+:2];
      rel_tag_q     <= ent_tag_q[rel_entry*TAG_W+:TAG_W];
      wfn_clr_valid <= rel_take;
      wfn_clr_entry <= rel_entry;
    end
  end

  // ENTRY STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q     <= {ENTRIES{1'b0}};
      ent_grad_q      <= {ENTRIES{1'b0}};
      ent_row_q       <= {ENTRIES{1'b0}};
      ent_step_pend_q <= {ENTRIES{1'b0}};
      ent_step_q      <= {ENTRIES{1'b0}};
      ent_rerr_q      <= {ENTRIES{1'b0}};
      ent_resp_q      <= {(ENTRIES * 2) {1'b0}};
      ent_cut_q       <= {ENTRIES{1'b0}};
      ent_inv_q       <= {ENTRIES{1'b0}};
      ent_drained_q   <= {ENTRIES{1'b0}};
      ent_done_q      <= {ENTRIES{1'b0}};
      ent_log_q       <= {ENTRIES{1'b0}};
      ent_werr_q      <= {ENTRIES{1'b0}};
      ent_key_q       <= {(ENTRIES * KEY_W) {1'b0}};
      ent_tag_q       <= {(ENTRIES * TAG_W) {1'b0}};
      ent_base_q      <= {(ENTRIES * BUF_ADDR_W) {1'b0}};
      ent_tail_q      <= {ENTRIES{1'b0}};
      ent_chain_q     <= {ENTRIES{1'b0}};
      ent_next_q      <= {(ENTRIES * ENTRY_W) {1'b0}};
      ent_launch_q    <= {ENTRIES{1'b0}};
      ent_slot_q      <= {(ENTRIES * SLOT_W) {1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (admit && (free_entry == i[ENTRY_W-1:0])) begin
          ent_valid_q[i]                       <= 1'b1;
          ent_key_q[i*KEY_W+:KEY_W]            <= hdr_key;
          ent_tag_q[i*TAG_W+:TAG_W]            <= hdr_tag_q;
          ent_base_q[i*BUF_ADDR_W+:BUF_ADDR_W] <= buf_tail[hdr_port*END_W+:BUF_ADDR_W];
          ent_grad_q[i]                        <= 1'b0;
          ent_row_q[i]                         <= 1'b0;
          ent_step_pend_q[i]                   <= 1'b0;
          ent_step_q[i]                        <= 1'b0;
          ent_rerr_q[i]                        <= 1'b0;
          ent_resp_q[i*2+:2]                   <= RESP_OKAY;
          ent_cut_q[i]                         <= 1'b0;
          ent_inv_q[i]                         <= 1'b0;
          ent_drained_q[i]                     <= 1'b0;
          ent_done_q[i]                        <= 1'b0;
          ent_log_q[i]                         <= 1'b0;
          ent_werr_q[i]                        <= 1'b0;
          ent_tail_q[i]                        <= 1'b1;
          ent_chain_q[i]                       <= 1'b0;
          ent_launch_q[i]                      <= 1'b0;
          ent_slot_q[i*SLOT_W+:SLOT_W]         <= slot_tail[hdr_port*(SLOT_W+1)+:SLOT_W];
        end

        // Chain behind the youngest update of the row
        if (admit && hdr_park && (hdr_prev == i[ENTRY_W-1:0])) begin
          ent_tail_q[i]                  <= 1'b0;
          ent_chain_q[i]                 <= 1'b1;
          ent_next_q[i*ENTRY_W+:ENTRY_W] <= free_entry;
        end

        if (rel_take && ent_chain_q[rel_entry] && (ent_next_q[rel_entry*ENTRY_W+:ENTRY_W] == i[ENTRY_W-1:0])) begin
          ent_launch_q[i] <= 1'b1;
        end

        if (launch && (launch_entry == i[ENTRY_W-1:0])) begin
          ent_launch_q[i] <= 1'b0;
        end

        if ((|ent_step_pend_q) && (st_pick == i[ENTRY_W-1:0])) begin
          ent_step_pend_q[i] <= 1'b0;
        end

        if (st_out_valid && (st_out_entry == i[ENTRY_W-1:0])) begin
          ent_step_q[i] <= 1'b1;
        end

        if (rel_take && (rel_entry == i[ENTRY_W-1:0])) begin
          ent_valid_q[i] <= 1'b0;
          ent_done_q[i]  <= 1'b0;
        end

        if (grad_write && bop_last && (grad_entry == i[ENTRY_W-1:0])) begin
          ent_grad_q[i] <= 1'b1;
        end

        if (inv_complete && (inv_entry_q == i[ENTRY_W-1:0])) begin
          ent_inv_q[i] <= 1'b1;
        end

        if (fn_drained[i]) begin
          ent_drained_q[i] <= 1'b1;
        end

        if (sel_take && (sel_entry == i[ENTRY_W-1:0])) begin
          ent_log_q[i] <= sel_log;
        end

        if (upd_done_valid && (upd_done_entry == i[ENTRY_W-1:0])) begin
          ent_done_q[i] <= 1'b1;
        end

        for (k = 0; k < NUM_PORTS; k = k + 1) begin
          if (dl_valid_q[k] && (dl_entry_q[k*ENTRY_W+:ENTRY_W] == i[ENTRY_W-1:0])) begin
            if (dl_state_q[k]) begin
              ent_step_pend_q[i] <= 1'b1;
            end else if (dl_last_q[k]) begin
              ent_row_q[i] <= 1'b1;
            end
            if (dl_cut_q[k]) begin
              ent_cut_q[i] <= 1'b1;
            end else if ((dl_resp_q[k*2+:2] != RESP_OKAY) && (dl_resp_q[k*2+:2] != RESP_EXOKAY)
                         && !ent_rerr_q[i]) begin
              ent_rerr_q[i]      <= 1'b1;
              ent_resp_q[i*2+:2] <= dl_resp_q[k*2+:2];
            end
          end
          if (opt_b_valid[k] && (opt_b_entry[k*ENTRY_W+:ENTRY_W] == i[ENTRY_W-1:0])) begin
            if (opt_b_err[k]) begin
              ent_werr_q[i] <= 1'b1;
            end
            if (opt_b_final[k]) begin
              ent_done_q[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // State words, taken from their byte offset in the delivered beat
  wire [NUM_PORTS*32-1:0] state_word;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_state_word
      wire [DATA_W/32-1:0] lane_sel = {{(DATA_W / 32 - 1) {1'b0}}, 1'b1}
          << dl_offset_q[p*6+2+:BEAT_SHIFT-2];
      reg [31:0] word;
      always @(*) begin
        word = 32'd0;
        for (i = 0; i < DATA_W / 32; i = i + 1) begin
          if (lane_sel[i]) word = dl_data_q[p*DATA_W+i*32+:32];
        end
      end
      assign state_word[p*32+:32] = word;
    end
  endgenerate

  always @(posedge clk) begin
    for (k = 0; k < NUM_PORTS; k = k + 1) begin
      if (dl_valid_q[k] && dl_state_q[k]) begin
        ent_state_value_q[dl_entry_q[k*ENTRY_W+:ENTRY_W]*32+:32] <= state_word[k*32+:32];
      end
    end
  end

  // ERROR EVENTS
  wire evq_in_ready_unused;
  wire [EV_W-1:0] evq_data;
  wire rel_event = rel_valid_q && (rel_log_q || rel_werr_q);
  wire [ERR_CODE_W-1:0] rel_code = rel_werr_q ? ERR_WRITE
      : (rel_resp_q == RESP_DECERR) ? ERR_ROW_DECERR : ERR_ROW_SLVERR;
  wire rel_fault = rel_werr_q || (job_policy_q[rel_tag_q] == POLICY_FAULT);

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
  reg [NUM_TAGS*COUNT_W-1:0] busy_rows_q;
  reg [NUM_TAGS*3-1:0] busy_events_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_rows_q   <= {(NUM_TAGS * COUNT_W) {1'b0}};
      busy_events_q <= {(NUM_TAGS * 3) {1'b0}};
    end else begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        busy_rows_q[i*COUNT_W+:COUNT_W] <= busy_rows_q[i*COUNT_W+:COUNT_W]
            + {{(COUNT_W - 1) {1'b0}}, admit && (hdr_tag_q == i[TAG_W-1:0])}
            - {{(COUNT_W - 1) {1'b0}}, rel_valid_q && (rel_tag_q == i[TAG_W-1:0])};
        busy_events_q[i*3+:3] <= busy_events_q[i*3+:3]
            + {2'b00, rel_event && (rel_tag_q == i[TAG_W-1:0])}
            - {2'b00, ev_valid && ev_ready && (ev_tag == i[TAG_W-1:0])};
      end
    end
  end

  generate
    for (t = 0; t < NUM_TAGS; t = t + 1) begin : g_busy
      assign opt_tag_busy[t] = (bop_take && (bop_tag == t[TAG_W-1:0]))
          || (hdr_valid_q && (hdr_tag_q == t[TAG_W-1:0]))
          || (drop_q && (drop_tag_q == t[TAG_W-1:0]))
          || (|busy_rows_q[t*COUNT_W+:COUNT_W]) || (|busy_events_q[t*3+:3]);
    end
  endgenerate

endmodule
