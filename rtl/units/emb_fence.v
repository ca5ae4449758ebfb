// Row fence that holds forward rows whose sectors are being written back.
module emb_fence (
    clk,
    rst_n,
    wfn_set_valid,
    wfn_set_entry,
    wfn_set_addr,
    wfn_set_last,
    wfn_set_state_valid,
    wfn_set_state,
    wfn_clr_valid,
    wfn_clr_entry,
    fnc_next_addr,
    fnc_next_last,
    fnc_stall
);

  `include "emb_defs.vh"

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;
  localparam SEC_W = RC_SECTOR_ADDR_W;

  input wire clk;
  input wire rst_n;

  // SET AND CLEAR FROM EMB_OPT
  // A fill installs whole 64-byte sectors, so the fence compares sector
  // addresses, and the low six bits of every address are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire wfn_set_valid;
  input wire [ENTRY_W-1:0] wfn_set_entry;
  input wire [ADDR_W-1:0] wfn_set_addr;  // first byte of the updated row
  input wire [ADDR_W-1:0] wfn_set_last;  // last byte of the updated row
  input wire wfn_set_state_valid;  // the row has an Adagrad state word
  input wire [ADDR_W-1:0] wfn_set_state;  // the state word
  input wire wfn_clr_valid;
  input wire [ENTRY_W-1:0] wfn_clr_entry;

  // FORWARD ROW CHECK
  input wire [ADDR_W-1:0] fnc_next_addr;  // first byte of the row at the intake head in the next cycle
  input wire [ADDR_W-1:0] fnc_next_last;  // last byte of that row's last beat
  /* verilator lint_on UNUSEDSIGNAL */
  output reg fnc_stall;

  wire [SEC_W-1:0] set_first = wfn_set_addr[ADDR_W-1:6];
  wire [SEC_W-1:0] set_last = wfn_set_last[ADDR_W-1:6];
  wire [SEC_W-1:0] set_state = wfn_set_state[ADDR_W-1:6];
  wire [SEC_W-1:0] next_first = fnc_next_addr[ADDR_W-1:6];
  wire [SEC_W-1:0] next_last = fnc_next_last[ADDR_W-1:6];

  reg [ENTRIES-1:0] fence_valid_q;
  reg [ENTRIES*SEC_W-1:0] fence_first_q;
  reg [ENTRIES*SEC_W-1:0] fence_last_q;
  reg [ENTRIES-1:0] fence_state_valid_q;
  reg [ENTRIES*SEC_W-1:0] fence_state_q;
  wire [ENTRIES-1:0] fence_match;

  // ENTRIES
  // The sector flops of an entry load only on its set, so they need no reset.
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
        fence_first_q[i*SEC_W+:SEC_W] <= set_first;
        fence_last_q[i*SEC_W+:SEC_W]  <= set_last;
        fence_state_valid_q[i]        <= wfn_set_state_valid;
        fence_state_q[i*SEC_W+:SEC_W] <= set_state;
      end
    end
  end

  // PARALLEL COMPARE
  // The next head is compared with the entries as they will be in the next
  // cycle, so the registered answer holds a row from the cycle after a set and
  // frees it in the cycle after a clear, exactly as a compare of the entry
  // flops in that cycle would. A row is held when its sectors meet the
  // updated row's sectors or hold its state word, whatever table it is read
  // through, because a fill of any of them after the optimizer's walk would
  // install the old bytes.
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_match
      wire [SEC_W-1:0] entry_first = fence_set[e] ? set_first : fence_first_q[e*SEC_W+:SEC_W];
      wire [SEC_W-1:0] entry_last = fence_set[e] ? set_last : fence_last_q[e*SEC_W+:SEC_W];
      wire entry_state_valid = fence_set[e] ? wfn_set_state_valid : fence_state_valid_q[e];
      wire [SEC_W-1:0] entry_state = fence_set[e] ? set_state : fence_state_q[e*SEC_W+:SEC_W];
      wire row_meets = (entry_first <= next_last) && (next_first <= entry_last);
      wire state_meets = entry_state_valid && (next_first <= entry_state) && (entry_state <= next_last);
      assign fence_match[e] = fence_valid_next[e] && (row_meets || state_meets);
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
