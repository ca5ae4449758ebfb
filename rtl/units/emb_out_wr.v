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
  localparam TRACK_W = TAG_W + BAG_W + 1;
  localparam TRACK_DEPTH = 32;
  localparam TRACK_ADDR_W = 5;
  localparam REC_DEPTH = 8;
  localparam REC_ADDR_W = 3;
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
  // Responses are registered before use. bready also leaves room in the event
  // queue for the response already in the register.
  wire [STAGE_ADDR_W:0] ev_level;
  reg                   b_valid_q;
  reg  [           1:0] b_kind_q;
  reg                   b_err_q;

  assign m_axi_bready = init_done && (ev_level < 3'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_kind_q  <= KIND_BAG;
      b_err_q   <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
      b_kind_q  <= (m_axi_bid == OPT_AWID) ? KIND_OPT
          : ((HAS_RECORDS != 0) && (m_axi_bid == REC_AWID)) ? KIND_REC : KIND_BAG;
      b_err_q   <= m_axi_bresp[1];
    end
  end

  // OPTIMIZER RESPONSES
  // The optimizer's bursts share one ID, so their responses return in burst order.
  wire                   otrk_valid;
  wire [     OTRK_W-1:0] otrk_entry;
  wire                   otrk_resp = b_valid_q && (b_kind_q == KIND_OPT);
  wire [  OTRK_ADDR_W:0] otrk_level_unused;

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

  // BAG TRACKER
  // One entry per bag in burst order. A bag of two bursts is done at its second response.
  /* verilator lint_off UNUSEDSIGNAL */
  // Tracker and event queue states are checked by the bound checker.
  wire                  trk_valid;
  wire                  rtrk_valid;
  wire                  ev_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  trk_pop;
  wire [   TRACK_W-1:0] trk_entry;
  wire [     TAG_W-1:0] trk_tag;
  wire [     BAG_W-1:0] trk_bag;
  wire                  trk_two;
  wire [TRACK_ADDR_W:0] trk_level_unused;
  reg                   trk_seen_q;  // first response of a two-burst bag received
  reg                   trk_err_q;
  wire                  trk_resp = b_valid_q && (b_kind_q == KIND_BAG);
  wire                  trk_err = trk_err_q || b_err_q;

  assign {trk_tag, trk_bag, trk_two} = trk_entry;
  assign trk_pop = trk_resp && (!trk_two || trk_seen_q);

  emb_fifo #(
      .WIDTH (TRACK_W),
      .DEPTH (TRACK_DEPTH),
      .ADDR_W(TRACK_ADDR_W)
  ) u_tracker (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bag_push),
      .in_ready (trk_in_ready),
      .in_data  ({bag_tag, bag_number, bag_beats_b != {BEATS_W{1'b0}}}),
      .out_valid(trk_valid),
      .out_ready(trk_pop),
      .out_data (trk_entry),
      .level    (trk_level_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_seen_q <= 1'b0;
      trk_err_q  <= 1'b0;
    end else if (trk_pop) begin
      trk_seen_q <= 1'b0;
      trk_err_q  <= 1'b0;
    end else if (trk_resp) begin
      trk_seen_q <= 1'b1;
      trk_err_q  <= trk_err;
    end
  end

  assign bag_done     = trk_pop;
  assign bag_done_tag = trk_tag;
  assign bag_done_err = trk_pop && trk_err;

  // RECORDS IN FLIGHT
  // Record responses return in order on their own ID, so a count is enough.
  wire rec_resp = b_valid_q && (b_kind_q == KIND_REC);

  generate
    if (HAS_RECORDS != 0) begin : g_records
      reg  [REC_ADDR_W:0] rec_count_q;
      wire                rec_take = rec_push && rtrk_in_ready;
      wire                rec_free = rec_resp && rtrk_valid;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_count_q <= {(REC_ADDR_W + 1) {1'b0}};
        end else if (rec_take != rec_free) begin
          rec_count_q <= rec_take ? rec_count_q + 1'b1 : rec_count_q - 1'b1;
        end
      end

      assign rtrk_in_ready = (rec_count_q != REC_DEPTH[REC_ADDR_W:0]);
      assign rtrk_valid    = (rec_count_q != {(REC_ADDR_W + 1) {1'b0}});
    end else begin : g_no_records
      assign rtrk_in_ready = 1'b0;
      assign rtrk_valid    = 1'b0;
    end
  endgenerate

  assign cpl_done     = rec_resp;
  assign cpl_done_err = rec_resp && b_err_q;

  // ERROR EVENTS
  // A bag raises one event however many of its bursts failed. Record write
  // errors leave through cpl_done_err, and emb_cq logs them with the job's fields.
  wire ev_push_bag = bag_done_err;

  emb_fifo #(
      .WIDTH (EV_W),
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ev_push_bag),
      .in_ready(ev_in_ready),
      .in_data({trk_tag, trk_bag}),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data(ev_entry),
      .level(ev_level)
  );

endmodule
