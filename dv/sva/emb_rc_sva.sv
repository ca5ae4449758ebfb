// Bound checker for emb_rc.
module emb_rc_sva #(
    parameter HITQ = 4,
    parameter ISSQ = 12,
    parameter SETS = 32,
    parameter LINE_W = 40
) (
    input logic clk,
    input logic rst_n,
    input logic lkp_valid,
    input logic lkp_nocache,
    input logic lkp_ready,
    input logic c_look_q,
    input logic c_nocache_q,
    input logic c_inv_q,
    input logic o_hit,
    input logic o_merge,
    input logic o_alloc,
    input logic o_bypass,
    input logic o_issue,
    input logic [4:0] cred_q,
    input logic [2:0] hitq_count,
    input logic c_pres_any,
    input logic [7:0] c_pend,
    input logic [2:0] victim,
    input logic [7:0] c_mask,
    input logic live_match,
    input logic cand_covers,
    input logic bwd_blocked,
    input logic inst_take,
    input logic inv_busy_q,
    input logic inv_start,
    input logic inv_state_valid,
    input logic [LINE_W+7:0] inv_state_addr,
    input logic [LINE_W-1:0] c_line_q,
    input logic inv_ready,
    input logic sweep_wrap,
    input logic cwr_valid,
    input logic rwr_next,
    input logic fil_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // LOOKUP
  a_lookup_when_ready :
  assert property (lkp_valid |-> lkp_ready);
  a_one_outcome :
  assert property (c_look_q |-> $onehot({o_hit, o_merge, o_alloc, o_bypass}));
  a_no_outcome_idle :
  assert property (!c_look_q |-> !(o_hit || o_merge || o_alloc || o_bypass));
  a_optimizer_read_bypass :
  assert property (c_nocache_q |-> c_look_q && o_bypass);
  a_lookup_or_invalidate :
  assert property (!(c_look_q && c_inv_q));

  // RESERVED QUEUES
  a_credit_range :
  assert property (cred_q <= 5'(ISSQ));
  a_hit_room :
  assert property (o_hit |-> hitq_count < 3'(HITQ));

  // ALLOCATION RULES
  a_victim_free :
  assert property (o_alloc |-> !c_pend[victim] && c_mask[victim]);
  a_no_alloc_in_backward :
  assert property (o_alloc || o_merge |-> !bwd_blocked);
  a_merge_covered :
  assert property (o_merge |-> live_match && cand_covers);
  a_no_alloc_beside_live :
  assert property (o_alloc |-> !live_match);

  // TAG PORT
  a_no_install_in_invalidation :
  assert property (inst_take |-> !inv_busy_q && !(lkp_valid && !lkp_nocache));

  // STATE WORD LINE
  // A walk that carries a state word answers no earlier than the cycle in
  // which its C stage has the word's line.
  logic state_owed_q;
  logic [LINE_W-1:0] state_line_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_owed_q <= 1'b0;
      state_line_q <= '0;
    end else if (inv_start) begin
      state_owed_q <= inv_state_valid;
      state_line_q <= inv_state_addr[LINE_W+7:8];
    end else if (c_inv_q && c_line_q == state_line_q) begin
      state_owed_q <= 1'b0;
    end
  end

  a_state_line_walked :
  assert property (inv_ready |-> !state_owed_q || (c_inv_q && c_line_q == state_line_q));
  c_state_line_walked :
  cover property (inv_ready && $past(state_owed_q));

  // WALK ANSWER
  // The answer comes with the last line in C and no line left in T. Its clears
  // land at the end of that cycle, ahead of anything that the answer starts.
  a_answer_with_last_line :
  assert property (inv_ready |-> c_inv_q && !inv_busy_q);

  // PULSES
  a_inv_ready_pulse :
  assert property (inv_ready |=> !inv_ready);
  a_sweep_period :
  assert property (sweep_wrap |=> !sweep_wrap [* (SETS - 1)] ##1 sweep_wrap);

  // ROB WRITE PORT
  // A cache beat read in a cycle with an R beat due next would collide with it.
  logic rwr_next_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rwr_next_q <= 1'b0;
    else rwr_next_q <= rwr_next;
  end
  a_rob_port_free :
  assert property (cwr_valid |-> !rwr_next_q);
  a_fill_after_r :
  assert property (fil_valid |-> rwr_next_q);

endmodule

bind emb_rc emb_rc_sva #(
    .HITQ(RC_HITQ),
    .ISSQ(RC_ISSQ),
    .SETS(RC_SETS),
    .LINE_W(RC_LINE_ADDR_W)
) u_emb_rc_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lkp_valid(lkp_valid),
    .lkp_nocache(lkp_nocache),
    .lkp_ready(lkp_ready),
    .c_look_q(c_look_q),
    .c_nocache_q(c_nocache_q),
    .c_inv_q(c_inv_q),
    .o_hit(o_hit),
    .o_merge(o_merge),
    .o_alloc(o_alloc),
    .o_bypass(o_bypass),
    .o_issue(o_issue),
    .cred_q(cred_q),
    .hitq_count(hitq_count),
    .c_pres_any(c_pres_any),
    .c_pend(c_pend),
    .victim(victim),
    .c_mask(c_mask),
    .live_match(live_match),
    .cand_covers(cand_covers),
    .bwd_blocked(bwd_blocked),
    .inst_take(inst_take),
    .inv_busy_q(inv_busy_q),
    .inv_start(inv_start),
    .inv_state_valid(inv_state_valid),
    .inv_state_addr(inv_state_addr),
    .c_line_q(c_line_q),
    .inv_ready(inv_ready),
    .sweep_wrap(sweep_wrap),
    .cwr_valid(cwr_valid),
    .rwr_next(rwr_next),
    .fil_valid(fil_valid)
);
