// Per-slice reducer with interleaved bag accumulators.
module emb_red (
    clk,
    rst_n,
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
    chk_ofmt,
    ow_valid,
    ow_ready,
    ow_addr,
    ow_data,
    ow_last,
    ow_flags,
    red_slot_free,
    red_slot_id
);

  `include "emb_defs.vh"

  input wire clk;
  input wire rst_n;

  // CHUNKS FROM EMB_DEQ
  input wire chk_valid;
  output wire chk_ready;
  input wire [LANES*32-1:0] chk_data;
  input wire [LANES-1:0] chk_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bag starts are tracked per slot, so the first flags and the tag are not used. The large
  // build uses five bits of the chunk number.
  input wire [5:0] chk_index;
  input wire chk_row_first;
  input wire [TAG_W-1:0] chk_tag;
  input wire chk_bag_first;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // OUTPUT WORDS TO EMB_OUT
  output wire ow_valid;
  input wire ow_ready;
  output wire [OUT_ADDR_W-1:0] ow_addr;
  output wire [STREAM_W-1:0] ow_data;
  output wire ow_last;
  output wire [BFLAG_W-1:0] ow_flags;

  // SLOT RELEASE TO EMB_IDX
  output wire red_slot_free;
  output wire [BAG_SLOT_W-1:0] red_slot_id;

  localparam CHUNK_BITS = LANES * 32;
  localparam KEY_W = BAG_SLOT_W + CHUNK_W;
  localparam ACC_DEPTH = BAG_SLOTS * ACC_SLOT_CHUNKS;
  localparam FP32_ONE = 32'h3F80_0000;
  localparam FP32_NEG_ZERO = 32'h8000_0000;
  localparam FP32_NEG_INF = 32'hFF80_0000;

  // Must equal RECIP_LATENCY of emb_recip_u32, which the bound checker compares.
  localparam RECIP_LATENCY = 27;

  // INPUT BUFFER FIELDS
  localparam IN_DATA_LSB = 0;
  localparam IN_INDEX_LSB = IN_DATA_LSB + CHUNK_BITS;
  localparam IN_ROW_LAST = IN_INDEX_LSB + CHUNK_W;
  localparam IN_KIND_LSB = IN_ROW_LAST + 1;
  localparam IN_CUT = IN_KIND_LSB + KIND_W;
  localparam IN_FLAGS_LSB = IN_CUT + 1;
  localparam IN_SLOT_LSB = IN_FLAGS_LSB + BFLAG_W;
  localparam IN_BAG_LAST = IN_SLOT_LSB + BAG_SLOT_W;
  localparam IN_WEIGHT_LSB = IN_BAG_LAST + 1;
  localparam IN_LEN_LSB = IN_WEIGHT_LSB + 32;
  localparam IN_ADDR_LSB = IN_LEN_LSB + BAG_W;
  localparam IN_DIM_LSB = IN_ADDR_LSB + OUT_ADDR_W;
  localparam IN_POOL_LSB = IN_DIM_LSB + DIM_W;
  localparam IN_OFMT_LSB = IN_POOL_LSB + POOL_W;
  localparam IN_W = IN_OFMT_LSB + OFMT_W;

  integer slot;
  genvar lane;

  // INPUT BUFFER
  // Lanes outside the mask and every lane of a ZERO or END chunk are cleared here, so
  // nothing undefined reaches the accumulators.
  wire [CHUNK_BITS-1:0] red_in_clean;
  wire [IN_W-1:0] red_in_word;
  wire red_in_valid;
  wire red_in_pop;
  wire [IN_W-1:0] red_in_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] red_in_level;  // not needed, the buffer signals full itself
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_clean
      assign red_in_clean[lane*32+:32] =
          (chk_mask[lane] && (chk_kind == KIND_ROW)) ? chk_data[lane*32+:32] : 32'd0;
    end
  endgenerate

  assign red_in_word = {
    chk_ofmt,
    chk_pool,
    chk_dim,
    chk_out_addr,
    chk_bag_len,
    chk_weight,
    chk_bag_last,
    chk_slot,
    chk_flags,
    chk_cut,
    chk_kind,
    chk_row_last,
    chk_index[CHUNK_W-1:0],
    red_in_clean
  };

  emb_fifo #(
      .WIDTH (IN_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk_valid),
      .in_ready (chk_ready),
      .in_data  (red_in_word),
      .out_valid(red_in_valid),
      .out_ready(red_in_pop),
      .out_data (red_in_head),
      .level    (red_in_level)
  );

  wire [CHUNK_BITS-1:0] red_hd_data = red_in_head[IN_DATA_LSB+:CHUNK_BITS];
  wire [CHUNK_W-1:0] red_hd_index = red_in_head[IN_INDEX_LSB+:CHUNK_W];
  wire red_hd_row_last = red_in_head[IN_ROW_LAST];
  wire [KIND_W-1:0] red_hd_kind = red_in_head[IN_KIND_LSB+:KIND_W];
  wire [BFLAG_W-1:0] red_hd_flags = red_in_head[IN_FLAGS_LSB+:BFLAG_W];

  // emb_idx closes a cut bag with an END token that carries the error or aborted flag.
  wire red_hd_cut = red_in_head[IN_CUT] || ((red_hd_kind == KIND_END) &&
      (red_hd_flags[BFLAG_ERROR] || red_hd_flags[BFLAG_ABORTED]));
  wire [BAG_SLOT_W-1:0] red_hd_slot = red_in_head[IN_SLOT_LSB+:BAG_SLOT_W];
  wire red_hd_bag_last = red_in_head[IN_BAG_LAST];
  wire [31:0] red_hd_weight = red_in_head[IN_WEIGHT_LSB+:32];
  wire [BAG_W-1:0] red_hd_len = red_in_head[IN_LEN_LSB+:BAG_W];
  wire [OUT_ADDR_W-1:0] red_hd_out_addr = red_in_head[IN_ADDR_LSB+:OUT_ADDR_W];
  wire [DIM_W-1:0] red_hd_dim = red_in_head[IN_DIM_LSB+:DIM_W];
  wire [POOL_W-1:0] red_hd_pool = red_in_head[IN_POOL_LSB+:POOL_W];
  wire [OFMT_W-1:0] red_hd_ofmt = red_in_head[IN_OFMT_LSB+:OFMT_W];

  // PER-SLOT BAG STATE
  reg [BAG_SLOTS-1:0] red_slot_open_q;
  reg [BAG_SLOTS-1:0] red_slot_first_row_q;
  reg [BAG_SLOTS-1:0] red_slot_has_data_q;
  reg [BAG_SLOTS-1:0] red_slot_cut_q;
  reg [BAG_SLOTS*BFLAG_W-1:0] red_slot_flags_q;
  reg [BAG_SLOTS-1:0] red_slot_mean_q;
  reg [BAG_SLOTS*DIM_W-1:0] red_slot_dim_q;
  reg [BAG_SLOTS*OFMT_W-1:0] red_slot_ofmt_q;
  reg [BAG_SLOTS*OUT_ADDR_W-1:0] red_slot_out_addr_q;
  reg [BAG_SLOTS-1:0] red_slot_recip_ready_q;
  reg [BAG_SLOTS*32-1:0] red_slot_recip_q;
  reg [BAG_SLOTS-1:0] red_slot_zero;

  // HEAD CHUNK DECODE
  wire red_hd_writer = (red_hd_kind == KIND_ROW) || (red_hd_kind == KIND_ZERO);
  wire red_hd_end = (red_hd_kind == KIND_END) || (red_hd_bag_last && red_hd_row_last);
  wire red_hd_opening = !red_slot_open_q[red_hd_slot];
  wire red_hd_first = red_hd_opening || red_slot_first_row_q[red_hd_slot];
  wire red_hd_needs_mul = (red_hd_pool == POOL_WSUM) && (red_hd_kind == KIND_ROW);
  wire red_hd_max = (red_hd_pool == POOL_MAX);
  wire [BAG_SLOTS-1:0] red_hd_slot_hot = {{(BAG_SLOTS - 1) {1'b0}}, 1'b1} << red_hd_slot;

  // WEIGHT MULTIPLY STAGES
  // A chunk that needs no product skips these stages only while they are empty. Otherwise it
  // is multiplied by 1.0, which returns it unchanged, so chunks stay in order.
  reg red_valid_m1;
  reg red_valid_m2;
  reg [KEY_W-1:0] red_key_m1;
  reg [KEY_W-1:0] red_key_m2;
  reg red_writer_m1;
  reg red_writer_m2;
  reg red_first_m1;
  reg red_first_m2;
  reg red_max_m1;
  reg red_max_m2;
  reg red_end_m1;
  reg red_end_m2;
  wire [CHUNK_BITS-1:0] red_prod_m2;
  wire red_mul_en;
  wire red_hd_to_mul = red_in_valid && (red_hd_needs_mul || red_valid_m1 || red_valid_m2);
  wire [31:0] red_mul_weight = red_hd_needs_mul ? red_hd_weight : FP32_ONE;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mul
      emb_fp32_mul u_mul (
          .clk (clk),
          .en  (red_mul_en),
          .a   (red_mul_weight),
          .b   (red_hd_data[lane*32+:32]),
          .prod(red_prod_m2[lane*32+:32])
      );
    end
  endgenerate

  // LOOP ENTRY
  // The chunk at the entry point is the one leaving the multiplier, or the buffer head when
  // the multiplier is empty. It reads its accumulator in this cycle and meets the adder in
  // the next (stage s0).
  reg red_valid_s0;
  reg red_valid_s1;
  reg red_valid_s2;
  reg red_valid_s3;
  reg [KEY_W-1:0] red_key_s0;
  reg [KEY_W-1:0] red_key_s1;
  reg [KEY_W-1:0] red_key_s2;
  reg [KEY_W-1:0] red_key_s3;
  reg red_writer_s0;
  reg red_writer_s1;
  reg red_writer_s2;
  reg red_writer_s3;
  reg red_max_s0;
  reg red_max_s1;
  reg red_max_s2;
  reg red_max_s3;
  reg red_end_s0;
  reg red_end_s1;
  reg red_end_s2;
  reg red_end_s3;
  reg red_first_s0;
  reg red_fwd3_s0;
  reg red_fwd4_s0;

  wire red_cand_from_mul = red_valid_m2;
  wire red_cand_from_head = red_in_valid && !red_hd_needs_mul && !red_valid_m1 && !red_valid_m2;
  wire red_cand_valid = red_cand_from_mul || red_cand_from_head;
  wire [KEY_W-1:0] red_cand_key = red_cand_from_mul ? red_key_m2 : {red_hd_slot, red_hd_index};
  wire red_cand_writer = red_cand_from_mul ? red_writer_m2 : red_hd_writer;
  wire red_cand_first = red_cand_from_mul ? red_first_m2 : red_hd_first;
  wire red_cand_max = red_cand_from_mul ? red_max_m2 : red_hd_max;
  wire red_cand_end = red_cand_from_mul ? red_end_m2 : red_hd_end;

  // SCOREBOARD AND FORWARDING
  // An accumulator re-enters the adder no sooner than three cycles after its last entry. At
  // exactly three or four cycles its value is still on its way to the RAM, so it is taken
  // from the loop output or from the register behind it.
  wire red_hazard = red_cand_writer &&
      ((red_valid_s0 && red_writer_s0 && (red_key_s0 == red_cand_key)) ||
       (red_valid_s1 && red_writer_s1 && (red_key_s1 == red_cand_key)));
  wire red_fwd3 = red_valid_s2 && red_writer_s2 && (red_key_s2 == red_cand_key);
  wire red_fwd4 = red_valid_s3 && red_writer_s3 && (red_key_s3 == red_cand_key);
  wire red_loop_req = red_cand_valid && red_cand_writer && !red_cand_first && !red_fwd3 &&
      !red_fwd4 && !red_hazard;

  // READ PORT ARBITRATION
  // The loop keeps the read port unless the finish was refused in the previous cycle, so
  // under contention the two alternate.
  wire red_fin_req;
  wire [KEY_W-1:0] red_fin_addr;
  reg red_fin_starved_q;
  wire red_fin_grant = red_fin_req && (!red_loop_req || red_fin_starved_q);
  wire red_enter = red_cand_valid && !red_hazard && !(red_loop_req && red_fin_grant);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_fin_starved_q <= 1'b0;
    end else begin
      red_fin_starved_q <= red_fin_req && !red_fin_grant;
    end
  end

  // DISPATCH FROM THE BUFFER
  assign red_mul_en = !red_valid_m2 || red_enter;
  wire red_dispatch = red_hd_to_mul ? red_mul_en : (red_cand_from_head && red_enter);
  assign red_in_pop = red_dispatch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_valid_m1 <= 1'b0;
      red_valid_m2 <= 1'b0;
    end else if (red_mul_en) begin
      red_valid_m1 <= red_hd_to_mul;
      red_valid_m2 <= red_valid_m1;
    end
  end

  always @(posedge clk) begin
    if (red_mul_en) begin
      red_key_m1    <= {red_hd_slot, red_hd_index};
      red_writer_m1 <= red_hd_writer;
      red_first_m1  <= red_hd_first;
      red_max_m1    <= red_hd_max;
      red_end_m1    <= red_hd_end;
      red_key_m2    <= red_key_m1;
      red_writer_m2 <= red_writer_m1;
      red_first_m2  <= red_first_m1;
      red_max_m2    <= red_max_m1;
      red_end_m2    <= red_end_m1;
    end
  end

  // BAG STATE UPDATE
  // A chunk for a closed slot opens a new bag there. The slot closes at the bag's end token
  // and emb_idx sends nothing more to it until it is freed.
  reg [BAG_SLOTS-1:0] red_recip_pipe_valid[0:RECIP_LATENCY-1];
  wire [31:0] red_recip_out;
  wire red_recip_start = red_dispatch && red_hd_opening && (red_hd_pool == POOL_MEAN);
  wire [BAG_SLOTS-1:0] red_recip_done = red_recip_pipe_valid[RECIP_LATENCY-1];

  genvar bag_slot;

  generate
    for (bag_slot = 0; bag_slot < BAG_SLOTS; bag_slot = bag_slot + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          red_slot_open_q[bag_slot]                            <= 1'b0;
          red_slot_first_row_q[bag_slot]                       <= 1'b0;
          red_slot_has_data_q[bag_slot]                        <= 1'b0;
          red_slot_cut_q[bag_slot]                             <= 1'b0;
          red_slot_flags_q[bag_slot*BFLAG_W+:BFLAG_W]          <= {BFLAG_W{1'b0}};
          red_slot_mean_q[bag_slot]                            <= 1'b0;
          red_slot_dim_q[bag_slot*DIM_W+:DIM_W]                <= {DIM_W{1'b0}};
          red_slot_ofmt_q[bag_slot*OFMT_W+:OFMT_W]             <= {OFMT_W{1'b0}};
          red_slot_out_addr_q[bag_slot*OUT_ADDR_W+:OUT_ADDR_W] <= {OUT_ADDR_W{1'b0}};
          red_slot_recip_ready_q[bag_slot]                     <= 1'b0;
        end else begin
          if (red_dispatch && red_hd_slot_hot[bag_slot]) begin
            red_slot_open_q[bag_slot] <= !red_hd_end;
            red_slot_first_row_q[bag_slot] <= red_hd_first && !red_hd_row_last;
            if (red_hd_opening) begin
              red_slot_has_data_q[bag_slot] <= red_hd_writer;
              red_slot_cut_q[bag_slot] <= red_hd_cut;
              red_slot_flags_q[bag_slot*BFLAG_W+:BFLAG_W] <= red_hd_flags;
              red_slot_recip_ready_q[bag_slot] <= 1'b0;
            end else begin
              red_slot_has_data_q[bag_slot] <= red_slot_has_data_q[bag_slot] || red_hd_writer;
              red_slot_cut_q[bag_slot] <= red_slot_cut_q[bag_slot] || red_hd_cut;
              red_slot_flags_q[bag_slot*BFLAG_W+:BFLAG_W] <=
                  red_slot_flags_q[bag_slot*BFLAG_W+:BFLAG_W] | red_hd_flags;
            end
            if (red_hd_end) begin
              red_slot_mean_q[bag_slot] <= (red_hd_pool == POOL_MEAN);
              red_slot_dim_q[bag_slot*DIM_W+:DIM_W] <= red_hd_dim;
              red_slot_ofmt_q[bag_slot*OFMT_W+:OFMT_W] <= red_hd_ofmt;
              red_slot_out_addr_q[bag_slot*OUT_ADDR_W+:OUT_ADDR_W] <= red_hd_out_addr;
            end
          end
          if (red_recip_done[bag_slot]) begin
            red_slot_recip_ready_q[bag_slot] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    for (slot = 0; slot < BAG_SLOTS; slot = slot + 1) begin
      red_slot_zero[slot] = red_slot_cut_q[slot] || !red_slot_has_data_q[slot] ||
          red_slot_flags_q[slot*BFLAG_W+BFLAG_EMPTY];
    end
  end

  // MEAN RECIPROCAL
  // Started when a mean bag opens, so it is ready long before the bag ends.
  emb_recip_u32 u_recip (
      .clk  (clk),
      .en   (1'b1),
      .n    (red_hd_len),
      .recip(red_recip_out)
  );

  always @(posedge clk or negedge rst_n) begin : p_recip_pipe
    integer step;
    if (!rst_n) begin
      for (step = 0; step < RECIP_LATENCY; step = step + 1) begin
        red_recip_pipe_valid[step] <= {BAG_SLOTS{1'b0}};
      end
    end else begin
      red_recip_pipe_valid[0] <= red_recip_start ? red_hd_slot_hot : {BAG_SLOTS{1'b0}};
      for (step = 1; step < RECIP_LATENCY; step = step + 1) begin
        red_recip_pipe_valid[step] <= red_recip_pipe_valid[step-1];
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < BAG_SLOTS; slot = slot + 1) begin
      if (red_recip_done[slot]) begin
        red_slot_recip_q[slot*32+:32] <= red_recip_out;
      end
    end
  end

  // LOOP CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_valid_s0 <= 1'b0;
      red_valid_s1 <= 1'b0;
      red_valid_s2 <= 1'b0;
      red_valid_s3 <= 1'b0;
    end else begin
      red_valid_s0 <= red_enter;
      red_valid_s1 <= red_valid_s0;
      red_valid_s2 <= red_valid_s1;
      red_valid_s3 <= red_valid_s2;
    end
  end

  always @(posedge clk) begin
    red_key_s0    <= red_cand_key;
    red_writer_s0 <= red_cand_writer;
    red_max_s0    <= red_cand_max;
    red_end_s0    <= red_cand_end;
    red_first_s0  <= red_cand_first;
    red_fwd3_s0   <= red_fwd3;
    red_fwd4_s0   <= red_fwd4 && !red_fwd3;
    red_key_s1    <= red_key_s0;
    red_writer_s1 <= red_writer_s0;
    red_max_s1    <= red_max_s0;
    red_end_s1    <= red_end_s0;
    red_key_s2    <= red_key_s1;
    red_writer_s2 <= red_writer_s1;
    red_max_s2    <= red_max_s1;
    red_end_s2    <= red_end_s1;
    red_key_s3    <= red_key_s2;
    red_writer_s3 <= red_writer_s2;
    red_max_s3    <= red_max_s2;
    red_end_s3    <= red_end_s2;
  end

  // ACCUMULATOR RAM
  // Each slot owns ACC_SLOT_CHUNKS entries. A bag with more chunks holds an even slot and the
  // odd one above it, so its upper chunks fall into the odd slot's entries.
  function [ACC_ADDR_W-1:0] acc_addr;
    input [KEY_W-1:0] key;
    begin
      acc_addr = {key[KEY_W-1:CHUNK_W+1], key[CHUNK_W] | key[CHUNK_W-1], key[CHUNK_W-2:0]};
    end
  endfunction

  wire red_acc_rd_en = red_fin_grant || (red_loop_req && red_enter);
  wire [ACC_ADDR_W-1:0] red_acc_rd_addr = acc_addr(red_fin_grant ? red_fin_addr : red_cand_key);
  wire [CHUNK_BITS-1:0] red_acc_rd_data;
  wire [CHUNK_BITS-1:0] red_res_s3;

  // The write enable and address reach every macro, so each comes from its own flop.
  reg red_acc_wr_en_s3;
  reg [ACC_ADDR_W-1:0] red_acc_wr_addr_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_acc_wr_en_s3 <= 1'b0;
    end else begin
      red_acc_wr_en_s3 <= red_valid_s2 && red_writer_s2;
    end
  end

  always @(posedge clk) begin
    red_acc_wr_addr_s3 <= acc_addr(red_key_s2);
  end

  emb_ram_1r1w #(
      .WIDTH (CHUNK_BITS),
      .DEPTH (ACC_DEPTH),
      .ADDR_W(ACC_ADDR_W)
  ) u_acc_ram (
      .clk    (clk),
      .wr_en  (red_acc_wr_en_s3),
      .wr_addr(red_acc_wr_addr_s3),
      .wr_data(red_res_s3),
      .rd_en  (red_acc_rd_en),
      .rd_addr(red_acc_rd_addr),
      .rd_data(red_acc_rd_data)
  );

  // ADD AND MAX LOOP
  // The max result is delayed to the adder's depth so both kinds of chunk leave the loop in
  // order and write the RAM from the same stage.
  reg [CHUNK_BITS-1:0] red_x_s0;
  reg [CHUNK_BITS-1:0] red_maxv_s1;
  reg [CHUNK_BITS-1:0] red_maxv_s2;
  reg [CHUNK_BITS-1:0] red_maxv_s3;
  reg [CHUNK_BITS-1:0] red_res_s4;
  wire [CHUNK_BITS-1:0] red_acc_s0;
  wire [CHUNK_BITS-1:0] red_maxv_s0;
  wire [CHUNK_BITS-1:0] red_sum_s3;
  wire [31:0] red_identity_s0 = red_max_s0 ? FP32_NEG_INF : FP32_NEG_ZERO;

  always @(posedge clk) begin
    if (red_enter) begin
      red_x_s0 <= red_cand_from_mul ? red_prod_m2 : red_hd_data;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_loop
      // A first contribution is added to -0 (or compared with -inf), which returns it as it
      // is, with a NaN made canonical.
      assign red_acc_s0[lane*32+:32] = red_first_s0 ? red_identity_s0 :
          red_fwd3_s0 ? red_res_s3[lane*32+:32] :
          red_fwd4_s0 ? red_res_s4[lane*32+:32] : red_acc_rd_data[lane*32+:32];

      emb_fp32_add u_add (
          .clk(clk),
          .en (1'b1),
          .a  (red_acc_s0[lane*32+:32]),
          .b  (red_x_s0[lane*32+:32]),
          .sum(red_sum_s3[lane*32+:32])
      );

      emb_fp32_max u_max (
          .a  (red_acc_s0[lane*32+:32]),
          .b  (red_x_s0[lane*32+:32]),
          .max(red_maxv_s0[lane*32+:32])
      );
    end
  endgenerate

  always @(posedge clk) begin
    red_maxv_s1 <= red_maxv_s0;
    red_maxv_s2 <= red_maxv_s1;
    red_maxv_s3 <= red_maxv_s2;
    red_res_s4  <= red_res_s3;
  end

  assign red_res_s3 = red_max_s3 ? red_maxv_s3 : red_sum_s3;

  // BAG FINISH
  // A bag of two chunks or more enters the finish queue from s2, one cycle early. The finish
  // reads chunk 0 first, whose last write is done by then, and reads the last chunk at the
  // earliest in the cycle after its write in s3. A bag ending in s3 in the same cycle goes first.
  reg red_early_s3;
  wire red_done_late = red_valid_s3 && red_end_s3 && !red_early_s3;
  wire red_done_early = red_valid_s2 && red_end_s2 && (red_key_s2[CHUNK_W-1:0] != {CHUNK_W{1'b0}})
      && !red_done_late;
  wire red_done_valid = red_done_late || red_done_early;
  wire [BAG_SLOT_W-1:0] red_done_slot = red_done_late ? red_key_s3[CHUNK_W+:BAG_SLOT_W]
      : red_key_s2[CHUNK_W+:BAG_SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_early_s3 <= 1'b0;
    end else begin
      red_early_s3 <= red_done_early;
    end
  end

  emb_red_fin u_fin (
      .clk             (clk),
      .rst_n           (rst_n),
      .done_valid      (red_done_valid),
      .done_slot       (red_done_slot),
      .slot_dim        (red_slot_dim_q),
      .slot_ofmt       (red_slot_ofmt_q),
      .slot_mean       (red_slot_mean_q),
      .slot_zero       (red_slot_zero),
      .slot_flags      (red_slot_flags_q),
      .slot_out_addr   (red_slot_out_addr_q),
      .slot_recip      (red_slot_recip_q),
      .slot_recip_ready(red_slot_recip_ready_q),
      .fin_req         (red_fin_req),
      .fin_grant       (red_fin_grant),
      .fin_addr        (red_fin_addr),
      .acc_data        (red_acc_rd_data),
      .ow_valid        (ow_valid),
      .ow_ready        (ow_ready),
      .ow_addr         (ow_addr),
      .ow_data         (ow_data),
      .ow_last         (ow_last),
      .ow_flags        (ow_flags),
      .red_slot_free   (red_slot_free),
      .red_slot_id     (red_slot_id)
  );

endmodule
