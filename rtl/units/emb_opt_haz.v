// Hazard table of the optimizer with admission, launch and release.
module emb_opt_haz (
    clk,
    rst_n,
    bop_valid,
    bop_ready,
    bop_head,
    bop_tag,
    bop_row,
    bop_bag,
    bop_pos,
    bop_sumsq,
    bop_last,
    cq_cancel,
    job_ready,
    hdr_table,
    hdr_gbeats,
    hdr_valid_q,
    hdr_tag_q,
    hdr_bag_q,
    hdr_pos_q,
    hdr_sumsq_q,
    drop_q,
    drop_tag_q,
    admit,
    free_entry,
    rd_level,
    inv_level,
    ad_pending,
    start_valid,
    start_entry,
    start_tag,
    start_row,
    start_port,
    grad_write,
    grad_port,
    grad_addr,
    ent_tag_q,
    ent_base_q,
    ent_grad_q,
    ent_row_q,
    ent_step_pend_q,
    ent_step_q,
    ent_rerr_q,
    ent_cut_q,
    ent_inv_q,
    ent_drained_q,
    st_pick,
    st_out_valid,
    st_out_entry,
    dl_valid_q,
    dl_entry_q,
    dl_state_q,
    dl_last_q,
    dl_cut_q,
    dl_resp_q,
    inv_complete,
    inv_entry_q,
    fn_drained,
    sel_take,
    sel_entry,
    sel_log,
    upd_done_valid,
    upd_done_entry,
    free_valid,
    free_port,
    free_row_entry,
    opt_b_valid,
    opt_b_entry,
    opt_b_err,
    opt_b_final,
    ev_room,
    rel_entry,
    rel_valid_q,
    rel_log_q,
    rel_werr_q,
    rel_resp_q,
    rel_tag_q,
    wfn_clr_valid,
    wfn_clr_entry
);

  `include "emb_defs.vh"

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;
  localparam GBEATS_W = 8;
  localparam KEY_W = TABLE_W + 32;
  localparam BUF_ADDR_W = (NUM_PORTS == 1) ? 9 : 8;
  localparam BUF_BEATS = 1 << BUF_ADDR_W;
  localparam REQ_ADDR_W = 3;
  localparam INV_DEPTH = 8;
  localparam INV_ADDR_W = 3;
  localparam SLOT_W = 6;
  localparam END_W = BUF_ADDR_W + 1;
  localparam SLOTS = 1 << SLOT_W;

  input wire clk;
  input wire rst_n;

  // COMBINED ROWS
  input wire bop_valid;
  output wire bop_ready;
  input wire bop_head;
  input wire [TAG_W-1:0] bop_tag;
  input wire [31:0] bop_row;
  input wire [BAG_W-1:0] bop_bag;
  input wire [POS_W-1:0] bop_pos;
  input wire [31:0] bop_sumsq;
  input wire bop_last;

  // JOB STATUS
  input wire [NUM_TAGS-1:0] cq_cancel;
  input wire [NUM_TAGS-1:0] job_ready;
  input wire [TABLE_W-1:0] hdr_table;  // job fields of hdr_tag_q
  input wire [GBEATS_W-1:0] hdr_gbeats;

  // ADMISSION
  output reg hdr_valid_q;
  output reg [TAG_W-1:0] hdr_tag_q;
  output reg [BAG_W-1:0] hdr_bag_q;
  output reg [POS_W-1:0] hdr_pos_q;
  output reg [31:0] hdr_sumsq_q;
  output reg drop_q;  // gradient beats of a cancelled row follow
  output reg [TAG_W-1:0] drop_tag_q;
  output wire admit;
  output reg [ENTRY_W-1:0] free_entry;
  input wire [NUM_PORTS*(REQ_ADDR_W+1)-1:0] rd_level;
  input wire [INV_ADDR_W:0] inv_level;
  input wire [1:0] ad_pending;

  // READ-MODIFY-WRITE START
  output wire start_valid;
  output wire [ENTRY_W-1:0] start_entry;
  output wire [TAG_W-1:0] start_tag;
  output wire [31:0] start_row;
  output wire [PORT_W-1:0] start_port;

  // GRADIENT BEATS
  output wire grad_write;
  output wire [PORT_W-1:0] grad_port;
  output wire [BUF_ADDR_W-1:0] grad_addr;

  // ENTRY STATE
  output reg [ENTRIES*TAG_W-1:0] ent_tag_q;
  output reg [ENTRIES*BUF_ADDR_W-1:0] ent_base_q;
  output reg [ENTRIES-1:0] ent_grad_q;  // gradient beats written
  output reg [ENTRIES-1:0] ent_row_q;  // row read delivered
  output reg [ENTRIES-1:0] ent_step_pend_q;  // state read delivered, step not started
  output reg [ENTRIES-1:0] ent_step_q;  // step size computed
  output reg [ENTRIES-1:0] ent_rerr_q;  // a read failed
  output reg [ENTRIES-1:0] ent_cut_q;
  output reg [ENTRIES-1:0] ent_inv_q;  // invalidated in every slice
  output reg [ENTRIES-1:0] ent_drained_q;  // forward rows ahead of the fence delivered

  // ENTRY EVENTS
  input wire [ENTRY_W-1:0] st_pick;
  input wire st_out_valid;
  input wire [ENTRY_W-1:0] st_out_entry;
  input wire [NUM_PORTS-1:0] dl_valid_q;
  input wire [NUM_PORTS*ENTRY_W-1:0] dl_entry_q;
  input wire [NUM_PORTS-1:0] dl_state_q;
  input wire [NUM_PORTS-1:0] dl_last_q;
  input wire [NUM_PORTS-1:0] dl_cut_q;
  input wire [NUM_PORTS*2-1:0] dl_resp_q;
  input wire inv_complete;
  input wire [ENTRY_W-1:0] inv_entry_q;
  input wire [ENTRIES-1:0] fn_drained;
  input wire sel_take;
  input wire [ENTRY_W-1:0] sel_entry;
  input wire sel_log;
  input wire upd_done_valid;
  input wire [ENTRY_W-1:0] upd_done_entry;
  input wire free_valid;
  input wire [PORT_W-1:0] free_port;
  input wire [ENTRY_W-1:0] free_row_entry;
  input wire [NUM_PORTS-1:0] opt_b_valid;
  input wire [NUM_PORTS*ENTRY_W-1:0] opt_b_entry;
  input wire [NUM_PORTS-1:0] opt_b_err;
  input wire [NUM_PORTS-1:0] opt_b_final;

  // RELEASE
  input wire ev_room;
  output reg [ENTRY_W-1:0] rel_entry;
  output reg rel_valid_q;
  output reg rel_log_q;  // read error
  output reg rel_werr_q;  // write error
  output reg [1:0] rel_resp_q;
  output reg [TAG_W-1:0] rel_tag_q;
  output reg wfn_clr_valid;
  output reg [ENTRY_W-1:0] wfn_clr_entry;

  genvar p;
  genvar i;
  integer                       n;
  integer                       k;

  // HAZARD TABLE
  reg     [        ENTRIES-1:0] ent_valid_q;
  reg     [  ENTRIES*KEY_W-1:0] ent_key_q;
  reg     [      ENTRIES*2-1:0] ent_resp_q;  // response of the first failed read
  reg     [        ENTRIES-1:0] ent_done_q;  // written or discarded, ready to release
  reg     [        ENTRIES-1:0] ent_log_q;  // release logs a read error
  reg     [        ENTRIES-1:0] ent_werr_q;  // a write failed
  reg     [        ENTRIES-1:0] ent_tail_q;  // youngest update of its row
  reg     [        ENTRIES-1:0] ent_chain_q;  // an update of the same row waits behind it
  reg     [ENTRIES*ENTRY_W-1:0] ent_next_q;  // the entry that waits
  reg     [        ENTRIES-1:0] ent_launch_q;  // ready to read, its predecessor is released
  reg     [ ENTRIES*SLOT_W-1:0] ent_slot_q;  // buffer slot of its port

  // Release of the entry leaving this cycle, declared here for the chain check
  wire                          rel_take;

  // HEADER
  reg     [               31:0] hdr_row_q;
  reg                           open_q;  // gradient beats of the admitted row follow
  reg     [         PORT_W-1:0] open_port_q;
  reg     [     BUF_ADDR_W-1:0] open_ptr_q;
  reg     [        ENTRY_W-1:0] open_entry_q;

  wire    [          KEY_W-1:0] hdr_key = {hdr_table, hdr_row_q};
  wire    [         PORT_W-1:0] hdr_port;
  wire    [        ENTRIES-1:0] hdr_match;
  reg     [        ENTRY_W-1:0] hdr_prev;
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
    for (n = ENTRIES - 1; n >= 0; n = n - 1) begin
      if (!ent_valid_q[n]) free_entry = n[ENTRY_W-1:0];
      if (hdr_match[n]) hdr_prev = n[ENTRY_W-1:0];
    end
  end

  // A predecessor that leaves in the admission cycle no longer holds the row.
  wire hdr_park = (|hdr_match) && !(rel_take && (rel_entry == hdr_prev));

  // Per-port buffer ring, reserved at admission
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

  // ADMISSION
  // Every admission and launch goes through the address stages to the read
  // and invalidation queues, which count the stages as taken.
  wire hdr_req_room = (rd_level[hdr_port*(REQ_ADDR_W+1)+:REQ_ADDR_W+1] + {2'b00, ad_pending}) < 4'd8;
  wire inv_room = ({1'b0, inv_level} + {2'b00, ad_pending}) < INV_DEPTH;
  wire hdr_cancel = cq_cancel[hdr_tag_q];
  wire hdr_drop = hdr_valid_q && hdr_cancel;
  assign admit = hdr_valid_q && !hdr_cancel && job_ready[hdr_tag_q] && free_any && hdr_buf_room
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
    for (n = ENTRIES - 1; n >= 0; n = n - 1) begin
      if (ent_launch_q[n]) launch_entry = n[ENTRY_W-1:0];
    end
  end

  assign start_valid = admit_go || launch;
  assign start_entry = admit ? free_entry : launch_entry;
  assign start_tag   = admit ? hdr_tag_q : launch_tag;
  assign start_row   = admit ? hdr_row_q : launch_row;
  assign start_port  = admit ? hdr_port : launch_port;

  // The first gradient beat is taken in the admission cycle.
  wire in_beats = open_q || drop_q;
  assign bop_ready = in_beats || !hdr_valid_q || admit;
  wire bop_take = bop_valid && bop_ready;
  wire bop_take_head = bop_take && !in_beats && !hdr_valid_q && bop_head;
  assign grad_write = bop_take && (open_q || admit);
  assign grad_port  = open_q ? open_port_q : hdr_port;
  assign grad_addr  = open_q ? open_ptr_q : buf_tail[hdr_port*END_W+:BUF_ADDR_W];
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
  reg rel_any;
  assign rel_take = rel_any && ev_room;

  always @(*) begin
    rel_any   = |ent_done_q;
    rel_entry = {ENTRY_W{1'b0}};
    for (n = ENTRIES - 1; n >= 0; n = n - 1) begin
      if (ent_done_q[n]) rel_entry = n[ENTRY_W-1:0];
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

  // PORT EVENTS
  // Deliveries and write responses are decoded per entry. Of two failed reads
  // in one cycle, the higher port gives the response code.
  reg [  ENTRIES-1:0] dl_state_hit;
  reg [  ENTRIES-1:0] dl_row_hit;  // last row beat
  reg [  ENTRIES-1:0] dl_cut_hit;
  reg [  ENTRIES-1:0] dl_err_hit;
  reg [ENTRIES*2-1:0] dl_err_resp;
  reg [  ENTRIES-1:0] b_err_hit;
  reg [  ENTRIES-1:0] b_final_hit;

  always @(*) begin
    dl_state_hit = {ENTRIES{1'b0}};
    dl_row_hit   = {ENTRIES{1'b0}};
    dl_cut_hit   = {ENTRIES{1'b0}};
    dl_err_hit   = {ENTRIES{1'b0}};
    dl_err_resp  = {(ENTRIES * 2) {1'b0}};
    b_err_hit    = {ENTRIES{1'b0}};
    b_final_hit  = {ENTRIES{1'b0}};
    for (n = 0; n < ENTRIES; n = n + 1) begin
      for (k = 0; k < NUM_PORTS; k = k + 1) begin
        if (dl_valid_q[k] && (dl_entry_q[k*ENTRY_W+:ENTRY_W] == n[ENTRY_W-1:0])) begin
          if (dl_state_q[k]) begin
            dl_state_hit[n] = 1'b1;
          end else if (dl_last_q[k]) begin
            dl_row_hit[n] = 1'b1;
          end
          if (dl_cut_q[k]) begin
            dl_cut_hit[n] = 1'b1;
          end else if ((dl_resp_q[k*2+:2] != RESP_OKAY) && (dl_resp_q[k*2+:2] != RESP_EXOKAY)) begin
            dl_err_hit[n]       = 1'b1;
            dl_err_resp[n*2+:2] = dl_resp_q[k*2+:2];
          end
        end
        if (opt_b_valid[k] && (opt_b_entry[k*ENTRY_W+:ENTRY_W] == n[ENTRY_W-1:0])) begin
          if (opt_b_err[k]) begin
            b_err_hit[n] = 1'b1;
          end
          if (opt_b_final[k]) begin
            b_final_hit[n] = 1'b1;
          end
        end
      end
    end
  end

  // ENTRY STATE
  // Later statements win, so the port events come last.
  for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_valid_q[i]                       <= 1'b0;
        ent_grad_q[i]                        <= 1'b0;
        ent_row_q[i]                         <= 1'b0;
        ent_step_pend_q[i]                   <= 1'b0;
        ent_step_q[i]                        <= 1'b0;
        ent_rerr_q[i]                        <= 1'b0;
        ent_resp_q[i*2+:2]                   <= 2'b00;
        ent_cut_q[i]                         <= 1'b0;
        ent_inv_q[i]                         <= 1'b0;
        ent_drained_q[i]                     <= 1'b0;
        ent_done_q[i]                        <= 1'b0;
        ent_log_q[i]                         <= 1'b0;
        ent_werr_q[i]                        <= 1'b0;
        ent_key_q[i*KEY_W+:KEY_W]            <= {KEY_W{1'b0}};
        ent_tag_q[i*TAG_W+:TAG_W]            <= {TAG_W{1'b0}};
        ent_base_q[i*BUF_ADDR_W+:BUF_ADDR_W] <= {BUF_ADDR_W{1'b0}};
        ent_tail_q[i]                        <= 1'b0;
        ent_chain_q[i]                       <= 1'b0;
        ent_next_q[i*ENTRY_W+:ENTRY_W]       <= {ENTRY_W{1'b0}};
        ent_launch_q[i]                      <= 1'b0;
        ent_slot_q[i*SLOT_W+:SLOT_W]         <= {SLOT_W{1'b0}};
      end else begin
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

        if (dl_state_hit[i]) begin
          ent_step_pend_q[i] <= 1'b1;
        end

        if (dl_row_hit[i]) begin
          ent_row_q[i] <= 1'b1;
        end

        if (dl_cut_hit[i]) begin
          ent_cut_q[i] <= 1'b1;
        end

        if (dl_err_hit[i] && !ent_rerr_q[i]) begin
          ent_rerr_q[i]      <= 1'b1;
          ent_resp_q[i*2+:2] <= dl_err_resp[i*2+:2];
        end

        if (b_err_hit[i]) begin
          ent_werr_q[i] <= 1'b1;
        end

        if (b_final_hit[i]) begin
          ent_done_q[i] <= 1'b1;
        end
      end
    end
  end

endmodule
