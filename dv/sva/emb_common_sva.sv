// Bound checkers for the FIFO, arbiter and control read modules of rtl/common.
/* verilator lint_off DECLFILENAME */
module emb_fifo_sva #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [ADDR_W:0] level
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // REFERENCE QUEUE
  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] model_head;
  int model_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (out_valid && out_ready && model.size() != 0) void'(model.pop_front());
      if (in_valid && in_ready) model.push_back(in_data);
    end
  end

  always_comb begin
    model_size = model.size();
    model_head = (model_size != 0) ? model[0] : '0;
  end

  a_level_range :
  assert property (level <= (ADDR_W + 1)'(DEPTH));
  a_level_model :
  assert property (int'(level) == model_size);
  a_ready_not_full :
  assert property (in_ready == (level != (ADDR_W + 1)'(DEPTH)));
  a_valid_not_empty :
  assert property (out_valid == (level != 0));
  a_head_in_order :
  assert property (out_valid |-> out_data == model_head);

endmodule

module emb_rr_arb_sva #(
    parameter N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic take,
    input logic [N-1:0] grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_grant_requested :
  assert property ((grant & ~req) == '0);
  a_grant_one_hot :
  assert property ($onehot0(grant));
  a_grant_when_requested :
  assert property ((|grant) == (|req));

  // Takes that passed over a requester since it last had the grant or dropped its request.
  int wait_count[N];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) wait_count[i] <= 0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (take && grant[i])) wait_count[i] <= 0;
        else if (take) wait_count[i] <= wait_count[i] + 1;
      end
    end
  end

  for (genvar g = 0; g < N; g++) begin : g_wait
    a_bounded_wait :
    assert property (wait_count[g] < N);
  end

endmodule

module emb_crd_issue_sva #(
    parameter ADDR_W   = 48,
    parameter LEN_W    = 8,
    parameter REQ_ID_W = 6,
    parameter ID_BASE  = 0,
    parameter IDS      = 8,
    parameter ID_W     = 3,
    parameter CTX_W    = 2,
    parameter POS_W    = 5
) (
    input logic clk,
    input logic rst_n,
    input logic issue_valid,
    input logic issue_ready,
    input logic [CTX_W-1:0] issue_ctx,
    input logic [POS_W-1:0] issue_pos,
    input logic crd_req_valid,
    input logic crd_req_ready,
    input logic [ADDR_W-1:0] crd_req_addr,
    input logic [LEN_W-1:0] crd_req_len,
    input logic [REQ_ID_W-1:0] crd_req_id,
    input logic ret_valid,
    input logic ret_last,
    input logic [ID_W-1:0] ret_id,
    input logic [CTX_W-1:0] ret_ctx,
    input logic [POS_W-1:0] ret_pos,
    input logic [IDS-1:0] id_busy,
    input logic [ID_W-1:0] id_pick
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire issue_take = issue_valid && issue_ready;

  // ID OWNERSHIP
  a_issue_free_id :
  assert property (issue_take |-> !id_busy[id_pick]);
  a_ready_rule :
  assert property (issue_ready == (!(&id_busy) && (!crd_req_valid || crd_req_ready)));
  a_req_id_range :
  assert property (crd_req_valid |-> int'(crd_req_id) >= ID_BASE && int'(crd_req_id) < ID_BASE + IDS);
  a_req_id_busy :
  assert property (crd_req_valid |-> id_busy[ID_W'(crd_req_id - REQ_ID_W'(ID_BASE))]);
  a_req_stable :
  assert property (crd_req_valid && !crd_req_ready |=> crd_req_valid && $stable(
      {crd_req_addr, crd_req_len, crd_req_id}
  ));
  a_ret_busy_id :
  assert property (ret_valid |-> id_busy[ret_id]);

  // BEAT PLACEMENT
  logic [CTX_W-1:0] ctx_model[IDS];
  logic [POS_W-1:0] pos_model[IDS];
  always_ff @(posedge clk) begin
    if (ret_valid) pos_model[ret_id] <= pos_model[ret_id] + 1'b1;
    if (issue_take) begin
      ctx_model[id_pick] <= issue_ctx;
      pos_model[id_pick] <= issue_pos;
    end
  end

  a_ret_context :
  assert property (ret_valid |-> ret_ctx == ctx_model[ret_id] && ret_pos == pos_model[ret_id]);

endmodule

module emb_crd_ret_sva #(
    parameter ID_W   = 6,
    parameter DATA_W = 512
) (
    input logic clk,
    input logic rst_n,
    input logic crd_ret_valid,
    input logic [ID_W-1:0] crd_ret_id,
    input logic [DATA_W-1:0] crd_ret_data,
    input logic [1:0] crd_ret_resp,
    input logic crd_ret_last,
    input logic ret_valid,
    input logic [ID_W-1:0] ret_id,
    input logic [DATA_W-1:0] ret_data,
    input logic [1:0] ret_resp,
    input logic ret_last
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic valid_q;
  logic [ID_W+DATA_W+2:0] beat_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= crd_ret_valid;
      if (crd_ret_valid) beat_q <= {crd_ret_id, crd_ret_data, crd_ret_resp, crd_ret_last};
    end
  end

  a_beat_follows :
  assert property (ret_valid == valid_q);
  a_beat_unchanged :
  assert property (ret_valid |-> {ret_id, ret_data, ret_resp, ret_last} == beat_q);

endmodule
/* verilator lint_on DECLFILENAME */

bind emb_fifo emb_fifo_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_emb_fifo_sva (.*);

bind emb_rr_arb emb_rr_arb_sva #(.N(N)) u_emb_rr_arb_sva (.*);

bind emb_crd_issue emb_crd_issue_sva #(
    .ADDR_W  (ADDR_W),
    .LEN_W   (LEN_W),
    .REQ_ID_W(REQ_ID_W),
    .ID_BASE (ID_BASE),
    .IDS     (IDS),
    .ID_W    (ID_W),
    .CTX_W   (CTX_W),
    .POS_W   (POS_W)
) u_emb_crd_issue_sva (.*);

bind emb_crd_ret emb_crd_ret_sva #(
    .ID_W  (ID_W),
    .DATA_W(DATA_W)
) u_emb_crd_ret_sva (.*);
