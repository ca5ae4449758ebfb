// Row beat to FP32 chunk conversion for one port slice.
module emb_deq (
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
  localparam HALF_LANES = LANES / 2;
  localparam WORD_SHIFT_W = OFFSET_W - 3;  // row offsets are multiples of 8 bytes
  localparam CNUM_W = ROW_BEATS_W + 2;  // chunk number of any beat, up to four per beat
  localparam SUB_W = 6;  // chunk of a ZERO token or of a quantized beat
  localparam META_W = 64;  // scale and bias bytes
  localparam SCALE_FIELDS_W = 41;  // decoded scale, see emb_deq_scale
  localparam INFO_W = LANES + INDEX_W + 5 + KIND_W + BFLAG_W + TAG_W + BAG_SLOT_W + 32 + BAG_W +
      OUT_ADDR_W + DIM_W + POOL_W + OFMT_W;

  input wire clk;
  input wire rst_n;

  // DELIVERY
  input wire dlv_valid;
  output wire dlv_ready;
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

  // CHUNKS
  output wire chk_valid;
  input wire chk_ready;
  output wire [CHUNK_DATA_W-1:0] chk_data;
  output wire [LANES-1:0] chk_mask;
  output wire [INDEX_W-1:0] chk_index;
  output wire chk_row_first;
  output wire chk_row_last;
  output wire [KIND_W-1:0] chk_kind;
  output wire chk_cut;
  output wire [BFLAG_W-1:0] chk_flags;
  output wire [TAG_W-1:0] chk_tag;
  output wire [BAG_SLOT_W-1:0] chk_slot;
  output wire chk_bag_first;
  output wire chk_bag_last;
  output wire [31:0] chk_weight;
  output wire [BAG_W-1:0] chk_bag_len;
  output wire [OUT_ADDR_W-1:0] chk_out_addr;
  output wire [DIM_W-1:0] chk_dim;
  output wire [POOL_W-1:0] chk_pool;
  output wire [OFMT_W-1:0] chk_ofmt;

  // Every pipeline register moves on pipe_en, which is low only while the
  // skid entry of the output buffer is full, so chk_ready reaches no
  // pipeline enable and no dlv_ready.
  wire pipe_en;

  // TOKEN DECODE
  wire kind_row = dlv_kind == KIND_ROW;
  wire kind_zero = dlv_kind == KIND_ZERO;
  wire kind_end = ~kind_row & ~kind_zero;
  wire meta_beat = kind_row & dlv_meta;
  wire data_beat = kind_row & ~dlv_meta;
  wire fmt_fp32 = dlv_fmt == FMT_FP32;
  wire fmt_bf16 = dlv_fmt == FMT_BF16;
  wire fmt_int8 = dlv_fmt == FMT_INT8;
  wire fmt_int4 = dlv_fmt == FMT_INT4;
  wire fmt_quant = fmt_int8 | fmt_int4;

  // ROW POSITION
  reg [ROW_BEATS_W-1:0] deq_beat_q;  // data beat of the row
  reg [SUB_W-1:0] deq_sub_q;  // chunk within the beat or the ZERO token
  reg deq_meta_second_q;  // a scale beat was taken since the last data beat

  wire [ROW_BEATS_W-1:0] beat_index = dlv_row_first ? {ROW_BEATS_W{1'b0}} : deq_beat_q;
  wire [DIM_W-LANE_W-1:0] dim_chunk;  // chunk and lane of the last element
  wire [LANE_W-1:0] dim_lane;
  assign {dim_chunk, dim_lane} = dlv_dim - {{(DIM_W - 1) {1'b0}}, 1'b1};
  wire [CNUM_W-1:0] last_chunk = (dlv_dim == {DIM_W{1'b0}}) ? {CNUM_W{1'b0}} :
      {{(CNUM_W - DIM_W + LANE_W) {1'b0}}, dim_chunk};

  reg [CNUM_W-1:0] chunk_num;
  always @(*) begin
    if (kind_zero) chunk_num = {{(CNUM_W - SUB_W) {1'b0}}, deq_sub_q};
    else if (kind_end) chunk_num = {CNUM_W{1'b0}};
    else if (fmt_fp32) chunk_num = {3'b000, beat_index[ROW_BEATS_W-1:1]};
    else if (fmt_int8) chunk_num = {1'b0, beat_index, deq_sub_q[0]};
    else if (fmt_int4) chunk_num = {beat_index, deq_sub_q[1:0]};
    else chunk_num = {2'b00, beat_index};
  end

  wire chunk_in_row = chunk_num <= last_chunk;
  wire chunk_at_end = chunk_num >= last_chunk;

  // An even FP32 beat fills the lower half of a chunk. It is held until the
  // odd beat arrives, unless the row has no elements for the upper half.
  wire upper_half_empty = chunk_at_end & ~dim_lane[LANE_W-1];
  wire fp32_emit = beat_index[0] | upper_half_empty | dlv_row_last;
  wire data_chunk = data_beat & chunk_in_row & (~fmt_fp32 | fp32_emit);

  wire sub_last = fmt_int4 ? (&deq_sub_q[1:0]) : deq_sub_q[0];
  wire beat_done = kind_zero ? chunk_at_end : (data_beat & fmt_quant) ? (sub_last | chunk_at_end) : 1'b1;

  // ISSUE
  // Quantized chunks take the multiply and add, six stages more than the
  // others, which go straight to the output buffer. A chunk of the short path
  // waits until the long path is empty, so chunks leave in order.
  wire issue = kind_end | kind_zero | data_chunk;
  wire issue_slow = data_chunk & fmt_quant;
  wire slow_busy;
  wire hold_fast = issue & ~issue_slow & slow_busy;
  wire take = dlv_valid & pipe_en & ~hold_fast;

  assign dlv_ready = pipe_en & beat_done & ~hold_fast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_beat_q        <= {ROW_BEATS_W{1'b0}};
      deq_sub_q         <= {SUB_W{1'b0}};
      deq_meta_second_q <= 1'b0;
    end else if (take) begin
      deq_sub_q         <= beat_done ? {SUB_W{1'b0}} : deq_sub_q + {{(SUB_W - 1) {1'b0}}, 1'b1};
      deq_meta_second_q <= meta_beat;
      if (data_beat & beat_done) begin
        deq_beat_q <= dlv_row_last ? {ROW_BEATS_W{1'b0}} : beat_index + {{(ROW_BEATS_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // SCALE AND BIAS
  // The eight bytes after the codes may straddle two scale beats. Each byte
  // is taken from its lane of the first beat, and a byte that wrapped into
  // the next beat is overwritten by the second.
  wire [DIM_W-1:0] scale_pos = fmt_int4 ? ((dlv_dim + {{(DIM_W - 1) {1'b0}}, 1'b1}) >> 1) : dlv_dim;
  wire [DIM_W-1:0] meta_pos = scale_pos + {{(DIM_W - OFFSET_W) {1'b0}}, dlv_offset};

  reg [META_W-1:0] deq_meta_q;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < META_W / 8; byte_index = byte_index + 1) begin : g_meta
      wire [DIM_W-1:0] byte_pos = meta_pos + byte_index[DIM_W-1:0];
      wire [BEAT_SHIFT-1:0] byte_lane = byte_pos[BEAT_SHIFT-1:0];
      wire wrapped = byte_pos[DIM_W-1:BEAT_SHIFT] != meta_pos[DIM_W-1:BEAT_SHIFT];

      always @(posedge clk) begin
        if (take & meta_beat & (~deq_meta_second_q | wrapped)) begin
          deq_meta_q[8*byte_index+:8] <= dlv_data[8*byte_lane+:8];
        end
      end
    end
  endgenerate

  wire [31:0] scale_half;
  wire [31:0] bias_half;

  emb_fp16_to_fp32 u_scale_half (
      .in (deq_meta_q[15:0]),
      .out(scale_half)
  );

  emb_fp16_to_fp32 u_bias_half (
      .in (deq_meta_q[31:16]),
      .out(bias_half)
  );

  wire [31:0] row_scale = (dlv_scale == SCALE_FP32) ? deq_meta_q[31:0] : scale_half;
  wire [SCALE_FIELDS_W-1:0] row_scale_fields;

  emb_deq_scale u_scale_fields (
      .scale (row_scale),
      .fields(row_scale_fields)
  );
  wire [31:0] row_bias = (dlv_scale == SCALE_FP32) ? deq_meta_q[63:32] : bias_half;

  // LANE VALUES
  // A row of 8 to 32 bytes sits at dlv_offset inside its only beat.
  wire [WORD_SHIFT_W-1:0] word_offset = dlv_row_first ? dlv_offset[OFFSET_W-1:3] : {WORD_SHIFT_W{1'b0}};
  wire [DATA_W-1:0] beat = dlv_data >> {word_offset, 6'b000000};

  reg [DATA_W-1:0] deq_half_q;  // lower half of an FP32 chunk

  always @(posedge clk) begin
    if (take & data_beat & fmt_fp32 & ~beat_index[0]) deq_half_q <= beat;
  end

  wire [CHUNK_DATA_W-1:0] issue_value;
  wire [LANES*8-1:0] issue_code;  // INT8 or INT4 code of each lane

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [31:0] fp16_value;
      wire [31:0] bf16_value;
      wire [31:0] fp32_raw;
      wire [ 7:0] int8_code;
      reg  [ 3:0] int4_code;
      reg  [31:0] value;

      emb_fp16_to_fp32 u_fp16 (
          .in (beat[16*lane+:16]),
          .out(fp16_value)
      );

      emb_bf16_to_fp32 u_bf16 (
          .in (beat[16*lane+:16]),
          .out(bf16_value)
      );

      if (lane < HALF_LANES) begin : g_lower
        assign fp32_raw = beat_index[0] ? deq_half_q[32*lane+:32] : beat[32*lane+:32];
      end else begin : g_upper
        assign fp32_raw = beat_index[0] ? beat[32*(lane-HALF_LANES)+:32] : 32'd0;
      end

      wire fp32_nan = (&fp32_raw[30:23]) & (|fp32_raw[22:0]);

      assign int8_code = deq_sub_q[0] ? beat[8*(LANES+lane)+:8] : beat[8*lane+:8];

      always @(*) begin
        case (deq_sub_q[1:0])
          2'd0: int4_code = beat[4*lane+:4];
          2'd1: int4_code = beat[4*(LANES+lane)+:4];
          2'd2: int4_code = beat[4*(2*LANES+lane)+:4];
          default: int4_code = beat[4*(3*LANES+lane)+:4];
        endcase
      end

      always @(*) begin
        if (~kind_row) value = 32'd0;
        else if (fmt_fp32) value = fp32_nan ? FP32_QNAN : fp32_raw;
        else if (fmt_bf16) value = bf16_value;
        else if (fmt_int8) value = {24'd0, int8_code};
        else if (fmt_int4) value = {28'd0, int4_code};
        else value = fp16_value;
      end

      assign issue_value[32*lane+:32] = value;
      assign issue_code[8*lane+:8] = value[7:0];
    end
  endgenerate

  // LANE MASK
  wire [LANES-1:0] lane_ones = {LANES{1'b1}};
  wire [LANES-1:0] issue_mask = kind_end ? {LANES{1'b0}} : chunk_at_end ? (lane_ones >> (~dim_lane)) : lane_ones;

  wire issue_first = kind_end | (chunk_num == {CNUM_W{1'b0}});
  wire issue_last = kind_end | (chunk_num == last_chunk);

  wire [INFO_W-1:0] issue_info = {
    issue_mask,
    chunk_num[INDEX_W-1:0],
    issue_first,
    issue_last,
    dlv_kind,
    dlv_cut,
    dlv_flags,
    dlv_tag,
    dlv_slot,
    dlv_bag_first,
    dlv_bag_last,
    dlv_weight,
    dlv_bag_len,
    dlv_out_addr,
    dlv_dim,
    dlv_pool,
    dlv_ofmt
  };

  // STAGE 1: QUANTIZED CODES
  reg deq_slow_s1;
  reg [LANES*8-1:0] deq_code_s1;
  reg [SCALE_FIELDS_W-1:0] deq_scale_s1;
  reg [31:0] deq_bias_s1;
  reg [INFO_W-1:0] deq_info_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_slow_s1 <= 1'b0;
    end else if (pipe_en) begin
      deq_slow_s1 <= take & issue_slow;
    end
  end

  always @(posedge clk) begin
    if (take & issue_slow) begin
      deq_code_s1  <= issue_code;
      deq_scale_s1 <= row_scale_fields;
      deq_bias_s1  <= row_bias;
      deq_info_s1  <= issue_info;
    end
  end

  // DEQUANTIZATION: MULTIPLY (2 STAGES) THEN ADD (3 STAGES)
  reg deq_slow_m1;
  reg deq_slow_m2;
  reg deq_slow_a1;
  reg deq_slow_a2;
  reg deq_slow_a3;
  reg [31:0] deq_bias_m1;
  reg [31:0] deq_bias_m2;
  reg [INFO_W-1:0] deq_info_m1;
  reg [INFO_W-1:0] deq_info_m2;
  reg [INFO_W-1:0] deq_info_a1;
  reg [INFO_W-1:0] deq_info_a2;
  reg [INFO_W-1:0] deq_info_a3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_slow_m1 <= 1'b0;
      deq_slow_m2 <= 1'b0;
      deq_slow_a1 <= 1'b0;
      deq_slow_a2 <= 1'b0;
      deq_slow_a3 <= 1'b0;
    end else if (pipe_en) begin
      deq_slow_m1 <= deq_slow_s1;
      deq_slow_m2 <= deq_slow_m1;
      deq_slow_a1 <= deq_slow_m2;
      deq_slow_a2 <= deq_slow_a1;
      deq_slow_a3 <= deq_slow_a2;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      deq_bias_m1 <= deq_bias_s1;
      deq_bias_m2 <= deq_bias_m1;
      deq_info_m1 <= deq_info_s1;
      deq_info_m2 <= deq_info_m1;
      deq_info_a1 <= deq_info_m2;
      deq_info_a2 <= deq_info_a1;
      deq_info_a3 <= deq_info_a2;
    end
  end

  assign slow_busy = deq_slow_s1 | deq_slow_m1 | deq_slow_m2 | deq_slow_a1 | deq_slow_a2 | deq_slow_a3;

  wire [CHUNK_DATA_W-1:0] slow_value;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_dequant
      wire [31:0] product;

      emb_deq_qmul u_qmul (
          .clk (clk),
          .en  (pipe_en),
          .scale(deq_scale_s1),
          .q   (deq_code_s1[8*lane+:8]),
          .prod(product)
      );

      emb_fp32_add u_add (
          .clk(clk),
          .en (pipe_en),
          .a  (product),
          .b  (deq_bias_m2),
          .sum(slow_value[32*lane+:32])
      );
    end
  endgenerate

  // MERGE
  wire fast_valid = take & issue & ~issue_slow;
  wire merge_valid = fast_valid | deq_slow_a3;
  wire [INFO_W-1:0] merge_info = deq_slow_a3 ? deq_info_a3 : issue_info;
  wire [CHUNK_DATA_W-1:0] merge_raw = deq_slow_a3 ? slow_value : issue_value;
  wire [LANES-1:0] merge_mask = merge_info[INFO_W-1-:LANES];
  wire [CHUNK_DATA_W-1:0] merge_data;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_merge
      assign merge_data[32*lane+:32] = merge_mask[lane] ? merge_raw[32*lane+:32] : 32'd0;
    end
  endgenerate

  // OUTPUT BUFFER
  reg out_valid_q;
  reg out_skid_q;
  reg [CHUNK_DATA_W-1:0] out_data_q;
  reg [CHUNK_DATA_W-1:0] out_skid_data_q;
  reg [INFO_W-1:0] out_info_q;
  reg [INFO_W-1:0] out_skid_info_q;

  wire push = pipe_en & merge_valid;
  wire out_free = ~out_valid_q | chk_ready;

  assign pipe_en = ~out_skid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_skid_q  <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_skid_q | push;
      out_skid_q  <= 1'b0;
    end else if (push) begin
      out_skid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      out_data_q <= out_skid_q ? out_skid_data_q : merge_data;
      out_info_q <= out_skid_q ? out_skid_info_q : merge_info;
    end
    if (~out_free & push) begin
      out_skid_data_q <= merge_data;
      out_skid_info_q <= merge_info;
    end
  end

  assign chk_valid = out_valid_q;
  assign chk_data = out_data_q;
  assign {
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
  } = out_info_q;

endmodule
