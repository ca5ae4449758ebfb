// Formal wrapper of emb_crd_issue with an AXI read slave that returns beats of accepted requests.
module emb_crd_issue_formal #(
    parameter ADDR_W   = 2,
    parameter LEN_W    = 2,
    parameter REQ_ID_W = 3,
    parameter ID_BASE  = 2,
    parameter IDS      = 4,
    parameter ID_W     = 2,
    parameter CTX_W    = 2,
    parameter POS_W    = 3,
    parameter DATA_W   = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              issue_valid,
    input wire [ADDR_W-1:0] issue_addr,
    input wire [ LEN_W-1:0] issue_len,
    input wire [ CTX_W-1:0] issue_ctx,
    input wire [ POS_W-1:0] issue_pos,
    input wire              crd_req_ready,
    input wire              crd_ret_valid,
    input wire [  ID_W-1:0] crd_ret_id,
    input wire [DATA_W-1:0] crd_ret_data,
    input wire [       1:0] crd_ret_resp,
    input wire              crd_ret_last
);

  wire                 issue_ready;
  wire                 crd_req_valid;
  wire [   ADDR_W-1:0] crd_req_addr;
  wire [    LEN_W-1:0] crd_req_len;
  wire [ REQ_ID_W-1:0] crd_req_id;
  wire                 ret_valid;
  wire [    CTX_W-1:0] ret_ctx;
  wire [    POS_W-1:0] ret_pos;
  wire [   DATA_W-1:0] ret_data;
  wire [          1:0] ret_resp;
  wire                 ret_last;
  wire [      IDS-1:0] id_busy;
  wire [IDS*CTX_W-1:0] id_ctx_all;

  emb_crd_issue #(
      .ADDR_W  (ADDR_W),
      .LEN_W   (LEN_W),
      .REQ_ID_W(REQ_ID_W),
      .ID_BASE (ID_BASE),
      .IDS     (IDS),
      .ID_W    (ID_W),
      .CTX_W   (CTX_W),
      .POS_W   (POS_W),
      .DATA_W  (DATA_W)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (issue_valid),
      .issue_ready  (issue_ready),
      .issue_addr   (issue_addr),
      .issue_len    (issue_len),
      .issue_ctx    (issue_ctx),
      .issue_pos    (issue_pos),
      .crd_req_valid(crd_req_valid),
      .crd_req_ready(crd_req_ready),
      .crd_req_addr (crd_req_addr),
      .crd_req_len  (crd_req_len),
      .crd_req_id   (crd_req_id),
      .crd_ret_valid(crd_ret_valid),
      .crd_ret_id   (crd_ret_id),
      .crd_ret_data (crd_ret_data),
      .crd_ret_resp (crd_ret_resp),
      .crd_ret_last (crd_ret_last),
      .ret_valid    (ret_valid),
      .ret_ctx      (ret_ctx),
      .ret_pos      (ret_pos),
      .ret_data     (ret_data),
      .ret_resp     (ret_resp),
      .ret_last     (ret_last),
      .id_busy      (id_busy),
      .id_ctx_all   (id_ctx_all)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // ID MODEL
  // An ID is busy from its issue until its last beat leaves the return register.
  wire            issue_take = issue_valid && issue_ready;
  wire            req_take = crd_req_valid && crd_req_ready;
  wire [ID_W-1:0] req_local = crd_req_id - ID_BASE;
  wire [ID_W-1:0] ret_id = u_issue.ret_id;
  wire [ID_W-1:0] pick = u_issue.id_pick;
  reg  [ IDS-1:0] busy_q;
  reg  [ IDS-1:0] sent_q;  // request accepted, beats may return
  reg  [LEN_W:0]  left_q  [0:IDS-1];
  reg  [CTX_W-1:0] ctx_q  [0:IDS-1];
  reg  [POS_W-1:0] pos_q  [0:IDS-1];
  reg             req_valid_q;
  reg  [ADDR_W+LEN_W+REQ_ID_W-1:0] req_fields_q;
  integer         i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 0;
      sent_q      <= 0;
      req_valid_q <= 1'b0;
      for (i = 0; i < IDS; i = i + 1) begin
        left_q[i] <= 0;
        ctx_q[i]  <= 0;
        pos_q[i]  <= 0;
      end
    end else begin
      req_valid_q  <= crd_req_valid && !crd_req_ready;
      req_fields_q <= {crd_req_addr, crd_req_len, crd_req_id};
      if (ret_valid) begin
        pos_q[ret_id] <= pos_q[ret_id] + 1'b1;
        if (ret_last) begin
          busy_q[ret_id] <= 1'b0;
        end
      end
      if (crd_ret_valid) begin
        left_q[crd_ret_id] <= left_q[crd_ret_id] - 1'b1;
        if (crd_ret_last) begin
          sent_q[crd_ret_id] <= 1'b0;
        end
      end
      if (req_take) begin
        sent_q[req_local] <= 1'b1;
        left_q[req_local] <= crd_req_len + 1'b1;
      end
      if (issue_take) begin
        busy_q[pick] <= 1'b1;
        ctx_q[pick]  <= issue_ctx;
        pos_q[pick]  <= issue_pos;
      end
    end
  end

  // READ SLAVE
  always @(*) begin
    if (rst_n && !init_q && crd_ret_valid) begin
      assume (sent_q[crd_ret_id] && (left_q[crd_ret_id] != 0));
      assume (crd_ret_last == (left_q[crd_ret_id] == 1));
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q) begin
      assert (id_busy == busy_q);
      if (issue_take) begin
        assert (!busy_q[pick]);
      end
      assert (issue_ready == ((busy_q != {IDS{1'b1}}) && (!crd_req_valid || crd_req_ready)));
      if (crd_req_valid) begin
        assert (crd_req_id >= ID_BASE && crd_req_id < ID_BASE + IDS);
        assert (busy_q[req_local] && !sent_q[req_local]);
      end
      if (req_valid_q) begin
        assert (crd_req_valid && {crd_req_addr, crd_req_len, crd_req_id} == req_fields_q);
      end
      if (ret_valid) begin
        assert (busy_q[ret_id]);
        assert (ret_ctx == ctx_q[ret_id] && ret_pos == pos_q[ret_id]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (ret_valid && ret_last && busy_q == {IDS{1'b1}});
    end
  end

endmodule
