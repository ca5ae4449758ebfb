// Bound checker for emb_deq.
module emb_deq_sva (
    clk,
    rst_n,
    dlv_valid,
    dlv_ready,
    dlv_data,
    dlv_kind,
    dlv_meta,
    dlv_row_first,
    dlv_row_last,
    dlv_offset,
    dlv_cut,
    dlv_flags,
    dlv_tag,
    dlv_slot,
    dlv_bag_first,
    dlv_bag_last,
    dlv_weight,
    dlv_bag_len,
    dlv_out_addr,
    dlv_fmt,
    dlv_scale,
    dlv_dim,
    dlv_pool,
    dlv_ofmt,
    chk_valid,
    chk_ready,
    chk_data,
    chk_mask,
    chk_index,
    chk_row_first,
    chk_row_last,
    chk_kind,
    chk_cut,
    chk_flags,
    chk_tag,
    chk_slot,
    chk_bag_first,
    chk_bag_last,
    chk_weight,
    chk_bag_len,
    chk_out_addr,
    chk_dim,
    chk_pool,
    chk_ofmt
);

  `include "emb_defs.vh"

  localparam OFFSET_W = 6;
  localparam INDEX_W = 6;
  localparam CHUNK_DATA_W = LANES * 32;
  localparam DLV_PAYLOAD_W = DATA_W + KIND_W + OFFSET_W + BFLAG_W + TAG_W + BAG_SLOT_W + 32 + BAG_W +
      OUT_ADDR_W + FMT_W + DIM_W + POOL_W + OFMT_W + 7;
  localparam CHK_PAYLOAD_W = CHUNK_DATA_W + LANES + INDEX_W + KIND_W + BFLAG_W + TAG_W + BAG_SLOT_W +
      32 + BAG_W + OUT_ADDR_W + DIM_W + POOL_W + OFMT_W + 5;

  input wire clk;
  input wire rst_n;
  input wire dlv_valid;
  input wire dlv_ready;
  input wire [DATA_W-1:0] dlv_data;
  input wire [KIND_W-1:0] dlv_kind;
  input wire dlv_meta;
  input wire dlv_row_first;
  input wire dlv_row_last;
  input wire [OFFSET_W-1:0] dlv_offset;
  input wire dlv_cut;
  input wire [BFLAG_W-1:0] dlv_flags;
  input wire [TAG_W-1:0] dlv_tag;
  input wire [BAG_SLOT_W-1:0] dlv_slot;
  input wire dlv_bag_first;
  input wire dlv_bag_last;
  input wire [31:0] dlv_weight;
  input wire [BAG_W-1:0] dlv_bag_len;
  input wire [OUT_ADDR_W-1:0] dlv_out_addr;
  input wire [FMT_W-1:0] dlv_fmt;
  input wire dlv_scale;
  input wire [DIM_W-1:0] dlv_dim;
  input wire [POOL_W-1:0] dlv_pool;
  input wire [OFMT_W-1:0] dlv_ofmt;
  input wire chk_valid;
  input wire chk_ready;
  input wire [CHUNK_DATA_W-1:0] chk_data;
  input wire [LANES-1:0] chk_mask;
  input wire [INDEX_W-1:0] chk_index;
  input wire chk_row_first;
  input wire chk_row_last;
  input wire [KIND_W-1:0] chk_kind;
  input wire chk_cut;
  input wire [BFLAG_W-1:0] chk_flags;
  input wire [TAG_W-1:0] chk_tag;
  input wire [BAG_SLOT_W-1:0] chk_slot;
  input wire chk_bag_first;
  input wire chk_bag_last;
  input wire [31:0] chk_weight;
  input wire [BAG_W-1:0] chk_bag_len;
  input wire [OUT_ADDR_W-1:0] chk_out_addr;
  input wire [DIM_W-1:0] chk_dim;
  input wire [POOL_W-1:0] chk_pool;
  input wire [OFMT_W-1:0] chk_ofmt;

  wire [DLV_PAYLOAD_W-1:0] dlv_payload = {
    dlv_data,
    dlv_kind,
    dlv_meta,
    dlv_row_first,
    dlv_row_last,
    dlv_offset,
    dlv_cut,
    dlv_flags,
    dlv_tag,
    dlv_slot,
    dlv_bag_first,
    dlv_bag_last,
    dlv_weight,
    dlv_bag_len,
    dlv_out_addr,
    dlv_fmt,
    dlv_scale,
    dlv_dim,
    dlv_pool,
    dlv_ofmt
  };

  wire [CHK_PAYLOAD_W-1:0] chk_payload = {
    chk_data,
    chk_mask,
    chk_index,
    chk_row_first,
    chk_row_last,
    chk_kind,
    chk_cut,
    chk_flags,
    chk_tag,
    chk_slot,
    chk_bag_first,
    chk_bag_last,
    chk_weight,
    chk_bag_len,
    chk_out_addr,
    chk_dim,
    chk_pool,
    chk_ofmt
  };

  // EXPECTED CHUNK SHAPE
  reg [LANES-1:0] lane_mask;
  reg [CHUNK_DATA_W-1:0] lane_bits;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_mask[lane] = (chk_index * LANES + lane) < chk_dim;
      lane_bits[32*lane+:32] = {32{chk_mask[lane]}};
    end
  end

  wire [INDEX_W-1:0] last_index = (chk_dim == 0) ? 0 : INDEX_W'((32'(chk_dim) - 1) / LANES);

  // ROW TRACKING
  reg sva_in_row_q;
  reg [INDEX_W-1:0] sva_next_q;
  reg [KIND_W-1:0] sva_kind_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_in_row_q <= 1'b0;
      sva_next_q   <= '0;
      sva_kind_q   <= KIND_ROW;
    end else if (chk_valid && chk_ready && chk_kind != KIND_END) begin
      sva_in_row_q <= !chk_row_last;
      sva_next_q   <= chk_index + 1'b1;
      sva_kind_q   <= chk_kind;
    end
  end

  wire chunk = chk_valid && chk_kind != KIND_END;

  // HANDSHAKES
  wire dlv_stall = dlv_valid && !dlv_ready;
  wire chk_stall = chk_valid && !chk_ready;

  a_dlv_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dlv_stall |=> $stable(dlv_payload));

  a_dlv_held :
  assert property (@(posedge clk) disable iff (!rst_n) dlv_stall |=> dlv_valid);

  a_chk_stable :
  assert property (@(posedge clk) disable iff (!rst_n) chk_stall |=> $stable(chk_payload));

  a_chk_held :
  assert property (@(posedge clk) disable iff (!rst_n) chk_stall |=> chk_valid);

  // Flops hold their random start values until the first edge in reset, so the check starts one edge later.
  logic reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  a_chk_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !chk_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({chk_valid, dlv_ready}));

  // CHUNK ORDER WITHIN A ROW
  a_row_first :
  assert property (@(posedge clk) disable iff (!rst_n) chunk |-> chk_row_first == !sva_in_row_q);

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk |-> chk_index == (sva_in_row_q ? sva_next_q : '0));

  a_row_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk && sva_in_row_q |-> chk_kind == sva_kind_q);

  a_row_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk |-> chk_row_last == (chk_index == last_index));

  a_mask :
  assert property (@(posedge clk) disable iff (!rst_n) chunk |-> chk_mask == lane_mask);

  a_unmasked_zero :
  assert property (@(posedge clk) disable iff (!rst_n) chk_valid |-> (chk_data & ~lane_bits) == '0);

  // END AND ZERO TOKENS
  a_end_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_valid && chk_kind == KIND_END |->
      chk_row_first && chk_row_last && chk_index == '0 && chk_mask == '0 && !sva_in_row_q);

  a_zero_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_valid && chk_kind == KIND_ZERO |-> chk_data == '0);

  // DELIVERY CONTRACT
  a_dlv_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      dlv_valid |-> dlv_kind == KIND_ROW || dlv_kind == KIND_ZERO || dlv_kind == KIND_END);

  a_dlv_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      dlv_valid && dlv_kind != KIND_END |-> dlv_fmt <= FMT_INT4 && dlv_dim >= DIM_MIN && dlv_dim <= DIM_MAX);

  a_dlv_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      dlv_valid && dlv_meta |-> dlv_kind == KIND_ROW && (dlv_fmt == FMT_INT8 || dlv_fmt == FMT_INT4));

  a_dlv_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      dlv_valid && dlv_kind == KIND_ROW |-> dlv_offset[2:0] == 3'd0 && 32'(dlv_offset) < BEAT_BYTES);

  a_dlv_offset_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      dlv_valid && dlv_kind == KIND_ROW && !dlv_meta && dlv_offset != '0 |-> dlv_row_first && dlv_row_last);

endmodule

bind emb_deq emb_deq_sva u_sva (.*);
