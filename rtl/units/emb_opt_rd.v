// Row and state read issue of the optimizer to one port slice.
module emb_opt_rd (
    clk,
    rst_n,
    req_push,
    req_entry,
    req_tag,
    req_addr,
    req_bytes,
    req_state,
    req_state_addr,
    req_level,
    orq_valid,
    orq_ready,
    orq_addr,
    orq_beats,
    orq_row_first,
    orq_row_last,
    orq_tag,
    orq_entry,
    orq_state
);

  `include "emb_defs.vh"

  localparam ENTRY_W = 6;
  localparam BYTES_W = 13;
  localparam REQ_DEPTH = 8;
  localparam REQ_ADDR_W = 3;
  localparam REQ_W = ENTRY_W + TAG_W + ADDR_W + BYTES_W + 1 + ADDR_W;
  localparam [BYTES_W-1:0] LINE_SIZE = LINE_BYTES;

  input wire clk;
  input wire rst_n;

  // ROWS TO READ
  input wire req_push;
  input wire [ENTRY_W-1:0] req_entry;
  input wire [TAG_W-1:0] req_tag;
  input wire [ADDR_W-1:0] req_addr;
  input wire [BYTES_W-1:0] req_bytes;
  input wire req_state;
  input wire [ADDR_W-1:0] req_state_addr;
  output wire [REQ_ADDR_W:0] req_level;

  // SLICE READ REQUESTS
  output wire orq_valid;
  input wire orq_ready;
  output wire [ADDR_W-1:0] orq_addr;
  output wire [PIECE_BEATS_W-1:0] orq_beats;
  output wire orq_row_first;
  output wire orq_row_last;
  output wire [TAG_W-1:0] orq_tag;
  output wire [ENTRY_W-1:0] orq_entry;
  output wire orq_state;

  // REQUEST QUEUE
  wire               rq_valid;
  wire               rq_pop;
  wire [  REQ_W-1:0] rq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Admission counts the queue level itself, so a push always finds room.
  wire               rq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] rq_entry;
  wire [  TAG_W-1:0] rq_tag;
  wire [ ADDR_W-1:0] rq_addr;
  wire [BYTES_W-1:0] rq_bytes;
  wire               rq_state;
  wire [ ADDR_W-1:0] rq_state_addr;

  emb_fifo #(
      .WIDTH (REQ_W),
      .DEPTH (REQ_DEPTH),
      .ADDR_W(REQ_ADDR_W)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (rq_in_ready),
      .in_data  ({req_entry, req_tag, req_addr, req_bytes, req_state, req_state_addr}),
      .out_valid(rq_valid),
      .out_ready(rq_pop),
      .out_data (rq_data),
      .level    (req_level)
  );

  assign {rq_entry, rq_tag, rq_addr, rq_bytes, rq_state, rq_state_addr} = rq_data;

  // PIECE SEQUENCER
  // The state word goes first, so the slice delivers it before the row.
  reg seq_busy_q;
  reg seq_state_q;  // the state read is next
  reg seq_first_q;
  reg [ADDR_W-1:0] seq_addr_q;
  reg [BYTES_W-1:0] seq_rest_q;
  reg [ENTRY_W-1:0] seq_entry_q;
  reg [TAG_W-1:0] seq_tag_q;
  reg [ADDR_W-1:0] seq_state_addr_q;

  wire [BYTES_W-1:0] line_room = LINE_SIZE - {{(BYTES_W - 8) {1'b0}}, seq_addr_q[7:0]};
  wire piece_last = (seq_rest_q <= line_room);
  wire [BYTES_W-1:0] piece_bytes = piece_last ? seq_rest_q : line_room;
  wire [   BYTES_W-1:0] piece_span = {{(BYTES_W - BEAT_SHIFT) {1'b0}}, seq_addr_q[BEAT_SHIFT-1:0]}
      + piece_bytes + (BEAT_BYTES[BYTES_W-1:0] - 1'b1);
  /* verilator lint_off UNUSEDSIGNAL */
  // A piece spans at most one line.
  wire [BYTES_W-1:0] piece_beats = piece_span >> BEAT_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire seq_fire = seq_busy_q && orq_ready;
  wire seq_done = seq_fire && !seq_state_q && piece_last;

  assign rq_pop = rq_valid && (!seq_busy_q || seq_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy_q       <= 1'b0;
      seq_state_q      <= 1'b0;
      seq_first_q      <= 1'b0;
      seq_addr_q       <= {ADDR_W{1'b0}};
      seq_rest_q       <= {BYTES_W{1'b0}};
      seq_entry_q      <= {ENTRY_W{1'b0}};
      seq_tag_q        <= {TAG_W{1'b0}};
      seq_state_addr_q <= {ADDR_W{1'b0}};
    end else if (rq_pop) begin
      seq_busy_q       <= 1'b1;
      seq_state_q      <= rq_state;
      seq_first_q      <= 1'b1;
      seq_addr_q       <= rq_addr;
      seq_rest_q       <= rq_bytes;
      seq_entry_q      <= rq_entry;
      seq_tag_q        <= rq_tag;
      seq_state_addr_q <= rq_state_addr;
    end else if (seq_done) begin
      seq_busy_q <= 1'b0;
    end else if (seq_fire && seq_state_q) begin
      seq_state_q <= 1'b0;
    end else if (seq_fire) begin
      seq_first_q <= 1'b0;
      seq_addr_q  <= seq_addr_q + {{(ADDR_W - BYTES_W) {1'b0}}, piece_bytes};
      seq_rest_q  <= seq_rest_q - piece_bytes;
    end
  end

  assign orq_valid = seq_busy_q;
  assign orq_addr = seq_state_q ? seq_state_addr_q : seq_addr_q;
  assign orq_beats     = seq_state_q ? {{(PIECE_BEATS_W - 1) {1'b0}}, 1'b1} : piece_beats[PIECE_BEATS_W-1:0];
  assign orq_row_first = seq_state_q || seq_first_q;
  assign orq_row_last = seq_state_q || piece_last;
  assign orq_tag = seq_tag_q;
  assign orq_entry = seq_entry_q;
  assign orq_state = seq_state_q;

endmodule
