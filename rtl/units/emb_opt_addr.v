// Address stages, row reads, deliveries, invalidation and row fence of the optimizer.
module emb_opt_addr (
    clk,
    rst_n,
    start_valid,
    start_entry,
    start_tag,
    start_row,
    start_port,
    job_base,
    job_stride,
    job_state_base,
    job_bytes,
    job_adagrad,
    job_table,
    job_version,
    ad_pending,
    rd_level,
    inv_level,
    ad2_valid_q,
    ad2_entry_q,
    ad2_addr_q,
    ad2_state_addr_q,
    ord_valid,
    ord_head,
    ord_pop,
    orq_valid,
    orq_ready,
    orq_addr,
    orq_beats,
    orq_row_first,
    orq_row_last,
    orq_tag,
    orq_entry,
    orq_state,
    odl_valid,
    odl_data,
    odl_entry,
    odl_state,
    odl_first,
    odl_last,
    odl_offset,
    odl_resp,
    odl_cut,
    ent_base,
    dl_valid_q,
    dl_data_q,
    dl_entry_q,
    dl_state_q,
    dl_last_q,
    dl_offset_q,
    dl_resp_q,
    dl_cut_q,
    row_wr_en,
    row_wr_addr,
    row_wr_data,
    inv_valid,
    inv_table,
    inv_version,
    inv_addr,
    inv_bytes,
    inv_state_valid,
    inv_state_addr,
    inv_ready,
    inv_complete,
    inv_entry_q,
    wfn_set_valid,
    wfn_set_entry,
    wfn_set_addr,
    wfn_set_last,
    wfn_set_state_valid,
    wfn_set_state,
    fnc_passed,
    fnc_delivered,
    fn_drained
);

  `include "emb_defs.vh"

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;
  localparam BYTES_W = 13;
  localparam BUF_ADDR_W = (NUM_PORTS == 1) ? 9 : 8;
  localparam REQ_ADDR_W = 3;
  localparam ORDER_ADDR_W = 6;
  localparam INV_DEPTH = 8;
  localparam INV_ADDR_W = 3;
  localparam INV_W = ENTRY_W + TABLE_W + VER_W + ADDR_W + BYTES_W + 1 + ADDR_W;

  input wire clk;
  input wire rst_n;

  // READ-MODIFY-WRITE START
  input wire start_valid;
  input wire [ENTRY_W-1:0] start_entry;
  input wire [TAG_W-1:0] start_tag;
  input wire [31:0] start_row;
  input wire [PORT_W-1:0] start_port;

  // JOB FIELDS
  input wire [NUM_TAGS*ADDR_W-1:0] job_base;
  input wire [NUM_TAGS*STRIDE_W-1:0] job_stride;
  input wire [NUM_TAGS*ADDR_W-1:0] job_state_base;
  input wire [NUM_TAGS*BYTES_W-1:0] job_bytes;
  input wire [NUM_TAGS-1:0] job_adagrad;
  input wire [NUM_TAGS*TABLE_W-1:0] job_table;
  input wire [NUM_TAGS*VER_W-1:0] job_version;

  // QUEUE LEVELS FOR ADMISSION
  output reg [1:0] ad_pending;
  output wire [NUM_PORTS*(REQ_ADDR_W+1)-1:0] rd_level;
  output wire [INV_ADDR_W:0] inv_level;

  // ROW RECORD
  output reg ad2_valid_q;
  output reg [ENTRY_W-1:0] ad2_entry_q;
  output reg [ADDR_W-1:0] ad2_addr_q;
  output reg [ADDR_W-1:0] ad2_state_addr_q;

  // UPDATE ORDER
  output wire [NUM_PORTS-1:0] ord_valid;
  output wire [NUM_PORTS*ENTRY_W-1:0] ord_head;
  input wire [NUM_PORTS-1:0] ord_pop;

  // ROW AND STATE READS, PER SLICE
  output wire [NUM_PORTS-1:0] orq_valid;
  input wire [NUM_PORTS-1:0] orq_ready;
  output wire [NUM_PORTS*ADDR_W-1:0] orq_addr;
  output wire [NUM_PORTS*PIECE_BEATS_W-1:0] orq_beats;
  output wire [NUM_PORTS-1:0] orq_row_first;
  output wire [NUM_PORTS-1:0] orq_row_last;
  output wire [NUM_PORTS*TAG_W-1:0] orq_tag;
  output wire [NUM_PORTS*ENTRY_W-1:0] orq_entry;
  output wire [NUM_PORTS-1:0] orq_state;
  input wire [NUM_PORTS-1:0] odl_valid;
  input wire [NUM_PORTS*DATA_W-1:0] odl_data;
  input wire [NUM_PORTS*ENTRY_W-1:0] odl_entry;
  input wire [NUM_PORTS-1:0] odl_state;
  input wire [NUM_PORTS-1:0] odl_first;
  input wire [NUM_PORTS-1:0] odl_last;
  input wire [NUM_PORTS*6-1:0] odl_offset;
  input wire [NUM_PORTS*2-1:0] odl_resp;
  input wire [NUM_PORTS-1:0] odl_cut;

  // REGISTERED DELIVERIES
  input wire [ENTRIES*BUF_ADDR_W-1:0] ent_base;
  output reg [NUM_PORTS-1:0] dl_valid_q;
  output reg [NUM_PORTS*DATA_W-1:0] dl_data_q;
  output reg [NUM_PORTS*ENTRY_W-1:0] dl_entry_q;
  output reg [NUM_PORTS-1:0] dl_state_q;
  output reg [NUM_PORTS-1:0] dl_last_q;
  output reg [NUM_PORTS*6-1:0] dl_offset_q;
  output reg [NUM_PORTS*2-1:0] dl_resp_q;
  output reg [NUM_PORTS-1:0] dl_cut_q;
  output reg [NUM_PORTS-1:0] row_wr_en;
  output reg [NUM_PORTS*BUF_ADDR_W-1:0] row_wr_addr;
  output reg [NUM_PORTS*DATA_W-1:0] row_wr_data;

  // CACHE INVALIDATION
  output reg inv_valid;
  output reg [TABLE_W-1:0] inv_table;
  output reg [VER_W-1:0] inv_version;
  output reg [ADDR_W-1:0] inv_addr;
  output reg [BYTES_W-1:0] inv_bytes;
  output reg inv_state_valid;  // the walk also takes the line of the row's state word
  output reg [ADDR_W-1:0] inv_state_addr;
  input wire [NUM_PORTS-1:0] inv_ready;
  output wire inv_complete;
  output reg [ENTRY_W-1:0] inv_entry_q;

  // ROW FENCE
  output reg wfn_set_valid;
  output reg [ENTRY_W-1:0] wfn_set_entry;
  output reg [ADDR_W-1:0] wfn_set_addr;  // first byte of the row
  output reg [ADDR_W-1:0] wfn_set_last;  // last byte of the row
  output reg wfn_set_state_valid;  // the row has an Adagrad state word
  output reg [ADDR_W-1:0] wfn_set_state;
  input wire [NUM_PORTS*16-1:0] fnc_passed;
  input wire [NUM_PORTS*16-1:0] fnc_delivered;
  output wire [ENTRIES-1:0] fn_drained;

  genvar p;
  integer                   i;

  // ADDRESS STAGES
  reg                       ad0_valid_q;
  reg     [    ENTRY_W-1:0] ad0_entry_q;
  reg     [      TAG_W-1:0] ad0_tag_q;
  reg     [           31:0] ad0_row_q;
  reg     [     PORT_W-1:0] ad0_port_q;
  reg                       ad1_valid_q;
  reg     [    ENTRY_W-1:0] ad1_entry_q;
  reg     [      TAG_W-1:0] ad1_tag_q;
  reg     [           31:0] ad1_row_q;
  reg     [     PORT_W-1:0] ad1_port_q;
  reg     [16+STRIDE_W-1:0] ad1_low_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Row addresses wrap at 2^48.
  reg     [16+STRIDE_W-1:0] ad1_high_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [      TAG_W-1:0] ad2_tag_q;
  reg     [     PORT_W-1:0] ad2_port_q;
  wire    [   STRIDE_W-1:0] ad0_stride = job_stride[ad0_tag_q*STRIDE_W+:STRIDE_W];

  always @(*) begin
    ad_pending = {1'b0, ad0_valid_q} + {1'b0, ad1_valid_q} + {1'b0, ad2_valid_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad0_valid_q <= 1'b0;
      ad1_valid_q <= 1'b0;
      ad2_valid_q <= 1'b0;
    end else begin
      ad0_valid_q <= start_valid;
      ad1_valid_q <= ad0_valid_q;
      ad2_valid_q <= ad1_valid_q;
    end
  end

  always @(posedge clk) begin
    ad0_entry_q <= start_entry;
    ad0_tag_q <= start_tag;
    ad0_row_q <= start_row;
    ad0_port_q <= start_port;
    ad1_entry_q <= ad0_entry_q;
    ad1_tag_q <= ad0_tag_q;
    ad1_row_q <= ad0_row_q;
    ad1_port_q <= ad0_port_q;
    ad1_low_q <= ad0_row_q[15:0] * ad0_stride;
    ad1_high_q <= ad0_row_q[31:16] * ad0_stride;
    ad2_entry_q <= ad1_entry_q;
    ad2_tag_q <= ad1_tag_q;
    ad2_port_q <= ad1_port_q;
    ad2_addr_q       <= job_base[ad1_tag_q*ADDR_W+:ADDR_W]
        + {{(ADDR_W - 16 - STRIDE_W) {1'b0}}, ad1_low_q}
        + {ad1_high_q[ADDR_W-17:0], 16'd0};
    ad2_state_addr_q <= job_state_base[ad1_tag_q*ADDR_W+:ADDR_W]
        + {{(ADDR_W - 34) {1'b0}}, ad1_row_q, 2'b00};
  end

  // READ ISSUE
  /* verilator lint_off UNUSEDSIGNAL */
  // Each order queue has a place for every entry.
  wire [NUM_PORTS-1:0] ord_room_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire [ORDER_ADDR_W:0] ord_level_unused;

      emb_opt_rd u_rd (
          .clk           (clk),
          .rst_n         (rst_n),
          .req_push      (ad2_valid_q && (ad2_port_q == p[PORT_W-1:0])),
          .req_entry     (ad2_entry_q),
          .req_tag       (ad2_tag_q),
          .req_addr      (ad2_addr_q),
          .req_bytes     (job_bytes[ad2_tag_q*BYTES_W+:BYTES_W]),
          .req_state     (job_adagrad[ad2_tag_q]),
          .req_state_addr(ad2_state_addr_q),
          .req_level     (rd_level[p*(REQ_ADDR_W+1)+:REQ_ADDR_W+1]),
          .orq_valid     (orq_valid[p]),
          .orq_ready     (orq_ready[p]),
          .orq_addr      (orq_addr[p*ADDR_W+:ADDR_W]),
          .orq_beats     (orq_beats[p*PIECE_BEATS_W+:PIECE_BEATS_W]),
          .orq_row_first (orq_row_first[p]),
          .orq_row_last  (orq_row_last[p]),
          .orq_tag       (orq_tag[p*TAG_W+:TAG_W]),
          .orq_entry     (orq_entry[p*ENTRY_W+:ENTRY_W]),
          .orq_state     (orq_state[p])
      );

      // Rows of one port are delivered in read order, so one queue per port
      // holds the order in which they are updated.
      emb_fifo #(
          .WIDTH (ENTRY_W),
          .DEPTH (ENTRIES),
          .ADDR_W(ORDER_ADDR_W)
      ) u_order (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (ad2_valid_q && (ad2_port_q == p[PORT_W-1:0])),
          .in_ready (ord_room_unused[p]),
          .in_data  (ad2_entry_q),
          .out_valid(ord_valid[p]),
          .out_ready(ord_pop[p]),
          .out_data (ord_head[p*ENTRY_W+:ENTRY_W]),
          .level    (ord_level_unused)
      );
    end
  endgenerate

  // DELIVERIES
  // Deliveries are registered, then written to the row buffer of their port.
  reg [NUM_PORTS-1:0] dl_first_q;
  reg [NUM_PORTS*BUF_ADDR_W-1:0] dl_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_valid_q <= {NUM_PORTS{1'b0}};
    end else begin
      dl_valid_q <= odl_valid;
    end
  end

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dl_count_q[p*BUF_ADDR_W+:BUF_ADDR_W] <= {BUF_ADDR_W{1'b0}};
        end else if (dl_valid_q[p] && !dl_state_q[p]) begin
          dl_count_q[p*BUF_ADDR_W+:BUF_ADDR_W] <= dl_first_q[p] ? {{(BUF_ADDR_W - 1) {1'b0}}, 1'b1}
              : dl_count_q[p*BUF_ADDR_W+:BUF_ADDR_W] + 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    dl_data_q   <= odl_data;
    dl_entry_q  <= odl_entry;
    dl_state_q  <= odl_state;
    dl_first_q  <= odl_first;
    dl_last_q   <= odl_last;
    dl_offset_q <= odl_offset;
    dl_resp_q   <= odl_resp;
    dl_cut_q    <= odl_cut;
  end

  // A row shorter than a beat may start inside it, and is moved to byte 0.
  always @(*) begin
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      row_wr_en[i] = dl_valid_q[i] && !dl_state_q[i] && (dl_resp_q[i*2+:2] == RESP_OKAY)
          && !dl_cut_q[i];
      row_wr_addr[i*BUF_ADDR_W+:BUF_ADDR_W] = ent_base[dl_entry_q[i*ENTRY_W+:ENTRY_W]*BUF_ADDR_W+:BUF_ADDR_W]
          + (dl_first_q[i] ? {BUF_ADDR_W{1'b0}} : dl_count_q[i*BUF_ADDR_W+:BUF_ADDR_W]);
      row_wr_data[i*DATA_W+:DATA_W] = dl_first_q[i]
          ? dl_data_q[i*DATA_W+:DATA_W] >> {dl_offset_q[i*6+:BEAT_SHIFT], 3'b000}
          : dl_data_q[i*DATA_W+:DATA_W];
    end
  end

  // INVALIDATION
  // The walk of an Adagrad row also takes its state word's line, because a
  // table may lie over the state words. A request drops for the one cycle
  // after it completes, so that the broadcast does not take it twice.
  wire                 invq_valid;
  wire                 invq_pop;
  wire [    INV_W-1:0] invq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Admission counts the queue level, so a push always finds room.
  wire                 invq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [NUM_PORTS-1:0] inv_got_q;
  wire [NUM_PORTS-1:0] inv_got = inv_got_q | inv_ready;
  assign inv_complete = inv_valid && (&inv_got);

  emb_fifo #(
      .WIDTH (INV_W),
      .DEPTH (INV_DEPTH),
      .ADDR_W(INV_ADDR_W)
  ) u_inv_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ad2_valid_q),
      .in_ready(invq_in_ready),
      .in_data({
        ad2_entry_q,
        job_table[ad2_tag_q*TABLE_W+:TABLE_W],
        job_version[ad2_tag_q*VER_W+:VER_W],
        ad2_addr_q,
        job_bytes[ad2_tag_q*BYTES_W+:BYTES_W],
        job_adagrad[ad2_tag_q],
        ad2_state_addr_q
      }),
      .out_valid(invq_valid),
      .out_ready(invq_pop),
      .out_data(invq_data),
      .level(inv_level)
  );

  assign invq_pop = invq_valid && !inv_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid       <= 1'b0;
      inv_table       <= {TABLE_W{1'b0}};
      inv_version     <= {VER_W{1'b0}};
      inv_addr        <= {ADDR_W{1'b0}};
      inv_bytes       <= {BYTES_W{1'b0}};
      inv_state_valid <= 1'b0;
      inv_state_addr  <= {ADDR_W{1'b0}};
      inv_entry_q     <= {ENTRY_W{1'b0}};
      inv_got_q       <= {NUM_PORTS{1'b0}};
    end else begin
      if (invq_pop) begin
        inv_valid <= 1'b1;
        {inv_entry_q, inv_table, inv_version, inv_addr, inv_bytes, inv_state_valid, inv_state_addr} <= invq_data;
        inv_got_q <= {NUM_PORTS{1'b0}};
      end else if (inv_complete) begin
        inv_valid <= 1'b0;
        inv_got_q <= {NUM_PORTS{1'b0}};
      end else if (inv_valid) begin
        inv_got_q <= inv_got;
      end
    end
  end

  // FENCE
  // The slices see a set from the next cycle. Two cycles after the set, the
  // entry joins the group whose fnc_passed snapshot is taken next.
  reg [             1:0] fn_delay_valid_q;
  reg [   2*ENTRY_W-1:0] fn_delay_entry_q;
  reg [     ENTRIES-1:0] fn_pending_q;
  reg [     ENTRIES-1:0] fn_waiting_q;
  reg                    fn_busy_q;
  reg [NUM_PORTS*16-1:0] fn_snap_q;
  reg [     ENTRIES-1:0] fn_arrive;
  reg                    fn_reached;

  always @(*) begin
    fn_arrive = {ENTRIES{1'b0}};
    if (fn_delay_valid_q[1]) begin
      fn_arrive[fn_delay_entry_q[ENTRY_W+:ENTRY_W]] = 1'b1;
    end
    fn_reached = 1'b1;
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if ((fnc_delivered[i*16+:16] - fn_snap_q[i*16+:16]) >= 16'h8000) begin
        fn_reached = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfn_set_valid    <= 1'b0;
      wfn_set_entry    <= {ENTRY_W{1'b0}};
      wfn_set_addr     <= {ADDR_W{1'b0}};
      wfn_set_last     <= {ADDR_W{1'b0}};
      wfn_set_state_valid <= 1'b0;
      wfn_set_state    <= {ADDR_W{1'b0}};
      fn_delay_valid_q <= 2'b00;
      fn_delay_entry_q <= {(2 * ENTRY_W) {1'b0}};
      fn_pending_q     <= {ENTRIES{1'b0}};
      fn_waiting_q     <= {ENTRIES{1'b0}};
      fn_busy_q        <= 1'b0;
      fn_snap_q        <= {(NUM_PORTS * 16) {1'b0}};
    end else begin
      wfn_set_valid    <= ad2_valid_q;
      wfn_set_entry    <= ad2_entry_q;
      wfn_set_addr     <= ad2_addr_q;
      wfn_set_last     <= ad2_addr_q + {{(ADDR_W - BYTES_W) {1'b0}}, job_bytes[ad2_tag_q*BYTES_W+:BYTES_W]}
          - 1'b1;
      wfn_set_state_valid <= job_adagrad[ad2_tag_q];
      wfn_set_state    <= ad2_state_addr_q;
      fn_delay_valid_q <= {fn_delay_valid_q[0], wfn_set_valid};
      fn_delay_entry_q <= {fn_delay_entry_q[0+:ENTRY_W], wfn_set_entry};
      if (!fn_busy_q) begin
        if (|(fn_pending_q | fn_arrive)) begin
          fn_busy_q    <= 1'b1;
          fn_snap_q    <= fnc_passed;
          fn_waiting_q <= fn_pending_q | fn_arrive;
          fn_pending_q <= {ENTRIES{1'b0}};
        end
      end else begin
        fn_pending_q <= fn_pending_q | fn_arrive;
        if (fn_reached) begin
          fn_busy_q    <= 1'b0;
          fn_waiting_q <= {ENTRIES{1'b0}};
        end
      end
    end
  end

  assign fn_drained = (fn_busy_q && fn_reached) ? fn_waiting_q : {ENTRIES{1'b0}};

endmodule
