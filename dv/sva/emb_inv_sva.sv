// Bound checker for the row cache invalidation broadcast.
module emb_inv_sva #(
    parameter P = 4,
    parameter ADDR_W = 48,
    parameter BYTES_W = 13,
    parameter TABLE_W = 6,
    parameter VER_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic opt_inv_valid,
    input logic [TABLE_W-1:0] opt_inv_table,
    input logic [VER_W-1:0] opt_inv_version,
    input logic [ADDR_W-1:0] opt_inv_addr,
    input logic [BYTES_W-1:0] opt_inv_bytes,
    input logic opt_inv_state_valid,
    input logic [ADDR_W-1:0] opt_inv_state_addr,
    input logic [P-1:0] opt_inv_ready,
    input logic [P-1:0] winv_valid,
    input logic [P*ADDR_W-1:0] winv_addr,
    input logic [P*BYTES_W-1:0] winv_bytes,
    input logic [P-1:0] winv_done,
    input logic inv_valid,
    input logic inv_any,
    input logic [TABLE_W-1:0] inv_table,
    input logic [VER_W-1:0] inv_version,
    input logic [ADDR_W-1:0] inv_addr,
    input logic [BYTES_W-1:0] inv_bytes,
    input logic inv_state_valid,
    input logic [ADDR_W-1:0] inv_state_addr,
    input logic [P-1:0] inv_ready,
    input logic [P:0] src_grant,
    input logic src_take
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // REFERENCE STATE
  // Slices that answered the broadcast, its owner, the write requests already
  // broadcast and not yet done, and whether the optimizer's request was served.
  logic [P-1:0] got_q;
  logic [P:0] owner_q;
  logic [P-1:0] sent_q;
  logic opt_served_q;
  wire all_got = &(got_q | inv_ready);
  wire complete = inv_valid && all_got;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got_q <= '0;
      owner_q <= '0;
      sent_q <= '0;
      opt_served_q <= 1'b0;
    end else begin
      if (src_take) begin
        got_q   <= '0;
        owner_q <= src_grant;
      end else if (inv_valid) begin
        got_q <= got_q | inv_ready;
      end
      if (complete && owner_q[0]) opt_served_q <= 1'b1;
      else if (!opt_inv_valid) opt_served_q <= 1'b0;
      sent_q <= (src_take ? (sent_q | src_grant[P:1]) : sent_q) & ~winv_done;
    end
  end

  // BROADCAST
  a_one_owner :
  assert property (inv_valid |-> $onehot(owner_q));
  a_take_when_idle :
  assert property (src_take |-> !inv_valid && $onehot(src_grant));
  a_hold :
  assert property (inv_valid && !all_got |=> inv_valid && $stable(
      {inv_any, inv_table, inv_version, inv_addr, inv_bytes}
  ));
  a_hold_while_valid :
  assert property (inv_valid |=> !inv_valid || $stable(
      {inv_any, inv_table, inv_version, inv_addr, inv_bytes, inv_state_valid, inv_state_addr}
  ));
  a_low_between :
  assert property (complete |=> !inv_valid);
  a_rise_from_take :
  assert property ($rose(inv_valid) |-> $past(src_take));
  a_ready_in_broadcast :
  assert property (|inv_ready |-> inv_valid);
  a_ready_once :
  assert property (inv_valid |-> (inv_ready & got_q) == '0);
  a_bytes_range :
  assert property (inv_valid |-> inv_bytes != '0 && inv_bytes <= BYTES_W'(4096));

  // OPTIMIZER REQUESTS
  a_opt_fields :
  assert property (src_take && src_grant[0] |=> !inv_any
                   && {inv_table, inv_version, inv_addr, inv_bytes, inv_state_valid, inv_state_addr}
                      == $past(
      {opt_inv_table, opt_inv_version, opt_inv_addr, opt_inv_bytes, opt_inv_state_valid, opt_inv_state_addr}
  ));
  a_state_optimizer_only :
  assert property (inv_valid && !owner_q[0] |-> !inv_state_valid);
  a_opt_once :
  assert property (src_take && src_grant[0] |-> opt_inv_valid && !opt_served_q);
  a_opt_ready_own :
  assert property (|opt_inv_ready |-> inv_valid && owner_q[0] && opt_inv_valid && opt_inv_ready == inv_ready);

  // WRITE REQUESTS
  for (genvar p = 0; p < P; p++) begin : g_port
    a_write_hold :
    assert property (winv_valid[p] && !winv_done[p] |=> winv_valid[p] && $stable(
        {winv_addr[p*ADDR_W+:ADDR_W], winv_bytes[p*BYTES_W+:BYTES_W]}
    ));
    a_write_bytes :
    assert property (winv_valid[p] |-> winv_bytes[p*BYTES_W+:BYTES_W] != '0
                     && winv_bytes[p*BYTES_W+:BYTES_W] <= BYTES_W'(4096));
    a_write_fields :
    assert property (src_take && src_grant[p+1] |=> inv_any && !inv_state_valid && {inv_addr, inv_bytes} == $past(
        {winv_addr[p*ADDR_W+:ADDR_W], winv_bytes[p*BYTES_W+:BYTES_W]}
    ));
    a_write_once :
    assert property (src_take && src_grant[p+1] |-> winv_valid[p] && !sent_q[p]);
    a_done_once :
    assert property (winv_done[p] |-> winv_valid[p] && sent_q[p] && !inv_valid);
    a_done_after_walk :
    assert property (winv_done[p] |-> $past(complete && owner_q[p+1]));
    c_write_walk :
    cover property (winv_done[p]);
  end

  a_done_one_hot :
  assert property ($onehot0(winv_done));

  // COVERAGE
  c_opt_after_write :
  cover property (src_take && src_grant[0] && (|winv_valid));
  c_back_to_back :
  cover property (complete ##2 inv_valid);
  c_state_walk :
  cover property (complete && owner_q[0] && inv_state_valid);
  c_write_after_state :
  cover property (src_take && (|src_grant[P:1]) && inv_state_valid);

endmodule

bind emb_inv emb_inv_sva #(
    .P(NUM_PORTS),
    .ADDR_W(ADDR_W),
    .BYTES_W(BAG_BYTES_W),
    .TABLE_W(TABLE_W),
    .VER_W(VER_W)
) u_emb_inv_sva (.*);
