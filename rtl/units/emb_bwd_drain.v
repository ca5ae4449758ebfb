// Segment drain: combined rows in first-occurrence order to emb_opt, with their sums of squares.
module emb_bwd_drain (
    clk,
    rst_n,
    start_valid,
    start_count,
    start_chunks,
    start_dim,
    start_tag,
    start_last,
    start_drop,
    busy,
    rd_en,
    rd_addr,
    rd_data,
    info_rd_en,
    info_rd_addr,
    info_rd_data,
    tag_cut,
    end_hold,
    end_valid,
    end_tag,
    bop_valid,
    bop_ready,
    bop_head,
    bop_tag,
    bop_row,
    bop_bag,
    bop_pos,
    bop_sumsq,
    bop_data,
    bop_last,
    bop_end
);

  `include "emb_defs.vh"

  localparam CHUNK_BITS = LANES * 32;
  localparam INFO_W = 32 + BAG_W + POS_W;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_W = 2;
  localparam SQ_DEPTH = 8;  // covers the sumsq latency at one row per header
  localparam SQ_W = 3;
  localparam CHUNKS_W = CHUNK_W + 1;
  localparam ELEMS_BEAT_SHIFT = BEAT_SHIFT - 2;

  input wire clk;
  input wire rst_n;

  input wire start_valid;
  input wire [SEG_ROWS_W-1:0] start_count;
  input wire [CHUNKS_W-1:0] start_chunks;
  input wire [DIM_W-1:0] start_dim;
  input wire [TAG_W-1:0] start_tag;
  input wire start_last;
  input wire start_drop;
  output reg busy;

  output wire rd_en;
  output wire [STORE_ADDR_W-1:0] rd_addr;
  input wire [CHUNK_BITS-1:0] rd_data;
  output wire info_rd_en;
  output wire [SEG_SLOT_W-1:0] info_rd_addr;
  input wire [INFO_W-1:0] info_rd_data;

  input wire [NUM_TAGS-1:0] tag_cut;
  input wire end_hold;
  output wire end_valid;
  output wire [TAG_W-1:0] end_tag;

  output reg bop_valid;
  input wire bop_ready;
  output reg bop_head;
  output reg [TAG_W-1:0] bop_tag;
  output reg [31:0] bop_row;
  output reg [BAG_W-1:0] bop_bag;
  output reg [POS_W-1:0] bop_pos;
  output reg [31:0] bop_sumsq;
  output reg [DATA_W-1:0] bop_data;
  output reg bop_last;
  output reg bop_end;

  // SEGMENT
  reg [SEG_ROWS_W-1:0] dr_count;
  reg [CHUNKS_W-1:0] dr_chunks;
  reg [ROW_BEATS_W-1:0] dr_beats;
  reg [TAG_W-1:0] dr_tag;
  reg dr_last;
  reg dr_drop;
  reg dr_phase;  // sumsq reads on odd cycles, row reads on even cycles

  /* verilator lint_off UNUSEDSIGNAL */
  // Rounded-up beat count, of which only the quotient bits are used.
  wire [DIM_W:0] start_beats_round = {1'b0, start_dim} + ((BEAT_BYTES[DIM_W:0] >> 2) - 1'b1);
  wire [DIM_W:0] start_beats_full = start_beats_round >> ELEMS_BEAT_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  // SUMSQ READER, ROWS IN PAIRS
  reg [SEG_ROWS_W-1:0] sq_row;  // first row of the current pair
  reg sq_active;
  reg sq_two;  // the pair has two rows
  reg sq_slot;
  reg [CHUNKS_W-1:0] sq_chunk;
  reg [STORE_ADDR_W-1:0] sq_base0;
  reg [SQ_W:0] sq_credit;
  wire sq_pair_end = sq_active && sq_slot && (sq_chunk == dr_chunks - 1'b1);
  wire [SEG_ROWS_W-1:0] sq_row_next =
      sq_row + (sq_active ? {{(SEG_ROWS_W - 2) {1'b0}}, sq_two, !sq_two} : {SEG_ROWS_W{1'b0}});
  wire [SEG_ROWS_W-1:0] sq_rows_left = dr_count - sq_row_next;
  wire sq_next_two = (sq_rows_left > {{(SEG_ROWS_W - 1) {1'b0}}, 1'b1});
  wire [SQ_W:0] sq_need = sq_next_two ? 4'd2 : 4'd1;
  // A new pair starts in the slot after the last slot of the previous one.
  wire sq_start = busy && dr_phase && (!sq_active || sq_pair_end) && (sq_row_next != dr_count) &&
                  (sq_credit >= sq_need);
  wire sq_slot_go = busy && sq_active && dr_phase;
  wire sq_read = sq_slot_go && (!sq_slot || sq_two);
  wire [STORE_ADDR_W-1:0] sq_addr =
      sq_base0 + {{(STORE_ADDR_W - CHUNKS_W) {1'b0}}, sq_chunk} +
      (sq_slot ? {{(STORE_ADDR_W - CHUNKS_W) {1'b0}}, dr_chunks} : {STORE_ADDR_W{1'b0}});
  wire sq_chunk_last = (sq_chunk == dr_chunks - 1'b1);

  // ROW READER
  reg [STORE_ADDR_W:0] or_addr;
  reg [STORE_ADDR_W:0] or_words;  // rows times chunks, taken at the segment start
  reg [CHUNKS_W-1:0] or_chunk;
  reg [2:0] or_credit;
  wire or_read = busy && !dr_phase && (or_addr != or_words) && (or_credit != 3'd0);
  wire or_chunk_last = (or_chunk == dr_chunks - 1'b1);

  assign rd_en   = sq_read || or_read;
  assign rd_addr = dr_phase ? sq_addr : or_addr[STORE_ADDR_W-1:0];

  // INFO READER
  reg [SEG_ROWS_W-1:0] in_row;
  reg [2:0] in_credit;
  wire in_read = busy && (in_row != dr_count) && (in_credit != 3'd0);

  assign info_rd_en   = in_read;
  assign info_rd_addr = in_row[SEG_SLOT_W-1:0];

  // READ RETURNS
  // The store registers the read address, so its word comes two cycles after the request. The
  // row information comes one cycle after.
  reg [1:0] sq_rd_q;
  reg [1:0] sq_rd_slot_q;
  reg [1:0] sq_rd_first_q;
  reg [1:0] sq_rd_last_q;
  reg [1:0] or_rd_q;
  reg [1:0] or_rd_last_q;
  reg in_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_rd_q       <= 2'b00;
      sq_rd_slot_q  <= 2'b00;
      sq_rd_first_q <= 2'b00;
      sq_rd_last_q  <= 2'b00;
      or_rd_q       <= 2'b00;
      or_rd_last_q  <= 2'b00;
      in_rd_q       <= 1'b0;
    end else begin
      sq_rd_q       <= {sq_rd_q[0], sq_read};
      sq_rd_slot_q  <= {sq_rd_slot_q[0], sq_slot};
      sq_rd_first_q <= {sq_rd_first_q[0], sq_chunk == {CHUNKS_W{1'b0}}};
      sq_rd_last_q  <= {sq_rd_last_q[0], sq_chunk_last};
      or_rd_q       <= {or_rd_q[0], or_read};
      or_rd_last_q  <= {or_rd_last_q[0], or_chunk_last};
      in_rd_q       <= in_read;
    end
  end

  // SUM OF SQUARES
  wire sum_valid;
  wire [31:0] sum_value;

  emb_bwd_sumsq u_sumsq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sq_rd_q[1]),
      .in_data  (rd_data),
      .in_slot  (sq_rd_slot_q[1]),
      .in_first (sq_rd_first_q[1]),
      .in_last  (sq_rd_last_q[1]),
      .out_valid(sum_valid),
      .out_sum  (sum_value)
  );

  // FIFOS
  wire sq_f_valid;
  wire sq_f_pop;
  wire [31:0] sq_f_data;
  wire in_f_valid;
  wire in_f_pop;
  wire [INFO_W-1:0] in_f_data;
  wire ch_f_valid;
  wire ch_f_pop;
  wire [CHUNK_BITS-1:0] ch_f_data;
  wire ch_f_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // Credits bound the levels, so the FIFOs never refuse a push.
  wire sq_f_in_ready;
  wire in_f_in_ready;
  wire ch_f_in_ready;
  wire [SQ_W:0] sq_f_level;
  wire [FIFO_W:0] in_f_level;
  wire [FIFO_W:0] ch_f_level;
  wire cl_f_valid;
  wire cl_f_in_ready;
  wire [FIFO_W:0] cl_f_level;
  /* verilator lint_on UNUSEDSIGNAL */

  emb_fifo #(
      .WIDTH (32),
      .DEPTH (SQ_DEPTH),
      .ADDR_W(SQ_W)
  ) u_sq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid),
      .in_ready (sq_f_in_ready),
      .in_data  (sum_value),
      .out_valid(sq_f_valid),
      .out_ready(sq_f_pop),
      .out_data (sq_f_data),
      .level    (sq_f_level)
  );

  emb_fifo #(
      .WIDTH (INFO_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_W)
  ) u_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_rd_q),
      .in_ready (in_f_in_ready),
      .in_data  (info_rd_data),
      .out_valid(in_f_valid),
      .out_ready(in_f_pop),
      .out_data (in_f_data),
      .level    (in_f_level)
  );

  // The last-chunk flag has a queue of its own, so the chunk queue stays at 4,096 bits, the
  // largest array that synthesis keeps in flops.
  emb_fifo #(
      .WIDTH (CHUNK_BITS),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_W)
  ) u_chunk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (or_rd_q[1]),
      .in_ready (ch_f_in_ready),
      .in_data  (rd_data),
      .out_valid(ch_f_valid),
      .out_ready(ch_f_pop),
      .out_data (ch_f_data),
      .level    (ch_f_level)
  );

  emb_fifo #(
      .WIDTH (1),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_W)
  ) u_chunk_last_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (or_rd_q[1]),
      .in_ready (cl_f_in_ready),
      .in_data  (or_rd_last_q[1]),
      .out_valid(cl_f_valid),
      .out_ready(ch_f_pop),
      .out_data (ch_f_last),
      .level    (cl_f_level)
  );

  // EMITTER
  reg [SEG_ROWS_W-1:0] em_row;
  reg em_in_row;
  reg em_discard;
  reg em_half;
  reg [ROW_BEATS_W-1:0] em_beat;
  wire out_free = !bop_valid || bop_ready;
  wire em_cut = tag_cut[dr_tag] || dr_drop;
  wire em_head_go = busy && !em_in_row && (em_row != dr_count) && sq_f_valid && in_f_valid &&
                    (out_free || em_cut);
  wire em_beat_last = (em_beat == dr_beats - 1'b1);
  wire em_chunk_done = em_half || (ch_f_last && em_beat_last);
  wire em_beat_go = busy && em_in_row && ch_f_valid && (out_free || em_discard);
  wire em_end_go = busy && !em_in_row && (em_row == dr_count) && dr_last && out_free && !end_hold;
  wire em_done = busy && !em_in_row && (em_row == dr_count) && (!dr_last || em_end_go);

  assign sq_f_pop  = em_head_go;
  assign in_f_pop  = em_head_go;
  assign ch_f_pop  = em_beat_go && em_chunk_done;
  assign end_valid = bop_valid && bop_ready && bop_end;
  assign end_tag   = bop_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      dr_count   <= {SEG_ROWS_W{1'b0}};
      dr_chunks  <= {CHUNKS_W{1'b0}};
      dr_beats   <= {ROW_BEATS_W{1'b0}};
      dr_tag     <= {TAG_W{1'b0}};
      dr_last    <= 1'b0;
      dr_drop    <= 1'b0;
      dr_phase   <= 1'b0;
      sq_row     <= {SEG_ROWS_W{1'b0}};
      sq_active  <= 1'b0;
      sq_two     <= 1'b0;
      sq_slot    <= 1'b0;
      sq_chunk   <= {CHUNKS_W{1'b0}};
      sq_base0   <= {STORE_ADDR_W{1'b0}};
      sq_credit  <= SQ_DEPTH[SQ_W:0];
      or_addr    <= {(STORE_ADDR_W + 1) {1'b0}};
      or_words   <= {(STORE_ADDR_W + 1) {1'b0}};
      or_chunk   <= {CHUNKS_W{1'b0}};
      or_credit  <= FIFO_DEPTH[2:0];
      in_row     <= {SEG_ROWS_W{1'b0}};
      in_credit  <= FIFO_DEPTH[2:0];
      em_row     <= {SEG_ROWS_W{1'b0}};
      em_in_row  <= 1'b0;
      em_discard <= 1'b0;
      em_half    <= 1'b0;
      em_beat    <= {ROW_BEATS_W{1'b0}};
      bop_valid  <= 1'b0;
      bop_head   <= 1'b0;
      bop_tag    <= {TAG_W{1'b0}};
      bop_row    <= 32'd0;
      bop_bag    <= {BAG_W{1'b0}};
      bop_pos    <= {POS_W{1'b0}};
      bop_sumsq  <= 32'd0;
      bop_last   <= 1'b0;
      bop_end    <= 1'b0;
    end else begin
      dr_phase <= !dr_phase;

      // segment start
      if (start_valid) begin
        busy      <= 1'b1;
        dr_count  <= start_count;
        dr_chunks <= start_chunks;
        dr_beats  <= start_beats_full[ROW_BEATS_W-1:0];
        dr_tag    <= start_tag;
        dr_last   <= start_last;
        dr_drop   <= start_drop;
        sq_row    <= {SEG_ROWS_W{1'b0}};
        sq_base0  <= {STORE_ADDR_W{1'b0}};
        or_addr   <= {(STORE_ADDR_W + 1) {1'b0}};
        or_words  <= start_count * start_chunks;
        or_chunk  <= {CHUNKS_W{1'b0}};
        in_row    <= {SEG_ROWS_W{1'b0}};
        em_row    <= {SEG_ROWS_W{1'b0}};
      end

      // sumsq reader
      if (sq_slot_go) begin
        sq_slot <= !sq_slot;
        if (sq_slot) begin
          sq_chunk <= sq_chunk + 1'b1;
          if (sq_chunk_last) begin
            sq_active <= 1'b0;
            sq_row <= sq_row_next;
            sq_base0  <= sq_base0 + {{(STORE_ADDR_W - CHUNKS_W) {1'b0}}, dr_chunks} +
                         (sq_two ? {{(STORE_ADDR_W - CHUNKS_W) {1'b0}}, dr_chunks} :
                                   {STORE_ADDR_W{1'b0}});
          end
        end
      end
      if (sq_start) begin
        sq_active <= 1'b1;
        sq_two    <= sq_next_two;
        sq_slot   <= 1'b0;
        sq_chunk  <= {CHUNKS_W{1'b0}};
      end
      sq_credit <= sq_credit - (sq_start ? sq_need : {(SQ_W + 1) {1'b0}}) +
                   {{SQ_W{1'b0}}, sq_f_pop};

      // row reader
      if (or_read) begin
        or_addr  <= or_addr + 1'b1;
        or_chunk <= or_chunk_last ? {CHUNKS_W{1'b0}} : or_chunk + 1'b1;
      end
      or_credit <= or_credit - {2'd0, or_read} + {2'd0, ch_f_pop};

      // info reader
      if (in_read) begin
        in_row <= in_row + 1'b1;
      end
      in_credit <= in_credit - {2'd0, in_read} + {2'd0, in_f_pop};

      // output register
      if (bop_valid && bop_ready) begin
        bop_valid <= 1'b0;
      end
      if (em_head_go) begin
        em_in_row  <= 1'b1;
        em_discard <= em_cut;
        em_half    <= 1'b0;
        em_beat    <= {ROW_BEATS_W{1'b0}};
        if (!em_cut) begin
          bop_valid <= 1'b1;
          bop_head  <= 1'b1;
          bop_tag   <= dr_tag;
          bop_row   <= in_f_data[INFO_W-1-:32];
          bop_bag   <= in_f_data[POS_W+:BAG_W];
          bop_pos   <= in_f_data[POS_W-1:0];
          bop_sumsq <= sq_f_data;
          bop_last  <= 1'b0;
          bop_end   <= 1'b0;
        end
      end
      if (em_beat_go) begin
        em_half <= em_chunk_done ? 1'b0 : 1'b1;
        em_beat <= em_beat + 1'b1;
        if (em_beat_last) begin
          em_in_row <= 1'b0;
          em_row    <= em_row + 1'b1;
        end
        if (!em_discard) begin
          bop_valid <= 1'b1;
          bop_head  <= 1'b0;
          bop_tag   <= dr_tag;
          bop_last  <= em_beat_last;
          bop_end   <= 1'b0;
        end
      end
      if (em_end_go) begin
        bop_valid <= 1'b1;
        bop_head  <= 1'b0;
        bop_tag   <= dr_tag;
        bop_last  <= 1'b1;
        bop_end   <= 1'b1;
      end
      if (em_done) begin
        busy <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (em_beat_go && !em_discard) begin
      bop_data <= em_half ? ch_f_data[CHUNK_BITS-1:DATA_W] : ch_f_data[DATA_W-1:0];
    end
    if (em_end_go) begin
      bop_data <= {DATA_W{1'b0}};
    end
  end

endmodule
