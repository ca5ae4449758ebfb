// Bound checker for the gradient scatter unit.
module emb_bwd_sva #(
    parameter SEGCAP = 512
) (
    input logic              clk,
    input logic              rst_n,
    input logic              crd_req_valid,
    input logic              crd_req_ready,
    input logic [      47:0] crd_req_addr,
    input logic [       7:0] crd_req_len,
    input logic [       5:0] crd_req_id,
    input logic              bop_valid,
    input logic              bop_ready,
    input logic              bop_head,
    input logic              bop_last,
    input logic              bop_end,
    input logic [       3:0] bop_tag,
    input logic [      31:0] bop_row,
    input logic [      31:0] bop_sumsq,
    input logic [      15:0] bwd_tag_busy,
    input logic              ev_valid,
    input logic              ev_ready,
    input logic [       7:0] ev_code,
    input logic [SEGCAP-1:0] cam_match,
    input logic              tok_go,
    input logic              tok_skip,
    input logic              st_wr_en,
    input logic              st_wr_half,
    input logic              st_rd_en,
    input logic              st_rd_half,
    input logic              dr_rd_en,
    input logic              drain_busy,
    input logic              drain_half,
    input logic              fill_half,
    input logic              is_op,
    input logic              is_hazard,
    input logic              rel_valid,
    input logic              rel_ready,
    input logic              sq_push,
    input logic              sq_push_ready,
    input logic              ch_push,
    input logic              ch_push_ready,
    input logic              in_push,
    input logic              in_push_ready,
    input logic              ev_push,
    input logic              ev_in_ready,
    input logic              gb_write,
    input logic              gb_write_owned,
    input logic              tok_alloc,
    input logic              seg_full,
    input logic              seg_full_hit
);

  `include "emb_defs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKES HOLD
  a_crd_hold :
  assert property (crd_req_valid && !crd_req_ready |=> crd_req_valid && $stable(
      {crd_req_addr, crd_req_len, crd_req_id}
  ));
  a_bop_hold :
  assert property (bop_valid && !bop_ready |=> bop_valid && $stable(
      {bop_head, bop_last, bop_end, bop_tag, bop_row, bop_sumsq}
  ));
  a_ev_hold :
  assert property (ev_valid && !ev_ready |=> ev_valid && $stable(ev_code));

  // CONTROL READS
  a_crd_id_range :
  assert property (crd_req_valid |-> (crd_req_id >= 6'd56));
  a_crd_no_4k_cross :
  assert property (crd_req_valid |->
      ({1'b0, crd_req_addr[11:0]} + ({5'd0, crd_req_len} + 13'd1) * BEAT_BYTES) <= 13'h1000);

  // COMBINED ROWS
  a_end_item :
  assert property (bop_valid && bop_end |-> bop_last && !bop_head);
  a_bop_busy :
  assert property (bop_valid |-> bwd_tag_busy[bop_tag]);

  // COMBINING STORE
  a_alloc_room :
  assert property (tok_alloc |-> !seg_full);
  a_cam_unique :
  assert property (tok_go && !tok_skip |-> $onehot0(cam_match));
  // The store writes in the cycle after st_wr_en.
  a_no_write_to_drain :
  assert property ($past(st_wr_en) && drain_busy |-> $past(st_wr_half) != drain_half);
  a_one_reader_per_half :
  assert property (st_rd_en && dr_rd_en |-> st_rd_half != drain_half);
  a_fill_not_drain :
  assert property (drain_busy |-> fill_half != drain_half);
  a_no_hazard_issue :
  assert property (is_op |-> !is_hazard);
  a_write_has_op :
  assert property (st_wr_en |-> $past(is_op, 5));
  a_release_fetched :
  assert property (rel_valid |-> rel_ready);
  a_gradient_owned :
  assert property (gb_write |-> gb_write_owned);

  // QUEUE ROOM
  a_sumsq_room :
  assert property (sq_push |-> sq_push_ready);
  a_chunk_room :
  assert property (ch_push |-> ch_push_ready);
  a_info_room :
  assert property (in_push |-> in_push_ready);
  a_event_room :
  assert property (ev_push |-> ev_in_ready);

  // COVERAGE
  c_cam_hit :
  cover property (tok_go && !tok_skip && (cam_match != '0));
  c_hazard_stall :
  cover property (is_hazard);
  c_full_segment_hit :
  cover property (seg_full_hit);
  c_drain_overlap :
  cover property (drain_busy && tok_go);

endmodule

bind emb_bwd emb_bwd_sva #(
    .SEGCAP(SEGCAP_MAX)
) u_sva (
    .*,
    .rel_ready(u_grad.ent_out[u_grad.q_rel_slot] == '0 && u_grad.q_rel != u_grad.q_acc),
    .sq_push(u_drain.sum_valid),
    .sq_push_ready(u_drain.sq_f_in_ready),
    .ch_push(u_drain.or_rd_q[1]),
    .ch_push_ready(u_drain.ch_f_in_ready),
    .in_push(u_drain.in_rd_q),
    .in_push_ready(u_drain.in_f_in_ready),
    .gb_write(u_grad.ret_valid),
    .gb_write_owned(u_grad.id_busy[u_grad.u_issue.ret_id]),
    .seg_full(fill_count == acc_segcap),
    .seg_full_hit(tok_go && !tok_skip && cam_hit && (fill_count == acc_segcap))
);
