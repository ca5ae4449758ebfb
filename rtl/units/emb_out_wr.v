// AXI write engine of one port for bag bursts and completion records.
module emb_out_wr (
    clk,
    rst_n,
    init_done,
    bag_push,
    bag_room,
    bag_addr,
    bag_beats_a,
    bag_beats_b,
    bag_tag,
    bag_number,
    rec_push,
    rec_room,
    rec_addr,
    w_push,
    w_in_ready,
    w_data,
    w_strb,
    w_single,
    w_last,
    w_level,
    opt_aw_push,
    opt_aw_room,
    opt_aw_addr,
    opt_aw_beats_a,
    opt_aw_beats_b,
    opt_aw_entry,
    opt_aw_final,
    opt_w_push,
    opt_w_room,
    opt_w_data,
    opt_w_strb,
    opt_w_last,
    opt_b_valid,
    opt_b_entry,
    opt_b_final,
    opt_b_err,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    winv_valid,
    winv_addr,
    winv_bytes,
    winv_done,
    bag_done,
    bag_done_tag,
    bag_done_err,
    cpl_done,
    cpl_done_err,
    ev_valid,
    ev_ready,
    ev_entry
);

  parameter HAS_RECORDS = 1;

  `include "emb_defs.vh"

  localparam BEATS_W = AXI_LEN_W;
  localparam STAGE_DEPTH = 4;
  localparam STAGE_ADDR_W = 2;
  localparam EV_W = TAG_W + BAG_W;
  localparam OPT_ENTRY_W = 6;
  localparam PAGE_W = ADDR_W - 12;

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // BURSTS FROM THE HEAD BAG
  input wire bag_push;
  output wire bag_room;
  input wire [ADDR_W-1:0] bag_addr;
  input wire [BEATS_W-1:0] bag_beats_a;
  input wire [BEATS_W-1:0] bag_beats_b;
  input wire [TAG_W-1:0] bag_tag;
  input wire [BAG_W-1:0] bag_number;

  // COMPLETION RECORDS
  input wire rec_push;
  output wire rec_room;
  input wire [ADDR_W-1:0] rec_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Unused on a port without records.
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE DATA, ONE 512-BIT WORD PER ENTRY
  input wire w_push;
  output wire w_in_ready;
  input wire [STREAM_W-1:0] w_data;
  input wire [STREAM_KEEP_W-1:0] w_strb;
  input wire w_single;
  input wire w_last;
  output wire [STAGE_ADDR_W:0] w_level;

  // OPTIMIZER ROW AND STATE WRITES
  input wire opt_aw_push;
  output wire opt_aw_room;
  input wire [ADDR_W-1:0] opt_aw_addr;
  input wire [BEATS_W-1:0] opt_aw_beats_a;
  input wire [BEATS_W-1:0] opt_aw_beats_b;
  input wire [OPT_ENTRY_W-1:0] opt_aw_entry;
  input wire opt_aw_final;  // last write of the hazard entry
  input wire opt_w_push;
  output wire opt_w_room;
  input wire [DATA_W-1:0] opt_w_data;
  input wire [STRB_W-1:0] opt_w_strb;
  input wire opt_w_last;
  output wire opt_b_valid;
  output wire [OPT_ENTRY_W-1:0] opt_b_entry;
  output wire opt_b_final;
  output wire opt_b_err;

  // AXI WRITE CHANNELS
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [ADDR_W-1:0] m_axi_awaddr;
  output wire [AXI_LEN_W-1:0] m_axi_awlen;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DATA_W-1:0] m_axi_wdata;
  output wire [STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [AXI_ID_W-1:0] m_axi_bid;
  /* verilator lint_off UNUSEDSIGNAL */
  // EXOKAY counts as OKAY, so bit 0 of the response is never read.
  input wire [1:0] m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // CACHE INVALIDATION REQUESTS
  output wire winv_valid;
  output wire [ADDR_W-1:0] winv_addr;
  output wire [BAG_BYTES_W-1:0] winv_bytes;
  input wire winv_done;

  // RESULTS
  output wire bag_done;
  output wire [TAG_W-1:0] bag_done_tag;
  output wire bag_done_err;
  output wire cpl_done;
  output wire cpl_done_err;
  output wire ev_valid;
  input wire ev_ready;
  output wire [EV_W-1:0] ev_entry;

  // One ID per kind keeps each kind's responses in order.
  localparam [AXI_ID_W-1:0] BAG_AWID = 8'h00;
  localparam [AXI_ID_W-1:0] REC_AWID = 8'h01;
  localparam [AXI_ID_W-1:0] OPT_AWID = 8'h02;
  localparam AW_ENTRY_W = 1 + ADDR_W + 2 * BEATS_W;
  localparam OPT_AW_W = ADDR_W + 2 * BEATS_W + OPT_ENTRY_W + 1;
  localparam TRACK_W = TAG_W + BAG_W;
  localparam TRACK_DEPTH = 32;
  localparam TRACK_ADDR_W = 5;
  localparam REC_DEPTH = 8;
  localparam REC_ADDR_W = 3;
  localparam BADDR_W = ADDR_W - BEAT_SHIFT;  // beat address
  localparam RANGE_W = BADDR_W + BEATS_W;
  localparam REQ_BEATS = 4096 / BEAT_BYTES;  // longest invalidation request
  localparam REQ_BEATS_W = BAG_BYTES_W - BEAT_SHIFT;
  localparam BAGS_W = TRACK_ADDR_W + 1;
  localparam REC_LIVE = 12;  // records until their invalidation completes
  localparam RECS_W = 4;
  localparam W_ENTRY_W = 2 + STREAM_KEEP_W + STREAM_W;
  localparam OPT_W_W = 1 + STRB_W + DATA_W;
  localparam ORDER_DEPTH = 8;
  localparam ORDER_ADDR_W = 3;
  localparam OTRK_W = OPT_ENTRY_W + 1;
  localparam OTRK_DEPTH = 64;
  localparam OTRK_ADDR_W = 6;
  localparam KIND_BAG = 2'd0;
  localparam KIND_REC = 2'd1;
  localparam KIND_OPT = 2'd2;

  // BURST QUEUES
  wire                  aw_in_ready;
  wire                  aw_fifo_valid;
  wire                  aw_fifo_pop;
  wire [AW_ENTRY_W-1:0] aw_fifo_entry;
  wire                  trk_in_ready;
  wire                  rtrk_in_ready;
  wire [STAGE_ADDR_W:0] aw_level_unused;
  wire                  oaw_valid;
  wire                  oaw_pop;
  wire [  OPT_AW_W-1:0] oaw_entry;
  wire [STAGE_ADDR_W:0] oaw_level_unused;

  assign bag_room = aw_in_ready && trk_in_ready;
  assign rec_room = aw_in_ready && rtrk_in_ready;

  emb_fifo #(
      .WIDTH (AW_ENTRY_W),
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bag_push || rec_push),
      .in_ready(aw_in_ready),
      .in_data  (rec_push ? {1'b1, rec_addr, 8'd1, 8'd0} : {1'b0, bag_addr, bag_beats_a, bag_beats_b}),
      .out_valid(aw_fifo_valid),
      .out_ready(aw_fifo_pop),
      .out_data(aw_fifo_entry),
      .level(aw_level_unused)
  );

  emb_fifo #(
      .WIDTH (OPT_AW_W),
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_opt_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (opt_aw_push),
      .in_ready (opt_aw_room),
      .in_data  ({opt_aw_addr, opt_aw_beats_a, opt_aw_beats_b, opt_aw_entry, opt_aw_final}),
      .out_valid(oaw_valid),
      .out_ready(oaw_pop),
      .out_data (oaw_entry),
      .level    (oaw_level_unused)
  );

  // ADDRESS CHANNEL
  // An entry that crosses a 4 KB boundary leaves as two bursts. The two queues
  // take turns when both hold an entry.
  reg                    aw_valid_q;
  reg  [            1:0] aw_kind_q;
  reg  [    ADDR_W-1:0] aw_addr_q;
  reg  [   BEATS_W-1:0] aw_len_q;
  reg  [   BEATS_W-1:0] aw_rest_q;  // beats of the second burst
  reg  [OPT_ENTRY_W-1:0] aw_entry_q;
  reg                    aw_final_q;
  reg                    aw_turn_q;  // the optimizer queue goes first
  wire                   ord_room;
  wire                   otrk_room;
  wire                   aw_go = aw_valid_q && ord_room && ((aw_kind_q != KIND_OPT) || otrk_room);
  wire                   aw_fire = aw_go && m_axi_awready;
  wire                   aw_idle = !aw_valid_q || (aw_fire && (aw_rest_q == {BEATS_W{1'b0}}));
  wire                   aw_next_rec;
  wire [    ADDR_W-1:0] aw_next_addr;
  wire [   BEATS_W-1:0] aw_next_a;
  wire [   BEATS_W-1:0] aw_next_b;
  wire [    ADDR_W-1:0] oaw_addr;
  wire [   BEATS_W-1:0] oaw_a;
  wire [   BEATS_W-1:0] oaw_b;
  wire [OPT_ENTRY_W-1:0] oaw_entry_id;
  wire                   oaw_final;
  wire [    PAGE_W-1:0] aw_next_page = aw_addr_q[ADDR_W-1:12] + 1'b1;
  wire                   aw_take_opt = oaw_valid && (aw_turn_q || !aw_fifo_valid);

  assign {aw_next_rec, aw_next_addr, aw_next_a, aw_next_b} = aw_fifo_entry;
  assign {oaw_addr, oaw_a, oaw_b, oaw_entry_id, oaw_final} = oaw_entry;
  assign aw_fifo_pop = aw_fifo_valid && aw_idle && !aw_take_opt;
  assign oaw_pop = aw_idle && aw_take_opt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_kind_q  <= KIND_BAG;
      aw_addr_q  <= {ADDR_W{1'b0}};
      aw_len_q   <= {BEATS_W{1'b0}};
      aw_rest_q  <= {BEATS_W{1'b0}};
      aw_entry_q <= {OPT_ENTRY_W{1'b0}};
      aw_final_q <= 1'b0;
      aw_turn_q  <= 1'b0;
    end else if (aw_fire && (aw_rest_q != {BEATS_W{1'b0}})) begin
      aw_addr_q <= {aw_next_page, 12'd0};
      aw_len_q  <= aw_rest_q - 1'b1;
      aw_rest_q <= {BEATS_W{1'b0}};
    end else if (aw_idle) begin
      aw_valid_q <= aw_fifo_valid || oaw_valid;
      if (aw_take_opt) begin
        aw_kind_q  <= KIND_OPT;
        aw_addr_q  <= oaw_addr;
        aw_len_q   <= oaw_a - 1'b1;
        aw_rest_q  <= oaw_b;
        aw_entry_q <= oaw_entry_id;
        aw_final_q <= oaw_final;
        aw_turn_q  <= 1'b0;
      end else if (aw_fifo_valid) begin
        aw_kind_q <= aw_next_rec ? KIND_REC : KIND_BAG;
        aw_addr_q <= aw_next_addr;
        aw_len_q  <= aw_next_a - 1'b1;
        aw_rest_q <= aw_next_b;
        aw_turn_q <= 1'b1;
      end
    end
  end

  assign m_axi_awvalid = aw_go;
  assign m_axi_awid = (aw_kind_q == KIND_OPT) ? OPT_AWID : (aw_kind_q == KIND_REC) ? REC_AWID : BAG_AWID;
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_len_q;

  // BURST ORDER
  // Write data follows the address order, one entry per burst.
  wire                  ord_valid;
  wire                  ord_opt;
  wire                  ord_pop;
  wire [ORDER_ADDR_W:0] ord_level_unused;

  emb_fifo #(
      .WIDTH (1),
      .DEPTH (ORDER_DEPTH),
      .ADDR_W(ORDER_ADDR_W)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (ord_room),
      .in_data  (aw_kind_q == KIND_OPT),
      .out_valid(ord_valid),
      .out_ready(ord_pop),
      .out_data (ord_opt),
      .level    (ord_level_unused)
  );

  // DATA CHANNEL
  wire                     w_valid;
  wire                     w_pop;
  wire [    W_ENTRY_W-1:0] w_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every word is one beat on the wide build.
  wire                     w_entry_single;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     w_entry_last;
  wire [STREAM_KEEP_W-1:0] w_entry_strb;
  wire [     STREAM_W-1:0] w_entry_data;
  wire                     bag_w_ready = ord_valid && !ord_opt && m_axi_wready;
  wire [       DATA_W-1:0] bag_wdata;
  wire [       STRB_W-1:0] bag_wstrb;
  wire                     bag_wlast;

  emb_fifo #(
      .WIDTH (W_ENTRY_W),
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (w_in_ready),
      .in_data  ({w_single, w_last, w_strb, w_data}),
      .out_valid(w_valid),
      .out_ready(w_pop),
      .out_data (w_entry),
      .level    (w_level)
  );

  assign {w_entry_single, w_entry_last, w_entry_strb, w_entry_data} = w_entry;

  generate
    if (DATA_W == STREAM_W) begin : g_wide
      // One beat per word.
      assign bag_wdata = w_entry_data;
      assign bag_wstrb = w_entry_strb;
      assign bag_wlast = w_entry_last;
      assign w_pop     = w_valid && bag_w_ready;
    end else begin : g_narrow
      // Two beats per word, or one for a word that holds at most one beat of bytes.
      reg w_upper_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          w_upper_q <= 1'b0;
        end else if (w_valid && bag_w_ready) begin
          w_upper_q <= !w_upper_q && !w_entry_single;
        end
      end

      assign bag_wdata = w_upper_q ? w_entry_data[DATA_W+:DATA_W] : w_entry_data[0+:DATA_W];
      assign bag_wstrb = w_upper_q ? w_entry_strb[STRB_W+:STRB_W] : w_entry_strb[0+:STRB_W];
      assign bag_wlast = w_entry_last && (w_upper_q || w_entry_single);
      assign w_pop = w_valid && bag_w_ready && (w_upper_q || w_entry_single);
    end
  endgenerate

  // Optimizer beats
  wire                     ow_valid;
  wire [       OPT_W_W-1:0] ow_entry;
  wire                     ow_last;
  wire [        STRB_W-1:0] ow_strb;
  wire [        DATA_W-1:0] ow_data;
  wire                     ow_pop = ow_valid && ord_valid && ord_opt && m_axi_wready;
  wire [  STAGE_ADDR_W:0] ow_level_unused;

  emb_fifo #(
      .WIDTH (OPT_W_W),
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_opt_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (opt_w_push),
      .in_ready (opt_w_room),
      .in_data  ({opt_w_last, opt_w_strb, opt_w_data}),
      .out_valid(ow_valid),
      .out_ready(ow_pop),
      .out_data (ow_entry),
      .level    (ow_level_unused)
  );

  assign {ow_last, ow_strb, ow_data} = ow_entry;

  wire w_sel_valid = ord_valid && (ord_opt ? ow_valid : w_valid);

  assign m_axi_wvalid = w_sel_valid;
  assign m_axi_wdata = ord_opt ? ow_data : bag_wdata;
  assign m_axi_wstrb = !w_sel_valid ? {STRB_W{1'b0}} : ord_opt ? ow_strb : bag_wstrb;
  assign m_axi_wlast = w_sel_valid && (ord_opt ? ow_last : bag_wlast);
  assign ord_pop = w_sel_valid && m_axi_wready && m_axi_wlast;

  // RESPONSE STAGE
  // Responses are registered before use. Every burst holds its tracking
  // entries from its push, so bready never waits on a queue and optimizer
  // responses pass straight on.
  reg       b_valid_q;
  reg [1:0] b_kind_q;
  reg       b_err_q;

  assign m_axi_bready = init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_kind_q  <= KIND_BAG;
      b_err_q   <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
      b_kind_q  <= (m_axi_bid == OPT_AWID) ? KIND_OPT
          : ((HAS_RECORDS != 0) && (m_axi_bid == REC_AWID)) ? KIND_REC : KIND_BAG;
      b_err_q <= m_axi_bresp[1];
    end
  end

  // OPTIMIZER RESPONSES
  // The optimizer's bursts share one ID, so their responses return in burst order.
  wire                 otrk_valid;
  wire [   OTRK_W-1:0] otrk_entry;
  wire                 otrk_resp = b_valid_q && (b_kind_q == KIND_OPT);
  wire [OTRK_ADDR_W:0] otrk_level_unused;

  emb_fifo #(
      .WIDTH (OTRK_W),
      .DEPTH (OTRK_DEPTH),
      .ADDR_W(OTRK_ADDR_W)
  ) u_opt_tracker (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire && (aw_kind_q == KIND_OPT)),
      .in_ready (otrk_room),
      .in_data  ({aw_entry_q, aw_final_q && (aw_rest_q == {BEATS_W{1'b0}})}),
      .out_valid(otrk_valid),
      .out_ready(otrk_resp),
      .out_data (otrk_entry),
      .level    (otrk_level_unused)
  );

  assign opt_b_valid = otrk_resp && otrk_valid;
  assign {opt_b_entry, opt_b_final} = otrk_entry;
  assign opt_b_err = b_err_q;

  // BAG TRACKING
  // A bag stays in the tracker from its push until an invalidation that
  // covers its bytes has completed. Its range waits for the invalidation
  // queue, and its burst count for its responses.
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue states are checked by the bound checker.
  wire                  trk_valid;
  wire                  wait_valid;
  wire                  rtrk_valid;
  wire                  bag_range_valid;
  wire                  bag_err_valid;
  wire                  bag_err_in_ready;
  wire                  bag_range_in_ready;
  wire                  wait_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  trk_pop;
  wire                  ev_in_ready;
  wire [   TRACK_W-1:0] trk_entry;
  wire [     TAG_W-1:0] trk_tag;
  wire [     BAG_W-1:0] trk_bag;
  wire                  wait_two;
  wire                  bag_err;
  wire [   RANGE_W-1:0] bag_range;
  wire                  bag_range_pop;
  wire [TRACK_ADDR_W:0] trk_level_unused;
  wire [TRACK_ADDR_W:0] wait_level_unused;
  wire [TRACK_ADDR_W:0] bag_range_level_unused;
  wire [TRACK_ADDR_W:0] bag_err_level_unused;
  reg                   trk_seen_q;  // first response of a two-burst bag received
  reg                   trk_err_q;
  reg  [    BAGS_W-1:0] bag_answered_q;  // bags with every response, range not yet taken
  wire                  trk_resp = b_valid_q && (b_kind_q == KIND_BAG);
  wire                  trk_final = trk_resp && (!wait_two || trk_seen_q);
  wire                  trk_err = trk_err_q || b_err_q;

  assign {trk_tag, trk_bag} = trk_entry;

  emb_fifo #(
      .WIDTH (TRACK_W),
      .DEPTH (TRACK_DEPTH),
      .ADDR_W(TRACK_ADDR_W)
  ) u_tracker (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bag_push),
      .in_ready (trk_in_ready),
      .in_data  ({bag_tag, bag_number}),
      .out_valid(trk_valid),
      .out_ready(trk_pop),
      .out_data (trk_entry),
      .level    (trk_level_unused)
  );

  emb_fifo #(
      .WIDTH (1),
      .DEPTH (TRACK_DEPTH),
      .ADDR_W(TRACK_ADDR_W)
  ) u_resp_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bag_push),
      .in_ready (wait_in_ready),
      .in_data  (bag_beats_b != {BEATS_W{1'b0}}),
      .out_valid(wait_valid),
      .out_ready(trk_final),
      .out_data (wait_two),
      .level    (wait_level_unused)
  );

  emb_fifo #(
      .WIDTH (RANGE_W),
      .DEPTH (TRACK_DEPTH),
      .ADDR_W(TRACK_ADDR_W)
  ) u_bag_range (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bag_push),
      .in_ready (bag_range_in_ready),
      .in_data  ({bag_addr[ADDR_W-1:BEAT_SHIFT], bag_beats_a + bag_beats_b}),
      .out_valid(bag_range_valid),
      .out_ready(bag_range_pop),
      .out_data (bag_range),
      .level    (bag_range_level_unused)
  );

  emb_fifo #(
      .WIDTH (1),
      .DEPTH (TRACK_DEPTH),
      .ADDR_W(TRACK_ADDR_W)
  ) u_bag_err (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trk_final),
      .in_ready (bag_err_in_ready),
      .in_data  (trk_err),
      .out_valid(bag_err_valid),
      .out_ready(trk_pop),
      .out_data (bag_err),
      .level    (bag_err_level_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_seen_q <= 1'b0;
      trk_err_q  <= 1'b0;
    end else if (trk_final) begin
      trk_seen_q <= 1'b0;
      trk_err_q  <= 1'b0;
    end else if (trk_resp) begin
      trk_seen_q <= 1'b1;
      trk_err_q  <= trk_err;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_answered_q <= {BAGS_W{1'b0}};
    end else if (trk_final != bag_range_pop) begin
      bag_answered_q <= trk_final ? bag_answered_q + 1'b1 : bag_answered_q - 1'b1;
    end
  end

  // RECORDS IN FLIGHT
  // Record responses return in order on their own ID, so counts are enough.
  // Eight records may wait for their responses, as many as the bus held before
  // invalidation, and four more for their invalidation.
  /* verilator lint_off UNUSEDSIGNAL */
  // Unused on a port without records.
  wire               rec_resp = b_valid_q && (b_kind_q == KIND_REC);
  wire               rec_range_pop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               rec_pop;
  wire               rec_answered;
  wire [BADDR_W-1:0] rec_range;
  wire               rec_err;

  generate
    if (HAS_RECORDS != 0) begin : g_records
      /* verilator lint_off UNUSEDSIGNAL */
      // Queue states are checked by the bound checker.
      wire                rec_range_valid;
      wire                rec_range_in_ready;
      wire                rec_err_valid;
      wire                rec_err_in_ready;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [    RECS_W:0] rec_range_level_unused;
      wire [    RECS_W:0] rec_err_level_unused;
      reg  [REC_ADDR_W:0] rec_count_q;  // awaiting the response
      reg  [  RECS_W-1:0] rec_live_q;  // pushed, not yet released
      reg  [  RECS_W-1:0] rec_answered_q;  // responses whose range is not yet taken
      wire                rec_take = rec_push && rtrk_in_ready;
      wire                rec_free = rec_resp && rtrk_valid;
      wire                rec_live_room = (rec_live_q != REC_LIVE[RECS_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_count_q <= {(REC_ADDR_W + 1) {1'b0}};
        end else if (rec_take != rec_free) begin
          rec_count_q <= rec_take ? rec_count_q + 1'b1 : rec_count_q - 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_live_q <= {RECS_W{1'b0}};
        end else if (rec_take != rec_pop) begin
          rec_live_q <= rec_take ? rec_live_q + 1'b1 : rec_live_q - 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_answered_q <= {RECS_W{1'b0}};
        end else if (rec_resp != rec_range_pop) begin
          rec_answered_q <= rec_resp ? rec_answered_q + 1'b1 : rec_answered_q - 1'b1;
        end
      end

      emb_fifo #(
          .WIDTH (BADDR_W),
          .DEPTH (REC_LIVE),
          .ADDR_W(RECS_W)
      ) u_rec_range (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (rec_take),
          .in_ready (rec_range_in_ready),
          .in_data  (rec_addr[ADDR_W-1:BEAT_SHIFT]),
          .out_valid(rec_range_valid),
          .out_ready(rec_range_pop),
          .out_data (rec_range),
          .level    (rec_range_level_unused)
      );

      emb_fifo #(
          .WIDTH (1),
          .DEPTH (REC_LIVE),
          .ADDR_W(RECS_W)
      ) u_rec_err (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (rec_resp),
          .in_ready (rec_err_in_ready),
          .in_data  (b_err_q),
          .out_valid(rec_err_valid),
          .out_ready(rec_pop),
          .out_data (rec_err),
          .level    (rec_err_level_unused)
      );

      assign rtrk_in_ready = (rec_count_q != REC_DEPTH[REC_ADDR_W:0]) && rec_live_room;
      assign rtrk_valid    = (rec_count_q != {(REC_ADDR_W + 1) {1'b0}});
      assign rec_answered  = (rec_answered_q != {RECS_W{1'b0}}) || rec_resp;
    end else begin : g_no_records
      assign rtrk_in_ready = 1'b0;
      assign rtrk_valid    = 1'b0;
      assign rec_answered  = 1'b0;
      assign rec_range     = {BADDR_W{1'b0}};
      assign rec_err       = 1'b0;
    end
  endgenerate

  // INVALIDATION CANDIDATE
  // One answered range per cycle, records first, with its end computed here
  // to keep the add off the merge compare. A response in the register is
  // taken in its own cycle when nothing older waits, because the queue head is
  // then its range. With nothing queued or out, the range is presented at once.
  reg cand_valid_q;
  reg cand_rec_q;
  reg [BADDR_W-1:0] cand_addr_q;
  reg [BADDR_W-1:0] cand_end_q;
  reg [BEATS_W-1:0] cand_beats_q;
  wire cand_take;
  wire cand_load = !cand_valid_q || cand_take;
  wire bag_answered = (bag_answered_q != {BAGS_W{1'b0}}) || trk_final;
  wire cand_fill = cand_load && (rec_answered || bag_answered);
  wire head_out;
  wire [BADDR_W-1:0] cand_next_addr = rec_answered ? rec_range : bag_range[BEATS_W+:BADDR_W];
  wire [    BEATS_W-1:0] cand_next_beats = rec_answered ? {{(BEATS_W - 1) {1'b0}}, 1'b1}
      : bag_range[BEATS_W-1:0];

  assign rec_range_pop = cand_fill && rec_answered;
  assign bag_range_pop = cand_fill && !rec_answered;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      cand_rec_q   <= 1'b0;
    end else if (cand_load) begin
      cand_valid_q <= cand_fill && !head_out;
      cand_rec_q   <= rec_answered;
    end
  end

  always @(posedge clk) begin
    if (cand_fill) begin
      cand_addr_q  <= cand_next_addr;
      cand_end_q   <= cand_next_addr + {{(BADDR_W - BEATS_W) {1'b0}}, cand_next_beats};
      cand_beats_q <= cand_next_beats;
    end
  end

  // OPEN REQUEST
  // The candidate joins the open request when it starts at the open end, or
  // repeats the range last joined (two records in one beat), up to 4 KB. With
  // no request open and none out, it is presented directly.
  reg open_valid_q;
  reg [BADDR_W-1:0] open_addr_q;
  reg [BADDR_W-1:0] open_end_q;
  reg [BADDR_W-1:0] open_last_q;  // start of the range last joined
  reg [REQ_BEATS_W-1:0] open_beats_q;
  reg [BAGS_W-1:0] open_bags_q;
  reg [RECS_W-1:0] open_recs_q;
  reg out_valid_q;
  wire out_free = !out_valid_q || winv_done;
  wire open_move = open_valid_q && out_free;
  wire [      BEATS_W:0] open_sum = {{(BEATS_W + 1 - REQ_BEATS_W) {1'b0}}, open_beats_q}
      + {1'b0, cand_beats_q};
  wire cand_next = (cand_addr_q == open_end_q) && (open_sum <= REQ_BEATS[BEATS_W:0]);
  wire cand_repeat = (cand_addr_q == open_last_q) && (cand_end_q == open_end_q);
  wire cand_join = open_valid_q && !open_move && (cand_next || cand_repeat);
  wire cand_direct = !open_valid_q && out_free;
  wire cand_start = open_move || (!open_valid_q && !out_free);

  assign cand_take = cand_valid_q && (cand_join || cand_direct || cand_start);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_bags_q  <= {BAGS_W{1'b0}};
      open_recs_q  <= {RECS_W{1'b0}};
    end else if (cand_valid_q && cand_start) begin
      open_valid_q <= 1'b1;
      open_bags_q  <= {{(BAGS_W - 1) {1'b0}}, !cand_rec_q};
      open_recs_q  <= {{(RECS_W - 1) {1'b0}}, cand_rec_q};
    end else if (cand_valid_q && cand_join) begin
      open_bags_q <= open_bags_q + {{(BAGS_W - 1) {1'b0}}, !cand_rec_q};
      open_recs_q <= open_recs_q + {{(RECS_W - 1) {1'b0}}, cand_rec_q};
    end else if (open_move) begin
      open_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cand_valid_q && cand_start) begin
      open_addr_q  <= cand_addr_q;
      open_end_q   <= cand_end_q;
      open_last_q  <= cand_addr_q;
      open_beats_q <= cand_beats_q[REQ_BEATS_W-1:0];
    end else if (cand_valid_q && cand_join && cand_next) begin
      open_end_q   <= cand_end_q;
      open_last_q  <= cand_addr_q;
      open_beats_q <= open_sum[REQ_BEATS_W-1:0];
    end
  end

  // PRESENTED REQUEST
  // The next request is presented in the cycle after the last one completed.
  reg  [    BADDR_W-1:0] out_addr_q;
  reg  [REQ_BEATS_W-1:0] out_beats_q;
  reg  [     BAGS_W-1:0] out_bags_q;
  reg  [     RECS_W-1:0] out_recs_q;
  wire                   out_direct = cand_valid_q && cand_direct;

  assign head_out = cand_fill && !cand_valid_q && cand_direct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_bags_q  <= {BAGS_W{1'b0}};
      out_recs_q  <= {RECS_W{1'b0}};
    end else if (open_move) begin
      out_valid_q <= 1'b1;
      out_bags_q  <= open_bags_q;
      out_recs_q  <= open_recs_q;
    end else if (out_direct) begin
      out_valid_q <= 1'b1;
      out_bags_q  <= {{(BAGS_W - 1) {1'b0}}, !cand_rec_q};
      out_recs_q  <= {{(RECS_W - 1) {1'b0}}, cand_rec_q};
    end else if (head_out) begin
      out_valid_q <= 1'b1;
      out_bags_q  <= {{(BAGS_W - 1) {1'b0}}, !rec_answered};
      out_recs_q  <= {{(RECS_W - 1) {1'b0}}, rec_answered};
    end else if (winv_done) begin
      out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (open_move) begin
      out_addr_q  <= open_addr_q;
      out_beats_q <= open_beats_q;
    end else if (out_direct) begin
      out_addr_q  <= cand_addr_q;
      out_beats_q <= cand_beats_q[REQ_BEATS_W-1:0];
    end else if (head_out) begin
      out_addr_q  <= cand_next_addr;
      out_beats_q <= cand_next_beats[REQ_BEATS_W-1:0];
    end
  end

  assign winv_valid = out_valid_q;
  assign winv_addr  = {out_addr_q, {BEAT_SHIFT{1'b0}}};
  assign winv_bytes = {out_beats_q, {BEAT_SHIFT{1'b0}}};

  // RELEASE
  // A completed request may cover many bags and records. They leave one per
  // cycle, each kind on its own, so the counters behind see at most one per cycle.
  reg  [BAGS_W-1:0] bag_release_q;
  reg  [RECS_W-1:0] rec_release_q;
  wire              req_done = winv_done && out_valid_q;

  assign trk_pop = (bag_release_q != {BAGS_W{1'b0}}) && ev_in_ready;
  assign rec_pop = (rec_release_q != {RECS_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_release_q <= {BAGS_W{1'b0}};
      rec_release_q <= {RECS_W{1'b0}};
    end else begin
      bag_release_q <= bag_release_q + (req_done ? out_bags_q : {BAGS_W{1'b0}})
          - {{(BAGS_W - 1) {1'b0}}, trk_pop};
      rec_release_q <= rec_release_q + (req_done ? out_recs_q : {RECS_W{1'b0}})
          - {{(RECS_W - 1) {1'b0}}, rec_pop};
    end
  end

  assign bag_done     = trk_pop;
  assign bag_done_tag = trk_tag;
  assign bag_done_err = trk_pop && bag_err;
  assign cpl_done     = rec_pop;
  assign cpl_done_err = rec_pop && rec_err;

  // ERROR EVENTS
  // A bag raises one event however many of its bursts failed. Record write
  // errors leave through cpl_done_err, and emb_cq logs them with the job's fields.
  wire ev_push_bag = bag_done_err;
  wire [STAGE_ADDR_W:0] ev_level_unused;

  emb_fifo #(
      .WIDTH (EV_W),
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_push_bag),
      .in_ready (ev_in_ready),
      .in_data  ({trk_tag, trk_bag}),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data (ev_entry),
      .level    (ev_level_unused)
  );

endmodule
