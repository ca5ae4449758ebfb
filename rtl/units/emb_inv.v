// Row cache invalidation broadcast for the optimizer and the output writers.
module emb_inv (
    clk,
    rst_n,
    opt_inv_valid,
    opt_inv_table,
    opt_inv_version,
    opt_inv_addr,
    opt_inv_bytes,
    opt_inv_state_valid,
    opt_inv_state_addr,
    opt_inv_ready,
    winv_valid,
    winv_addr,
    winv_bytes,
    winv_done,
    inv_valid,
    inv_any,
    inv_table,
    inv_version,
    inv_addr,
    inv_bytes,
    inv_state_valid,
    inv_state_addr,
    inv_ready
);

  `include "emb_defs.vh"

  localparam SOURCES = NUM_PORTS + 1;  // the optimizer, then one per port

  input wire clk;
  input wire rst_n;

  // OPTIMIZER REQUESTS
  input wire opt_inv_valid;
  input wire [TABLE_W-1:0] opt_inv_table;
  input wire [VER_W-1:0] opt_inv_version;
  input wire [ADDR_W-1:0] opt_inv_addr;
  input wire [BAG_BYTES_W-1:0] opt_inv_bytes;
  input wire opt_inv_state_valid;
  input wire [ADDR_W-1:0] opt_inv_state_addr;
  output wire [NUM_PORTS-1:0] opt_inv_ready;

  // WRITE REQUESTS
  input wire [NUM_PORTS-1:0] winv_valid;
  input wire [NUM_PORTS*ADDR_W-1:0] winv_addr;
  input wire [NUM_PORTS*BAG_BYTES_W-1:0] winv_bytes;
  output wire [NUM_PORTS-1:0] winv_done;

  // BROADCAST TO THE SLICES
  output reg inv_valid;
  output reg inv_any;
  output reg [TABLE_W-1:0] inv_table;
  output reg [VER_W-1:0] inv_version;
  output reg [ADDR_W-1:0] inv_addr;
  output reg [BAG_BYTES_W-1:0] inv_bytes;
  output reg inv_state_valid;  // the optimizer's walk also takes this state word's line
  output reg [ADDR_W-1:0] inv_state_addr;
  input wire [NUM_PORTS-1:0] inv_ready;

  integer p;

  reg [SOURCES-1:0] inv_src_q;  // one-hot owner of the broadcast
  reg [NUM_PORTS-1:0] inv_got_q;  // slices that have answered
  reg [NUM_PORTS-1:0] winv_done_q;
  wire [NUM_PORTS-1:0] inv_got = inv_got_q | inv_ready;
  wire inv_complete = inv_valid && (&inv_got);

  // SOURCE SELECTION
  // A port is masked in the cycle of its done pulse, when it still shows the
  // request just completed. The optimizer drops its own request in that cycle.
  wire [SOURCES-1:0] src_req = {winv_valid & ~winv_done_q, opt_inv_valid};
  wire [SOURCES-1:0] src_grant;
  wire src_take = !inv_valid && (|src_req);

  emb_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (src_req),
      .take (src_take),
      .grant(src_grant)
  );

  reg [ADDR_W-1:0] src_addr;
  reg [BAG_BYTES_W-1:0] src_bytes;

  always @(*) begin
    src_addr  = opt_inv_addr;
    src_bytes = opt_inv_bytes;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (src_grant[p+1]) begin
        src_addr  = winv_addr[p*ADDR_W+:ADDR_W];
        src_bytes = winv_bytes[p*BAG_BYTES_W+:BAG_BYTES_W];
      end
    end
  end

  // BROADCAST
  // The valid drops for at least the cycle after completion, which the slices
  // need to rearm their walk.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid       <= 1'b0;
      inv_any         <= 1'b0;
      inv_table       <= {TABLE_W{1'b0}};
      inv_version     <= {VER_W{1'b0}};
      inv_addr        <= {ADDR_W{1'b0}};
      inv_bytes       <= {BAG_BYTES_W{1'b0}};
      inv_state_valid <= 1'b0;
      inv_state_addr  <= {ADDR_W{1'b0}};
      inv_src_q       <= {SOURCES{1'b0}};
      inv_got_q       <= {NUM_PORTS{1'b0}};
      winv_done_q     <= {NUM_PORTS{1'b0}};
    end else begin
      winv_done_q <= inv_complete ? inv_src_q[SOURCES-1:1] : {NUM_PORTS{1'b0}};
      if (src_take) begin
        inv_valid       <= 1'b1;
        inv_any         <= !src_grant[0];
        inv_table       <= src_grant[0] ? opt_inv_table : {TABLE_W{1'b0}};
        inv_version     <= src_grant[0] ? opt_inv_version : {VER_W{1'b0}};
        inv_addr        <= src_addr;
        inv_bytes       <= src_bytes;
        inv_state_valid <= src_grant[0] && opt_inv_state_valid;
        inv_state_addr  <= opt_inv_state_addr;
        inv_src_q       <= src_grant;
        inv_got_q       <= {NUM_PORTS{1'b0}};
      end else if (inv_complete) begin
        inv_valid <= 1'b0;
      end else if (inv_valid) begin
        inv_got_q <= inv_got;
      end
    end
  end

  // ANSWERS
  assign opt_inv_ready = (inv_valid && inv_src_q[0]) ? inv_ready : {NUM_PORTS{1'b0}};
  assign winv_done = winv_done_q;

endmodule
