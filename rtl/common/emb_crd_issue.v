// Control read requester: request register, ID pool and per-ID beat placement.
module emb_crd_issue #(
    parameter ADDR_W   = 48,
    parameter LEN_W    = 8,
    parameter REQ_ID_W = 6,
    parameter ID_BASE  = 0,
    parameter IDS      = 8,
    parameter ID_W     = 3,
    parameter CTX_W    = 2,
    parameter POS_W    = 5,
    parameter DATA_W   = 512
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 issue_valid,
    output wire                 issue_ready,
    input  wire [   ADDR_W-1:0] issue_addr,
    input  wire [    LEN_W-1:0] issue_len,
    input  wire [    CTX_W-1:0] issue_ctx,
    input  wire [    POS_W-1:0] issue_pos,
    output reg                  crd_req_valid,
    input  wire                 crd_req_ready,
    output reg  [   ADDR_W-1:0] crd_req_addr,
    output reg  [    LEN_W-1:0] crd_req_len,
    output reg  [ REQ_ID_W-1:0] crd_req_id,
    input  wire                 crd_ret_valid,
    input  wire [     ID_W-1:0] crd_ret_id,
    input  wire [   DATA_W-1:0] crd_ret_data,
    input  wire [          1:0] crd_ret_resp,
    input  wire                 crd_ret_last,
    output wire                 ret_valid,
    output wire [    CTX_W-1:0] ret_ctx,
    output wire [    POS_W-1:0] ret_pos,
    output wire [   DATA_W-1:0] ret_data,
    output wire [          1:0] ret_resp,
    output wire                 ret_last,
    output reg  [      IDS-1:0] id_busy,
    output wire [IDS*CTX_W-1:0] id_ctx_all
);

  // LOWEST FREE ID
  reg [ID_W-1:0] id_pick;
  reg id_any;
  integer i;

  always @(*) begin
    id_pick = {ID_W{1'b0}};
    id_any  = 1'b0;
    for (i = IDS - 1; i >= 0; i = i - 1) begin
      if (!id_busy[i]) begin
        id_pick = i[ID_W-1:0];
        id_any  = 1'b1;
      end
    end
  end

  assign issue_ready = id_any && (!crd_req_valid || crd_req_ready);

  wire issue_take = issue_valid && issue_ready;

  // REQUEST REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_req_valid <= 1'b0;
      crd_req_addr  <= {ADDR_W{1'b0}};
      crd_req_len   <= {LEN_W{1'b0}};
      crd_req_id    <= {REQ_ID_W{1'b0}};
    end else begin
      if (crd_req_valid && crd_req_ready) begin
        crd_req_valid <= 1'b0;
      end
      if (issue_take) begin
        crd_req_valid <= 1'b1;
        crd_req_addr  <= issue_addr;
        crd_req_len   <= issue_len;
        crd_req_id    <= ID_BASE[REQ_ID_W-1:0] + {{(REQ_ID_W - ID_W) {1'b0}}, id_pick};
      end
    end
  end

  // RETURN REGISTER
  wire [ID_W-1:0] ret_id;

  emb_crd_ret #(
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_ret (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_ret_valid(crd_ret_valid),
      .crd_ret_id   (crd_ret_id),
      .crd_ret_data (crd_ret_data),
      .crd_ret_resp (crd_ret_resp),
      .crd_ret_last (crd_ret_last),
      .ret_valid    (ret_valid),
      .ret_id       (ret_id),
      .ret_data     (ret_data),
      .ret_resp     (ret_resp),
      .ret_last     (ret_last)
  );

  // ID TABLE
  reg [CTX_W-1:0] id_ctx[0:IDS-1];
  reg [POS_W-1:0] id_pos[0:IDS-1];

  assign ret_ctx = id_ctx[ret_id];
  assign ret_pos = id_pos[ret_id];

  genvar g;
  generate
    for (g = 0; g < IDS; g = g + 1) begin : g_ctx
      assign id_ctx_all[g*CTX_W+:CTX_W] = id_ctx[g];
    end
  endgenerate

  // A returned beat and a new burst never name the same ID, because only a free ID is issued.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy <= {IDS{1'b0}};
      for (i = 0; i < IDS; i = i + 1) begin
        id_ctx[i] <= {CTX_W{1'b0}};
        id_pos[i] <= {POS_W{1'b0}};
      end
    end else begin
      if (ret_valid) begin
        id_pos[ret_id] <= id_pos[ret_id] + 1'b1;
        if (ret_last) begin
          id_busy[ret_id] <= 1'b0;
        end
      end
      if (issue_take) begin
        id_busy[id_pick] <= 1'b1;
        id_ctx[id_pick]  <= issue_ctx;
        id_pos[id_pick]  <= issue_pos;
      end
    end
  end

endmodule
