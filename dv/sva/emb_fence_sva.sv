// Bound checker for emb_fence.
module emb_fence_sva (
    input logic clk,
    input logic rst_n,
    input logic wfn_set_valid,
    input logic [5:0] wfn_set_entry,
    input logic [47:0] wfn_set_addr,
    input logic [47:0] wfn_set_last,
    input logic wfn_set_state_valid,
    input logic [47:0] wfn_set_state,
    input logic wfn_clr_valid,
    input logic [5:0] wfn_clr_entry,
    input logic [47:0] fnc_next_addr,
    input logic [47:0] fnc_next_last,
    input logic fnc_stall
);

  localparam int ENTRIES = 64;
  localparam int SECTOR_SHIFT = 6;  // a fill installs whole 64-byte sectors

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ENTRY MODEL
  // Each entry holds the byte bounds of the row being written and its state word,
  // loaded by a set and dropped by a clear.
  logic [ENTRIES-1:0] live_q;
  logic [47:0] first_q[ENTRIES];
  logic [47:0] last_q[ENTRIES];
  logic state_valid_q[ENTRIES];
  logic [47:0] state_q[ENTRIES];
  logic [47:0] next_addr_q;
  logic [47:0] next_last_q;
  logic past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= '0;
      next_addr_q  <= '0;
      next_last_q  <= '0;
      past_valid_q <= 1'b0;
    end else begin
      if (wfn_clr_valid) live_q[wfn_clr_entry] <= 1'b0;
      if (wfn_set_valid) begin
        live_q[wfn_set_entry]        <= 1'b1;
        first_q[wfn_set_entry]       <= wfn_set_addr;
        last_q[wfn_set_entry]        <= wfn_set_last;
        state_valid_q[wfn_set_entry] <= wfn_set_state_valid;
        state_q[wfn_set_entry]       <= wfn_set_state;
      end
      next_addr_q  <= fnc_next_addr;
      next_last_q  <= fnc_next_last;
      past_valid_q <= 1'b1;
    end
  end

  // HOLD RULE
  // A row is held when one of its sectors is a sector of a live entry's row, or
  // holds that entry's state word, whatever table either is read through.
  function automatic logic [47:0] sector(input logic [47:0] addr);
    return addr >> SECTOR_SHIFT;
  endfunction

  function automatic logic row_meets(input int e, input logic [47:0] first, input logic [47:0] last);
    return sector(first) <= sector(last_q[e]) && sector(first_q[e]) <= sector(last);
  endfunction

  function automatic logic state_meets(input int e, input logic [47:0] first, input logic [47:0] last);
    return state_valid_q[e] && sector(first) <= sector(state_q[e]) && sector(state_q[e]) <= sector(last);
  endfunction

  logic stall_model;
  logic by_row;
  logic by_state;
  logic by_start;
  always_comb begin
    by_row   = 1'b0;
    by_state = 1'b0;
    by_start = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (live_q[e]) begin
        if (row_meets(e, next_addr_q, next_last_q)) by_row = 1'b1;
        if (state_meets(e, next_addr_q, next_last_q)) by_state = 1'b1;
        if (sector(first_q[e]) == sector(next_addr_q)) by_start = 1'b1;
      end
    end
    stall_model = by_row || by_state;
  end

  // REGISTERED ANSWER
  // The answer in a cycle is the rule applied to the row sent in the cycle
  // before and the entries with that cycle's set and clear applied.
  a_stall_matches_entries :
  assert property (past_valid_q |-> fnc_stall == stall_model);
  a_set_clear_apart :
  assert property (wfn_set_valid && wfn_clr_valid |-> wfn_set_entry != wfn_clr_entry);
  a_set_bounds_ordered :
  assert property (wfn_set_valid |-> wfn_set_addr <= wfn_set_last);

  c_held_by_range :
  cover property (past_valid_q && fnc_stall && by_row && !by_start);
  c_held_by_state :
  cover property (past_valid_q && fnc_stall && by_state && !by_row);

endmodule

bind emb_fence emb_fence_sva u_emb_fence_sva (
    .clk(clk),
    .rst_n(rst_n),
    .wfn_set_valid(wfn_set_valid),
    .wfn_set_entry(wfn_set_entry),
    .wfn_set_addr(wfn_set_addr),
    .wfn_set_last(wfn_set_last),
    .wfn_set_state_valid(wfn_set_state_valid),
    .wfn_set_state(wfn_set_state),
    .wfn_clr_valid(wfn_clr_valid),
    .wfn_clr_entry(wfn_clr_entry),
    .fnc_next_addr(fnc_next_addr),
    .fnc_next_last(fnc_next_last),
    .fnc_stall(fnc_stall)
);
