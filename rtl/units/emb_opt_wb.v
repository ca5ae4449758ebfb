// Adagrad step, update order and write-back of the optimizer.
module emb_opt_wb (
    clk,
    rst_n,
    admit,
    free_entry,
    hdr_sumsq,
    rec_wr_en,
    rec_wr_entry,
    rec_wr_addr,
    rec_wr_state_addr,
    job_lr,
    job_eps,
    job_inv_dim,
    job_fmt,
    job_gbeats,
    job_bytes,
    job_adagrad,
    job_ready,
    cq_cancel,
    ent_tag,
    ent_base,
    ent_grad,
    ent_row,
    ent_step_pend,
    ent_step,
    ent_rerr,
    ent_cut,
    ent_inv,
    ent_drained,
    dl_valid,
    dl_data,
    dl_entry,
    dl_state,
    dl_offset,
    ord_valid,
    ord_head,
    ord_pop,
    st_pick,
    st_out_valid,
    st_out_entry,
    sel_take,
    sel_entry,
    sel_log,
    grad_write,
    grad_port,
    grad_addr,
    grad_data,
    row_wr_en,
    row_wr_addr,
    row_wr_data,
    free_valid,
    free_port,
    free_row_entry,
    upd_done_valid,
    upd_done_entry,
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
    opt_w_last
);

  `include "emb_defs.vh"

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;
  localparam BYTES_W = 13;
  localparam GBEATS_W = 8;
  localparam BUF_ADDR_W = (NUM_PORTS == 1) ? 9 : 8;
  localparam REC_W = ADDR_W + ADDR_W;

  input wire clk;
  input wire rst_n;

  // ADMISSION
  input wire admit;
  input wire [ENTRY_W-1:0] free_entry;
  input wire [31:0] hdr_sumsq;

  // ROW RECORD
  input wire rec_wr_en;
  input wire [ENTRY_W-1:0] rec_wr_entry;
  input wire [ADDR_W-1:0] rec_wr_addr;
  input wire [ADDR_W-1:0] rec_wr_state_addr;

  // JOB FIELDS
  input wire [NUM_TAGS*32-1:0] job_lr;
  input wire [NUM_TAGS*32-1:0] job_eps;
  input wire [NUM_TAGS*32-1:0] job_inv_dim;
  input wire [NUM_TAGS*FMT_W-1:0] job_fmt;
  input wire [NUM_TAGS*GBEATS_W-1:0] job_gbeats;
  input wire [NUM_TAGS*BYTES_W-1:0] job_bytes;
  input wire [NUM_TAGS-1:0] job_adagrad;
  input wire [NUM_TAGS-1:0] job_ready;
  input wire [NUM_TAGS-1:0] cq_cancel;

  // ENTRY STATE
  input wire [ENTRIES*TAG_W-1:0] ent_tag;
  input wire [ENTRIES*BUF_ADDR_W-1:0] ent_base;
  input wire [ENTRIES-1:0] ent_grad;
  input wire [ENTRIES-1:0] ent_row;
  input wire [ENTRIES-1:0] ent_step_pend;
  input wire [ENTRIES-1:0] ent_step;
  input wire [ENTRIES-1:0] ent_rerr;
  input wire [ENTRIES-1:0] ent_cut;
  input wire [ENTRIES-1:0] ent_inv;
  input wire [ENTRIES-1:0] ent_drained;

  // REGISTERED DELIVERIES
  input wire [NUM_PORTS-1:0] dl_valid;
  input wire [NUM_PORTS*DATA_W-1:0] dl_data;
  input wire [NUM_PORTS*ENTRY_W-1:0] dl_entry;
  input wire [NUM_PORTS-1:0] dl_state;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the word lane of a state delivery is read here.
  input wire [NUM_PORTS*6-1:0] dl_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  // UPDATE ORDER
  input wire [NUM_PORTS-1:0] ord_valid;
  input wire [NUM_PORTS*ENTRY_W-1:0] ord_head;
  output wire [NUM_PORTS-1:0] ord_pop;

  // ENTRY EVENTS
  output reg [ENTRY_W-1:0] st_pick;
  output wire st_out_valid;
  output wire [ENTRY_W-1:0] st_out_entry;
  output reg sel_take;
  output reg [ENTRY_W-1:0] sel_entry;
  output wire sel_log;

  // BUFFER WRITES AND FREES
  input wire grad_write;
  input wire [PORT_W-1:0] grad_port;
  input wire [BUF_ADDR_W-1:0] grad_addr;
  input wire [DATA_W-1:0] grad_data;
  input wire [NUM_PORTS-1:0] row_wr_en;
  input wire [NUM_PORTS*BUF_ADDR_W-1:0] row_wr_addr;
  input wire [NUM_PORTS*DATA_W-1:0] row_wr_data;
  output wire free_valid;
  output wire [PORT_W-1:0] free_port;
  output wire [ENTRY_W-1:0] free_row_entry;
  output wire upd_done_valid;
  output wire [ENTRY_W-1:0] upd_done_entry;

  // WRITES THROUGH EMB_OUT
  output wire [NUM_PORTS-1:0] opt_aw_push;
  input wire [NUM_PORTS-1:0] opt_aw_room;
  output wire [NUM_PORTS*ADDR_W-1:0] opt_aw_addr;
  output wire [NUM_PORTS*AXI_LEN_W-1:0] opt_aw_beats_a;
  output wire [NUM_PORTS*AXI_LEN_W-1:0] opt_aw_beats_b;
  output wire [NUM_PORTS*ENTRY_W-1:0] opt_aw_entry;
  output wire [NUM_PORTS-1:0] opt_aw_final;
  output wire [NUM_PORTS-1:0] opt_w_push;
  input wire [NUM_PORTS-1:0] opt_w_room;
  output wire [NUM_PORTS*DATA_W-1:0] opt_w_data;
  output wire [NUM_PORTS*STRB_W-1:0] opt_w_strb;
  output wire [NUM_PORTS-1:0] opt_w_last;

  genvar p;
  integer             i;
  integer             k;

  // ROW RECORDS
  wire    [REC_W-1:0] rec_rd_data;
  wire    [     31:0] sumsq_rd_data;

  emb_ram_1r1w #(
      .WIDTH (REC_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_records (
      .clk    (clk),
      .wr_en  (rec_wr_en),
      .wr_addr(rec_wr_entry),
      .wr_data({rec_wr_addr, rec_wr_state_addr}),
      .rd_en  (1'b1),
      .rd_addr(sel_entry),
      .rd_data(rec_rd_data)
  );

  emb_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_sumsq (
      .clk    (clk),
      .wr_en  (admit),
      .wr_addr(free_entry),
      .wr_data(hdr_sumsq),
      .rd_en  (1'b1),
      .rd_addr(st_pick),
      .rd_data(sumsq_rd_data)
  );

  // STATE WORDS
  // Each word is taken from its byte offset in the delivered beat.
  reg  [  ENTRIES*32-1:0] ent_state_value_q;
  wire [NUM_PORTS*32-1:0] state_word;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_state_word
      wire [DATA_W/32-1:0] lane_sel = {{(DATA_W / 32 - 1) {1'b0}}, 1'b1}
          << dl_offset[p*6+2+:BEAT_SHIFT-2];
      reg [31:0] word;
      always @(*) begin
        word = 32'd0;
        for (i = 0; i < DATA_W / 32; i = i + 1) begin
          if (lane_sel[i]) word = dl_data[p*DATA_W+i*32+:32];
        end
      end
      assign state_word[p*32+:32] = word;
    end
  endgenerate

  always @(posedge clk) begin
    for (k = 0; k < NUM_PORTS; k = k + 1) begin
      if (dl_valid[k] && dl_state[k]) begin
        ent_state_value_q[dl_entry[k*ENTRY_W+:ENTRY_W]*32+:32] <= state_word[k*32+:32];
      end
    end
  end

  // ADAGRAD STEP
  // The step size of a row is computed as soon as its state word arrives,
  // one row per cycle, so it is ready when the row itself is delivered.
  reg                st_valid_q;
  reg  [ENTRY_W-1:0] st_entry_q;
  reg  [  TAG_W-1:0] st_tag_q;
  reg  [       31:0] st_state_q;
  wire [       31:0] st_out_coef;
  wire [       31:0] st_out_state;
  wire [       63:0] step_rd_data;

  always @(*) begin
    st_pick = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (ent_step_pend[i]) st_pick = i[ENTRY_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= 1'b0;
    end else begin
      st_valid_q <= |ent_step_pend;
    end
  end

  always @(posedge clk) begin
    st_entry_q <= st_pick;
    st_tag_q   <= ent_tag[st_pick*TAG_W+:TAG_W];
    st_state_q <= ent_state_value_q[st_pick*32+:32];
  end

  emb_opt_step u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (st_valid_q),
      .in_entry  (st_entry_q),
      .in_state  (st_state_q),
      .in_sumsq  (sumsq_rd_data),
      .in_inv_dim(job_inv_dim[st_tag_q*32+:32]),
      .in_eps    (job_eps[st_tag_q*32+:32]),
      .in_lr     (job_lr[st_tag_q*32+:32]),
      .out_valid (st_out_valid),
      .out_entry (st_out_entry),
      .out_coef  (st_out_coef),
      .out_state (st_out_state)
  );

  emb_ram_1r1w #(
      .WIDTH (64),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_steps (
      .clk    (clk),
      .wr_en  (st_out_valid),
      .wr_addr(st_out_entry),
      .wr_data({st_out_coef, st_out_state}),
      .rd_en  (1'b1),
      .rd_addr(sel_entry),
      .rd_data(step_rd_data)
  );

  // UPDATE ORDER
  // The head row of each port goes to the update path once its reads, its
  // gradient, its invalidation and its fence wait are complete.
  wire [NUM_PORTS-1:0] sel_request;
  wire [NUM_PORTS-1:0] sel_grant;
  wire                 upd_room;
  reg  [   PORT_W-1:0] sel_port;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_head
      wire [ENTRY_W-1:0] head = ord_head[p*ENTRY_W+:ENTRY_W];
      wire [  TAG_W-1:0] head_tag = ent_tag[head*TAG_W+:TAG_W];
      assign sel_request[p] = ord_valid[p] && ent_row[head] && ent_grad[head]
          && (ent_step[head] || !job_adagrad[head_tag]) && ent_inv[head]
          && ent_drained[head] && job_ready[head_tag];
    end
  endgenerate

  generate
    if (NUM_PORTS > 1) begin : g_sel_arb
      emb_rr_arb #(
          .N(NUM_PORTS)
      ) u_sel_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (sel_request),
          .take (upd_room),
          .grant(sel_grant)
      );
    end else begin : g_sel_single
      assign sel_grant = sel_request;
    end
  endgenerate

  always @(*) begin
    sel_take  = upd_room && (|sel_request);
    sel_port  = {PORT_W{1'b0}};
    sel_entry = ord_head[0+:ENTRY_W];
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (sel_grant[i]) begin
        sel_port  = i[PORT_W-1:0];
        sel_entry = ord_head[i*ENTRY_W+:ENTRY_W];
      end
    end
  end

  assign ord_pop = sel_take ? sel_grant : {NUM_PORTS{1'b0}};

  wire [TAG_W-1:0] sel_tag = ent_tag[sel_entry*TAG_W+:TAG_W];
  wire sel_discard = ent_rerr[sel_entry] || ent_cut[sel_entry] || cq_cancel[sel_tag];
  assign sel_log = ent_rerr[sel_entry] && !ent_cut[sel_entry] && !cq_cancel[sel_tag];

  // UPDATE ISSUE
  reg is_valid_q;
  reg [ENTRY_W-1:0] is_entry_q;
  reg [PORT_W-1:0] is_port_q;
  reg [TAG_W-1:0] is_tag_q;
  reg is_discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_valid_q <= 1'b0;
    end else begin
      is_valid_q <= sel_take;
    end
  end

  always @(posedge clk) begin
    is_entry_q   <= sel_entry;
    is_port_q    <= sel_port;
    is_tag_q     <= sel_tag;
    is_discard_q <= sel_discard;
  end

  wire [ADDR_W-1:0] is_addr;
  wire [ADDR_W-1:0] is_state_addr;
  wire [31:0] is_step;
  wire [31:0] is_state;
  wire [31:0] is_lr = job_lr[is_tag_q*32+:32];
  wire is_adagrad = job_adagrad[is_tag_q];

  assign {is_addr, is_state_addr} = rec_rd_data;
  assign {is_step, is_state} = step_rd_data;

  emb_opt_upd #(
      .BUF_ADDR_W(BUF_ADDR_W)
  ) u_upd (
      .clk           (clk),
      .rst_n         (rst_n),
      .grad_wr_en    (grad_write),
      .grad_wr_port  (grad_port),
      .grad_wr_addr  (grad_addr),
      .grad_wr_data  (grad_data),
      .row_wr_en     (row_wr_en),
      .row_wr_addr   (row_wr_addr),
      .row_wr_data   (row_wr_data),
      .iss_valid     (is_valid_q),
      .iss_room      (upd_room),
      .iss_entry     (is_entry_q),
      .iss_port      (is_port_q),
      .iss_discard   (is_discard_q),
      .iss_adagrad   (is_adagrad),
      .iss_fmt       (job_fmt[is_tag_q*FMT_W+:FMT_W]),
      .iss_gbeats    (job_gbeats[is_tag_q*GBEATS_W+:GBEATS_W]),
      .iss_base      (ent_base[is_entry_q*BUF_ADDR_W+:BUF_ADDR_W]),
      .iss_addr      (is_addr),
      .iss_bytes     (job_bytes[is_tag_q*BYTES_W+:BYTES_W]),
      .iss_state_addr(is_state_addr),
      .iss_coef      (is_adagrad ? is_step : {!is_lr[31], is_lr[30:0]}),
      .iss_state     (is_state),
      .free_valid    (free_valid),
      .free_port     (free_port),
      .free_entry    (free_row_entry),
      .done_valid    (upd_done_valid),
      .done_entry    (upd_done_entry),
      .opt_aw_push   (opt_aw_push),
      .opt_aw_room   (opt_aw_room),
      .opt_aw_addr   (opt_aw_addr),
      .opt_aw_beats_a(opt_aw_beats_a),
      .opt_aw_beats_b(opt_aw_beats_b),
      .opt_aw_entry  (opt_aw_entry),
      .opt_aw_final  (opt_aw_final),
      .opt_w_push    (opt_w_push),
      .opt_w_room    (opt_w_room),
      .opt_w_data    (opt_w_data),
      .opt_w_strb    (opt_w_strb),
      .opt_w_last    (opt_w_last)
  );

endmodule
