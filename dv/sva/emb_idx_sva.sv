// Bound checker for the forward expander.
module emb_idx_sva #(
    parameter PORTS  = 4,
    parameter SLOTS  = 8,
    parameter SLOT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_done,
    input logic             dsp_valid,
    input logic             dsp_ready,
    input logic             idx_done_valid,
    input logic [      3:0] idx_done_tag,
    input logic             crd_req_valid,
    input logic             crd_req_ready,
    input logic [     47:0] crd_req_addr,
    input logic [      7:0] crd_req_len,
    input logic [      5:0] crd_req_id,
    input logic [    255:0] sreq_payload,
    input logic [PORTS-1:0] sreq_valid,
    input logic [PORTS-1:0] sreq_ready,
    input logic [      1:0] sreq_kind,
    input logic [      3:0] sreq_beats,
    input logic             sreq_row_last,
    input logic [     47:0] sreq_addr,
    input logic [SLOT_W-1:0] sreq_slot,
    input logic [     10:0] sreq_dim,
    input logic [PORTS*SLOTS-1:0] slot_busy,
    input logic [PORTS*SLOTS-1:0] slot_take,
    input logic [PORTS*SLOTS-1:0] slot_release,
    input logic             res_valid,
    input logic             res_ready,
    input logic [    127:0] res_payload,
    input logic             ev_valid,
    input logic             ev_ready,
    input logic [    127:0] ev_payload,
    input logic             rowq_push,
    input logic             rowq_in_ready,
    input logic             ret_valid,
    input logic [      5:0] ret_id
);

  `include "emb_defs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // NOTHING BEFORE INITIALIZATION
  a_no_req_before_init :
  assert property (!init_done |-> !crd_req_valid && !res_valid && (sreq_valid == '0) && !dsp_ready);

  // HANDSHAKES HOLD
  a_crd_hold :
  assert property (crd_req_valid && !crd_req_ready |=> crd_req_valid && $stable(
      {crd_req_addr, crd_req_len, crd_req_id}
  ));
  a_sreq_hold :
  assert property ((sreq_valid != '0) && ((sreq_valid & sreq_ready) == '0) |=> $stable(
      sreq_valid
  ) && $stable(
      sreq_payload
  ));
  a_res_hold :
  assert property (res_valid && !res_ready |=> res_valid && $stable(res_payload));
  a_ev_hold :
  assert property (ev_valid && !ev_ready |=> ev_valid && $stable(ev_payload));

  // CONTROL READ RULES
  a_crd_id_range :
  assert property (crd_req_valid |-> crd_req_id >= CQ_CTRL_IDS);
  a_crd_aligned :
  assert property (crd_req_valid |-> crd_req_addr[BEAT_SHIFT-1:0] == '0);
  a_crd_len :
  assert property (crd_req_valid |-> crd_req_len < 8'd16);
  a_crd_4k :
  assert property (crd_req_valid |->
                             (crd_req_addr[11:0] + ((crd_req_len + 13'd1) << BEAT_SHIFT)) <= 13'd4096);
  a_ret_id_range :
  assert property (ret_valid |-> ret_id >= CQ_CTRL_IDS);

  // SLICE REQUEST SHAPE
  a_sreq_onehot :
  assert property ($onehot0(sreq_valid));
  a_piece_beats :
  assert property ((sreq_valid != '0) && (sreq_kind == KIND_ROW) |->
                                  (sreq_beats != 0) && (sreq_beats <= PIECE_BEATS));
  a_piece_line :
  assert property ((sreq_valid != '0) && (sreq_kind == KIND_ROW) |->
                                 (sreq_addr[7:0] + (sreq_beats << BEAT_SHIFT)) <= 12'd256 + sreq_addr[BEAT_SHIFT-1:0]);
  a_token_kind :
  assert property ((sreq_valid != '0) |-> sreq_kind != 2'd3);
  a_nonrow_shape :
  assert property ((sreq_valid != '0) && (sreq_kind != KIND_ROW) |-> (sreq_beats == 0) && sreq_row_last);

  // BAG SLOTS
  // A bag whose rows need more than one slot's accumulators holds an aligned pair.
  a_slot_take_free :
  assert property ((slot_take & slot_busy) == '0);
  a_slot_release_busy :
  assert property ((slot_release & ~slot_busy) == '0);
  a_pair_slot_even :
  assert property ((sreq_valid != '0) && (sreq_dim > ACC_SLOT_CHUNKS * LANES) |-> !sreq_slot[0]);

  // ROW QUEUE NEVER OVERFLOWS UNDER ITS CREDIT
  a_rowq_room :
  assert property (rowq_push |-> rowq_in_ready);

  // ONE DONE AT A TIME
  a_done_pulse :
  assert property (idx_done_valid |=> !idx_done_valid || $changed(idx_done_tag));

  c_row_token :
  cover property (((sreq_valid & sreq_ready) != '0) && (sreq_kind == KIND_ROW));
  c_end_token :
  cover property (((sreq_valid & sreq_ready) != '0) && (sreq_kind == KIND_END));

endmodule

bind emb_idx emb_idx_sva #(
    .PORTS (NUM_PORTS),
    .SLOTS (BAG_SLOTS),
    .SLOT_W(BAG_SLOT_W)
) u_emb_idx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .dsp_valid(dsp_valid),
    .dsp_ready(dsp_ready),
    .idx_done_valid(idx_done_valid),
    .idx_done_tag(idx_done_tag),
    .crd_req_valid(crd_req_valid),
    .crd_req_ready(crd_req_ready),
    .crd_req_addr(crd_req_addr),
    .crd_req_len(crd_req_len),
    .crd_req_id(crd_req_id),
    .sreq_payload({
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
      sreq_ofmt
    }),
    .sreq_valid(sreq_valid),
    .sreq_ready(sreq_ready),
    .sreq_kind(sreq_kind),
    .sreq_beats(sreq_beats),
    .sreq_row_last(sreq_row_last),
    .sreq_addr(sreq_addr),
    .sreq_slot(sreq_slot),
    .sreq_dim(sreq_dim),
    .slot_busy(u_bag.slot_busy),
    .slot_take(u_bag.slot_take),
    .slot_release(u_bag.slot_release),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_payload({
      res_words, res_bytes, res_tag, res_ring, res_port, res_mem, res_mem_addr, res_first
    }),
    .ev_valid(ev_valid),
    .ev_ready(ev_ready),
    .ev_payload({ev_code, ev_tag, ev_ring, ev_bag, ev_pos, ev_fault, ev_zero}),
    .rowq_push(u_row.c_valid),
    .rowq_in_ready(u_row.rq_in_ready),
    .ret_valid(crd_ret_valid),
    .ret_id(crd_ret_id)
);
