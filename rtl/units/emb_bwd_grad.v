// Pooled gradient fetch into the gradient buffer, one queue entry per bag.
module emb_bwd_grad (
    clk,
    rst_n,
    bbg_valid,
    bbg_ready,
    bbg_tag,
    bbg_ring,
    bbg_addr,
    bbg_dim,
    crd_req_valid,
    crd_req_ready,
    crd_req_addr,
    crd_req_len,
    crd_req_id,
    crd_ret_valid,
    crd_ret_id,
    crd_ret_data,
    crd_ret_resp,
    crd_ret_last,
    acc_valid,
    acc_ready,
    acc_err,
    acc_base,
    acc_dim,
    acc_next,
    rel_valid,
    rd_en,
    rd_chunk,
    rd_data,
    err_valid,
    err_code,
    err_tag,
    err_ring,
    id_tag_busy
);

  `include "emb_defs.vh"

  localparam BGQ = 16;
  localparam BGQ_W = 4;
  localparam BEATS_W = 8;  // beats of one gradient, 1 to 128
  localparam BURST_MAX = 16;
  localparam PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam PAGE_W = 12 - BEAT_SHIFT;
  localparam ID_W = 3;
  localparam POS_W_GB = GBUF_ADDR_W + 1;  // beat position in the buffer ring
  localparam ELEM_SHIFT = BEAT_SHIFT - 2;  // log2 of FP32 elements per beat
  localparam CHUNK_BITS = LANES * 32;

  input wire clk;
  input wire rst_n;

  input wire bbg_valid;
  output wire bbg_ready;
  input wire [TAG_W-1:0] bbg_tag;
  input wire [TID_W-1:0] bbg_ring;
  input wire [ADDR_W-1:0] bbg_addr;
  input wire [DIM_W-1:0] bbg_dim;

  output wire crd_req_valid;
  input wire crd_req_ready;
  output wire [ADDR_W-1:0] crd_req_addr;
  output wire [AXI_LEN_W-1:0] crd_req_len;
  output wire [CTRL_ID_W-1:0] crd_req_id;
  input wire crd_ret_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The arbiter routes IDs 56 to 63 here, so the low bits name the ID.
  input wire [CTRL_ID_W-1:0] crd_ret_id;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DATA_W-1:0] crd_ret_data;
  input wire [1:0] crd_ret_resp;
  input wire crd_ret_last;

  output wire acc_valid;
  output wire acc_ready;
  output wire acc_err;
  output wire [GBUF_ADDR_W-1:0] acc_base;
  output wire [DIM_W-1:0] acc_dim;
  input wire acc_next;
  input wire rel_valid;

  input wire rd_en;
  input wire [GBUF_ADDR_W-1:0] rd_chunk;
  output wire [CHUNK_BITS-1:0] rd_data;

  output reg err_valid;
  output reg [ERR_CODE_W-1:0] err_code;
  output reg [TAG_W-1:0] err_tag;
  output reg [TID_W-1:0] err_ring;
  output wire [NUM_TAGS-1:0] id_tag_busy;

  // QUEUE ENTRIES
  reg [ADDR_W-1:0] ent_addr_q[0:BGQ-1];  // written without reset, read once fetched
  reg [BEATS_W-1:0] ent_beats_q[0:BGQ-1];
  reg [TAG_W-1:0] ent_tag[0:BGQ-1];
  reg [TID_W-1:0] ent_ring[0:BGQ-1];
  reg [DIM_W-1:0] ent_dim[0:BGQ-1];
  reg [GBUF_ADDR_W-1:0] ent_base[0:BGQ-1];
  reg [GBUF_ADDR_W:0] ent_chunks[0:BGQ-1];
  reg [BEATS_W-1:0] ent_out[0:BGQ-1];  // beats not yet returned
  reg [BGQ-1:0] ent_err;
  reg [BGQ_W:0] q_wr;
  reg [BGQ_W:0] q_fe;
  reg [BGQ_W:0] q_acc;
  reg [BGQ_W:0] q_rel;
  reg [GBUF_ADDR_W:0] gb_used;
  reg [GBUF_ADDR_W-1:0] gb_wr;
  integer i;

  // ALLOCATION
  /* verilator lint_off UNUSEDSIGNAL */
  // Rounded-up element counts, of which only the quotient bits are used.
  wire [DIM_W:0] bbg_chunks_round = {1'b0, bbg_dim} + (LANES[DIM_W:0] - 1'b1);
  wire [DIM_W:0] bbg_beats_round = {1'b0, bbg_dim} + ((BEAT_BYTES[DIM_W:0] >> 2) - 1'b1);
  wire [DIM_W:0] bbg_chunks_full = bbg_chunks_round >> LANE_W;
  wire [DIM_W:0] bbg_beats_full = bbg_beats_round >> ELEM_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GBUF_ADDR_W:0] bbg_chunks = bbg_chunks_full[GBUF_ADDR_W:0];
  wire [BEATS_W-1:0] bbg_beats = bbg_beats_full[BEATS_W-1:0];
  wire q_full = (q_wr[BGQ_W] != q_rel[BGQ_W]) && (q_wr[BGQ_W-1:0] == q_rel[BGQ_W-1:0]);
  wire gb_room = ({1'b0, gb_used} + {1'b0, bbg_chunks}) <= GBUF_CHUNKS[GBUF_ADDR_W+1:0];
  wire bbg_fire = bbg_valid && bbg_ready;
  wire [BGQ_W-1:0] q_rel_slot = q_rel[BGQ_W-1:0];

  assign bbg_ready = !q_full && gb_room;

  // ACCEPT SIDE
  wire [BGQ_W-1:0] q_acc_slot = q_acc[BGQ_W-1:0];
  assign acc_valid = (q_acc != q_wr);
  assign acc_ready = acc_valid && (ent_out[q_acc_slot] == {BEATS_W{1'b0}});
  assign acc_err   = ent_err[q_acc_slot];
  assign acc_base  = ent_base[q_acc_slot];
  assign acc_dim   = ent_dim[q_acc_slot];

  // BURST ISSUE
  reg [ADDR_W-1:0] fe_addr;
  reg [BEATS_W-1:0] fe_left;  // beats of the entry at q_fe not yet requested
  reg [POS_W_GB-1:0] fe_pos;
  reg fe_loaded;
  wire [BGQ_W-1:0] q_fe_slot = q_fe[BGQ_W-1:0];
  wire fe_have = (q_fe != q_wr);
  wire [PAGE_W-1:0] fe_page_beat = fe_addr[BEAT_SHIFT+:PAGE_W];
  wire [PAGE_W:0] fe_to_page = PAGE_BEATS[PAGE_W:0] - {1'b0, fe_page_beat};
  reg [BEATS_W-1:0] fe_len;

  always @(*) begin
    fe_len = BURST_MAX[BEATS_W-1:0];
    if (fe_left < fe_len) fe_len = fe_left;
    if ({{(BEATS_W - PAGE_W - 1) {1'b0}}, fe_to_page} < fe_len)
      fe_len = {{(BEATS_W - PAGE_W - 1) {1'b0}}, fe_to_page};
  end

  wire fe_issue_ready;
  wire fe_take = fe_loaded && (fe_left != {BEATS_W{1'b0}}) && fe_issue_ready;

  // BURSTS AND RETURNS
  wire ret_valid;
  wire [POS_W_GB-1:0] ret_pos;
  wire [DATA_W-1:0] ret_data;
  wire [1:0] ret_resp;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beats count down per queue entry, so the end of a burst is not needed here.
  wire ret_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BWD_CTRL_IDS-1:0] id_busy;
  wire [BWD_CTRL_IDS*BGQ_W-1:0] id_ctx_all;
  wire [BGQ_W-1:0] ret_entry;

  emb_crd_issue #(
      .ADDR_W  (ADDR_W),
      .LEN_W   (AXI_LEN_W),
      .REQ_ID_W(CTRL_ID_W),
      .ID_BASE (BWD_CTRL_ID_BASE),
      .IDS     (BWD_CTRL_IDS),
      .ID_W    (ID_W),
      .CTX_W   (BGQ_W),
      .POS_W   (POS_W_GB),
      .DATA_W  (DATA_W)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (fe_loaded && (fe_left != {BEATS_W{1'b0}})),
      .issue_ready  (fe_issue_ready),
      .issue_addr   (fe_addr),
      .issue_len    (fe_len - 1'b1),
      .issue_ctx    (q_fe_slot),
      .issue_pos    (fe_pos),
      .crd_req_valid(crd_req_valid),
      .crd_req_ready(crd_req_ready),
      .crd_req_addr (crd_req_addr),
      .crd_req_len  (crd_req_len),
      .crd_req_id   (crd_req_id),
      .crd_ret_valid(crd_ret_valid),
      .crd_ret_id   (crd_ret_id[ID_W-1:0]),
      .crd_ret_data (crd_ret_data),
      .crd_ret_resp (crd_ret_resp),
      .crd_ret_last (crd_ret_last),
      .ret_valid    (ret_valid),
      .ret_ctx      (ret_entry),
      .ret_pos      (ret_pos),
      .ret_data     (ret_data),
      .ret_resp     (ret_resp),
      .ret_last     (ret_last),
      .id_busy      (id_busy),
      .id_ctx_all   (id_ctx_all)
  );

  // QUEUE CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wr      <= {(BGQ_W + 1) {1'b0}};
      q_fe      <= {(BGQ_W + 1) {1'b0}};
      q_acc     <= {(BGQ_W + 1) {1'b0}};
      q_rel     <= {(BGQ_W + 1) {1'b0}};
      gb_used   <= {(GBUF_ADDR_W + 1) {1'b0}};
      gb_wr     <= {GBUF_ADDR_W{1'b0}};
      ent_err   <= {BGQ{1'b0}};
      fe_addr   <= {ADDR_W{1'b0}};
      fe_left   <= {BEATS_W{1'b0}};
      fe_pos    <= {POS_W_GB{1'b0}};
      fe_loaded <= 1'b0;
      err_valid <= 1'b0;
      err_code  <= ERR_CTRL_SLVERR;
      err_tag   <= {TAG_W{1'b0}};
      err_ring  <= {TID_W{1'b0}};
      for (i = 0; i < BGQ; i = i + 1) begin
        ent_tag[i]    <= {TAG_W{1'b0}};
        ent_ring[i]   <= {TID_W{1'b0}};
        ent_dim[i]    <= {DIM_W{1'b0}};
        ent_base[i]   <= {GBUF_ADDR_W{1'b0}};
        ent_chunks[i] <= {(GBUF_ADDR_W + 1) {1'b0}};
        ent_out[i]    <= {BEATS_W{1'b0}};
      end
    end else begin
      err_valid <= 1'b0;

      // new bag
      if (bbg_fire) begin
        ent_tag[q_wr[BGQ_W-1:0]]    <= bbg_tag;
        ent_ring[q_wr[BGQ_W-1:0]]   <= bbg_ring;
        ent_dim[q_wr[BGQ_W-1:0]]    <= bbg_dim;
        ent_base[q_wr[BGQ_W-1:0]]   <= gb_wr;
        ent_chunks[q_wr[BGQ_W-1:0]] <= bbg_chunks;
        ent_err[q_wr[BGQ_W-1:0]]    <= 1'b0;
        q_wr                        <= q_wr + 1'b1;
        gb_wr                       <= gb_wr + bbg_chunks[GBUF_ADDR_W-1:0];
      end
      gb_used <= gb_used + (bbg_fire ? bbg_chunks : {(GBUF_ADDR_W + 1) {1'b0}}) -
                 (rel_valid ? ent_chunks[q_rel_slot] : {(GBUF_ADDR_W + 1) {1'b0}});

      // beat counts: the allocation sets them, returns count them down
      if (bbg_fire) begin
        ent_out[q_wr[BGQ_W-1:0]] <= bbg_beats;
      end
      if (ret_valid) begin
        ent_out[ret_entry] <= ent_out[ret_entry] - 1'b1;
        if (ret_resp[1]) begin
          ent_err[ret_entry] <= 1'b1;
          if (!ent_err[ret_entry]) begin
            err_valid <= 1'b1;
            err_code  <= ret_resp[0] ? ERR_CTRL_DECERR : ERR_CTRL_SLVERR;
            err_tag   <= ent_tag[ret_entry];
            err_ring  <= ent_ring[ret_entry];
          end
        end
      end

      if (acc_next) begin
        q_acc <= q_acc + 1'b1;
      end
      if (rel_valid) begin
        q_rel <= q_rel + 1'b1;
      end

      // burst issue, one entry at a time in queue order
      if (!fe_loaded && fe_have) begin
        fe_loaded <= 1'b1;
        fe_addr   <= ent_addr_q[q_fe_slot];
        fe_left   <= ent_beats_q[q_fe_slot];
        fe_pos    <= {ent_base[q_fe_slot], 1'b0};
      end
      if (fe_take) begin
        fe_addr <= fe_addr + {{(ADDR_W - BEATS_W - BEAT_SHIFT) {1'b0}}, fe_len, {BEAT_SHIFT{1'b0}}};
        fe_left <= fe_left - fe_len;
        fe_pos <= fe_pos + fe_len[POS_W_GB-1:0];
        if (fe_left == fe_len) begin
          fe_loaded <= 1'b0;
          q_fe      <= q_fe + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (bbg_fire) begin
      ent_addr_q[q_wr[BGQ_W-1:0]]  <= bbg_addr;
      ent_beats_q[q_wr[BGQ_W-1:0]] <= bbg_beats;
    end
  end

  // ID TAGS
  reg [NUM_TAGS-1:0] id_tag_or;

  always @(*) begin
    id_tag_or = {NUM_TAGS{1'b0}};
    for (i = 0; i < BWD_CTRL_IDS; i = i + 1) begin
      if (id_busy[i]) id_tag_or[ent_tag[id_ctx_all[i*BGQ_W+:BGQ_W]]] = 1'b1;
    end
  end

  assign id_tag_busy = id_tag_or;

  // GRADIENT BUFFER, EVEN AND ODD BEATS IN TWO BANKS
  // A return beat is written a cycle after it is placed, so that the write enable and the
  // address from the ID's position reach the macros from flops.
  reg [1:0] gb_wr_en;
  reg [GBUF_ADDR_W-1:0] gb_wr_chunk;
  reg [DATA_W-1:0] gb_wr_data;
  wire [DATA_W-1:0] gb_rd_even;
  wire [DATA_W-1:0] gb_rd_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gb_wr_en    <= 2'b00;
      gb_wr_chunk <= {GBUF_ADDR_W{1'b0}};
    end else begin
      gb_wr_en <= {ret_valid && ret_pos[0], ret_valid && !ret_pos[0]};
      if (ret_valid) begin
        gb_wr_chunk <= ret_pos[POS_W_GB-1:1];
      end
    end
  end

  always @(posedge clk) begin
    if (ret_valid) begin
      gb_wr_data <= ret_data;
    end
  end

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (GBUF_CHUNKS),
      .ADDR_W(GBUF_ADDR_W)
  ) u_gb_even (
      .clk    (clk),
      .wr_en  (gb_wr_en[0]),
      .wr_addr(gb_wr_chunk),
      .wr_data(gb_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_chunk),
      .rd_data(gb_rd_even)
  );

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (GBUF_CHUNKS),
      .ADDR_W(GBUF_ADDR_W)
  ) u_gb_odd (
      .clk    (clk),
      .wr_en  (gb_wr_en[1]),
      .wr_addr(gb_wr_chunk),
      .wr_data(gb_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_chunk),
      .rd_data(gb_rd_odd)
  );

  assign rd_data = {gb_rd_odd, gb_rd_even};

endmodule
