// Bound checker for emb_rd.
module emb_rd_sva #(
    parameter PORT_INDEX  = 0,
    parameter PIECE_BEATS = 4,
    parameter BEAT_SHIFT  = 6,
    parameter SLOT_W      = 3
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic sreq_valid,
    input logic sreq_ready,
    input logic [1:0] sreq_kind,
    input logic [47:0] sreq_addr,
    input logic [3:0] sreq_beats,
    input logic sreq_row_last,
    input logic [7:0] sreq_row_beats,
    input logic [3:0] sreq_tag,
    input logic [SLOT_W-1:0] sreq_slot,
    input logic sreq_bag_first,
    input logic sreq_bag_last,
    input logic [9:0] slc_free_beats,
    input logic orq_valid,
    input logic orq_ready,
    input logic [47:0] orq_addr,
    input logic [3:0] orq_beats,
    input logic orq_row_first,
    input logic orq_row_last,
    input logic [3:0] orq_tag,
    input logic orq_state,
    input logic alc_opt,
    input logic alc_first,
    input logic lkp_nocache,
    input logic fnc_check_valid,
    input logic fnc_stall,
    input logic [15:0] cq_cancel,
    input logic [15:0] rd_tag_busy,
    input logic [7:0] m_axi_arid,
    input logic [47:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic [3:0] m_axi_arcache,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rready,
    input logic crd_req_ready,
    input logic crd_ret_valid,
    input logic alc_valid,
    input logic tok_is_row,
    input logic lkp_ready,
    input logic head_valid,
    input logic head_mshr_valid,
    input logic [5:0] head_mshr,
    input logic [63:0] mshr_merged,
    input logic [3:0] head_tag,
    input logic head_drop,
    input logic head_direct,
    input logic head_pop,
    input logic iss_valid,
    input logic isq_in_ready,
    input logic [47:0] tok_addr,
    input logic [47:0] fnc_next_addr,
    input logic [47:0] tok_last,
    input logic [47:0] fnc_next_last,
    input logic row_take,
    input logic [7:0] fid_head,
    input logic [8:0] fid_level,
    input logic [8:0] rd_fill_q,
    input logic rd_fill_active,
    input logic [8:0] head_start,
    input logic rwr_valid,
    input logic [8:0] rwr_addr,
    input logic rel_opt,
    input logic [7:0] rel_beats,
    input logic alc_last,
    input logic [3:0] alc_beats,
    input logic fid_push,
    input logic fid_in_ready,
    input logic r0_row,
    input logic r0_last,
    input logic [7:0] r0_id,
    input logic rel_valid,
    input logic [3:0] rel_tag,
    input logic sreq_row_open_q,
    input logic tok_valid,
    input logic [9:0] rob_free_beats,
    input logic [9:0] rd_opt_beats_q,
    input logic [9:0] bwd_read_limit
);

  localparam ROW_IDS = (PORT_INDEX == 0) ? 192 : 256;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INITIALIZATION
  a_no_ar_before_init :
  assert property (!init_done |-> !m_axi_arvalid);
  a_no_rready_before_init :
  assert property (!init_done |-> !m_axi_rready);
  a_no_sreq_before_init :
  assert property (!init_done |-> !sreq_ready);
  a_no_orq_before_init :
  assert property (!init_done |-> !orq_ready);

  // AR CHANNEL
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_ar_fixed :
  assert property (m_axi_arvalid |-> m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 && m_axi_arsize == 3'(BEAT_SHIFT));
  a_ar_row_id_range :
  assert property (m_axi_arvalid && (PORT_INDEX != 0 || m_axi_arid < 8'hC0) |-> {1'b0, m_axi_arid} < 9'(ROW_IDS));

  // SLICE REQUEST INPUT
  a_sreq_stable :
  assert property (sreq_valid && !sreq_ready |=> sreq_valid && $stable(
      {sreq_kind, sreq_addr, sreq_beats, sreq_row_last, sreq_row_beats, sreq_tag, sreq_slot, sreq_bag_first,
       sreq_bag_last}
  ));
  a_sreq_row_beats :
  assert property (sreq_valid && sreq_kind == 2'd0 |-> sreq_beats != 0 && sreq_beats <= 4'(PIECE_BEATS)
                   && sreq_row_beats != 0);
  a_sreq_token_one_piece :
  assert property (sreq_valid && sreq_kind != 2'd0 |-> sreq_row_last && !sreq_row_open_q);

  // OPTIMIZER READ INPUT
  a_orq_stable :
  assert property (orq_valid && !orq_ready |=> orq_valid && $stable(
      {orq_addr, orq_beats, orq_row_first, orq_row_last, orq_tag, orq_state}
  ));
  a_orq_beats :
  assert property (orq_valid |-> orq_beats != 0 && orq_beats <= 4'(PIECE_BEATS));
  a_orq_state_one_beat :
  assert property (orq_valid && orq_state |-> orq_beats == 1 && orq_row_first && orq_row_last);

  // OPTIMIZER ROWS AND THE FENCE
  a_opt_skips_cache :
  assert property (alc_valid |-> lkp_nocache == alc_opt);
  a_fenced_row_held :
  assert property (alc_valid && !alc_opt && alc_first && fnc_check_valid |-> !fnc_stall);
  // The fence registers its answer for the bounds sent a cycle before.
  a_fence_next_head :
  assert property (tok_valid && $past(rst_n) |-> tok_addr == $past(fnc_next_addr)
                   && tok_last == $past(fnc_next_last));

  // ROW BOUNDS AT THE FENCE
  // The first piece of a forward row carries the last byte of the row's last
  // beat, counted from the beat that holds the row's first byte.
  logic [47:0] tok_last_m[$];
  logic tok_first_m[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_last_m.delete();
      tok_first_m.delete();
    end else begin
      if (alc_valid && !alc_opt && tok_last_m.size() != 0) begin
        void'(tok_last_m.pop_front());
        void'(tok_first_m.pop_front());
      end
      if (sreq_valid && sreq_ready) begin
        tok_last_m.push_back((sreq_addr & ~48'((1 << BEAT_SHIFT) - 1)) + (48'(sreq_row_beats) << BEAT_SHIFT) - 48'd1);
        tok_first_m.push_back(sreq_kind == 2'd0 && !sreq_row_open_q);
      end
    end
  end

  a_fence_row_last :
  assert property (tok_valid && tok_is_row && tok_first_m.size() != 0 && tok_first_m[0]
                   |-> tok_last == tok_last_m[0]);
  a_fence_row_first :
  assert property (fnc_check_valid |-> tok_first_m.size() != 0 && tok_first_m[0]);

  // BACKWARD SHARE
  a_opt_beats_in_rob :
  assert property (11'(rd_opt_beats_q) + 11'(rob_free_beats) <= 11'd512);
  wire fwd_in_slice = (tok_valid && !(fnc_check_valid && fnc_stall))
                      || (11'(rd_opt_beats_q) + 11'(rob_free_beats) != 11'd512);
  a_opt_share :
  assert property (alc_valid && alc_first && alc_opt && fwd_in_slice
                   |-> rd_opt_beats_q == 0 || rd_opt_beats_q < bwd_read_limit);
  c_opt_share_held :
  cover property (fwd_in_slice && rd_opt_beats_q != 0 && rd_opt_beats_q >= bwd_read_limit);

  // QUEUES
  a_lookup_ready :
  assert property (alc_valid && tok_is_row |-> lkp_ready);
  a_fid_room :
  assert property (fid_push |-> fid_in_ready);
  a_issue_queue_room :
  assert property (iss_valid && !(head_direct && head_pop) |-> isq_in_ready);
  a_free_beats_range :
  assert property (slc_free_beats <= 10'd512);

  // CANCELLATION
  a_cancel_only_cancelled :
  assert property (head_drop |-> head_valid && cq_cancel[head_tag] && !(head_mshr_valid && mshr_merged[head_mshr]));
  a_no_issue_cancelled :
  assert property (row_take |-> !cq_cancel[head_tag] || (head_mshr_valid && mshr_merged[head_mshr]));

  // CONTROL RETURNS ON OTHER PORTS
  if (PORT_INDEX != 0) begin : g_other_port
    a_no_ctrl_other_ports :
    assert property (!crd_ret_valid && !crd_req_ready);
  end else begin : g_ctrl_port
    a_ctrl_to_ar :
    assert property (crd_req_ready |=> m_axi_arvalid && m_axi_arid >= 8'hC0);
    a_ctrl_not_rob :
    assert property (crd_ret_valid |-> !r0_row);
  end

  // ID OWNERSHIP
  logic [255:0] id_busy_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
    end else begin
      if (row_take) id_busy_q[fid_head] <= 1'b1;
      if (r0_row && r0_last) id_busy_q[r0_id] <= 1'b0;
    end
  end

  a_issue_free_id :
  assert property (row_take |-> !id_busy_q[fid_head]);
  a_beat_outstanding_id :
  assert property (r0_row |-> id_busy_q[r0_id]);

  a_ar_busy_id :
  assert property (m_axi_arvalid && (PORT_INDEX != 0 || m_axi_arid < 8'hC0) |-> id_busy_q[m_axi_arid]);
  a_fill_no_busy :
  assert property (rd_fill_active |-> id_busy_q == '0);
  a_id_count :
  assert property (fid_level + 9'($countones(id_busy_q)) == rd_fill_q);

  // BEAT PLACEMENT
  logic [8:0] next_beat_m[256];
  logic [8:0] rwr_addr_m;
  always_ff @(posedge clk) begin
    if (r0_row) begin
      next_beat_m[r0_id] <= next_beat_m[r0_id] + 1'b1;
      rwr_addr_m <= next_beat_m[r0_id];
    end
    if (row_take) next_beat_m[fid_head] <= head_start;
  end

  a_rob_write_place :
  assert property (rwr_valid |-> rwr_addr == rwr_addr_m);

  // BACKWARD SHARE
  // Rows in allocation order, as the ROB frees them.
  int rob_beats_m[$];
  logic rob_opt_m[$];
  int opt_beats_m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_beats_m.delete();
      rob_opt_m.delete();
    end else begin
      if (rel_valid && rob_beats_m.size() != 0) begin
        void'(rob_beats_m.pop_front());
        void'(rob_opt_m.pop_front());
      end
      if (alc_valid && alc_first) begin
        rob_beats_m.push_back(int'(alc_beats));
        rob_opt_m.push_back(alc_opt);
      end else if (alc_valid && rob_beats_m.size() != 0) begin
        rob_beats_m[rob_beats_m.size()-1] = rob_beats_m[rob_beats_m.size()-1] + int'(alc_beats);
      end
    end
  end

  int front_beats;
  logic front_opt;
  always_comb begin
    opt_beats_m = 0;
    foreach (rob_beats_m[k]) if (rob_opt_m[k]) opt_beats_m += rob_beats_m[k];
    front_beats = (rob_beats_m.size() != 0) ? rob_beats_m[0] : -1;
    front_opt = (rob_opt_m.size() != 0) ? rob_opt_m[0] : 1'b0;
  end

  a_release_oldest :
  assert property (rel_valid |-> int'(rel_beats) == front_beats && rel_opt == front_opt);
  a_opt_beats_count :
  assert property (int'(rd_opt_beats_q) == opt_beats_m);

  // TAG BUSY MODEL
  int busy_rows[16];
  logic [15:0] busy_model;
  always_comb begin
    for (int t = 0; t < 16; t++) begin
      busy_model[t] = (busy_rows[t] != 0) || (sreq_valid && sreq_ready && !sreq_row_open_q && sreq_tag == 4'(t))
                    || (orq_valid && orq_ready && orq_row_first && orq_tag == 4'(t));
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < 16; t++) busy_rows[t] <= 0;
    end else begin
      for (int t = 0; t < 16; t++) begin
        busy_rows[t] <= busy_rows[t]
                      + ((sreq_valid && sreq_ready && !sreq_row_open_q && sreq_tag == 4'(t)) ? 1 : 0)
                      + ((orq_valid && orq_ready && orq_row_first && orq_tag == 4'(t)) ? 1 : 0)
                      - ((rel_valid && rel_tag == 4'(t)) ? 1 : 0);
      end
    end
  end

  a_tag_busy_model :
  assert property (rd_tag_busy == busy_model);
  a_release_busy_tag :
  assert property (rel_valid |-> busy_rows[rel_tag] != 0);

endmodule

bind emb_rd emb_rd_sva #(
    .PORT_INDEX (PORT_INDEX),
    .PIECE_BEATS(PIECE_BEATS),
    .BEAT_SHIFT (BEAT_SHIFT),
    .SLOT_W     (BAG_SLOT_W)
) u_emb_rd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .sreq_valid(sreq_valid),
    .sreq_ready(sreq_ready),
    .sreq_kind(sreq_kind),
    .sreq_addr(sreq_addr),
    .sreq_beats(sreq_beats),
    .sreq_row_last(sreq_row_last),
    .sreq_row_beats(sreq_row_beats),
    .sreq_tag(sreq_tag),
    .sreq_slot(sreq_slot),
    .sreq_bag_first(sreq_bag_first),
    .sreq_bag_last(sreq_bag_last),
    .slc_free_beats(slc_free_beats),
    .orq_valid(orq_valid),
    .orq_ready(orq_ready),
    .orq_addr(orq_addr),
    .orq_beats(orq_beats),
    .orq_row_first(orq_row_first),
    .orq_row_last(orq_row_last),
    .orq_tag(orq_tag),
    .orq_state(orq_state),
    .alc_opt(alc_opt),
    .alc_first(alc_first),
    .lkp_nocache(lkp_nocache),
    .fnc_check_valid(fnc_check_valid),
    .fnc_stall(fnc_stall),
    .cq_cancel(cq_cancel),
    .rd_tag_busy(rd_tag_busy),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready(m_axi_rready),
    .crd_req_ready(crd_req_ready),
    .crd_ret_valid(crd_ret_valid),
    .alc_valid(alc_valid),
    .tok_is_row(tok_is_row),
    .lkp_ready(lkp_ready),
    .head_valid(head_valid),
    .head_mshr_valid(head_mshr_valid),
    .head_mshr(head_mshr),
    .mshr_merged(mshr_merged),
    .head_tag(head_tag),
    .head_drop(head_drop),
    .head_direct(head_direct),
    .head_pop(head_pop),
    .iss_valid(iss_valid),
    .isq_in_ready(isq_in_ready),
    .tok_addr(tok_addr),
    .fnc_next_addr(fnc_next_addr),
    .tok_last(tok_last),
    .fnc_next_last(fnc_next_last),
    .row_take(row_take),
    .fid_head(fid_head),
    .fid_level(fid_level),
    .rd_fill_q(rd_fill_q),
    .rd_fill_active(rd_fill_active),
    .head_start(head_start),
    .rwr_valid(rwr_valid),
    .rwr_addr(rwr_addr),
    .rel_opt(rel_opt),
    .rel_beats(rel_beats),
    .alc_last(alc_last),
    .alc_beats(alc_beats),
    .fid_push(fid_push),
    .fid_in_ready(fid_in_ready),
    .r0_row(r0_row),
    .r0_last(r0_last),
    .r0_id(r0_id),
    .rel_valid(rel_valid),
    .rel_tag(rel_tag),
    .sreq_row_open_q(sreq_row_open_q),
    .tok_valid(tok_valid),
    .rob_free_beats(rob_free_beats),
    .rd_opt_beats_q(rd_opt_beats_q),
    .bwd_read_limit(bwd_read_limit)
);
