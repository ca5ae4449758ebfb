// Formal wrapper of emb_rd with an AXI read slave and a reorder buffer that frees rows in order.
module emb_rd_formal #(
    parameter ROW_W = 2
) (
    clk,
    rst_n,
    init_done,
    sreq_valid,
    sreq_kind,
    sreq_beats,
    sreq_row_last,
    sreq_tag,
    sreq_bag_first,
    orq_valid,
    orq_beats,
    orq_row_first,
    orq_row_last,
    orq_tag,
    orq_state,
    bwd_read_limit,
    cq_cancel,
    m_axi_arready,
    m_axi_rid,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    rel_fire,
    lkp_ready,
    iss_valid,
    iss_beats,
    iss_start,
    iss_row,
    iss_tag,
    iss_mshr_valid,
    iss_mshr_merged,
    fnc_stall
);

  `include "emb_defs.vh"

  localparam ROWS = 1 << ROW_W;
  localparam FREE_W = ROB_ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire sreq_valid;
  input wire [KIND_W-1:0] sreq_kind;
  input wire [PIECE_BEATS_W-1:0] sreq_beats;
  input wire sreq_row_last;
  input wire [TAG_W-1:0] sreq_tag;
  input wire sreq_bag_first;
  input wire orq_valid;
  input wire [PIECE_BEATS_W-1:0] orq_beats;
  input wire orq_row_first;
  input wire orq_row_last;
  input wire [TAG_W-1:0] orq_tag;
  input wire orq_state;
  input wire [BWD_LIMIT_W-1:0] bwd_read_limit;
  input wire [NUM_TAGS-1:0] cq_cancel;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  input wire rel_fire;  // the reorder buffer delivers its oldest row
  input wire lkp_ready;
  input wire iss_valid;
  input wire [PIECE_BEATS_W-1:0] iss_beats;
  input wire [ROB_ADDR_W-1:0] iss_start;
  input wire [ROW_W-1:0] iss_row;
  input wire [TAG_W-1:0] iss_tag;
  input wire iss_mshr_valid;
  input wire iss_mshr_merged;
  input wire fnc_stall;

  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [AXI_LEN_W-1:0] m_axi_arlen;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire alc_valid;
  wire [KIND_W-1:0] alc_kind;
  wire alc_first;
  wire alc_last;
  wire [PIECE_BEATS_W-1:0] alc_beats;
  wire [TAG_W-1:0] alc_tag;
  wire alc_opt;
  reg [FREE_W-1:0] rob_free_beats;
  reg [ROW_W:0] rob_free_rows;
  wire rel_valid;
  wire [TAG_W-1:0] rel_tag;
  wire rel_row;
  wire rel_opt;
  wire [ROW_BEATS_W-1:0] rel_beats;
  wire wr_valid;
  wire [ROB_ADDR_W-1:0] wr_addr;

  emb_rd #(
      .PORT_INDEX(1),
      .ROW_W     (ROW_W)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .sreq_valid     (sreq_valid),
      .sreq_ready     (),
      .sreq_kind      (sreq_kind),
      .sreq_addr      ({ADDR_W{1'b0}}),
      .sreq_beats     (sreq_beats),
      .sreq_row_last  (sreq_row_last),
      .sreq_row_beats ({ROW_BEATS_W{1'b0}}),
      .sreq_tag       (sreq_tag),
      .sreq_slot      ({BAG_SLOT_W{1'b0}}),
      .sreq_bag_first (sreq_bag_first),
      .sreq_bag_last  (1'b0),
      .sreq_weight    (32'd0),
      .sreq_pos       ({POS_W{1'b0}}),
      .sreq_flags     ({BFLAG_W{1'b0}}),
      .sreq_table     ({TABLE_W{1'b0}}),
      .sreq_version   ({VER_W{1'b0}}),
      .sreq_class     ({CLASS_W{1'b0}}),
      .slc_free_beats (),
      .orq_valid      (orq_valid),
      .orq_ready      (),
      .orq_addr       ({ADDR_W{1'b0}}),
      .orq_beats      (orq_beats),
      .orq_row_first  (orq_row_first),
      .orq_row_last   (orq_row_last),
      .orq_tag        (orq_tag),
      .orq_entry      ({ORQ_ENTRY_W{1'b0}}),
      .orq_state      (orq_state),
      .bwd_read_limit (bwd_read_limit),
      .cq_cancel      (cq_cancel),
      .cq_cancel_abort({NUM_TAGS{1'b0}}),
      .rd_tag_busy    (),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arlock   (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_arqos    (),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    ({DATA_W{1'b0}}),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .crd_req_valid  (1'b0),
      .crd_req_ready  (),
      .crd_req_addr   ({ADDR_W{1'b0}}),
      .crd_req_len    ({AXI_LEN_W{1'b0}}),
      .crd_req_id     ({CTRL_ID_W{1'b0}}),
      .crd_ret_valid  (),
      .crd_ret_id     (),
      .crd_ret_data   (),
      .crd_ret_resp   (),
      .crd_ret_last   (),
      .slt_write      (),
      .alc_valid      (alc_valid),
      .alc_kind       (alc_kind),
      .alc_first      (alc_first),
      .alc_last       (alc_last),
      .alc_beats      (alc_beats),
      .alc_offset     (),
      .alc_tag        (alc_tag),
      .alc_slot       (),
      .alc_bag_first  (),
      .alc_bag_last   (),
      .alc_weight     (),
      .alc_pos        (),
      .alc_flags      (),
      .alc_opt        (alc_opt),
      .alc_entry      (),
      .alc_state      (),
      .rob_free_beats (rob_free_beats),
      .rob_free_rows  (rob_free_rows),
      .cnl_valid      (),
      .cnl_row        (),
      .cnl_beats      (),
      .cnl_abort      (),
      .rwr_valid      (wr_valid),
      .rwr_addr       (wr_addr),
      .rwr_row        (),
      .rwr_data       (),
      .rwr_resp       (),
      .rel_valid      (rel_valid),
      .rel_tag        (rel_tag),
      .rel_row        (rel_row),
      .rel_opt        (rel_opt),
      .rel_beats      (rel_beats),
      .lkp_valid      (),
      .lkp_ready      (lkp_ready),
      .lkp_addr       (),
      .lkp_beats      (),
      .lkp_tag        (),
      .lkp_table      (),
      .lkp_version    (),
      .lkp_class      (),
      .lkp_nocache    (),
      .iss_valid      (iss_valid),
      .iss_addr       ({ADDR_W{1'b0}}),
      .iss_beats      (iss_beats),
      .iss_start      (iss_start),
      .iss_row        (iss_row),
      .iss_tag        (iss_tag),
      .iss_mshr_valid (iss_mshr_valid),
      .iss_mshr       ({RC_MSHR_W{1'b0}}),
      .iss_lbeat      ({RC_LBEAT_W{1'b0}}),
      .iss_credit     (),
      .mshr_merged    ({MSHRS{iss_mshr_merged}}),
      .drp_valid      (),
      .drp_mshr       (),
      .fil_valid      (),
      .fil_mshr       (),
      .fil_lbeat      (),
      .fil_last       (),
      .rwr_next       (),
      .fnc_next_addr  (),
      .fnc_next_last  (),
      .fnc_stall      (fnc_stall),
      .fnc_passed     (),
      .fnc_delivered  ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // INTERNAL SIGNALS
  wire row_take = u_rd.row_take;
  wire [AXI_ID_W-1:0] fid_head = u_rd.fid_head;
  wire [AXI_ID_W:0] fid_level = u_rd.fid_level;
  wire r0_row = u_rd.r0_row;
  wire r0_last = u_rd.r0_last;
  wire [AXI_ID_W-1:0] r0_id = u_rd.r0_id;
  wire [AXI_ID_W:0] fill_count = u_rd.rd_fill_q;
  wire [FREE_W-1:0] opt_beats = u_rd.rd_opt_beats_q;
  wire rwr_valid = u_rd.rwr_valid;

  // ID MODEL
  // An ID is busy from its issue until its last beat is taken at the port.
  reg [NUM_IDS-1:0] busy_q;
  reg [NUM_IDS-1:0] sent_q;
  reg [AXI_LEN_W:0] left_q[0:NUM_IDS-1];
  reg [ROB_ADDR_W-1:0] next_beat_q[0:NUM_IDS-1];
  reg rwr_expect_q;
  reg [ROB_ADDR_W-1:0] rwr_addr_q;
  reg [AXI_ID_W:0] busy_count;
  integer i;

  always @(*) begin
    busy_count = 0;
    for (i = 0; i < NUM_IDS; i = i + 1) begin
      busy_count = busy_count + busy_q[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 0;
      sent_q       <= 0;
      rwr_expect_q <= 1'b0;
      for (i = 0; i < NUM_IDS; i = i + 1) begin
        left_q[i] <= 0;
      end
    end else begin
      rwr_expect_q <= r0_row;
      rwr_addr_q   <= next_beat_q[r0_id];
      if (r0_row) begin
        next_beat_q[r0_id] <= next_beat_q[r0_id] + 1'b1;
        if (r0_last) begin
          busy_q[r0_id] <= 1'b0;
        end
      end
      if (m_axi_rvalid && m_axi_rready) begin
        left_q[m_axi_rid] <= left_q[m_axi_rid] - 1'b1;
        if (m_axi_rlast) begin
          sent_q[m_axi_rid] <= 1'b0;
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        sent_q[m_axi_arid] <= 1'b1;
        left_q[m_axi_arid] <= m_axi_arlen + 1'b1;
      end
      if (row_take) begin
        busy_q[fid_head]      <= 1'b1;
        next_beat_q[fid_head] <= u_rd.head_start;
      end
    end
  end

  // REORDER BUFFER MODEL
  // Rows in allocation order, freed from the oldest.
  reg [ROW_W:0] rows_q;
  reg [ROW_W-1:0] oldest_q;
  reg row_open_q;
  reg [FREE_W-1:0] row_beats_q[0:ROWS-1];
  reg row_opt_q[0:ROWS-1];
  reg row_fwd_q[0:ROWS-1];
  reg [TAG_W-1:0] row_tag_q[0:ROWS-1];
  reg [FREE_W-1:0] used_beats;
  reg [FREE_W-1:0] model_opt_beats;
  wire [ROW_W-1:0] newest = oldest_q + rows_q - 1'b1;
  wire [ROW_W-1:0] alc_slot = alc_first ? oldest_q + rows_q : newest;
  wire rel_ok = (rows_q > 1) || ((rows_q == 1) && !row_open_q);

  assign rel_valid = rel_fire && rel_ok;
  assign rel_tag   = row_tag_q[oldest_q];
  assign rel_row   = row_fwd_q[oldest_q];
  assign rel_opt   = row_opt_q[oldest_q];
  assign rel_beats = row_beats_q[oldest_q][ROW_BEATS_W-1:0];

  always @(*) begin
    used_beats = 0;
    model_opt_beats = 0;
    for (i = 0; i < ROWS; i = i + 1) begin
      if (((i - oldest_q) & (ROWS - 1)) < rows_q) begin
        used_beats = used_beats + row_beats_q[i];
        if (row_opt_q[i]) begin
          model_opt_beats = model_opt_beats + row_beats_q[i];
        end
      end
    end
    rob_free_beats = ROB_BEATS - used_beats;
    rob_free_rows  = ROWS - rows_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_q     <= 0;
      oldest_q   <= 0;
      row_open_q <= 1'b0;
      for (i = 0; i < ROWS; i = i + 1) begin
        row_beats_q[i] <= 0;
        row_opt_q[i]   <= 1'b0;
      end
    end else begin
      rows_q <= rows_q + (alc_valid && alc_first) - rel_valid;
      if (rel_valid) begin
        oldest_q <= oldest_q + 1'b1;
      end
      if (alc_valid) begin
        row_open_q <= !alc_last;
        if (alc_first) begin
          row_beats_q[alc_slot] <= alc_beats;
          row_opt_q[alc_slot]   <= alc_opt;
          row_fwd_q[alc_slot]   <= (alc_kind == KIND_ROW) && !alc_opt;
          row_tag_q[alc_slot]   <= alc_tag;
        end else begin
          row_beats_q[alc_slot] <= row_beats_q[alc_slot] + alc_beats;
        end
      end
    end
  end

  // ENVIRONMENT
  reg init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  always @(*) begin
    if (rst_n && !init_q) begin
      assume (init_done || !init_done_q);
      assume (sreq_beats <= PIECE_BEATS && orq_beats != 0 && orq_beats <= PIECE_BEATS);
      assume (iss_beats != 0 && iss_beats <= PIECE_BEATS);
      if (orq_state) begin
        assume (orq_beats == 1 && orq_row_first && orq_row_last);
      end
      if (m_axi_rvalid) begin
        assume (m_axi_rready && sent_q[m_axi_rid] && (left_q[m_axi_rid] != 0));
        assume (m_axi_rlast == (left_q[m_axi_rid] == 1));
      end
      // emb_rc sends a read only with a credit, so the issue queue has room.
      if (iss_valid) begin
        assume (u_rd.isq_in_ready);
      end
      // No row is longer than the reorder buffer's row beat count can hold.
      if (alc_valid && !alc_first) begin
        assume (row_beats_q[newest] + alc_beats < (1 << ROW_BEATS_W));
      end
    end
  end

  // FREE ID LIST
  wire [AXI_ID_W-1:0] free_id[0:NUM_IDS-1];
  wire [NUM_IDS-1:0] free_valid;

  genvar k;
  generate
    for (k = 0; k < NUM_IDS; k = k + 1) begin : g_free
      wire [AXI_ID_W-1:0] position = u_rd.u_fid_fifo.fifo_rd_ptr + k;
      assign free_id[k] = u_rd.u_fid_fifo.fifo_mem[position];
      assign free_valid[k] = (k < fid_level);
    end
  endgenerate

  integer j;

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q) begin
      for (i = 0; i < NUM_IDS; i = i + 1) begin
        if (free_valid[i]) begin
          assert (!busy_q[free_id[i]] && (free_id[i] < fill_count));
          for (j = 0; j < i; j = j + 1) begin
            assert (free_id[j] != free_id[i]);
          end
        end
        if (i < ROWS) begin
          assert (row_beats_q[i] < (1 << ROW_BEATS_W));
        end
        if (busy_q[i]) begin
          assert (i < fill_count && u_rd.id_beat_q[i] == next_beat_q[i]);
        end
        if (sent_q[i]) begin
          assert (busy_q[i] && left_q[i] != 0);
        end else begin
          assert (left_q[i] == 0);
        end
      end
      if (u_rd.r0_valid) begin
        assert (busy_q[r0_id]);
      end
      assert (row_open_q == u_rd.rd_alc_open_q && rows_q <= ROWS && used_beats <= ROB_BEATS);
      if (row_open_q) begin
        assert (rows_q != 0 && row_opt_q[newest] == u_rd.rd_alc_opt_q);
      end
      if (row_take) begin
        assert (!busy_q[fid_head]);
      end
      if (m_axi_arvalid) begin
        assert (busy_q[m_axi_arid] && !sent_q[m_axi_arid]);
      end
      if (r0_row) begin
        assert (busy_q[r0_id]);
      end
      assert (fid_level + busy_count == fill_count);
      if (u_rd.rd_fill_active) begin
        assert (busy_q == 0 && !u_rd.r0_valid);
      end
      assert (u_rd.u_fid_fifo.fifo_wr_ptr == u_rd.u_fid_fifo.fifo_rd_ptr + fid_level[AXI_ID_W-1:0]);
      assert (rwr_valid == rwr_expect_q);
      if (rwr_valid) begin
        assert (wr_valid && (wr_addr == rwr_addr_q));
      end
      assert (opt_beats == model_opt_beats);
      if (alc_valid) begin
        assert ({{(FREE_W - PIECE_BEATS_W) {1'b0}}, alc_beats} <= rob_free_beats);
        if (alc_first) begin
          assert (rob_free_rows != 0);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (r0_row && r0_last && busy_count == NUM_IDS);
      cover (rel_valid && rel_opt && rows_q == ROWS);
    end
  end

endmodule
