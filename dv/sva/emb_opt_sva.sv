// Bound checker for the optimizer's hazard table and read-modify-write order.
module emb_opt_sva (
    clk,
    rst_n,
    bdsp_valid,
    bdsp_ready,
    bdsp_tag,
    bdsp_cmd,
    bdsp_dim,
    bdsp_fmt,
    bop_valid,
    bop_ready,
    bop_head,
    bop_tag,
    bop_row,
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
    odl_entry,
    odl_state,
    odl_last,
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
    opt_w_push,
    opt_w_room,
    opt_b_valid,
    opt_b_entry,
    opt_b_final,
    ev_valid,
    ev_ready,
    ev_code,
    ev_tag,
    ev_bag,
    ev_pos,
    ev_fault,
    admit,
    admit_go,
    hdr_park,
    hdr_key,
    free_entry,
    launch,
    launch_entry,
    ent_key_q,
    ent_tag_q,
    ad2_valid_q,
    ad2_entry_q,
    ad2_addr_q,
    sel_take,
    sel_entry,
    sel_discard,
    rel_take,
    rel_entry,
    upd_done_valid,
    upd_done_entry,
    row_aw,
    row_aw_entry,
    state_aw,
    is_valid_q,
    upd_full,
    upd_slot_pop,
    upd_slot_head,
    upd_read_slot
);

  `include "emb_defs.vh"

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;
  localparam KEY_W = TABLE_W + 32;
  localparam P = NUM_PORTS;
  localparam AGE_LIMIT = 100000;  // cycles an entry may live

  input logic clk;
  input logic rst_n;
  input logic bdsp_valid;
  input logic bdsp_ready;
  input logic [TAG_W-1:0] bdsp_tag;
  input logic [CMD_W-1:0] bdsp_cmd;
  input logic [DIM_W-1:0] bdsp_dim;
  input logic [FMT_W-1:0] bdsp_fmt;
  input logic bop_valid;
  input logic bop_ready;
  input logic bop_head;
  input logic [TAG_W-1:0] bop_tag;
  input logic [31:0] bop_row;
  input logic [31:0] bop_sumsq;
  input logic [DATA_W-1:0] bop_data;
  input logic bop_last;
  input logic bop_end;
  input logic [P-1:0] orq_valid;
  input logic [P-1:0] orq_ready;
  input logic [P*ADDR_W-1:0] orq_addr;
  input logic [P*PIECE_BEATS_W-1:0] orq_beats;
  input logic [P-1:0] orq_row_first;
  input logic [P-1:0] orq_row_last;
  input logic [P*TAG_W-1:0] orq_tag;
  input logic [P*ENTRY_W-1:0] orq_entry;
  input logic [P-1:0] orq_state;
  input logic [P-1:0] odl_valid;
  input logic [P*ENTRY_W-1:0] odl_entry;
  input logic [P-1:0] odl_state;
  input logic [P-1:0] odl_last;
  input logic inv_valid;
  input logic [TABLE_W-1:0] inv_table;
  input logic [VER_W-1:0] inv_version;
  input logic [ADDR_W-1:0] inv_addr;
  input logic [12:0] inv_bytes;
  input logic inv_state_valid;
  input logic [ADDR_W-1:0] inv_state_addr;
  input logic [P-1:0] inv_ready;
  input logic wfn_set_valid;
  input logic [ENTRY_W-1:0] wfn_set_entry;
  input logic [ADDR_W-1:0] wfn_set_addr;
  input logic [ADDR_W-1:0] wfn_set_last;
  input logic wfn_set_state_valid;
  input logic [ADDR_W-1:0] wfn_set_state;
  input logic wfn_clr_valid;
  input logic [ENTRY_W-1:0] wfn_clr_entry;
  input logic [P*16-1:0] fnc_passed;
  input logic [P*16-1:0] fnc_delivered;
  input logic [P-1:0] opt_aw_push;
  input logic [P-1:0] opt_aw_room;
  input logic [P-1:0] opt_w_push;
  input logic [P-1:0] opt_w_room;
  input logic [P-1:0] opt_b_valid;
  input logic [P*ENTRY_W-1:0] opt_b_entry;
  input logic [P-1:0] opt_b_final;
  input logic ev_valid;
  input logic ev_ready;
  input logic [ERR_CODE_W-1:0] ev_code;
  input logic [TAG_W-1:0] ev_tag;
  input logic [BAG_W-1:0] ev_bag;
  input logic [POS_W-1:0] ev_pos;
  input logic ev_fault;
  input logic admit;
  input logic admit_go;
  input logic hdr_park;
  input logic [KEY_W-1:0] hdr_key;
  input logic [ENTRY_W-1:0] free_entry;
  input logic launch;
  input logic [ENTRY_W-1:0] launch_entry;
  input logic [ENTRIES*KEY_W-1:0] ent_key_q;
  input logic [ENTRIES*TAG_W-1:0] ent_tag_q;
  input logic ad2_valid_q;
  input logic [ENTRY_W-1:0] ad2_entry_q;
  input logic [ADDR_W-1:0] ad2_addr_q;
  input logic sel_take;
  input logic [ENTRY_W-1:0] sel_entry;
  input logic sel_discard;
  input logic rel_take;
  input logic [ENTRY_W-1:0] rel_entry;
  input logic upd_done_valid;
  input logic [ENTRY_W-1:0] upd_done_entry;
  input logic row_aw;
  input logic state_aw;  // the state write of the head row, after its row write
  input logic [ENTRY_W-1:0] row_aw_entry;
  input logic is_valid_q;
  input logic upd_full;
  input logic upd_slot_pop;
  input logic [2:0] upd_slot_head;  // slot queue of emb_opt_upd, 8 slots
  input logic [2:0] upd_read_slot;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ENTRY LIFE
  // Each entry is followed from admission to release: waiting behind its
  // predecessor, read-modify-write started, read issued, row and state
  // delivered, update taken, invalidated, row write issued, final response.
  logic [ENTRIES-1:0] live_q;
  logic [ENTRIES-1:0] wait_q;
  logic [ENTRIES-1:0] rmw_q;
  logic [ENTRIES-1:0] read_q;
  logic [ENTRIES-1:0] row_in_q;
  logic [ENTRIES-1:0] taken_q;
  logic [ENTRIES-1:0] discard_q;
  logic [ENTRIES-1:0] inv_done_q;
  logic [ENTRIES-1:0] snap_q;
  logic [ENTRIES-1:0] aw_q;
  logic [ENTRIES-1:0] final_q;
  logic [ENTRIES-1:0] done_q;
  logic [P*16-1:0] snap_value_q[ENTRIES];
  logic [ADDR_W-1:0] row_addr_q[ENTRIES];
  int unsigned age_q[ENTRIES];

  // JOB FIELDS
  // Row bytes, Adagrad flag and state base of each tag, from the dispatch.
  logic job_adagrad_q[NUM_TAGS];
  logic [ADDR_W-1:0] job_state_base_q[NUM_TAGS];
  logic [12:0] job_bytes_q[NUM_TAGS];

  always_ff @(posedge clk) begin
    if (bdsp_valid && bdsp_ready) begin
      job_adagrad_q[bdsp_tag]    <= bdsp_cmd[CMD_MODE_LSB+MODE_OPT_BIT] == OPT_ADAGRAD;
      job_state_base_q[bdsp_tag] <= bdsp_cmd[CMD_STATE_LSB+:ADDR_W];
      job_bytes_q[bdsp_tag]      <= 13'(bdsp_dim) * ((bdsp_fmt == FMT_FP32) ? 13'd4 : 13'd2);
    end
  end

  // Invalidations are matched to entries by address, whatever order they leave in.
  logic [ENTRIES-1:0] inv_need_q;
  logic [ENTRIES-1:0] adagrad_q;
  logic [ADDR_W-1:0] state_addr_q[ENTRIES];
  logic [12:0] row_bytes_q[ENTRIES];
  int unsigned addr_order_q[ENTRIES];
  int unsigned addr_count_q;
  logic [P-1:0] inv_got_q;
  logic set_seen_q;
  logic [ENTRY_W-1:0] set_seen_entry_q;
  wire inv_all = &(inv_got_q | inv_ready);

  function automatic logic [KEY_W-1:0] key_of(input logic [ENTRY_W-1:0] entry);
    return ent_key_q[entry*KEY_W+:KEY_W];
  endfunction

  // Another live read-modify-write of the same row, other than one leaving now
  function automatic logic rmw_clash(input logic [KEY_W-1:0] key, input logic [ENTRY_W-1:0] self);
    for (int e = 0; e < ENTRIES; e++) begin
      if (rmw_q[e] && (e != int'(self)) && (key_of(ENTRY_W'(e)) == key)
          && !(rel_take && (rel_entry == ENTRY_W'(e))))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A live update of the same row for a new one to wait behind
  function automatic logic row_live(input logic [KEY_W-1:0] key);
    for (int e = 0; e < ENTRIES; e++) begin
      if (live_q[e] && (key_of(ENTRY_W'(e)) == key) && !(rel_take && (rel_entry == ENTRY_W'(e))))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Oldest entry waiting for the walk of its row at this address, ENTRIES if none
  function automatic int inv_owner(input logic [ADDR_W-1:0] addr);
    int owner = ENTRIES;
    for (int e = 0; e < ENTRIES; e++) begin
      if (live_q[e] && inv_need_q[e] && (row_addr_q[e] == addr)
          && ((owner == ENTRIES) || (addr_order_q[e] < addr_order_q[owner])))
        owner = e;
    end
    return owner;
  endfunction

  wire [TAG_W-1:0] ad2_tag = ent_tag_q[ad2_entry_q*TAG_W+:TAG_W];
  wire [31:0] ad2_row = ent_key_q[ad2_entry_q*KEY_W+:32];
  int row_walk;
  always_comb row_walk = inv_owner(inv_addr);

  function automatic logic fence_drained(input logic [ENTRY_W-1:0] entry);
    for (int p = 0; p < P; p++) begin
      if (16'(fnc_delivered[p*16+:16] - snap_value_q[entry][p*16+:16]) >= 16'h8000) return 1'b0;
    end
    return 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= '0;
      wait_q       <= '0;
      rmw_q        <= '0;
      read_q       <= '0;
      row_in_q     <= '0;
      taken_q      <= '0;
      discard_q    <= '0;
      inv_done_q   <= '0;
      snap_q       <= '0;
      aw_q         <= '0;
      final_q      <= '0;
      done_q       <= '0;
      inv_got_q    <= '0;
      set_seen_q   <= 1'b0;
      inv_need_q   <= '0;
      addr_count_q <= 0;
      for (int e = 0; e < ENTRIES; e++) age_q[e] <= 0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) age_q[e] <= live_q[e] ? age_q[e] + 1 : 0;

      if (admit) begin
        live_q[free_entry]     <= 1'b1;
        wait_q[free_entry]     <= hdr_park;
        rmw_q[free_entry]      <= admit_go;
        read_q[free_entry]     <= 1'b0;
        row_in_q[free_entry]   <= 1'b0;
        taken_q[free_entry]    <= 1'b0;
        discard_q[free_entry]  <= 1'b0;
        inv_done_q[free_entry] <= 1'b0;
        inv_need_q[free_entry] <= 1'b0;
        snap_q[free_entry]     <= 1'b0;
        aw_q[free_entry]       <= 1'b0;
        final_q[free_entry]    <= 1'b0;
        done_q[free_entry]     <= 1'b0;
      end
      if (launch) begin
        wait_q[launch_entry] <= 1'b0;
        rmw_q[launch_entry]  <= 1'b1;
      end
      if (ad2_valid_q) begin
        row_addr_q[ad2_entry_q]   <= ad2_addr_q;
        row_bytes_q[ad2_entry_q]  <= job_bytes_q[ad2_tag];
        adagrad_q[ad2_entry_q]    <= job_adagrad_q[ad2_tag];
        state_addr_q[ad2_entry_q] <= job_state_base_q[ad2_tag] + {ad2_row, 2'b00};
        inv_need_q[ad2_entry_q]   <= 1'b1;
        addr_order_q[ad2_entry_q] <= addr_count_q;
        addr_count_q              <= addr_count_q + 1;
      end

      for (int p = 0; p < P; p++) begin
        if (orq_valid[p] && orq_ready[p] && orq_row_first[p]) read_q[orq_entry[p*ENTRY_W+:ENTRY_W]] <= 1'b1;
        if (odl_valid[p] && !odl_state[p] && odl_last[p]) row_in_q[odl_entry[p*ENTRY_W+:ENTRY_W]] <= 1'b1;
        if (opt_b_valid[p] && opt_b_final[p]) final_q[opt_b_entry[p*ENTRY_W+:ENTRY_W]] <= 1'b1;
      end

      if (sel_take) begin
        taken_q[sel_entry]   <= 1'b1;
        discard_q[sel_entry] <= sel_discard;
      end
      if (upd_done_valid) done_q[upd_done_entry] <= 1'b1;
      if (row_aw) aw_q[row_aw_entry] <= 1'b1;

      // Walk complete in every slice
      if (inv_valid && inv_all) begin
        inv_got_q <= '0;
        if (row_walk < ENTRIES) begin
          inv_need_q[row_walk] <= 1'b0;
          inv_done_q[row_walk] <= 1'b1;
        end
      end else if (inv_valid) begin
        inv_got_q <= inv_got_q | inv_ready;
      end

      // A slice stalls a fenced row from the cycle after the set and counts a passed row
      // in the cycle after it passed. The count in the cycle after the set therefore
      // holds every row that got past the fence before it took effect.
      set_seen_q       <= wfn_set_valid;
      set_seen_entry_q <= wfn_set_entry;
      if (set_seen_q) begin
        snap_q[set_seen_entry_q]       <= 1'b1;
        snap_value_q[set_seen_entry_q] <= fnc_passed;
      end

      if (rel_take) begin
        live_q[rel_entry] <= 1'b0;
        rmw_q[rel_entry]  <= 1'b0;
      end
    end
  end

  // HAZARD TABLE
  a_admit_free :
  assert property (admit |-> !live_q[free_entry]);
  a_one_rmw_admit :
  assert property (admit_go |-> !rmw_clash(hdr_key, free_entry));
  a_wait_behind_rmw :
  assert property (admit && hdr_park |-> row_live(hdr_key));
  a_launch_waiting :
  assert property (launch |-> live_q[launch_entry] && wait_q[launch_entry]);
  a_one_rmw_launch :
  assert property (launch |-> !rmw_clash(key_of(launch_entry), launch_entry));
  a_release_live :
  assert property (rel_take |-> live_q[rel_entry] && rmw_q[rel_entry]);
  a_release_finished :
  assert property (rel_take |-> (aw_q[rel_entry] && final_q[rel_entry])
      || (taken_q[rel_entry] && discard_q[rel_entry] && done_q[rel_entry]));
  a_discard_done :
  assert property (upd_done_valid |-> taken_q[upd_done_entry] && discard_q[upd_done_entry]);

  // A completion for an entry that is leaving would set the done bit of the
  // next update admitted to that entry, so it must name a live entry not yet done.
  a_done_names_live :
  assert property (upd_done_valid |-> live_q[upd_done_entry] && !done_q[upd_done_entry]
      && !final_q[upd_done_entry] && !(rel_take && (rel_entry == upd_done_entry)));

  generate
    for (genvar e = 0; e < ENTRIES; e++) begin : g_age
      a_entry_progress :
      assert property (live_q[e] |-> age_q[e] < AGE_LIMIT);
    end
  endgenerate

  // READ-MODIFY-WRITE ORDER
  generate
    for (genvar p = 0; p < P; p++) begin : g_port
      wire [ENTRY_W-1:0] rd_entry = orq_entry[p*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] dl_entry = odl_entry[p*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] b_entry = opt_b_entry[p*ENTRY_W+:ENTRY_W];

      a_read_started :
      assert property (orq_valid[p] |-> rmw_q[rd_entry] && !taken_q[rd_entry]);
      a_delivery_reserved :
      assert property (odl_valid[p] |-> live_q[dl_entry] && read_q[dl_entry] && !taken_q[dl_entry]);
      a_response_written :
      assert property (opt_b_valid[p] |-> live_q[b_entry] && aw_q[b_entry] && !final_q[b_entry]);
      a_final_names_live :
      assert property (opt_b_valid[p] && opt_b_final[p] |-> live_q[b_entry] && !done_q[b_entry]
          && !(rel_take && (rel_entry == b_entry)));
      a_aw_room :
      assert property (opt_aw_push[p] |-> opt_aw_room[p]);
      a_w_room :
      assert property (opt_w_push[p] |-> opt_w_room[p]);

      a_orq_hold :
      assert property (orq_valid[p] && !orq_ready[p] |=> orq_valid[p] && $stable(
          {orq_addr[p*ADDR_W+:ADDR_W], orq_beats[p*PIECE_BEATS_W+:PIECE_BEATS_W], orq_row_first[p],
           orq_row_last[p], orq_tag[p*TAG_W+:TAG_W], rd_entry, orq_state[p]}
      ));
    end
  endgenerate

  a_issue_room :
  assert property (is_valid_q |-> !upd_full);
  // The slot RAM is read ahead at a pop, so that rows follow each other without a gap.
  a_slot_read_ahead :
  assert property (upd_slot_pop |=> upd_read_slot == upd_slot_head);
  a_take_delivered :
  assert property (sel_take |-> rmw_q[sel_entry] && row_in_q[sel_entry] && !taken_q[sel_entry]);
  a_write_taken :
  assert property (row_aw |-> taken_q[row_aw_entry] && !discard_q[row_aw_entry] && !aw_q[row_aw_entry]);
  a_write_invalidated :
  assert property (row_aw |-> inv_done_q[row_aw_entry]);
  a_state_write_invalidated :
  assert property (state_aw |-> adagrad_q[row_aw_entry] && aw_q[row_aw_entry] && inv_done_q[row_aw_entry]);
  a_write_fenced :
  assert property (row_aw |-> snap_q[row_aw_entry] && fence_drained(row_aw_entry));

  // INVALIDATION AND FENCE
  a_inv_hold :
  assert property (inv_valid && !inv_all |=> inv_valid && $stable(
      {inv_table, inv_version, inv_addr, inv_bytes, inv_state_valid, inv_state_addr}
  ));
  a_inv_gap :
  assert property (inv_valid && inv_all |=> !inv_valid);
  // Every walk is the one walk of an entry's row over the row's bytes. An
  // Adagrad row's walk also names its state word, an SGD row's names none.
  a_inv_row :
  assert property (inv_valid |-> row_walk < ENTRIES && inv_bytes == row_bytes_q[row_walk]
      && inv_state_valid == adagrad_q[row_walk]
      && (!inv_state_valid || inv_state_addr == state_addr_q[row_walk]));
  // The fence entry holds the row's first and last byte and, for Adagrad, its state word.
  a_fence_set_bounds :
  assert property (wfn_set_valid |-> wfn_set_addr == row_addr_q[wfn_set_entry]
      && wfn_set_last == row_addr_q[wfn_set_entry] + ADDR_W'(row_bytes_q[wfn_set_entry]) - 1'b1
      && wfn_set_state_valid == adagrad_q[wfn_set_entry]
      && (!wfn_set_state_valid || wfn_set_state == state_addr_q[wfn_set_entry]));
  a_fence_set_live :
  assert property (wfn_set_valid |-> rmw_q[wfn_set_entry]);
  a_fence_set_clear :
  assert property (wfn_set_valid && wfn_clr_valid |-> wfn_set_entry != wfn_clr_entry);

  // HANDSHAKES HOLD
  a_bop_hold :
  assert property (bop_valid && !bop_ready |=> bop_valid && $stable(
      {bop_head, bop_tag, bop_row, bop_sumsq, bop_data, bop_last, bop_end}
  ));
  a_bop_beat_after_admit :
  assert property (bop_valid && bop_ready && admit |-> !bop_head);
  a_ev_hold :
  assert property (ev_valid && !ev_ready |=> ev_valid && $stable(
      {ev_code, ev_tag, ev_bag, ev_pos, ev_fault}
  ));

  // COVERAGE
  c_row_waits :
  cover property (admit && hdr_park);
  c_launch :
  cover property (launch);
  c_discard :
  cover property (sel_take && sel_discard);
  c_state_walk :
  cover property (inv_valid && inv_all && inv_state_valid);
  c_row_walk :
  cover property (inv_valid && inv_all && !inv_state_valid);

endmodule

bind emb_opt emb_opt_sva u_sva (
    .*,
    .admit_go(u_haz.admit_go),
    .hdr_park(u_haz.hdr_park),
    .hdr_key(u_haz.hdr_key),
    .launch(u_haz.launch),
    .launch_entry(u_haz.launch_entry),
    .ent_key_q(u_haz.ent_key_q),
    .rel_take(u_haz.rel_take),
    .sel_discard(u_wb.sel_discard),
    .is_valid_q(u_wb.is_valid_q),
    .row_aw(u_wb.u_upd.sq_start),
    .row_aw_entry(u_wb.u_upd.hd_entry),
    .state_aw(u_wb.u_upd.sq_state),
    .upd_full(u_wb.u_upd.slot_count == u_wb.u_upd.SLOTS),
    .upd_slot_pop(u_wb.u_upd.slot_pop),
    .upd_slot_head(u_wb.u_upd.slot_head),
    .upd_read_slot(u_wb.u_upd.hd_read_slot_q)
);
