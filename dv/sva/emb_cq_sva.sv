// Bound assertions for emb_cq, its prefetch and its job table.
module emb_cq_sva #(
    parameter NUM_RINGS  = 8,
    parameter NUM_TABLES = 64,
    parameter TABLE_W    = 6
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic dsp_valid,
    input logic dsp_ready,
    input logic [3:0] dsp_tag,
    input logic bdsp_valid,
    input logic bdsp_ready,
    input logic [3:0] bdsp_tag,
    input logic [511:0] bdsp_cmd,
    input logic [NUM_TABLES-1:0] commit_tables,
    input logic d2_fire,
    input logic [3:0] d2_tag_q,
    input logic [15:0] tag_free,
    input logic own_ev_valid,
    input logic own_ev_ready,
    input logic [7:0] own_ev_code,
    input logic cpl_valid,
    input logic cpl_ready,
    input logic [47:0] cpl_addr,
    input logic [255:0] cpl_data
);

  // DISPATCH
  // The job is offered only in a cycle in which the expander is ready, so the
  // handshake cycle is the stamp cycle.
  a_dsp_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_valid |-> dsp_ready);
  a_dsp_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_valid |-> init_done);
  a_alloc_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) d2_fire |-> tag_free[d2_tag_q]);
  a_dsp_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_valid |-> tag_free[dsp_tag]);
  a_bdsp_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) bdsp_valid |-> bdsp_ready);
  a_bdsp_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) bdsp_valid |-> tag_free[bdsp_tag]);
  a_one_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) !(dsp_valid && bdsp_valid));
  a_bdsp_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdsp_valid |-> !commit_tables[bdsp_cmd[16+:TABLE_W]]);

  // COMPLETION RECORDS
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_addr
  ) && $stable(
      cpl_data
  ));
  a_cpl_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_addr[4:0] == 5'd0);

  // OWN EVENTS
  a_own_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_ev_valid && !own_ev_ready |=> own_ev_valid);

endmodule

module emb_cq_fetch_sva #(
    parameter NUM_RINGS = 8,
    parameter RING_W = 3,
    parameter BEAT_SHIFT = 6
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic crd_req_valid,
    input logic crd_req_ready,
    input logic [47:0] crd_req_addr,
    input logic [7:0] crd_req_len,
    input logic [5:0] crd_req_id,
    input logic [NUM_RINGS*3-1:0] fch_inflight_q,
    input logic [NUM_RINGS*3-1:0] fch_discard_q,
    input logic [NUM_RINGS*3-1:0] fch_filled_q,
    input logic crd_ret_valid,
    input logic [5:0] crd_ret_id,
    input logic pop_valid,
    input logic [RING_W-1:0] pop_ring
);

  // CONTROL READ REQUESTS
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      crd_req_valid && !crd_req_ready |=> crd_req_valid && $stable(
      crd_req_addr
  ) && $stable(
      crd_req_len
  ) && $stable(
      crd_req_id
  ));
  a_req_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) crd_req_valid |-> init_done);
  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      crd_req_valid |-> ({1'b0, crd_req_addr[11:0]} + (({5'd0, crd_req_len} + 13'd1) << BEAT_SHIFT)) <= 13'd4096);
  a_ret_own_id :
  assert property (@(posedge clk) disable iff (!rst_n) crd_ret_valid |-> crd_ret_id < 6'(NUM_RINGS));

  // BUFFER ACCOUNTING
  genvar r;
  generate
    for (r = 0; r < NUM_RINGS; r = r + 1) begin : g_ring
      a_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          fch_filled_q[r*3+:3] + fch_inflight_q[r*3+:3] <= 3'd4);
      a_discard :
      assert property (@(posedge clk) disable iff (!rst_n) fch_discard_q[r*3+:3] <= fch_inflight_q[r*3+:3]);
      a_pop_filled :
      assert property (@(posedge clk) disable iff (!rst_n)
          pop_valid && (pop_ring == RING_W'(r)) |-> fch_filled_q[r*3+:3] != 3'd0);
    end
  endgenerate

endmodule

module emb_cq_job_sva #(
    parameter NUM_RINGS = 8,
    parameter CPL_QUEUE = 16,
    parameter CNT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic [3:0] alloc_tag,
    input logic [15:0] job_busy_q,
    input logic [15:0] job_fwd_q,
    input logic [15:0] job_bwd_q,
    input logic idx_done_valid,
    input logic [3:0] idx_done_tag,
    input logic bxp_done_valid,
    input logic [3:0] bxp_done_tag,
    input logic ret_valid_q,
    input logic [3:0] ret_tag_q,
    input logic [15:0] job_cancel_q,
    input logic [15:0] job_active_q,
    input logic done_in_ready,
    input logic done_out_valid,
    input logic out_valid_q,
    input logic cpl_ready,
    input logic cpl_done,
    input logic [NUM_RINGS*CNT_W-1:0] cq_count_q,
    input logic [NUM_RINGS*CNT_W-1:0] cq_jobs_q,
    input logic [NUM_RINGS-1:0] ring_cq_room
);

  // TAGS
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !job_busy_q[alloc_tag]);
  a_retire_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid_q |-> job_busy_q[ret_tag_q]);
  a_retire_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid_q |-> !job_active_q[ret_tag_q]);
  a_idx_done_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      idx_done_valid |-> job_busy_q[idx_done_tag] && job_fwd_q[idx_done_tag]);
  a_bxp_done_backward :
  assert property (@(posedge clk) disable iff (!rst_n)
      bxp_done_valid |-> job_busy_q[bxp_done_tag] && job_bwd_q[bxp_done_tag]);
  a_no_alloc_retire :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_valid && ret_valid_q && (alloc_tag == ret_tag_q)));

  genvar t;
  generate
    for (t = 0; t < 16; t = t + 1) begin : g_tag
      a_busy_only_live :
      assert property (@(posedge clk) disable iff (!rst_n) !job_busy_q[t] |-> !job_active_q[t]);
      a_cancel_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          job_cancel_q[t] && !(alloc_valid && (alloc_tag == 4'(t))) |=> job_cancel_q[t]);
    end
  endgenerate

  // COMPLETION QUEUES
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q && cpl_ready |-> done_in_ready);
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_done |-> done_out_valid);

  genvar r;
  generate
    for (r = 0; r < NUM_RINGS; r = r + 1) begin : g_ring
      a_queue_max :
      assert property (@(posedge clk) disable iff (!rst_n) cq_count_q[r*CNT_W+:CNT_W] <= CNT_W'(CPL_QUEUE));
      a_jobs_reserved :
      assert property (@(posedge clk) disable iff (!rst_n) cq_jobs_q[r*CNT_W+:CNT_W] <= cq_count_q[r*CNT_W+:CNT_W]);
    end
  endgenerate

endmodule

bind emb_cq emb_cq_sva #(
    .NUM_RINGS (NUM_RINGS),
    .NUM_TABLES(NUM_TABLES),
    .TABLE_W   (TABLE_W)
) u_cq_sva (.*);
bind emb_cq_fetch emb_cq_fetch_sva #(
    .NUM_RINGS(NUM_RINGS),
    .RING_W(RING_W),
    .BEAT_SHIFT(BEAT_SHIFT)
) u_cq_fetch_sva (.*);
bind emb_cq_job emb_cq_job_sva #(
    .NUM_RINGS(NUM_RINGS),
    .CPL_QUEUE(CPL_QUEUE),
    .CNT_W(CPL_QUEUE_W + 1)
) u_cq_job_sva (.*);
