// Bound assertions for emb_tdt and its epoch counters.
module emb_tdt_sva #(
    parameter NUM_TABLES = 64,
    parameter VCOUNT_N   = 256,
    parameter NUM_PORTS  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic commit_apply,
    input logic tdt_pending_q,
    input logic wr_pend_q,
    input logic commit_write,
    input logic ram_apb_rd,
    input logic desc_rd_en,
    input logic [VCOUNT_N-1:0] vcount_inc,
    input logic [VCOUNT_N-1:0] vcount_dec,
    input logic [VCOUNT_N*5-1:0] tdt_vcount_q,
    input logic [NUM_TABLES-1:0] tdt_capt_q,
    input logic [NUM_TABLES*2-1:0] tdt_next_slot_q,
    input logic [NUM_TABLES*2-1:0] tdt_cur_slot_q,
    input logic [VCOUNT_N-1:0] ver_old_q,
    input logic [VCOUNT_N-1:0] ver_dead_q,
    input logic [VCOUNT_N-1:0] bcount_inc,
    input logic [VCOUNT_N-1:0] bcount_dec,
    input logic [VCOUNT_N*5-1:0] tdt_bcount_q,
    input logic [NUM_PORTS-1:0] sweep_wrap,
    input logic [NUM_TABLES-1:0] tdt_bwd_live
);

  // COMMIT
  a_apply_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> tdt_pending_q);
  a_no_shadow_pending :
  assert property (@(posedge clk) disable iff (!rst_n) wr_pend_q |-> !tdt_pending_q);
  a_no_commit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write |-> !tdt_pending_q);
  a_commit_no_backward :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> !(|(tdt_capt_q & tdt_bwd_live)));
  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_apb_rd && desc_rd_en));

  // VERSION SLOTS
  genvar i;
  generate
    for (i = 0; i < VCOUNT_N; i = i + 1) begin : g_count
      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          vcount_dec[i] && !vcount_inc[i] |-> tdt_vcount_q[i*5+:5] != 5'd0);
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          vcount_inc[i] && !vcount_dec[i] |-> tdt_vcount_q[i*5+:5] != 5'd16);
    end
    for (i = 0; i < NUM_TABLES; i = i + 1) begin : g_table
      a_new_slot_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          commit_apply && tdt_capt_q[i] |->
          (tdt_vcount_q[(i*4+tdt_next_slot_q[i*2+:2])*5+:5] == 5'd0) &&
          (tdt_next_slot_q[i*2+:2] != tdt_cur_slot_q[i*2+:2]) &&
          !ver_old_q[i*4+tdt_next_slot_q[i*2+:2]] && !ver_dead_q[i*4+tdt_next_slot_q[i*2+:2]]);
      a_only_current_counts :
      assert property (@(posedge clk) disable iff (!rst_n)
          (|vcount_inc[i*4+:4]) |-> vcount_inc[i*4+tdt_cur_slot_q[i*2+:2]]);
    end

    // slot life: current, replaced with jobs, dead and swept, free
    for (i = 0; i < VCOUNT_N; i = i + 1) begin : g_slot
      logic [1:0] wraps[NUM_PORTS];
      logic dead_before;
      logic all_wrapped;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dead_before <= 1'b0;
          for (int p = 0; p < NUM_PORTS; p++) wraps[p] <= 2'd0;
        end else begin
          dead_before <= ver_dead_q[i];
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (!ver_dead_q[i] || !dead_before) wraps[p] <= 2'd0;
            else if (sweep_wrap[p] && (wraps[p] != 2'd2)) wraps[p] <= wraps[p] + 2'd1;
          end
        end
      end

      always_comb begin
        all_wrapped = 1'b1;
        for (int p = 0; p < NUM_PORTS; p++) if (wraps[p] != 2'd2) all_wrapped = 1'b0;
      end

      a_old_dead_apart :
      assert property (@(posedge clk) disable iff (!rst_n) !(ver_old_q[i] && ver_dead_q[i]));
      a_old_not_current :
      assert property (@(posedge clk) disable iff (!rst_n)
          ver_old_q[i] |-> tdt_cur_slot_q[(i/4)*2+:2] != 2'(i % 4));
      a_dead_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          ver_dead_q[i] |-> (tdt_vcount_q[i*5+:5] == 5'd0) && (tdt_cur_slot_q[(i/4)*2+:2] != 2'(i % 4)));
      a_free_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !ver_old_q[i] && !ver_dead_q[i] && (tdt_cur_slot_q[(i/4)*2+:2] != 2'(i % 4)) |->
          (tdt_vcount_q[i*5+:5] == 5'd0) && (tdt_bcount_q[i*5+:5] == 5'd0));
      a_free_after_two_wraps :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(ver_dead_q[i]) |-> all_wrapped);
      a_no_inc_dead :
      assert property (@(posedge clk) disable iff (!rst_n) !(vcount_inc[i] && (ver_old_q[i] || ver_dead_q[i])));
      a_dec_live_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          vcount_dec[i] |-> !ver_dead_q[i] && (ver_old_q[i] || (tdt_cur_slot_q[(i/4)*2+:2] == 2'(i % 4))));
      a_bwd_within_jobs :
      assert property (@(posedge clk) disable iff (!rst_n) tdt_bcount_q[i*5+:5] <= tdt_vcount_q[i*5+:5]);
      a_bwd_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          bcount_dec[i] && !bcount_inc[i] |-> tdt_bcount_q[i*5+:5] != 5'd0);
    end
  endgenerate

endmodule

module emb_tdt_epoch_sva (
    input logic clk,
    input logic rst_n,
    input logic commit_apply,
    input logic inc_valid,
    input logic dec_valid,
    input logic [4:0] dec_slot,
    input logic [4:0] epoch_slot_q,
    input logic [4:0] epoch_new_slot,
    input logic [16:0] epoch_zero,
    input logic [31:0] epoch_q,
    input logic [31:0] oldest,
    input logic [17*5-1:0] epoch_count_q
);

  for (genvar g = 0; g < 17; g++) begin : g_count
    a_count_within_tags :
    assert property (@(posedge clk) disable iff (!rst_n) epoch_count_q[g*5+:5] <= 5'd16);
  end

  a_new_counter_zero :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> epoch_zero[epoch_new_slot]);
  a_retag_no_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_apply && (epoch_new_slot == epoch_slot_q) |-> !inc_valid);
  a_dec_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !(inc_valid && (dec_slot == epoch_slot_q)) |-> !epoch_zero[dec_slot]);
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_slot_q < 5'd17);
  a_oldest_not_newer :
  assert property (@(posedge clk) disable iff (!rst_n) (epoch_q - oldest) < 32'h8000_0000);

endmodule

bind emb_tdt emb_tdt_sva #(
    .NUM_TABLES(NUM_TABLES),
    .VCOUNT_N  (VCOUNT_N),
    .NUM_PORTS (NUM_PORTS)
) u_tdt_sva (.*);
bind emb_tdt_epoch emb_tdt_epoch_sva u_tdt_epoch_sva (.*);
