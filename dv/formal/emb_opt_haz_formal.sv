// Formal wrapper of emb_opt_haz: one read-modify-write per row in flight, chains in admission order.
module emb_opt_haz_formal #(
    parameter LIVE_MAX = 64
) (
    clk,
    rst_n,
    bop_valid,
    bop_head,
    bop_tag,
    bop_row_bit,
    bop_last,
    cq_cancel,
    job_ready,
    hdr_gbeats,
    rd_level,
    inv_level,
    ad_pending,
    upd_done_valid,
    upd_done_entry,
    opt_b_valid,
    opt_b_entry,
    opt_b_final,
    free_valid,
    free_row_entry,
    ev_room
);

  `include "emb_defs.vh"

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;
  localparam GBEATS_W = 8;
  localparam KEY_W = TABLE_W + 32;
  localparam REQ_ADDR_W = 3;
  localparam INV_ADDR_W = 3;
  localparam RANK_W = 7;

  input wire clk;
  input wire rst_n;
  input wire bop_valid;
  input wire bop_head;
  input wire bop_tag;
  input wire bop_row_bit;  // two rows are enough to chain
  input wire bop_last;
  input wire [1:0] cq_cancel;
  input wire [1:0] job_ready;
  input wire [1:0] hdr_gbeats;
  input wire [NUM_PORTS*(REQ_ADDR_W+1)-1:0] rd_level;
  input wire [INV_ADDR_W:0] inv_level;
  input wire [1:0] ad_pending;
  input wire upd_done_valid;
  input wire [ENTRY_W-1:0] upd_done_entry;
  input wire [NUM_PORTS-1:0] opt_b_valid;
  input wire [NUM_PORTS*ENTRY_W-1:0] opt_b_entry;
  input wire [NUM_PORTS-1:0] opt_b_final;
  input wire free_valid;
  input wire [ENTRY_W-1:0] free_row_entry;
  input wire ev_room;

  wire start_valid;
  wire [ENTRY_W-1:0] start_entry;
  wire admit;
  wire [ENTRY_W-1:0] free_entry;
  wire [ENTRY_W-1:0] rel_entry;

  emb_opt_haz u_haz (
      .clk            (clk),
      .rst_n          (rst_n),
      .bop_valid      (bop_valid),
      .bop_ready      (),
      .bop_head       (bop_head),
      .bop_tag        ({{(TAG_W - 1) {1'b0}}, bop_tag}),
      .bop_row        ({31'd0, bop_row_bit}),
      .bop_bag        ({BAG_W{1'b0}}),
      .bop_pos        ({POS_W{1'b0}}),
      .bop_sumsq      (32'd0),
      .bop_last       (bop_last),
      .cq_cancel      ({{(NUM_TAGS - 2) {1'b0}}, cq_cancel}),
      .job_ready      ({{(NUM_TAGS - 2) {1'b0}}, job_ready}),
      .hdr_table      ({TABLE_W{1'b0}}),
      .hdr_gbeats     ({{(GBEATS_W - 2) {1'b0}}, hdr_gbeats}),
      .hdr_valid_q    (),
      .hdr_tag_q      (),
      .hdr_bag_q      (),
      .hdr_pos_q      (),
      .hdr_sumsq_q    (),
      .drop_q         (),
      .drop_tag_q     (),
      .admit          (admit),
      .free_entry     (free_entry),
      .rd_level       (rd_level),
      .inv_level      (inv_level),
      .ad_pending     (ad_pending),
      .start_valid    (start_valid),
      .start_entry    (start_entry),
      .start_tag      (),
      .start_row      (),
      .start_port     (),
      .grad_write     (),
      .grad_port      (),
      .grad_addr      (),
      .ent_tag_q      (),
      .ent_base_q     (),
      .ent_grad_q     (),
      .ent_row_q      (),
      .ent_step_pend_q(),
      .ent_step_q     (),
      .ent_rerr_q     (),
      .ent_cut_q      (),
      .ent_inv_q      (),
      .ent_drained_q  (),
      .st_pick        ({ENTRY_W{1'b0}}),
      .st_out_valid   (1'b0),
      .st_out_entry   ({ENTRY_W{1'b0}}),
      .dl_valid_q     ({NUM_PORTS{1'b0}}),
      .dl_entry_q     ({NUM_PORTS * ENTRY_W{1'b0}}),
      .dl_state_q     ({NUM_PORTS{1'b0}}),
      .dl_last_q      ({NUM_PORTS{1'b0}}),
      .dl_cut_q       ({NUM_PORTS{1'b0}}),
      .dl_resp_q      ({NUM_PORTS * 2{1'b0}}),
      .inv_complete   (1'b0),
      .inv_entry_q    ({ENTRY_W{1'b0}}),
      .fn_drained     ({ENTRIES{1'b0}}),
      .sel_take       (1'b0),
      .sel_entry      ({ENTRY_W{1'b0}}),
      .sel_log        (1'b0),
      .upd_done_valid (upd_done_valid),
      .upd_done_entry (upd_done_entry),
      .free_valid     (free_valid),
      .free_port      ({PORT_W{1'b0}}),
      .free_row_entry (free_row_entry),
      .opt_b_valid    (opt_b_valid),
      .opt_b_entry    (opt_b_entry),
      .opt_b_err      ({NUM_PORTS{1'b0}}),
      .opt_b_final    (opt_b_final),
      .ev_room        (ev_room),
      .rel_entry      (rel_entry),
      .rel_valid_q    (),
      .rel_log_q      (),
      .rel_werr_q     (),
      .rel_resp_q     (),
      .rel_tag_q      (),
      .wfn_clr_valid  (),
      .wfn_clr_entry  ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // INTERNAL SIGNALS
  wire [ENTRIES-1:0] ent_valid = u_haz.ent_valid_q;
  wire [ENTRIES*KEY_W-1:0] ent_key = u_haz.ent_key_q;
  wire [ENTRIES-1:0] ent_done = u_haz.ent_done_q;  // written or discarded
  wire rel_take = u_haz.rel_take;
  wire [KEY_W-1:0] start_key = admit ? u_haz.hdr_key : ent_key[start_entry*KEY_W+:KEY_W];
  wire [KEY_W-1:0] rel_key = ent_key[rel_entry*KEY_W+:KEY_W];

  // ENTRY MODEL
  // An entry is in flight from the start of its read until it is released.
  // Its rank is the number of live updates of its row admitted before it, so
  // admission order within a row holds without a wrapping sequence number.
  reg [ENTRIES-1:0] flight_q;
  reg [RANK_W-1:0] rank_q[0:ENTRIES-1];
  reg [RANK_W-1:0] row_live_q[0:1];  // live updates per row
  wire hdr_bit = u_haz.hdr_row_q[0];
  wire rel_bit = rel_key[0];
  wire rel_same = rel_take && (rel_bit == hdr_bit);
  integer e;
  integer f;
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q      <= 0;
      row_live_q[0] <= 0;
      row_live_q[1] <= 0;
    end else begin
      if (rel_take) begin
        flight_q[rel_entry] <= 1'b0;
        for (e = 0; e < ENTRIES; e = e + 1) begin
          if (ent_valid[e] && (ent_key[e*KEY_W] == rel_bit) && (rank_q[e] > rank_q[rel_entry])) begin
            rank_q[e] <= rank_q[e] - 1'b1;
          end
        end
      end
      if (start_valid) begin
        flight_q[start_entry] <= 1'b1;
      end
      if (admit) begin
        rank_q[free_entry] <= row_live_q[hdr_bit] - rel_same;
      end
      row_live_q[0] <= row_live_q[0] + (admit && !hdr_bit) - (rel_take && !rel_bit);
      row_live_q[1] <= row_live_q[1] + (admit && hdr_bit) - (rel_take && rel_bit);
    end
  end

  // Each started update finishes exactly once. A reduced LIVE_MAX holds
  // admission while that many entries are live, which leaves the higher
  // entries unused.
  always @(*) begin
    if (rst_n && !init_q) begin
      if (LIVE_MAX < ENTRIES) begin
        assume (!(admit && (&ent_valid[LIVE_MAX-1:0])));
      end
      if (upd_done_valid) begin
        assume (flight_q[upd_done_entry] && !ent_done[upd_done_entry]);
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (opt_b_valid[p]) begin
          assume (flight_q[opt_b_entry[p*ENTRY_W+:ENTRY_W]] && !ent_done[opt_b_entry[p*ENTRY_W+:ENTRY_W]]);
          assume (!upd_done_valid || (upd_done_entry != opt_b_entry[p*ENTRY_W+:ENTRY_W]));
        end
      end
    end
  end

  // COMPLETIONS
  // The table takes a completion as the end of the named entry's update. One
  // that named an entry leaving in the same cycle would mark the next update
  // admitted there done, so every completion must name a live entry not yet done.
  always @(*) begin
    if (rst_n && !init_q) begin
      if (upd_done_valid) begin
        assert (ent_valid[upd_done_entry] && !ent_done[upd_done_entry] && !(rel_take && (rel_entry == upd_done_entry)));
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (opt_b_valid[p] && opt_b_final[p]) begin
          assert (ent_valid[opt_b_entry[p*ENTRY_W+:ENTRY_W]] && !ent_done[opt_b_entry[p*ENTRY_W+:ENTRY_W]]
                  && !(rel_take && (rel_entry == opt_b_entry[p*ENTRY_W+:ENTRY_W])));
        end
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (flight_q[e]) begin
          assert (ent_valid[e]);
        end
        if (start_valid && (e != start_entry) && ent_valid[e] && (ent_key[e*KEY_W+:KEY_W] == start_key)) begin
          assert (!flight_q[e] || ent_done[e]);
        end
      end
      if (start_valid && !admit) begin
        assert (!flight_q[start_entry] && (rank_q[start_entry] == 0));
      end
      if (rel_take) begin
        assert (rank_q[rel_entry] == 0);
      end
    end
  end

  // INDUCTION INVARIANTS
  // These tie the chains of the table to the ranks: the oldest live update of
  // a row is the only one in flight or about to launch, each chained entry
  // points at the next younger one, and the youngest is the tail.
  reg [1:0] row_tail;
  reg [RANK_W-1:0] live_count;

  always @(*) begin
    row_tail   = 2'b00;
    live_count = 0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      live_count = live_count + ent_valid[e];
      if (ent_valid[e] && u_haz.ent_tail_q[e] && (rank_q[e] == row_live_q[ent_key[e*KEY_W]] - 1'b1)) begin
        row_tail[ent_key[e*KEY_W]] = 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n && !init_q) begin
      assert (u_haz.hdr_row_q[31:1] == 0);
      assert ({1'b0, row_live_q[0]} + row_live_q[1] == live_count);
      assert ((row_live_q[0] == 0) || row_tail[0]);
      assert ((row_live_q[1] == 0) || row_tail[1]);
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (ent_valid[e]) begin
          assert (ent_key[e*KEY_W+1+:KEY_W-1] == 0);
          assert (rank_q[e] < row_live_q[ent_key[e*KEY_W]]);
          assert (u_haz.ent_tail_q[e] != u_haz.ent_chain_q[e]);
          if (u_haz.ent_tail_q[e]) begin
            assert (rank_q[e] == row_live_q[ent_key[e*KEY_W]] - 1'b1);
          end
          if (u_haz.ent_chain_q[e]) begin
            assert (u_haz.ent_next_q[e*ENTRY_W+:ENTRY_W] != e);
            assert (ent_valid[u_haz.ent_next_q[e*ENTRY_W+:ENTRY_W]]);
            assert (ent_key[u_haz.ent_next_q[e*ENTRY_W+:ENTRY_W]*KEY_W] == ent_key[e*KEY_W]);
            assert (rank_q[u_haz.ent_next_q[e*ENTRY_W+:ENTRY_W]] == rank_q[e] + 1'b1);
          end
          if (flight_q[e] || u_haz.ent_launch_q[e]) begin
            assert (rank_q[e] == 0);
          end
          assert (!(flight_q[e] && u_haz.ent_launch_q[e]));
          if (ent_done[e]) begin
            assert (flight_q[e]);
          end
          for (f = e + 1; f < LIVE_MAX; f = f + 1) begin
            if (ent_valid[f] && (ent_key[f*KEY_W] == ent_key[e*KEY_W])) begin
              assert (rank_q[e] != rank_q[f]);
            end
          end
        end else begin
          assert (!flight_q[e] && !ent_done[e] && !u_haz.ent_launch_q[e]);
        end
        if (e >= LIVE_MAX) begin
          assert (!ent_valid[e]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (start_valid && !admit);
    end
  end

endmodule
