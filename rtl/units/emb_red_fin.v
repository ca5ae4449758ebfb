// Bag finish for emb_red: mean scaling, output rounding and word packing.
module emb_red_fin (
    clk,
    rst_n,
    done_valid,
    done_slot,
    slot_dim,
    slot_ofmt,
    slot_mean,
    slot_zero,
    slot_flags,
    slot_out_addr,
    slot_recip,
    slot_recip_ready,
    fin_req,
    fin_grant,
    fin_addr,
    acc_data,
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

  // BAGS WHOSE LAST CHUNK HAS BEEN WRITTEN
  input wire done_valid;
  input wire [BAG_SLOT_W-1:0] done_slot;

  // PER-SLOT BAG FIELDS, STABLE FROM THE BAG END UNTIL THE SLOT IS FREED
  input wire [BAG_SLOTS*DIM_W-1:0] slot_dim;
  input wire [BAG_SLOTS*OFMT_W-1:0] slot_ofmt;
  input wire [BAG_SLOTS-1:0] slot_mean;
  input wire [BAG_SLOTS-1:0] slot_zero;
  input wire [BAG_SLOTS*BFLAG_W-1:0] slot_flags;
  input wire [BAG_SLOTS*OUT_ADDR_W-1:0] slot_out_addr;
  input wire [BAG_SLOTS*32-1:0] slot_recip;
  input wire [BAG_SLOTS-1:0] slot_recip_ready;

  // ACCUMULATOR READS, ONE CYCLE OF LATENCY
  output wire fin_req;
  input wire fin_grant;
  output wire [BAG_SLOT_W+CHUNK_W-1:0] fin_addr;
  input wire [LANES*32-1:0] acc_data;

  // OUTPUT WORDS
  output wire ow_valid;
  input wire ow_ready;
  output wire [OUT_ADDR_W-1:0] ow_addr;
  output wire [STREAM_W-1:0] ow_data;
  output wire ow_last;
  output wire [BFLAG_W-1:0] ow_flags;
  output reg red_slot_free;
  output reg [BAG_SLOT_W-1:0] red_slot_id;

  localparam CHUNK_BITS = LANES * 32;
  localparam WORD_NUM_W = BAG_WORDS_W - 1;  // word number within a bag, 0 to 63
  localparam FP32_ONE = 32'h3F80_0000;
  // Large build: an FP32 chunk fills two words. Small build: two FP16 chunks share a word.
  localparam WIDE_CHUNK = (CHUNK_BITS > STREAM_W);
  localparam HALF_W = STREAM_W / 2;
  localparam WQ_DEPTH = 7;  // fits in flops (7 x 528 bits), and full rate needs 6
  localparam WQ_ADDR_W = 3;
  localparam WQ_W = BAG_SLOT_W + BFLAG_W + 1 + OUT_ADDR_W + STREAM_W;
  localparam CREDIT_W = WQ_ADDR_W + 2;

  genvar lane;

  // FINISH QUEUE
  // Holds at most one entry per slot, in the order the bags ended.
  wire fq_valid;
  wire fq_pop;
  wire [BAG_SLOT_W-1:0] fq_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire fq_in_ready;  // never low, a slot is queued once until it is freed
  wire [BAG_SLOT_W:0] fq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  emb_fifo #(
      .WIDTH (BAG_SLOT_W),
      .DEPTH (BAG_SLOTS),
      .ADDR_W(BAG_SLOT_W)
  ) u_fin_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid),
      .in_ready (fq_in_ready),
      .in_data  (done_slot),
      .out_valid(fq_valid),
      .out_ready(fq_pop),
      .out_data (fq_slot),
      .level    (fq_level)
  );

  // HEAD BAG
  wire [DIM_W-1:0] fin_dim = slot_dim[fq_slot*DIM_W+:DIM_W];
  wire [OFMT_W-1:0] fin_ofmt = slot_ofmt[fq_slot*OFMT_W+:OFMT_W];
  wire fin_mean = slot_mean[fq_slot];
  wire fin_zero = slot_zero[fq_slot];
  wire [BFLAG_W-1:0] fin_flags = slot_flags[fq_slot*BFLAG_W+:BFLAG_W];
  wire [OUT_ADDR_W-1:0] fin_out_addr = slot_out_addr[fq_slot*OUT_ADDR_W+:OUT_ADDR_W];
  wire [31:0] fin_recip = slot_recip[fq_slot*32+:32];
  wire fin_recip_ready = slot_recip_ready[fq_slot];

  wire fin_fp32 = (fin_ofmt == OFMT_FP32);
  wire [DIM_W-1:0] fin_chunks = (fin_dim + LANES[DIM_W-1:0] - 1'b1) >> LANE_W;
  wire [DIM_W-1:0] fin_words = fin_fp32 ? ((fin_dim + 11'd15) >> 4) : ((fin_dim + 11'd31) >> 5);

  reg [CHUNK_W-1:0] fin_chunk_q;
  wire [DIM_W-1:0] fin_chunk_ext = {{(DIM_W - CHUNK_W) {1'b0}}, fin_chunk_q};
  wire fin_last_chunk = (fin_chunk_ext == fin_chunks - 1'b1);
  wire [DIM_W-1:0] fin_tail = fin_dim - (fin_chunk_ext << LANE_W);
  wire [LANE_W:0] fin_lanes = (fin_tail >= LANES) ? LANES[LANE_W:0] : fin_tail[LANE_W:0];

  // WORDS OF THIS CHUNK
  // fin_word is the number of the first word the chunk completes and fin_count how many it
  // completes (an even FP16 chunk of the small build completes none unless it is the last).
  reg [WORD_NUM_W-1:0] fin_word;
  reg [1:0] fin_count;
  wire [DIM_W-1:0] fin_pair_next = (fin_chunk_ext << 1) + 1'b1;

  always @(*) begin
    if (WIDE_CHUNK && fin_fp32) begin
      fin_word  = fin_chunk_ext[WORD_NUM_W-1:0] << 1;
      fin_count = (fin_pair_next < fin_words) ? 2'd2 : 2'd1;
    end else if (!WIDE_CHUNK && !fin_fp32) begin
      fin_word  = fin_chunk_ext[WORD_NUM_W:1];
      fin_count = (fin_chunk_q[0] || fin_last_chunk) ? 2'd1 : 2'd0;
    end else begin
      fin_word  = fin_chunk_ext[WORD_NUM_W-1:0];
      fin_count = 2'd1;
    end
  end

  // ISSUE
  // Mean bags pass the multiplier and reach the packer two cycles later than other bags. A
  // bag that skips it waits until no scaled chunk is in flight, and a chunk that fills two
  // words blocks issue in the next cycle, so the packer takes one chunk at a time, in order.
  reg f1_valid;
  reg f2_valid;
  reg f3_valid;
  reg f1_scaled;
  reg f2_scaled;
  reg f3_scaled;
  reg fin_gap_q;
  reg [CREDIT_W-1:0] fin_reserved_q;
  wire [WQ_ADDR_W:0] wq_level;
  wire fin_scaled = fin_mean && !fin_zero;
  wire fin_scaled_busy = (f1_valid && f1_scaled) || (f2_valid && f2_scaled) ||
      (f3_valid && f3_scaled);
  wire [CREDIT_W-1:0] fin_credit_need = {1'b0, wq_level} + fin_reserved_q +
      {{(CREDIT_W - 2) {1'b0}}, fin_count};
  wire fin_credit_ok = (fin_credit_need <= WQ_DEPTH[CREDIT_W-1:0]);

  assign fin_req = fq_valid && (!fin_mean || fin_recip_ready) && fin_credit_ok && !fin_gap_q &&
      (fin_scaled || !fin_scaled_busy);
  assign fin_addr = {fq_slot, fin_chunk_q};
  assign fq_pop = fin_grant && fin_last_chunk;

  wire wq_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_chunk_q    <= {CHUNK_W{1'b0}};
      fin_gap_q      <= 1'b0;
      fin_reserved_q <= {CREDIT_W{1'b0}};
    end else begin
      if (fin_grant) begin
        fin_chunk_q <= fin_last_chunk ? {CHUNK_W{1'b0}} : fin_chunk_q + 1'b1;
      end
      fin_gap_q <= fin_grant && (fin_count == 2'd2);
      fin_reserved_q <= fin_reserved_q + (fin_grant ? {{(CREDIT_W - 2) {1'b0}}, fin_count} :
          {CREDIT_W{1'b0}}) - {{(CREDIT_W - 1) {1'b0}}, wq_push};
    end
  end

  // FINISH PIPELINE CONTROL
  reg [BAG_SLOT_W-1:0] f1_slot;
  reg [BAG_SLOT_W-1:0] f2_slot;
  reg [BAG_SLOT_W-1:0] f3_slot;
  reg f1_zero;
  reg f2_zero;
  reg f3_zero;
  reg [LANE_W:0] f1_lanes;
  reg [LANE_W:0] f2_lanes;
  reg [LANE_W:0] f3_lanes;
  reg [WORD_NUM_W-1:0] f1_word;
  reg [WORD_NUM_W-1:0] f2_word;
  reg [WORD_NUM_W-1:0] f3_word;
  reg [1:0] f1_count;
  reg [1:0] f2_count;
  reg [1:0] f3_count;
  reg [WORD_NUM_W-1:0] f1_last_word;
  reg [WORD_NUM_W-1:0] f2_last_word;
  reg [WORD_NUM_W-1:0] f3_last_word;
  reg f1_odd;
  reg f2_odd;
  reg f3_odd;
  reg [OFMT_W-1:0] f1_ofmt;
  reg [OFMT_W-1:0] f2_ofmt;
  reg [OFMT_W-1:0] f3_ofmt;
  reg [BFLAG_W-1:0] f1_flags;
  reg [BFLAG_W-1:0] f2_flags;
  reg [BFLAG_W-1:0] f3_flags;
  reg [OUT_ADDR_W-1:0] f1_out_addr;
  reg [OUT_ADDR_W-1:0] f2_out_addr;
  reg [OUT_ADDR_W-1:0] f3_out_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
    end else begin
      f1_valid <= fin_grant;
      f2_valid <= f1_valid && f1_scaled;
      f3_valid <= f2_valid;
    end
  end

  always @(posedge clk) begin
    f1_scaled    <= fin_scaled;
    f1_slot      <= fq_slot;
    f1_zero      <= fin_zero;
    f1_lanes     <= fin_lanes;
    f1_word      <= fin_word;
    f1_count     <= fin_count;
    f1_last_word <= fin_words[WORD_NUM_W-1:0] - 1'b1;
    f1_odd       <= fin_chunk_q[0];
    f1_ofmt      <= fin_ofmt;
    f1_flags     <= fin_flags;
    f1_out_addr  <= fin_out_addr;
    f2_scaled    <= f1_scaled;
    f2_slot      <= f1_slot;
    f2_zero      <= f1_zero;
    f2_lanes     <= f1_lanes;
    f2_word      <= f1_word;
    f2_count     <= f1_count;
    f2_last_word <= f1_last_word;
    f2_odd       <= f1_odd;
    f2_ofmt      <= f1_ofmt;
    f2_flags     <= f1_flags;
    f2_out_addr  <= f1_out_addr;
    f3_scaled    <= f2_scaled;
    f3_slot      <= f2_slot;
    f3_zero      <= f2_zero;
    f3_lanes     <= f2_lanes;
    f3_word      <= f2_word;
    f3_count     <= f2_count;
    f3_last_word <= f2_last_word;
    f3_odd       <= f2_odd;
    f3_ofmt      <= f2_ofmt;
    f3_flags     <= f2_flags;
    f3_out_addr  <= f2_out_addr;
  end

  // MEAN SCALING
  // Each lane's multiplier takes the scale at issue into its own register, so that the scale
  // reaches the partial products of every lane from a flop beside them.
  wire [CHUNK_BITS-1:0] fin_prod_f3;
  wire [31:0] fin_mul_b = fin_scaled ? fin_recip : FP32_ONE;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_scale
      emb_fp32_mul #(
          .B_REG(1)
      ) u_scale (
          .clk (clk),
          .en  (1'b1),
          .a   (acc_data[lane*32+:32]),
          .b   (fin_mul_b),
          .prod(fin_prod_f3[lane*32+:32])
      );
    end
  endgenerate

  // PACKER INPUT
  wire pk_from_f3 = f3_valid;
  wire pk_valid = f3_valid || (f1_valid && !f1_scaled);
  wire [CHUNK_BITS-1:0] pk_src = pk_from_f3 ? fin_prod_f3 : acc_data;
  wire [BAG_SLOT_W-1:0] pk_slot = pk_from_f3 ? f3_slot : f1_slot;
  wire pk_zero = pk_from_f3 ? f3_zero : f1_zero;
  wire [LANE_W:0] pk_lanes = pk_from_f3 ? f3_lanes : f1_lanes;
  wire [WORD_NUM_W-1:0] pk_word = pk_from_f3 ? f3_word : f1_word;
  wire [1:0] pk_count = pk_from_f3 ? f3_count : f1_count;
  wire [WORD_NUM_W-1:0] pk_last_word = pk_from_f3 ? f3_last_word : f1_last_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire pk_odd = pk_from_f3 ? f3_odd : f1_odd;  // chunk pairs exist in the small build only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OFMT_W-1:0] pk_ofmt = pk_from_f3 ? f3_ofmt : f1_ofmt;
  wire [BFLAG_W-1:0] pk_flags = pk_from_f3 ? f3_flags : f1_flags;
  wire [OUT_ADDR_W-1:0] pk_out_addr = pk_from_f3 ? f3_out_addr : f1_out_addr;

  // OUTPUT ROUNDING
  // Lanes past the bag's dimension, and every lane of a zero bag, become +0.
  wire [LANES*32-1:0] pk_fp32;
  wire [LANES*16-1:0] pk_half;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round
      wire [15:0] lane_fp16;
      wire [15:0] lane_bf16;
      wire lane_keep = !pk_zero && (lane < pk_lanes);

      emb_fp32_to_fp16 u_to_fp16 (
          .in (pk_src[lane*32+:32]),
          .out(lane_fp16)
      );

      emb_fp32_to_bf16 u_to_bf16 (
          .in (pk_src[lane*32+:32]),
          .out(lane_bf16)
      );

      assign pk_fp32[lane*32+:32] = lane_keep ? pk_src[lane*32+:32] : 32'd0;
      assign pk_half[lane*16+:16] = !lane_keep ? 16'd0 :
          (pk_ofmt == OFMT_BF16) ? lane_bf16 : lane_fp16;
    end
  endgenerate

  // WORD PACKING
  // The second word of a wide chunk, or the low half of a narrow one, waits in the hold
  // register.
  reg hold_valid_q;
  reg [STREAM_W-1:0] hold_data_q;
  reg [OUT_ADDR_W-1:0] hold_addr_q;
  reg hold_last_q;
  reg [BFLAG_W-1:0] hold_flags_q;
  reg [BAG_SLOT_W-1:0] hold_slot_q;
  reg [STREAM_W-1:0] pk_word_data;
  reg pk_push;
  reg pk_hold;
  reg [STREAM_W-1:0] pk_hold_data;
  wire pk_fp32_fmt = (pk_ofmt == OFMT_FP32);
  wire [OUT_ADDR_W-1:0] pk_addr = pk_out_addr + {{(OUT_ADDR_W - WORD_NUM_W) {1'b0}}, pk_word};
  wire pk_last = (pk_word == pk_last_word);
  wire pk_hold_last = (pk_word + 1'b1 == pk_last_word);

  generate
    if (WIDE_CHUNK) begin : g_pack_wide
      always @(*) begin
        pk_word_data = pk_fp32_fmt ? pk_fp32[STREAM_W-1:0] : pk_half;
        pk_push = pk_valid;
        pk_hold = pk_valid && pk_fp32_fmt && (pk_count == 2'd2);
        pk_hold_data = pk_fp32[CHUNK_BITS-1:STREAM_W];
      end
    end else begin : g_pack_narrow
      always @(*) begin
        if (pk_fp32_fmt) begin
          pk_word_data = pk_fp32;
        end else if (pk_odd) begin
          pk_word_data = {pk_half, hold_data_q[HALF_W-1:0]};
        end else begin
          pk_word_data = {{HALF_W{1'b0}}, pk_half};
        end
        pk_push = pk_valid && (pk_count != 2'd0);
        pk_hold = pk_valid && !pk_fp32_fmt && (pk_count == 2'd0);
        pk_hold_data = {{HALF_W{1'b0}}, pk_half};
      end
    end
  endgenerate

  // A narrow hold is consumed by the next chunk's push and never pushed on its own.
  wire hold_push = hold_valid_q && WIDE_CHUNK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= pk_hold;
    end
  end

  always @(posedge clk) begin
    if (pk_hold) begin
      hold_data_q  <= pk_hold_data;
      hold_addr_q  <= pk_addr + 1'b1;
      hold_last_q  <= pk_hold_last;
      hold_flags_q <= pk_flags;
      hold_slot_q  <= pk_slot;
    end
  end

  // OUTPUT WORD QUEUE
  wire [WQ_W-1:0] wq_in = hold_push ?
      {hold_slot_q, hold_flags_q, hold_last_q, hold_addr_q, hold_data_q} :
      {pk_slot, pk_flags, pk_last, pk_addr, pk_word_data};
  wire [WQ_W-1:0] wq_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire wq_in_ready;  // never low, issue reserves room for every word
  /* verilator lint_on UNUSEDSIGNAL */
  wire ow_take = ow_valid && ow_ready;

  assign wq_push = hold_push || pk_push;

  emb_fifo #(
      .WIDTH (WQ_W),
      .DEPTH (WQ_DEPTH),
      .ADDR_W(WQ_ADDR_W)
  ) u_word_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_push),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(ow_valid),
      .out_ready(ow_ready),
      .out_data (wq_out),
      .level    (wq_level)
  );

  assign ow_data  = wq_out[0+:STREAM_W];
  assign ow_addr  = wq_out[STREAM_W+:OUT_ADDR_W];
  assign ow_last  = wq_out[STREAM_W+OUT_ADDR_W];
  assign ow_flags = wq_out[STREAM_W+OUT_ADDR_W+1+:BFLAG_W];

  // SLOT RELEASE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_slot_free <= 1'b0;
      red_slot_id   <= {BAG_SLOT_W{1'b0}};
    end else begin
      red_slot_free <= ow_take && ow_last;
      if (ow_take && ow_last) begin
        red_slot_id <= wq_out[WQ_W-1-:BAG_SLOT_W];
      end
    end
  end

endmodule
