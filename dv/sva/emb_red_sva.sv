// Bound checker for emb_red.
module emb_red_sva (
    clk,
    rst_n,
    chk_valid,
    chk_ready,
    chk_data,
    chk_mask,
    chk_index,
    chk_row_last,
    chk_kind,
    chk_cut,
    chk_flags,
    chk_slot,
    chk_bag_last,
    chk_weight,
    chk_bag_len,
    chk_out_addr,
    chk_dim,
    chk_pool,
    chk_ofmt,
    ow_valid,
    ow_ready,
    ow_addr,
    ow_data,
    ow_last,
    ow_flags,
    red_slot_free,
    red_slot_id,
    red_dispatch,
    red_hd_slot,
    red_hd_index,
    red_hd_end,
    red_hd_dim,
    red_valid_m1,
    red_valid_m2,
    red_cand_from_head,
    red_enter,
    red_loop_req,
    red_fin_grant,
    red_valid_s0,
    red_valid_s1,
    red_valid_s2,
    red_writer_s0,
    red_writer_s1,
    red_writer_s2,
    red_key_s0,
    red_key_s1,
    red_key_s2,
    red_fwd3_s0,
    red_fwd4_s0,
    red_first_s0,
    red_slot_open_q,
    red_slot_mean_q,
    red_slot_recip_ready_q,
    fin_queue_ready,
    fin_queue_pop,
    fin_slot,
    word_queue_ready,
    word_queue_push,
    word_queue_level,
    fin_reserved,
    red_valid_s3,
    red_end_s3,
    red_key_s3,
    red_fin_addr,
    red_done_valid,
    red_early_s3,
    red_recip_latency,
    leaf_recip_latency
);

`include "emb_defs.vh"

  localparam KEY_W = BAG_SLOT_W + CHUNK_W;

  input wire clk;
  input wire rst_n;
  input wire chk_valid;
  input wire chk_ready;
  input wire [LANES*32-1:0] chk_data;
  input wire [LANES-1:0] chk_mask;
  input wire [5:0] chk_index;
  input wire chk_row_last;
  input wire [KIND_W-1:0] chk_kind;
  input wire chk_cut;
  input wire [BFLAG_W-1:0] chk_flags;
  input wire [BAG_SLOT_W-1:0] chk_slot;
  input wire chk_bag_last;
  input wire [31:0] chk_weight;
  input wire [BAG_W-1:0] chk_bag_len;
  input wire [OUT_ADDR_W-1:0] chk_out_addr;
  input wire [DIM_W-1:0] chk_dim;
  input wire [POOL_W-1:0] chk_pool;
  input wire [OFMT_W-1:0] chk_ofmt;
  input wire ow_valid;
  input wire ow_ready;
  input wire [OUT_ADDR_W-1:0] ow_addr;
  input wire [STREAM_W-1:0] ow_data;
  input wire ow_last;
  input wire [BFLAG_W-1:0] ow_flags;
  input wire red_slot_free;
  input wire [BAG_SLOT_W-1:0] red_slot_id;
  input wire red_dispatch;
  input wire [BAG_SLOT_W-1:0] red_hd_slot;
  input wire [CHUNK_W-1:0] red_hd_index;
  input wire red_hd_end;
  input wire [DIM_W-1:0] red_hd_dim;
  input wire red_valid_m1;
  input wire red_valid_m2;
  input wire red_cand_from_head;
  input wire red_enter;
  input wire red_loop_req;
  input wire red_fin_grant;
  input wire red_valid_s0;
  input wire red_valid_s1;
  input wire red_valid_s2;
  input wire red_writer_s0;
  input wire red_writer_s1;
  input wire red_writer_s2;
  input wire [KEY_W-1:0] red_key_s0;
  input wire [KEY_W-1:0] red_key_s1;
  input wire [KEY_W-1:0] red_key_s2;
  input wire red_fwd3_s0;
  input wire red_fwd4_s0;
  input wire red_first_s0;
  input wire [BAG_SLOTS-1:0] red_slot_open_q;
  input wire [BAG_SLOTS-1:0] red_slot_mean_q;
  input wire [BAG_SLOTS-1:0] red_slot_recip_ready_q;
  input wire fin_queue_ready;
  input wire fin_queue_pop;
  input wire [BAG_SLOT_W-1:0] fin_slot;
  input wire word_queue_ready;
  input wire word_queue_push;
  input wire [3:0] word_queue_level;
  input wire [4:0] fin_reserved;
  input wire red_valid_s3;
  input wire [KEY_W-1:0] red_key_s3;
  input wire [KEY_W-1:0] red_fin_addr;
  input wire red_done_valid;
  input wire red_early_s3;
  input wire red_end_s3;
  input wire [31:0] red_recip_latency;
  input wire [31:0] leaf_recip_latency;

  // SLOTS BETWEEN BAG END AND RELEASE
  reg [BAG_SLOTS-1:0] sva_closing_q;
  reg sva_in_bag_q;
  reg [OUT_ADDR_W-1:0] sva_next_addr_q;

  // SLOT PAIRS
  // A bag with chunks past its slot's own accumulators holds an even slot and the odd one above.
  reg [BAG_SLOTS-1:0] sva_pair_q;
  wire sva_hd_upper = (red_hd_index >= ACC_SLOT_CHUNKS);
  wire [BAG_SLOT_W-1:0] sva_hd_partner = red_hd_slot ^ 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_closing_q   <= '0;
      sva_pair_q      <= '0;
      sva_in_bag_q    <= 1'b0;
      sva_next_addr_q <= '0;
    end else begin
      if (red_dispatch && red_hd_end) sva_closing_q[red_hd_slot] <= 1'b1;
      if (red_slot_free) sva_closing_q[red_slot_id] <= 1'b0;
      if (red_slot_free) sva_pair_q[red_slot_id] <= 1'b0;
      if (red_dispatch && sva_hd_upper) sva_pair_q[red_hd_slot] <= 1'b1;
      if (ow_valid && ow_ready) begin
        sva_in_bag_q    <= !ow_last;
        sva_next_addr_q <= ow_addr + 1'b1;
      end
    end
  end

  // PARAMETERS
  initial begin
    #0 a_recip_latency : assert (red_recip_latency == leaf_recip_latency);
  end

  // CHUNK HANDSHAKE
  a_chk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_valid && !chk_ready |=> chk_valid && $stable(
      {chk_data, chk_mask, chk_index, chk_row_last,
      chk_kind, chk_cut, chk_flags, chk_slot, chk_bag_last, chk_weight, chk_bag_len, chk_out_addr,
      chk_dim, chk_pool, chk_ofmt}
  ));

  a_chk_kind :
  assert property (@(posedge clk) disable iff (!rst_n) chk_valid |-> chk_kind != 2'd3);

  a_chk_dim :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_dispatch && red_hd_end |-> red_hd_dim >= DIM_MIN && red_hd_dim <= DIM_MAX);

  a_chk_slot_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_dispatch |-> !sva_closing_q[red_hd_slot]);

  a_pair_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_dispatch && sva_hd_upper |-> !red_hd_slot[0]);

  a_pair_partner_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_dispatch && sva_hd_upper |->
      !red_slot_open_q[sva_hd_partner] && !sva_closing_q[sva_hd_partner]);

  a_pair_odd_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_dispatch && red_hd_slot[0] |-> !sva_pair_q[sva_hd_partner]);

  // OUTPUT HANDSHAKE
  a_ow_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ow_valid && !ow_ready |=> ow_valid && $stable(
      {ow_addr, ow_data, ow_last, ow_flags}
  ));

  a_ow_known :
  assert property (@(posedge clk) disable iff (!rst_n) ow_valid |-> !$isunknown(
      {ow_addr, ow_data, ow_last, ow_flags}
  ));

  a_ow_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      ow_valid && sva_in_bag_q |-> ow_addr == sva_next_addr_q);

  a_free_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_slot_free |-> sva_closing_q[red_slot_id]);

  // LOOP ORDER AND FORWARDING
  a_loop_distance_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_valid_s0 && red_writer_s0 && red_valid_s1 && red_writer_s1 |-> red_key_s0 != red_key_s1);

  a_loop_distance_2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_valid_s0 && red_writer_s0 && red_valid_s2 && red_writer_s2 |-> red_key_s0 != red_key_s2);

  a_forward_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_valid_s0 |-> !(red_fwd3_s0 && red_fwd4_s0) && !(red_first_s0 && (red_fwd3_s0 || red_fwd4_s0)));

  a_bypass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_cand_from_head |-> !red_valid_m1 && !red_valid_m2);

  a_read_port_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(red_fin_grant && red_loop_req && red_enter));

  // FINISH
  a_fin_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_done_valid |-> fin_queue_ready);

  // The finish reads a chunk only after its last write in s3
  a_fin_read_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_fin_grant |-> !(red_valid_s0 && red_key_s0 == red_fin_addr)
      && !(red_valid_s1 && red_key_s1 == red_fin_addr)
      && !(red_valid_s2 && red_key_s2 == red_fin_addr)
      && !(red_valid_s3 && red_key_s3 == red_fin_addr));

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_valid_s3 && red_end_s3 |-> red_early_s3 || red_done_valid);

  a_word_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_queue_push |-> word_queue_ready);

  a_word_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, word_queue_level} + fin_reserved <= 5'd7);

  a_mean_recip_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_fin_grant && red_slot_mean_q[fin_slot] |-> red_slot_recip_ready_q[fin_slot]);

  // COVERAGE
  c_forward3 :
  cover property (@(posedge clk) red_valid_s0 && red_fwd3_s0);

  c_forward4 :
  cover property (@(posedge clk) red_valid_s0 && red_fwd4_s0);

  c_port_contention :
  cover property (@(posedge clk) red_fin_grant && red_loop_req);

  c_bag_pop :
  cover property (@(posedge clk) fin_queue_pop && red_dispatch);

endmodule

bind emb_red emb_red_sva u_sva (
    .*,
    .fin_queue_ready(u_fin.fq_in_ready),
    .fin_queue_pop(u_fin.fq_pop),
    .fin_slot(u_fin.fq_slot),
    .word_queue_ready(u_fin.wq_in_ready),
    .word_queue_push(u_fin.wq_push),
    .word_queue_level(u_fin.wq_level),
    .fin_reserved(u_fin.fin_reserved_q),
    .red_recip_latency(RECIP_LATENCY),
    .leaf_recip_latency(u_recip.RECIP_LATENCY)
);
