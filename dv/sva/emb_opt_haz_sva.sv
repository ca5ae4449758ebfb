// Bound checker for the hazard table of the optimizer.
module emb_opt_haz_sva #(
    parameter ENTRIES = 64,
    parameter ENTRY_W = 6,
    parameter KEY_W   = 38
) (
    input logic clk,
    input logic rst_n,
    input logic admit,
    input logic [ENTRY_W-1:0] free_entry,
    input logic start_valid,
    input logic [ENTRY_W-1:0] start_entry,
    input logic rel_take,
    input logic [ENTRY_W-1:0] rel_entry,
    input logic [KEY_W-1:0] hdr_key,
    input logic [ENTRIES-1:0] ent_valid_q,
    input logic [ENTRIES-1:0] ent_done_q,
    input logic [ENTRIES*KEY_W-1:0] ent_key_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ENTRY MODEL
  // An entry is in flight from the start of its read until it is done, and
  // carries the number of its admission.
  logic [ENTRIES-1:0] flight_q;
  longint seq_q[ENTRIES];
  longint admit_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q      <= '0;
      admit_count_q <= 0;
    end else begin
      if (rel_take) flight_q[rel_entry] <= 1'b0;
      if (start_valid) flight_q[start_entry] <= 1'b1;
      if (admit) begin
        seq_q[free_entry] <= admit_count_q;
        admit_count_q     <= admit_count_q + 1;
      end
    end
  end

  wire [KEY_W-1:0] start_key = admit ? hdr_key : ent_key_q[start_entry*KEY_W+:KEY_W];
  wire [KEY_W-1:0] rel_key = ent_key_q[rel_entry*KEY_W+:KEY_W];
  logic same_row_in_flight;
  logic older_at_launch;
  logic older_at_release;
  logic flight_invalid;

  always_comb begin
    same_row_in_flight = 1'b0;
    older_at_launch    = 1'b0;
    older_at_release   = 1'b0;
    flight_invalid     = |(flight_q & ~ent_valid_q);
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_valid_q[e] && (e != int'(start_entry)) && (ent_key_q[e*KEY_W+:KEY_W] == start_key)) begin
        if (flight_q[e] && !ent_done_q[e]) same_row_in_flight = 1'b1;
        if (!admit && (seq_q[e] < seq_q[start_entry])) older_at_launch = 1'b1;
      end
      if (ent_valid_q[e] && (e != int'(rel_entry)) && (ent_key_q[e*KEY_W+:KEY_W] == rel_key)
          && (seq_q[e] < seq_q[rel_entry])) begin
        older_at_release = 1'b1;
      end
    end
  end

  a_one_rmw_per_row :
  assert property (start_valid |-> !same_row_in_flight);
  a_chain_in_order :
  assert property (start_valid |-> !older_at_launch);
  a_release_in_order :
  assert property (rel_take |-> !older_at_release);
  a_launch_waiting :
  assert property (start_valid && !admit |-> !flight_q[start_entry]);
  a_flight_valid :
  assert property (!flight_invalid);

endmodule

bind emb_opt_haz emb_opt_haz_sva #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W),
    .KEY_W  (KEY_W)
) u_emb_opt_haz_sva (.*);
