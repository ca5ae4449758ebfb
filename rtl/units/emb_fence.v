// Row fence that holds forward rows whose start address is being written back.
module emb_fence (
    clk,
    rst_n,
    wfn_set_valid,
    wfn_set_entry,
    wfn_set_addr,
    wfn_clr_valid,
    wfn_clr_entry,
    fnc_next_addr,
    fnc_stall
);

  `include "emb_defs.vh"

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;

  input wire clk;
  input wire rst_n;

  // SET AND CLEAR FROM EMB_OPT
  input wire wfn_set_valid;
  input wire [ENTRY_W-1:0] wfn_set_entry;
  input wire [ADDR_W-1:0] wfn_set_addr;
  input wire wfn_clr_valid;
  input wire [ENTRY_W-1:0] wfn_clr_entry;

  // FORWARD ROW CHECK
  input wire [ADDR_W-1:0] fnc_next_addr;  // row start at the intake head in the next cycle
  output reg fnc_stall;

  reg [ENTRIES-1:0] fence_valid_q;
  reg [ENTRIES*ADDR_W-1:0] fence_addr_q;
  wire [ENTRIES-1:0] fence_match;

  // ENTRIES
  // The address flops of an entry load only on its set, so they need no reset.
  // A set wins over a clear of the same entry.
  wire [ENTRIES-1:0] fence_set = wfn_set_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << wfn_set_entry)
      : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] fence_clear = wfn_clr_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << wfn_clr_entry)
      : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] fence_valid_next = (fence_valid_q & ~fence_clear) | fence_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_valid_q <= {ENTRIES{1'b0}};
    end else begin
      fence_valid_q <= fence_valid_next;
    end
  end

  integer i;

  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (wfn_set_valid && (wfn_set_entry == i[ENTRY_W-1:0])) begin
        fence_addr_q[i*ADDR_W+:ADDR_W] <= wfn_set_addr;
      end
    end
  end

  // PARALLEL COMPARE
  // The next head is compared with the entries as they will be in the next
  // cycle, so the registered answer holds a row from the cycle after a set and
  // frees it in the cycle after a clear, exactly as a compare of the entry
  // flops in that cycle would.
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_match
      wire [ADDR_W-1:0] entry_addr = fence_set[e] ? wfn_set_addr : fence_addr_q[e*ADDR_W+:ADDR_W];
      assign fence_match[e] = fence_valid_next[e] && (entry_addr == fnc_next_addr);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fnc_stall <= 1'b0;
    end else begin
      fnc_stall <= |fence_match;
    end
  end

endmodule
