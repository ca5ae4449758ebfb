// Bound checker for the backward expander.
module emb_bxp_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        bdsp_valid,
    input logic        bdsp_ready,
    input logic [ 3:0] bdsp_tag,
    input logic        bxp_done_valid,
    input logic [ 3:0] bxp_done_tag,
    input logic [15:0] bxp_tag_busy,
    input logic        crd_req_valid,
    input logic        crd_req_ready,
    input logic [47:0] crd_req_addr,
    input logic [ 7:0] crd_req_len,
    input logic [ 5:0] crd_req_id,
    input logic        bbg_valid,
    input logic        bbg_ready,
    input logic [47:0] bbg_addr,
    input logic        btk_valid,
    input logic        btk_ready,
    input logic [31:0] btk_row,
    input logic [31:0] btk_scale,
    input logic [31:0] btk_pos,
    input logic        btk_end,
    input logic        btk_skip,
    input logic        btk_bag_last,
    input logic        ev_valid,
    input logic        ev_ready,
    input logic [ 7:0] ev_code,
    input logic        job_live,
    input logic [ 1:0] sl_live,
    input logic        job_ended,
    input logic [ 3:0] job_tag,
    input logic        fetch_busy,
    input logic [ 5:0] rc_count,
    input logic        ev_push,
    input logic        ev_in_ready,
    input integer      recip_lat,
    input integer      leaf_recip_lat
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
  a_bbg_hold :
  assert property (bbg_valid && !bbg_ready |=> bbg_valid && $stable(bbg_addr));
  a_btk_hold :
  assert property (btk_valid && !btk_ready |=> btk_valid && $stable(
      {btk_row, btk_scale, btk_pos, btk_end, btk_skip, btk_bag_last}
  ));
  a_ev_hold :
  assert property (ev_valid && !ev_ready |=> ev_valid && $stable(ev_code));

  // CONTROL READS
  a_crd_id_range :
  assert property (crd_req_valid |-> (crd_req_id >= 6'd48) && (crd_req_id < 6'd56));
  a_crd_no_4k_cross :
  assert property (crd_req_valid |->
      ({1'b0, crd_req_addr[11:0]} + ({5'd0, crd_req_len} + 13'd1) * BEAT_BYTES) <= 13'h1000);
  a_crd_aligned :
  assert property (crd_req_valid |-> (crd_req_addr[BEAT_SHIFT-1:0] == '0));

  // JOBS
  a_two_jobs :
  assert property (&sl_live |-> !bdsp_ready);
  a_done_idle :
  assert property (bxp_done_valid |-> !fetch_busy && (rc_count == 6'd0) && !btk_valid);
  a_done_tag :
  assert property (bxp_done_valid |-> job_live && (bxp_done_tag == job_tag));
  a_busy_live :
  assert property (job_live |-> bxp_tag_busy[job_tag]);
  a_busy_at_dispatch :
  assert property (bdsp_valid && bdsp_ready |-> bxp_tag_busy[bdsp_tag]);
  a_no_token_after_end :
  assert property (job_ended |-> !(btk_valid && !btk_end));
  a_token_live :
  assert property (btk_valid || bbg_valid |-> job_live);
  a_event_room :
  assert property (ev_push |-> ev_in_ready);
  a_recip_latency :
  assert property (recip_lat == leaf_recip_lat);

  // COVERAGE
  c_skip_token :
  cover property (btk_valid && btk_ready && btk_skip);
  c_end_token :
  cover property (btk_valid && btk_ready && btk_end);
  c_token_stall :
  cover property (btk_valid && !btk_ready);

endmodule

bind emb_bxp emb_bxp_sva u_sva (
    .*,
    .recip_lat(RECIP_LAT),
    .leaf_recip_lat(u_recip.RECIP_LATENCY)
);
