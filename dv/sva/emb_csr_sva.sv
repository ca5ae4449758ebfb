// Bound assertions for emb_csr and its error log.
module emb_csr_sva (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic irq,
    input logic [1:0] apb_state_q
);

  // INITIALIZATION
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_apb_pready);
  a_irq_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !irq);
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  // APB HANDSHAKE
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> s_apb_psel && s_apb_penable);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && s_apb_psel && !s_apb_penable ##1 s_apb_psel && s_apb_penable |-> ##1 s_apb_pready);
  a_ready_single :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |=> !s_apb_pready);
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) apb_state_q != 2'd3);

endmodule

module emb_csr_log_sva #(
    parameter NUM_EV = 7
) (
    input logic clk,
    input logic rst_n,
    input logic own_ev_ready,
    input logic [NUM_EV-2:0] ext_ev_ready,
    input logic [6:0] log_count_q,
    input logic log_push,
    input logic log_pop_eff,
    input logic own_ev_valid,
    input logic [NUM_EV-2:0] ext_ev_valid
);

  // ONE EVENT PER CYCLE
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ext_ev_ready, own_ev_ready}));
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (({ext_ev_ready, own_ev_ready} & ~{ext_ev_valid, own_ev_valid}) == '0));

  // LOG LEVEL
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) log_count_q <= 7'd64);
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) log_push && (log_count_q == 7'd64) |-> log_pop_eff);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop_eff |-> log_count_q != 7'd0);

endmodule

bind emb_csr emb_csr_sva u_csr_sva (.*);
bind emb_csr_log emb_csr_log_sva #(.NUM_EV(NUM_EV)) u_csr_log_sva (.*);
