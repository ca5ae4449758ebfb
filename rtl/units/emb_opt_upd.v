// Optimizer update path with the row buffers and the beat datapath.
module emb_opt_upd (
    clk,
    rst_n,
    grad_wr_en,
    grad_wr_port,
    grad_wr_addr,
    grad_wr_data,
    row_wr_en,
    row_wr_addr,
    row_wr_data,
    iss_valid,
    iss_room,
    iss_entry,
    iss_port,
    iss_discard,
    iss_adagrad,
    iss_fmt,
    iss_gbeats,
    iss_base,
    iss_addr,
    iss_bytes,
    iss_state_addr,
    iss_coef,
    iss_state,
    free_valid,
    free_port,
    free_entry,
    done_valid,
    done_entry,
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

  parameter BUF_ADDR_W = 8;

  localparam ENTRY_W = 6;
  localparam BYTES_W = 13;
  localparam GBEATS_W = 8;
  localparam LANES32 = DATA_W / 32;
  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  localparam SLOT_DATA_W = ENTRY_W + PORT_W + 2 + FMT_W + GBEATS_W + BUF_ADDR_W + ADDR_W + BYTES_W
      + ADDR_W + 64;
  localparam BEAT_LATENCY = 8;  // issue to the output register
  localparam OUTQ_DEPTH = 16;
  localparam OUTQ_ADDR_W = 4;
  localparam OUTQ_W = PORT_W + 1 + STRB_W + DATA_W;
  localparam REM_W = BEAT_SHIFT + 1;

  input wire clk;
  input wire rst_n;

  // BUFFER WRITES
  input wire grad_wr_en;
  input wire [PORT_W-1:0] grad_wr_port;
  input wire [BUF_ADDR_W-1:0] grad_wr_addr;
  input wire [DATA_W-1:0] grad_wr_data;
  input wire [NUM_PORTS-1:0] row_wr_en;
  input wire [NUM_PORTS*BUF_ADDR_W-1:0] row_wr_addr;
  input wire [NUM_PORTS*DATA_W-1:0] row_wr_data;

  // ROWS IN BUFFER ORDER
  input wire iss_valid;
  output wire iss_room;
  input wire [ENTRY_W-1:0] iss_entry;
  input wire [PORT_W-1:0] iss_port;
  input wire iss_discard;
  input wire iss_adagrad;
  input wire [FMT_W-1:0] iss_fmt;
  input wire [GBEATS_W-1:0] iss_gbeats;
  input wire [BUF_ADDR_W-1:0] iss_base;
  input wire [ADDR_W-1:0] iss_addr;
  input wire [BYTES_W-1:0] iss_bytes;
  input wire [ADDR_W-1:0] iss_state_addr;
  input wire [31:0] iss_coef;  // -lr for SGD, the Adagrad step otherwise
  input wire [31:0] iss_state;  // new Adagrad state

  // BUFFER RELEASE AND DISCARDS
  output reg free_valid;
  output reg [PORT_W-1:0] free_port;
  output reg [ENTRY_W-1:0] free_entry;
  output reg done_valid;
  output reg [ENTRY_W-1:0] done_entry;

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
  genvar lane;

  // SLOTS
  // Rows wait in issue order for the beat path. A slot is ready one cycle
  // after its write, so that the slot RAM read sees the new fields.
  reg  [  SLOT_W:0] slot_tail_q;
  reg  [  SLOT_W:0] slot_head_q;
  reg  [ SLOTS-1:0] slot_ready_q;
  reg               slot_written_q;
  reg  [SLOT_W-1:0] slot_written_slot_q;
  wire [  SLOT_W:0] slot_count = slot_tail_q - slot_head_q;
  wire [SLOT_W-1:0] slot_head = slot_head_q[SLOT_W-1:0];
  wire              slot_issue = iss_valid;
  wire              slot_pop;

  // A row is picked only with room for itself and for the row being issued,
  // so an issue always finds a free slot.
  assign iss_room = (slot_count < SLOTS - 2);

  // A slot written and popped in one cycle stays ready.
  wire [SLOTS-1:0] slot_written_hot = slot_written_q
      ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << slot_written_slot_q) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] slot_pop_hot = slot_pop ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << slot_head)
      : {SLOTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_tail_q         <= {(SLOT_W + 1) {1'b0}};
      slot_head_q         <= {(SLOT_W + 1) {1'b0}};
      slot_ready_q        <= {SLOTS{1'b0}};
      slot_written_q      <= 1'b0;
      slot_written_slot_q <= {SLOT_W{1'b0}};
    end else begin
      slot_written_q      <= slot_issue;
      slot_written_slot_q <= slot_tail_q[SLOT_W-1:0];
      if (slot_issue) begin
        slot_tail_q <= slot_tail_q + 1'b1;
      end
      if (slot_pop) begin
        slot_head_q <= slot_head_q + 1'b1;
      end
      slot_ready_q <= (slot_ready_q & ~slot_pop_hot) | slot_written_hot;
    end
  end

  // The read address moves to the next slot in the cycle of a pop, so the
  // next row can start in the following cycle.
  wire [SLOT_DATA_W-1:0] slot_rd_data;
  wire [SLOT_W-1:0] slot_rd_addr = slot_pop ? slot_head + 1'b1 : slot_head;

  emb_ram_1r1w #(
      .WIDTH (SLOT_DATA_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_slots (
      .clk(clk),
      .wr_en(slot_issue),
      .wr_addr(slot_tail_q[SLOT_W-1:0]),
      .wr_data({
        iss_entry,
        iss_port,
        iss_discard,
        iss_adagrad,
        iss_fmt,
        iss_gbeats,
        iss_base,
        iss_addr,
        iss_bytes,
        iss_state_addr,
        iss_coef,
        iss_state
      }),
      .rd_en(1'b1),
      .rd_addr(slot_rd_addr),
      .rd_data(slot_rd_data)
  );

  // ROW BUFFERS
  // Writes are registered once more here, enable and address once per port, because they
  // reach every macro of a buffer. A row is read at least three cycles after its last buffer
  // write, so the write can land one cycle later.
  reg  [NUM_PORTS*BUF_ADDR_W-1:0] buf_rd_grad_addr;
  reg  [NUM_PORTS*BUF_ADDR_W-1:0] buf_rd_row_addr;
  wire [    NUM_PORTS*DATA_W-1:0] buf_grad_data;
  wire [    NUM_PORTS*DATA_W-1:0] buf_row_data;
  reg  [           NUM_PORTS-1:0] grad_wr_en_q;
  reg  [NUM_PORTS*BUF_ADDR_W-1:0] grad_wr_addr_q;
  reg  [              DATA_W-1:0] grad_wr_data_q;  // shared by the ports
  reg  [           NUM_PORTS-1:0] row_wr_en_q;
  reg  [NUM_PORTS*BUF_ADDR_W-1:0] row_wr_addr_q;
  reg  [    NUM_PORTS*DATA_W-1:0] row_wr_data_q;

  always @(posedge clk) begin
    if (grad_wr_en) begin
      grad_wr_data_q <= grad_wr_data;
    end
  end

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_buf
      wire grad_wr_here = grad_wr_en && (grad_wr_port == p[PORT_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grad_wr_en_q[p] <= 1'b0;
          row_wr_en_q[p]  <= 1'b0;
        end else begin
          grad_wr_en_q[p] <= grad_wr_here;
          row_wr_en_q[p]  <= row_wr_en[p];
        end
      end

      always @(posedge clk) begin
        if (grad_wr_here) begin
          grad_wr_addr_q[p*BUF_ADDR_W+:BUF_ADDR_W] <= grad_wr_addr;
        end
        if (row_wr_en[p]) begin
          row_wr_addr_q[p*BUF_ADDR_W+:BUF_ADDR_W] <= row_wr_addr[p*BUF_ADDR_W+:BUF_ADDR_W];
          row_wr_data_q[p*DATA_W+:DATA_W]         <= row_wr_data[p*DATA_W+:DATA_W];
        end
      end

      emb_ram_1r1w #(
          .WIDTH (DATA_W),
          .DEPTH (1 << BUF_ADDR_W),
          .ADDR_W(BUF_ADDR_W)
      ) u_grad (
          .clk    (clk),
          .wr_en  (grad_wr_en_q[p]),
          .wr_addr(grad_wr_addr_q[p*BUF_ADDR_W+:BUF_ADDR_W]),
          .wr_data(grad_wr_data_q),
          .rd_en  (1'b1),
          .rd_addr(buf_rd_grad_addr[p*BUF_ADDR_W+:BUF_ADDR_W]),
          .rd_data(buf_grad_data[p*DATA_W+:DATA_W])
      );

      emb_ram_1r1w #(
          .WIDTH (DATA_W),
          .DEPTH (1 << BUF_ADDR_W),
          .ADDR_W(BUF_ADDR_W)
      ) u_row (
          .clk    (clk),
          .wr_en  (row_wr_en_q[p]),
          .wr_addr(row_wr_addr_q[p*BUF_ADDR_W+:BUF_ADDR_W]),
          .wr_data(row_wr_data_q[p*DATA_W+:DATA_W]),
          .rd_en  (1'b1),
          .rd_addr(buf_rd_row_addr[p*BUF_ADDR_W+:BUF_ADDR_W]),
          .rd_data(buf_row_data[p*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // ROW SEQUENCER
  wire [   ENTRY_W-1:0] hd_entry;
  wire [    PORT_W-1:0] hd_port;
  wire                  hd_discard;
  wire                  hd_adagrad;
  wire [     FMT_W-1:0] hd_fmt;
  wire [  GBEATS_W-1:0] hd_gbeats;
  wire [BUF_ADDR_W-1:0] hd_base;
  wire [    ADDR_W-1:0] hd_addr;
  wire [   BYTES_W-1:0] hd_bytes;
  wire [    ADDR_W-1:0] hd_state_addr;
  wire [          31:0] hd_coef;
  wire [          31:0] hd_state;
  reg  [    SLOT_W-1:0] hd_read_slot_q;  // slot whose fields the RAM holds

  assign {hd_entry, hd_port, hd_discard, hd_adagrad, hd_fmt, hd_gbeats, hd_base, hd_addr, hd_bytes,
          hd_state_addr, hd_coef, hd_state} = slot_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_read_slot_q <= {SLOT_W{1'b0}};
    end else begin
      hd_read_slot_q <= slot_rd_addr;
    end
  end

  wire hd_ready = (slot_count != {(SLOT_W + 1) {1'b0}}) && slot_ready_q[slot_head]
      && (hd_read_slot_q == slot_head);
  wire hd_fp32 = (hd_fmt == FMT_FP32);

  // Write beats and the 4 KB split of the row burst.
  wire [BEAT_SHIFT-1:0] hd_offset = hd_addr[BEAT_SHIFT-1:0];
  wire [BYTES_W-1:0] hd_span = {{(BYTES_W - BEAT_SHIFT) {1'b0}}, hd_offset} + hd_bytes
      + (BEAT_BYTES[BYTES_W-1:0] - 1'b1);
  wire [BYTES_W-1:0] hd_beats = hd_span >> BEAT_SHIFT;
  wire [12:0] hd_page_room = 13'h1000 - {1'b0, hd_addr[11:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
  wire [BYTES_W-1:0] hd_page_beats = hd_page_room >> BEAT_SHIFT;
  wire hd_split = hd_beats > hd_page_beats;
  wire [AXI_LEN_W-1:0] hd_beats_a = hd_split ? hd_page_beats[AXI_LEN_W-1:0] : hd_beats[AXI_LEN_W-1:0];
  wire [AXI_LEN_W-1:0] hd_beats_b = hd_split ? hd_beats[AXI_LEN_W-1:0] - hd_page_beats[AXI_LEN_W-1:0]
      : {AXI_LEN_W{1'b0}};

  // The first beat of a row goes in its start cycle, so the counters of an
  // idle sequencer read as the start of the head row.
  reg sq_active_q;
  reg sq_state_step_q;
  reg [GBEATS_W-1:0] sq_cycle_q;
  reg [BYTES_W-1:0] sq_rest_q;  // row bytes from the current write beat on
  reg [AXI_LEN_W-1:0] sq_wbeat_q;  // write beat within the row
  wire [OUTQ_ADDR_W:0] out_level;
  reg [OUTQ_ADDR_W:0] out_inflight_q;
  wire out_credit = ({1'b0, out_level} + {1'b0, out_inflight_q}) < (OUTQ_DEPTH - 1);
  wire hd_room = opt_aw_room[hd_port];
  wire [GBEATS_W-1:0] sq_cycle = sq_active_q ? sq_cycle_q : {GBEATS_W{1'b0}};
  wire [BYTES_W-1:0] sq_rest = sq_active_q ? sq_rest_q : hd_bytes;
  wire [AXI_LEN_W-1:0] sq_wbeat = sq_active_q ? sq_wbeat_q : {AXI_LEN_W{1'b0}};
  wire sq_last_cycle = (sq_cycle == hd_gbeats - 1'b1);

  wire sq_discard = !sq_active_q && hd_ready && hd_discard;
  wire sq_start = !sq_active_q && hd_ready && !hd_discard && hd_room && out_credit;
  wire sq_beat = sq_start || (sq_active_q && !sq_state_step_q && out_credit);
  wire sq_state = sq_active_q && sq_state_step_q && out_credit && hd_room;
  wire sq_row_end = sq_beat && sq_last_cycle && !hd_adagrad;
  wire sq_emit = sq_beat && (hd_fp32 || sq_cycle[0] || sq_last_cycle);

  assign slot_pop = sq_discard || sq_row_end || sq_state;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_active_q     <= 1'b0;
      sq_state_step_q <= 1'b0;
      sq_cycle_q      <= {GBEATS_W{1'b0}};
      sq_rest_q       <= {BYTES_W{1'b0}};
      sq_wbeat_q      <= {AXI_LEN_W{1'b0}};
    end else if (sq_row_end || sq_state) begin
      sq_active_q     <= 1'b0;
      sq_state_step_q <= 1'b0;
    end else if (sq_beat) begin
      sq_active_q <= 1'b1;
      sq_cycle_q  <= sq_cycle + 1'b1;
      if (sq_last_cycle) begin
        sq_state_step_q <= 1'b1;
      end
      sq_rest_q  <= sq_emit ? sq_rest - BEAT_BYTES[BYTES_W-1:0] : sq_rest;
      sq_wbeat_q <= sq_emit ? sq_wbeat + 1'b1 : sq_wbeat;
    end
  end

  // Buffer release, one row per cycle at most.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_port  <= {PORT_W{1'b0}};
      free_entry <= {ENTRY_W{1'b0}};
      done_valid <= 1'b0;
      done_entry <= {ENTRY_W{1'b0}};
    end else begin
      free_valid <= sq_discard || (sq_beat && sq_last_cycle);
      free_port  <= hd_port;
      free_entry <= hd_entry;
      done_valid <= sq_discard;
      done_entry <= hd_entry;
    end
  end

  // Buffer read addresses
  wire [BUF_ADDR_W-1:0] rd_grad = hd_base + {{(BUF_ADDR_W - GBEATS_W) {1'b0}}, sq_cycle};
  wire [BUF_ADDR_W-1:0] rd_row = hd_base + {{(BUF_ADDR_W - GBEATS_W) {1'b0}},
      hd_fp32 ? sq_cycle : {1'b0, sq_cycle[GBEATS_W-1:1]}};

  always @(*) begin
    buf_rd_grad_addr = {NUM_PORTS{rd_grad}};
    buf_rd_row_addr  = {NUM_PORTS{rd_row}};
  end

  // Write addresses
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_aw
      assign opt_aw_push[p] = (sq_start || sq_state) && (hd_port == p[PORT_W-1:0]);
      assign opt_aw_addr[p*ADDR_W+:ADDR_W] = sq_state
          ? {hd_state_addr[ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}}
          : {hd_addr[ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
      assign opt_aw_beats_a[p*AXI_LEN_W+:AXI_LEN_W] = sq_state ? 8'd1 : hd_beats_a;
      assign opt_aw_beats_b[p*AXI_LEN_W+:AXI_LEN_W] = sq_state ? 8'd0 : hd_beats_b;
      assign opt_aw_entry[p*ENTRY_W+:ENTRY_W] = hd_entry;
      assign opt_aw_final[p] = sq_state || !hd_adagrad;
    end
  endgenerate

  // BEAT PIPELINE
  // Control of each cycle travels beside the datapath to the output register.
  localparam CTL_W = 1 + 1 + 1 + 1 + 1 + PORT_W + FMT_W + REM_W + BEAT_SHIFT + 32;
  reg [BEAT_LATENCY*CTL_W-1:0] bp_ctl_line;
  wire [REM_W-1:0] sq_rem = (sq_rest >= BEAT_BYTES[BYTES_W-1:0]) ? BEAT_BYTES[REM_W-1:0]
      : sq_rest[REM_W-1:0];
  wire [BEAT_SHIFT-1:0] sq_shift = sq_state ? hd_state_addr[BEAT_SHIFT-1:0] : hd_offset;
  wire [REM_W-1:0] sq_bytes = sq_state ? 4 : sq_rem;
  wire sq_item = sq_beat || sq_state;
  // A row that crosses 4 KB ends its first burst early.
  wire sq_last = sq_state || (sq_beat && sq_last_cycle)
      || (sq_beat && hd_split && (sq_wbeat == hd_beats_a - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_ctl_line <= {(BEAT_LATENCY * CTL_W) {1'b0}};
    end else begin
      bp_ctl_line <= {
        bp_ctl_line[(BEAT_LATENCY-1)*CTL_W-1:0],
        sq_item,
        sq_emit || sq_state,
        sq_last,
        sq_state,
        sq_cycle[0],
        hd_port,
        hd_fmt,
        sq_bytes,
        sq_shift,
        hd_state
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_inflight_q <= {(OUTQ_ADDR_W + 1) {1'b0}};
    end else begin
      out_inflight_q <= out_inflight_q + {{OUTQ_ADDR_W{1'b0}}, sq_item}
          - {{OUTQ_ADDR_W{1'b0}}, bp_ctl_line[(BEAT_LATENCY-1)*CTL_W+CTL_W-1]};
    end
  end

  // Stage 1: buffer words
  reg [PORT_W-1:0] bp_port_s1;
  reg bp_half_s1;
  reg [FMT_W-1:0] bp_fmt_s1;
  reg [31:0] bp_coef_s1;
  always @(posedge clk) begin
    bp_port_s1 <= hd_port;
    bp_half_s1 <= sq_cycle[0];
    bp_fmt_s1  <= hd_fmt;
    bp_coef_s1 <= hd_coef;
  end

  wire [DATA_W-1:0] bp_grad_s1 = buf_grad_data[bp_port_s1*DATA_W+:DATA_W];
  wire [DATA_W-1:0] bp_row_s1 = buf_row_data[bp_port_s1*DATA_W+:DATA_W];

  // Stage 2: row elements to FP32
  reg [DATA_W-1:0] bp_grad_s2;
  reg [DATA_W-1:0] bp_row_s2;
  reg [31:0] bp_coef_s2;
  wire [DATA_W-1:0] bp_row_f32;

  generate
    for (lane = 0; lane < LANES32; lane = lane + 1) begin : g_in
      wire [15:0] half_word = bp_row_s1[(bp_half_s1?LANES32+lane : lane)*16+:16];
      wire [31:0] from_fp16;
      wire [31:0] from_bf16;
      wire [31:0] from_fp32 = bp_row_s1[lane*32+:32];

      emb_fp16_to_fp32 u_fp16 (
          .in (half_word),
          .out(from_fp16)
      );

      emb_bf16_to_fp32 u_bf16 (
          .in (half_word),
          .out(from_bf16)
      );

      assign bp_row_f32[lane*32+:32] = (bp_fmt_s1 == FMT_FP16) ? from_fp16
          : (bp_fmt_s1 == FMT_BF16) ? from_bf16 : from_fp32;
    end
  endgenerate

  always @(posedge clk) begin
    bp_grad_s2 <= bp_grad_s1;
    bp_row_s2  <= bp_row_f32;
    bp_coef_s2 <= bp_coef_s1;
  end

  // Stages 3 to 7: product, then sum
  reg  [DATA_W-1:0] bp_row_s3;
  reg  [DATA_W-1:0] bp_row_s4;
  wire [DATA_W-1:0] bp_step_s4;
  wire [DATA_W-1:0] bp_new_s7;

  always @(posedge clk) begin
    bp_row_s3 <= bp_row_s2;
    bp_row_s4 <= bp_row_s3;
  end

  generate
    for (lane = 0; lane < LANES32; lane = lane + 1) begin : g_lane
      emb_fp32_mul u_mul (
          .clk (clk),
          .en  (1'b1),
          .a   (bp_coef_s2),
          .b   (bp_grad_s2[lane*32+:32]),
          .prod(bp_step_s4[lane*32+:32])
      );

      emb_fp32_add u_add (
          .clk(clk),
          .en (1'b1),
          .a  (bp_row_s4[lane*32+:32]),
          .b  (bp_step_s4[lane*32+:32]),
          .sum(bp_new_s7[lane*32+:32])
      );
    end
  endgenerate

  // Stage 8: output format, packing and byte placement
  wire bp_item_s7;
  wire bp_emit_s7;
  wire bp_last_s7;
  wire bp_state_s7;
  wire bp_half_s7;
  wire [PORT_W-1:0] bp_port_s7;
  wire [FMT_W-1:0] bp_fmt_s7;
  wire [REM_W-1:0] bp_bytes_s7;
  wire [BEAT_SHIFT-1:0] bp_shift_s7;
  wire [31:0] bp_state_value_s7;

  assign {bp_item_s7, bp_emit_s7, bp_last_s7, bp_state_s7, bp_half_s7, bp_port_s7, bp_fmt_s7,
          bp_bytes_s7, bp_shift_s7, bp_state_value_s7} = bp_ctl_line[(BEAT_LATENCY-2)*CTL_W+:CTL_W];

  wire [DATA_W/2-1:0] bp_narrow_s7;

  generate
    for (lane = 0; lane < LANES32; lane = lane + 1) begin : g_out
      wire [15:0] to_fp16;
      wire [15:0] to_bf16;

      emb_fp32_to_fp16 u_fp16 (
          .in (bp_new_s7[lane*32+:32]),
          .out(to_fp16)
      );

      emb_fp32_to_bf16 u_bf16 (
          .in (bp_new_s7[lane*32+:32]),
          .out(to_bf16)
      );

      assign bp_narrow_s7[lane*16+:16] = (bp_fmt_s7 == FMT_BF16) ? to_bf16 : to_fp16;
    end
  endgenerate

  reg [DATA_W/2-1:0] bp_low_q;  // lower half of a 16-bit beat

  always @(posedge clk) begin
    if (bp_item_s7 && !bp_half_s7) begin
      bp_low_q <= bp_narrow_s7;
    end
  end

  wire [DATA_W-1:0] bp_packed = bp_state_s7 ? {{(DATA_W - 32) {1'b0}}, bp_state_value_s7}
      : (bp_fmt_s7 == FMT_FP32) ? bp_new_s7
      : bp_half_s7 ? {bp_narrow_s7, bp_low_q} : {{(DATA_W / 2) {1'b0}}, bp_narrow_s7};
  wire [STRB_W-1:0] bp_ones = ~({STRB_W{1'b1}} << bp_bytes_s7);
  wire [DATA_W-1:0] bp_data = bp_packed << {bp_shift_s7, 3'b000};
  wire [STRB_W-1:0] bp_strb = bp_ones << bp_shift_s7;

  // OUTPUT QUEUE
  // The words sit in a RAM whose read runs one word ahead, the read address
  // moving on in the cycle of a pop. A word written in the cycle of its read
  // is not seen yet, so the head then waits one more cycle. The credit count
  // keeps the queue from overflowing.
  reg [OUTQ_ADDR_W-1:0] out_wr_ptr_q;
  reg [OUTQ_ADDR_W-1:0] out_rd_ptr_q;
  reg [OUTQ_ADDR_W:0] out_count_q;
  reg out_fresh_q;
  // An emitted beat is always an item, so the emit flop alone drives the macro write enables.
  wire out_push = bp_emit_s7;
  wire out_pop;
  wire [OUTQ_ADDR_W-1:0] out_rd_addr = out_pop ? out_rd_ptr_q + 1'b1 : out_rd_ptr_q;
  wire out_valid = (out_count_q != {(OUTQ_ADDR_W + 1) {1'b0}}) && out_fresh_q;
  wire [OUTQ_W-1:0] out_entry;
  wire [PORT_W-1:0] out_port;
  wire out_last;
  wire [STRB_W-1:0] out_strb;
  wire [DATA_W-1:0] out_data;

  assign out_level = out_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr_q <= {OUTQ_ADDR_W{1'b0}};
      out_rd_ptr_q <= {OUTQ_ADDR_W{1'b0}};
      out_count_q  <= {(OUTQ_ADDR_W + 1) {1'b0}};
      out_fresh_q  <= 1'b0;
    end else begin
      if (out_push) begin
        out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
      end
      out_count_q <= out_count_q + {{OUTQ_ADDR_W{1'b0}}, out_push} - {{OUTQ_ADDR_W{1'b0}}, out_pop};
      out_fresh_q <= !(out_push && (out_wr_ptr_q == out_rd_addr));
    end
  end

  emb_ram_1r1w #(
      .WIDTH (OUTQ_W),
      .DEPTH (OUTQ_DEPTH),
      .ADDR_W(OUTQ_ADDR_W)
  ) u_out_queue (
      .clk    (clk),
      .wr_en  (out_push),
      .wr_addr(out_wr_ptr_q),
      .wr_data({bp_port_s7, bp_last_s7, bp_strb, bp_data}),
      .rd_en  (1'b1),
      .rd_addr(out_rd_addr),
      .rd_data(out_entry)
  );

  assign {out_port, out_last, out_strb, out_data} = out_entry;
  assign out_pop = out_valid && opt_w_room[out_port];

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_w
      assign opt_w_push[p] = out_pop && (out_port == p[PORT_W-1:0]);
      assign opt_w_data[p*DATA_W+:DATA_W] = out_data;
      assign opt_w_strb[p*STRB_W+:STRB_W] = out_strb;
      assign opt_w_last[p] = out_last;
    end
  endgenerate

endmodule
