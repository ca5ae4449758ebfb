// Bounds check, row address, line pieces and the slice request register.
module emb_idx_row (
    clk,
    rst_n,
    s0_valid,
    s0_kind,
    s0_entry,
    s0_k,
    s0_first,
    s0_last,
    buf_rd_idx,
    buf_rd_wgt,
    ex_rows,
    ex_tbase,
    ex_units,
    ex_shift,
    ex_small,
    ex_row_bytes,
    ex_row_beats,
    ex_fmt,
    ex_scale,
    ex_dim,
    ex_policy,
    ex_pool,
    ex_ofmt,
    ex_tag,
    ex_weighted,
    ex_cut,
    ex_abort,
    ent_slot,
    ent_slice,
    ent_bag,
    ent_len,
    ent_out_addr,
    ent_sent,
    row_credit,
    ld_valid,
    ld_entry,
    ld_last,
    ix_req,
    ix_fault,
    ix_bag,
    ix_pos,
    ix_grant,
    row_idle,
    sreq_valid,
    sreq_ready,
    sreq_kind,
    sreq_addr,
    sreq_beats,
    sreq_row_last,
    sreq_row_beats,
    sreq_tag,
    sreq_slot,
    sreq_bag_first,
    sreq_bag_last,
    sreq_weight,
    sreq_pos,
    sreq_flags,
    sreq_bag,
    sreq_bag_len,
    sreq_out_addr,
    sreq_fmt,
    sreq_scale,
    sreq_dim,
    sreq_policy,
    sreq_pool,
    sreq_ofmt
);

  `include "emb_defs.vh"

  localparam ENTRIES = 4;
  localparam ENTRY_W = 2;
  localparam S0_ELEM = 2'd0;
  localparam S0_EMPTY = 2'd1;
  localparam S0_CLOSE = 2'd2;
  localparam RK_ROW = 3'd0;
  localparam RK_ZERO = 3'd1;
  localparam RK_FAULT = 3'd2;
  localparam RK_EMPTY = 3'd3;
  localparam RK_CLOSE = 3'd4;
  localparam ROWQ_DEPTH = 8;
  localparam ROWQ_W = 3 + ENTRY_W + 32 + 2 + 32 + ADDR_W;
  localparam FP32_ONE = 32'h3F80_0000;

  input wire clk;
  input wire rst_n;
  input wire s0_valid;
  input wire [1:0] s0_kind;
  input wire [ENTRY_W-1:0] s0_entry;
  input wire [31:0] s0_k;
  input wire s0_first;
  input wire s0_last;
  input wire [32:0] buf_rd_idx;
  input wire [31:0] buf_rd_wgt;
  input wire [ROWS_W-1:0] ex_rows;
  input wire [ADDR_W-1:0] ex_tbase;
  input wire [13:0] ex_units;
  input wire [2:0] ex_shift;
  input wire ex_small;
  input wire [12:0] ex_row_bytes;
  input wire [ROW_BEATS_W-1:0] ex_row_beats;
  input wire [FMT_W-1:0] ex_fmt;
  input wire ex_scale;
  input wire [DIM_W-1:0] ex_dim;
  input wire ex_policy;
  input wire [POOL_W-1:0] ex_pool;
  input wire [OFMT_W-1:0] ex_ofmt;
  input wire [TAG_W-1:0] ex_tag;
  input wire ex_weighted;
  input wire ex_cut;
  input wire ex_abort;
  input wire [ENTRIES*BAG_SLOT_W-1:0] ent_slot;
  input wire [ENTRIES*PORT_W-1:0] ent_slice;
  input wire [ENTRIES*BAG_W-1:0] ent_bag;
  input wire [ENTRIES*BAG_W-1:0] ent_len;
  input wire [ENTRIES*OUT_ADDR_W-1:0] ent_out_addr;
  input wire [ENTRIES-1:0] ent_sent;
  output wire row_credit;
  output wire ld_valid;
  output wire [ENTRY_W-1:0] ld_entry;
  output wire ld_last;
  output wire ix_req;
  output wire ix_fault;
  output wire [BAG_W-1:0] ix_bag;
  output wire [POS_W-1:0] ix_pos;
  input wire ix_grant;
  output wire row_idle;
  output wire [NUM_PORTS-1:0] sreq_valid;
  input wire [NUM_PORTS-1:0] sreq_ready;
  output reg [KIND_W-1:0] sreq_kind;
  output reg [ADDR_W-1:0] sreq_addr;
  output reg [PIECE_BEATS_W-1:0] sreq_beats;
  output reg sreq_row_last;
  output reg [ROW_BEATS_W-1:0] sreq_row_beats;
  output wire [TAG_W-1:0] sreq_tag;
  output reg [BAG_SLOT_W-1:0] sreq_slot;
  output reg sreq_bag_first;
  output reg sreq_bag_last;
  output reg [31:0] sreq_weight;
  output reg [POS_W-1:0] sreq_pos;
  output reg [BFLAG_W-1:0] sreq_flags;
  output reg [BAG_W-1:0] sreq_bag;
  output reg [BAG_W-1:0] sreq_bag_len;
  output reg [OUT_ADDR_W-1:0] sreq_out_addr;
  output wire [FMT_W-1:0] sreq_fmt;
  output wire sreq_scale;
  output wire [DIM_W-1:0] sreq_dim;
  output wire sreq_policy;
  output wire [POOL_W-1:0] sreq_pool;
  output wire [OFMT_W-1:0] sreq_ofmt;

  // STAGE A, BUFFER READ
  reg                a_valid;
  reg  [        1:0] a_kind;
  reg  [ENTRY_W-1:0] a_entry;
  reg  [       31:0] a_k;
  reg                a_first;
  reg                a_last;

  // STAGE B, BOUNDS CHECK AND PARTIAL PRODUCTS
  reg                b_valid;
  reg  [        1:0] b_kind;
  reg  [ENTRY_W-1:0] b_entry;
  reg  [       31:0] b_k;
  reg                b_first;
  reg                b_last;
  reg  [       32:0] b_idx;
  reg  [       31:0] b_wgt;

  // STAGE C, ROW ADDRESS
  reg                c_valid;
  reg  [        2:0] c_kind;
  reg  [ENTRY_W-1:0] c_entry;
  reg  [       31:0] c_k;
  reg                c_first;
  reg                c_last;
  reg  [       31:0] c_wgt;
  reg  [       29:0] c_prod_lo;
  reg  [       29:0] c_prod_hi;

  wire               b_oor = b_idx[32] || (b_idx[31:0] >= ex_rows);
  wire [       29:0] b_prod_lo = b_idx[15:0] * ex_units;
  wire [       29:0] b_prod_hi = b_idx[31:16] * ex_units;
  reg  [        2:0] b_rkind;

  always @(*) begin
    case (b_kind)
      S0_EMPTY: b_rkind = RK_EMPTY;
      S0_CLOSE: b_rkind = RK_CLOSE;
      default:  b_rkind = !b_oor ? RK_ROW : (ex_policy == POLICY_FAULT) ? RK_FAULT : RK_ZERO;
    endcase
  end

  // three-operand add: base + low product + high product shifted by 16
  wire [ADDR_W-1:0] c_off_lo = {{(ADDR_W - 30) {1'b0}}, c_prod_lo} << ex_shift;
  wire [ADDR_W-1:0] c_off_hi = {{(ADDR_W - 46) {1'b0}}, c_prod_hi, 16'd0} << ex_shift;
  wire [ADDR_W-1:0] c_addr = ex_tbase + c_off_lo + c_off_hi;

  // ROW QUEUE
  /* verilator lint_off UNUSEDSIGNAL */
  // The issue credit keeps the queue from filling, and the bound checker asserts it.
  wire              rq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              rq_valid;
  wire [ROWQ_W-1:0] rq_data;
  wire [       3:0] rq_level;
  reg               rq_pop;

  emb_fifo #(
      .WIDTH (ROWQ_W),
      .DEPTH (ROWQ_DEPTH),
      .ADDR_W(3)
  ) u_rowq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_valid),
      .in_ready (rq_in_ready),
      .in_data  ({c_kind, c_entry, c_k, c_first, c_last, c_wgt, c_addr}),
      .out_valid(rq_valid),
      .out_ready(rq_pop),
      .out_data (rq_data),
      .level    (rq_level)
  );

  assign row_credit = ({1'b0, rq_level} + {4'd0, a_valid} + {4'd0, b_valid} + {4'd0, c_valid}) <
      ROWQ_DEPTH[4:0];

  wire [2:0] h_kind = rq_data[ROWQ_W-1-:3];
  wire [ENTRY_W-1:0] h_entry = rq_data[ROWQ_W-4-:ENTRY_W];
  wire [31:0] h_k = rq_data[ADDR_W+32+2+:32];
  wire h_first = rq_data[ADDR_W+32+1];
  wire h_last = rq_data[ADDR_W+32];
  wire [31:0] h_wgt = rq_data[ADDR_W+:32];
  wire [ADDR_W-1:0] h_addr = rq_data[ADDR_W-1:0];

  // PIECE SPLIT AT LINE BOUNDARIES
  // Every piece but the last ends at a line boundary, so the next piece starts on the next
  // line and its address needs no adder after the piece size.
  reg pc_active;  // a row is part way through its pieces
  reg [ADDR_W-1:0] pc_addr;
  reg [12:0] pc_rem;
  reg o_valid;
  reg [PORT_W-1:0] o_slice;

  wire [ADDR_W-1:0] cur_addr = pc_active ? pc_addr : h_addr;
  wire [12:0] cur_rem = pc_active ? pc_rem : ex_row_bytes;
  wire [8:0] line_room = 9'd256 - {1'b0, cur_addr[7:0]};
  wire piece_last = ex_small || (cur_rem <= {4'd0, line_room});
  wire [12:0] piece_bytes = piece_last ? cur_rem : {4'd0, line_room};
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat count bits of the rounded size are used.
  wire [12:0] piece_round = piece_bytes + (BEAT_BYTES[12:0] - 13'd1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PIECE_BEATS_W-1:0] piece_beats =
      ex_small ? {{(PIECE_BEATS_W - 1) {1'b0}}, 1'b1} : piece_round[BEAT_SHIFT+:PIECE_BEATS_W];

  wire o_accept = o_valid && sreq_ready[o_slice];
  wire o_free = !o_valid || o_accept;
  wire h_squash = ex_cut && !pc_active && (h_kind != RK_CLOSE);
  wire h_event = rq_valid && !h_squash && ((h_kind == RK_ZERO) || (h_kind == RK_FAULT));
  wire ld_fire;
  reg h_load;

  assign ix_req   = h_event && ((h_kind == RK_FAULT) || o_free);
  assign ix_fault = (h_kind == RK_FAULT);
  assign ix_bag   = ent_bag[h_entry*BAG_W+:BAG_W];
  assign ix_pos   = h_k;

  always @(*) begin
    rq_pop = 1'b0;
    h_load = 1'b0;
    if (rq_valid) begin
      if (h_squash) begin
        rq_pop = 1'b1;
      end else begin
        case (h_kind)
          RK_FAULT: rq_pop = ix_grant;
          RK_ZERO: begin
            rq_pop = o_free && ix_grant;
            h_load = rq_pop;
          end
          RK_ROW: begin
            h_load = o_free;
            rq_pop = o_free && piece_last;
          end
          default: begin
            rq_pop = o_free;
            h_load = o_free;
          end
        endcase
      end
    end
  end

  assign ld_fire = h_load;
  assign ld_valid = ld_fire;
  assign ld_entry = h_entry;
  assign ld_last  = (h_kind == RK_CLOSE) || (h_kind == RK_EMPTY) || (h_last && (h_kind != RK_ROW || piece_last));

  // PIPELINE REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid   <= 1'b0;
      a_kind    <= 2'd0;
      a_entry   <= {ENTRY_W{1'b0}};
      a_k       <= 32'd0;
      a_first   <= 1'b0;
      a_last    <= 1'b0;
      b_valid   <= 1'b0;
      b_kind    <= 2'd0;
      b_entry   <= {ENTRY_W{1'b0}};
      b_k       <= 32'd0;
      b_first   <= 1'b0;
      b_last    <= 1'b0;
      b_idx     <= 33'd0;
      b_wgt     <= 32'd0;
      c_valid   <= 1'b0;
      c_kind    <= 3'd0;
      c_entry   <= {ENTRY_W{1'b0}};
      c_k       <= 32'd0;
      c_first   <= 1'b0;
      c_last    <= 1'b0;
      c_wgt     <= 32'd0;
      c_prod_lo <= 30'd0;
      c_prod_hi <= 30'd0;
      pc_active <= 1'b0;
      pc_addr   <= {ADDR_W{1'b0}};
      pc_rem    <= 13'd0;
    end else begin
      a_valid <= s0_valid;
      if (s0_valid) begin
        a_kind  <= s0_kind;
        a_entry <= s0_entry;
        a_k     <= s0_k;
        a_first <= s0_first;
        a_last  <= s0_last;
      end

      b_valid <= a_valid;
      if (a_valid) begin
        b_kind  <= a_kind;
        b_entry <= a_entry;
        b_k     <= a_k;
        b_first <= a_first;
        b_last  <= a_last;
        b_idx   <= (a_kind == S0_ELEM) ? buf_rd_idx : 33'd0;
        b_wgt   <= ((a_kind == S0_ELEM) && ex_weighted) ? buf_rd_wgt : FP32_ONE;
      end

      c_valid <= b_valid;
      if (b_valid) begin
        c_kind    <= b_rkind;
        c_entry   <= b_entry;
        c_k       <= b_k;
        c_first   <= b_first;
        c_last    <= b_last;
        c_wgt     <= b_wgt;
        c_prod_lo <= b_prod_lo;
        c_prod_hi <= b_prod_hi;
      end

      if (h_load && (h_kind == RK_ROW)) begin
        pc_active <= !piece_last;
        pc_addr   <= {cur_addr[ADDR_W-1:8] + {{(ADDR_W - 9) {1'b0}}, 1'b1}, 8'd0};
        pc_rem    <= cur_rem - piece_bytes;
      end
    end
  end

  // SLICE REQUEST REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_valid        <= 1'b0;
      o_slice        <= {PORT_W{1'b0}};
      sreq_kind      <= KIND_END;
      sreq_addr      <= {ADDR_W{1'b0}};
      sreq_beats     <= {PIECE_BEATS_W{1'b0}};
      sreq_row_last  <= 1'b0;
      sreq_row_beats <= {ROW_BEATS_W{1'b0}};
      sreq_slot      <= {BAG_SLOT_W{1'b0}};
      sreq_bag_first <= 1'b0;
      sreq_bag_last  <= 1'b0;
      sreq_weight    <= 32'd0;
      sreq_pos       <= {POS_W{1'b0}};
      sreq_flags     <= {BFLAG_W{1'b0}};
      sreq_bag       <= {BAG_W{1'b0}};
      sreq_bag_len   <= {BAG_W{1'b0}};
      sreq_out_addr  <= {OUT_ADDR_W{1'b0}};
    end else begin
      if (o_accept) o_valid <= 1'b0;
      if (h_load) begin
        o_valid        <= 1'b1;
        o_slice        <= ent_slice[h_entry*PORT_W+:PORT_W];
        sreq_slot      <= ent_slot[h_entry*BAG_SLOT_W+:BAG_SLOT_W];
        sreq_bag       <= ent_bag[h_entry*BAG_W+:BAG_W];
        sreq_bag_len   <= ent_len[h_entry*BAG_W+:BAG_W];
        sreq_out_addr  <= ent_out_addr[h_entry*OUT_ADDR_W+:OUT_ADDR_W];
        sreq_bag_last  <= ld_last;
        sreq_row_beats <= ex_row_beats;
        sreq_addr      <= {ADDR_W{1'b0}};
        sreq_beats     <= {PIECE_BEATS_W{1'b0}};
        sreq_row_last  <= 1'b1;
        sreq_weight    <= FP32_ONE;
        sreq_pos       <= {POS_W{1'b0}};
        sreq_flags     <= {BFLAG_W{1'b0}};
        case (h_kind)
          RK_ROW: begin
            sreq_kind      <= KIND_ROW;
            sreq_addr      <= cur_addr;
            sreq_beats     <= piece_beats;
            sreq_row_last  <= piece_last;
            sreq_weight    <= h_wgt;
            sreq_pos       <= h_k;
            sreq_bag_first <= h_first && !pc_active;
          end
          RK_ZERO: begin
            sreq_kind               <= KIND_ZERO;
            sreq_weight             <= h_wgt;
            sreq_pos                <= h_k;
            sreq_flags[BFLAG_ERROR] <= 1'b1;
            sreq_bag_first          <= h_first;
          end
          RK_EMPTY: begin
            sreq_kind               <= KIND_END;
            sreq_row_beats          <= {ROW_BEATS_W{1'b0}};
            sreq_flags[BFLAG_EMPTY] <= 1'b1;
            sreq_bag_first          <= 1'b1;
          end
          default: begin
            sreq_kind                 <= KIND_END;
            sreq_row_beats            <= {ROW_BEATS_W{1'b0}};
            sreq_flags[BFLAG_ERROR]   <= !ex_abort;
            sreq_flags[BFLAG_ABORTED] <= ex_abort;
            sreq_bag_first            <= !ent_sent[h_entry];
          end
        endcase
      end
    end
  end

  assign sreq_valid  = o_valid ? ({{(NUM_PORTS - 1) {1'b0}}, 1'b1} << o_slice) : {NUM_PORTS{1'b0}};
  assign sreq_tag    = ex_tag;
  assign sreq_fmt    = ex_fmt;
  assign sreq_scale  = ex_scale;
  assign sreq_dim    = ex_dim;
  assign sreq_policy = ex_policy;
  assign sreq_pool   = ex_pool;
  assign sreq_ofmt   = ex_ofmt;

  assign row_idle = !a_valid && !b_valid && !c_valid && !rq_valid && !o_valid && !pc_active;

endmodule
