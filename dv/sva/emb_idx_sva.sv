// Bound checker for the forward expander.
module emb_idx_sva #(
    parameter PORTS  = 4,
    parameter SLOTS  = 8,
    parameter SLOT_W = 3,
    parameter TBL_W  = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init_done,
    input logic                   dsp_valid,
    input logic                   dsp_ready,
    input logic                   idx_done_valid,
    input logic [            3:0] idx_done_tag,
    input logic                   crd_req_valid,
    input logic                   crd_req_ready,
    input logic [           47:0] crd_req_addr,
    input logic [            7:0] crd_req_len,
    input logic [            5:0] crd_req_id,
    input logic [      PORTS-1:0] sreq_valid,
    input logic [      PORTS-1:0] sreq_ready,
    input logic [    PORTS*2-1:0] sreq_kind,
    input logic [    PORTS*4-1:0] sreq_beats,
    input logic [      PORTS-1:0] sreq_row_last,
    input logic [   PORTS*48-1:0] sreq_addr,
    input logic [PORTS*SLOT_W-1:0] sreq_slot,
    input logic [   PORTS*11-1:0] sreq_dim,
    input logic [    PORTS*4-1:0] sreq_tag,
    input logic [    PORTS*8-1:0] sreq_row_beats,
    input logic [      PORTS-1:0] sreq_bag_first,
    input logic [      PORTS-1:0] sreq_bag_last,
    input logic [   PORTS*32-1:0] sreq_weight,
    input logic [   PORTS*32-1:0] sreq_pos,
    input logic [    PORTS*3-1:0] sreq_flags,
    input logic [   PORTS*32-1:0] sreq_bag,
    input logic [   PORTS*32-1:0] sreq_bag_len,
    input logic [    PORTS*9-1:0] sreq_out_addr,
    input logic [    PORTS*3-1:0] sreq_fmt,
    input logic [      PORTS-1:0] sreq_scale,
    input logic [      PORTS-1:0] sreq_policy,
    input logic [    PORTS*2-1:0] sreq_pool,
    input logic [    PORTS*2-1:0] sreq_ofmt,
    input logic [PORTS*TBL_W-1:0] sreq_table,
    input logic [    PORTS*2-1:0] sreq_version,
    input logic [    PORTS*3-1:0] sreq_class,
    input logic [PORTS*SLOTS-1:0] slot_busy,
    input logic [PORTS*SLOTS-1:0] slot_take,
    input logic [PORTS*SLOTS-1:0] slot_release,
    input logic                   res_valid,
    input logic                   res_ready,
    input logic [          127:0] res_payload,
    input logic                   ev_valid,
    input logic                   ev_ready,
    input logic [          127:0] ev_payload,
    input logic [      PORTS-1:0] rowq_push,
    input logic [      PORTS-1:0] rowq_room,
    input logic                   ret_valid,
    input logic [            5:0] ret_id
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
  a_res_hold :
  assert property (res_valid && !res_ready |=> res_valid && $stable(res_payload));
  a_ev_hold :
  assert property (ev_valid && !ev_ready |=> ev_valid && $stable(ev_payload));

  // CONTROL READ RULES
  // The forward expander owns control IDs 8 to 47.
  a_crd_id_range :
  assert property (crd_req_valid |-> (crd_req_id >= CQ_CTRL_IDS) && (crd_req_id < 6'd48));
  a_crd_aligned :
  assert property (crd_req_valid |-> crd_req_addr[BEAT_SHIFT-1:0] == '0);
  a_crd_len :
  assert property (crd_req_valid |-> crd_req_len < 8'd16);
  a_crd_4k :
  assert property (crd_req_valid |->
                             (crd_req_addr[11:0] + ((crd_req_len + 13'd1) << BEAT_SHIFT)) <= 13'd4096);
  a_ret_id_range :
  assert property (ret_valid |-> ret_id >= CQ_CTRL_IDS);

  // PER SLICE
  genvar p;
  generate
    for (p = 0; p < PORTS; p++) begin : g_port
      wire        valid = sreq_valid[p];
      wire [ 1:0] kind = sreq_kind[p*2+:2];
      wire [ 3:0] beats = sreq_beats[p*4+:4];
      wire [47:0] addr = sreq_addr[p*48+:48];
      wire [255:0] payload = {
        kind,
        addr,
        beats,
        sreq_row_last[p],
        sreq_row_beats[p*8+:8],
        sreq_tag[p*4+:4],
        sreq_slot[p*SLOT_W+:SLOT_W],
        sreq_bag_first[p],
        sreq_bag_last[p],
        sreq_weight[p*32+:32],
        sreq_pos[p*32+:32],
        sreq_flags[p*3+:3],
        sreq_bag[p*32+:32],
        sreq_bag_len[p*32+:32],
        sreq_out_addr[p*9+:9],
        sreq_fmt[p*3+:3],
        sreq_scale[p],
        sreq_dim[p*11+:11],
        sreq_policy[p],
        sreq_pool[p*2+:2],
        sreq_ofmt[p*2+:2],
        sreq_table[p*TBL_W+:TBL_W],
        sreq_version[p*2+:2],
        sreq_class[p*3+:3]
      };

      // The held payload is kept in the checker's own register.
      logic held_q;
      logic [255:0] payload_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q    <= 1'b0;
          payload_q <= '0;
        end else begin
          held_q    <= valid && !sreq_ready[p];
          payload_q <= payload;
        end
      end

      a_sreq_hold :
      assert property (held_q |-> valid && (payload == payload_q));
      a_piece_beats :
      assert property (valid && (kind == KIND_ROW) |-> (beats != 0) && (beats <= PIECE_BEATS));
      a_piece_line :
      assert property (valid && (kind == KIND_ROW) |->
                       (addr[7:0] + (beats << BEAT_SHIFT)) <= 12'd256 + addr[BEAT_SHIFT-1:0]);
      a_token_kind :
      assert property (valid |-> kind != 2'd3);
      a_nonrow_shape :
      assert property (valid && (kind != KIND_ROW) |-> (beats == 0) && sreq_row_last[p]);
      a_pair_slot_even :
      assert property (valid && (sreq_dim[p*11+:11] > ACC_SLOT_CHUNKS * LANES) |->
                       !sreq_slot[p*SLOT_W]);

      // A job is reported done only after its last token has been taken.
      a_done_after_tokens :
      assert property (idx_done_valid |-> !(valid && (sreq_tag[p*4+:4] == idx_done_tag)));

      // The issue credit keeps the row queue from overflowing.
      a_rowq_room :
      assert property (rowq_push[p] |-> rowq_room[p]);

      c_row_token :
      cover property (valid && sreq_ready[p] && (kind == KIND_ROW));
      c_end_token :
      cover property (valid && sreq_ready[p] && (kind == KIND_END));
    end
  endgenerate

  // BAG SLOTS
  // A bag whose rows need more than one slot's accumulators holds an aligned pair.
  a_slot_take_free :
  assert property ((slot_take & slot_busy) == '0);
  a_slot_release_busy :
  assert property ((slot_release & ~slot_busy) == '0);

  // ONE DONE AT A TIME
  a_done_pulse :
  assert property (idx_done_valid |=> !idx_done_valid || $changed(idx_done_tag));

  c_two_tokens :
  cover property ($countones(sreq_valid & sreq_ready) >= 2);

endmodule

bind emb_idx emb_idx_sva #(
    .PORTS (NUM_PORTS),
    .SLOTS (BAG_SLOTS),
    .SLOT_W(BAG_SLOT_W),
    .TBL_W (TABLE_W)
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
    .sreq_valid(sreq_valid),
    .sreq_ready(sreq_ready),
    .sreq_kind(sreq_kind),
    .sreq_beats(sreq_beats),
    .sreq_row_last(sreq_row_last),
    .sreq_addr(sreq_addr),
    .sreq_slot(sreq_slot),
    .sreq_dim(sreq_dim),
    .sreq_tag(sreq_tag),
    .sreq_row_beats(sreq_row_beats),
    .sreq_bag_first(sreq_bag_first),
    .sreq_bag_last(sreq_bag_last),
    .sreq_weight(sreq_weight),
    .sreq_pos(sreq_pos),
    .sreq_flags(sreq_flags),
    .sreq_bag(sreq_bag),
    .sreq_bag_len(sreq_bag_len),
    .sreq_out_addr(sreq_out_addr),
    .sreq_fmt(sreq_fmt),
    .sreq_scale(sreq_scale),
    .sreq_policy(sreq_policy),
    .sreq_pool(sreq_pool),
    .sreq_ofmt(sreq_ofmt),
    .sreq_table(sreq_table),
    .sreq_version(sreq_version),
    .sreq_class(sreq_class),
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
    .rowq_push(u_row.rowq_push),
    .rowq_room(u_row.rowq_room),
    .ret_valid(crd_ret_valid),
    .ret_id(crd_ret_id)
);
