// Backward expander control reads: offset, index and weight bursts and their returns.
module emb_bxp_fetch (
    clk,
    rst_n,
    job_start,
    job_cut,
    of_have,
    of_first,
    of_last,
    of_free,
    ix_have,
    ix_first,
    ix_last,
    ix_free,
    wt_have,
    wt_first,
    wt_last,
    wt_free,
    crd_req_valid,
    crd_req_ready,
    crd_req_addr,
    crd_req_len,
    crd_req_id,
    crd_ret_valid,
    crd_ret_id,
    crd_ret_data,
    crd_ret_resp,
    crd_ret_last,
    wr_en,
    wr_slot,
    wr_data,
    err_valid,
    err_code,
    fetch_busy
);

  `include "emb_defs.vh"

  localparam BADDR_W = ADDR_W - BEAT_SHIFT;
  localparam STREAMS = 3;  // offsets, indices, weights
  localparam SLOT_W = 5;
  localparam BURST_MAX = 8;
  localparam PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam PAGE_W = 12 - BEAT_SHIFT;
  localparam ID_W = 3;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_cut;
  input wire of_have;
  input wire [BADDR_W-1:0] of_first;
  input wire [BADDR_W-1:0] of_last;
  input wire [BADDR_W-1:0] of_free;
  input wire ix_have;
  input wire [BADDR_W-1:0] ix_first;
  input wire [BADDR_W-1:0] ix_last;
  input wire [BADDR_W-1:0] ix_free;
  input wire wt_have;
  input wire [BADDR_W-1:0] wt_first;
  input wire [BADDR_W-1:0] wt_last;
  input wire [BADDR_W-1:0] wt_free;

  output wire crd_req_valid;
  input wire crd_req_ready;
  output wire [ADDR_W-1:0] crd_req_addr;
  output wire [AXI_LEN_W-1:0] crd_req_len;
  output wire [CTRL_ID_W-1:0] crd_req_id;
  input wire crd_ret_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The arbiter routes IDs 48 to 55 here, so the low bits name the ID.
  input wire [CTRL_ID_W-1:0] crd_ret_id;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DATA_W-1:0] crd_ret_data;
  input wire [1:0] crd_ret_resp;
  input wire crd_ret_last;

  output reg [STREAMS-1:0] wr_en;
  output reg [SLOT_W-1:0] wr_slot;
  output reg [DATA_W-1:0] wr_data;
  output reg err_valid;
  output reg [ERR_CODE_W-1:0] err_code;
  output wire fetch_busy;

  // STREAM POINTERS
  reg [BADDR_W-1:0] fch_next[0:STREAMS-1];
  reg [STREAMS-1:0] fch_init;  // next pointer loaded for this job
  wire [BADDR_W-1:0] fch_last[0:STREAMS-1];
  wire [BADDR_W-1:0] fch_free[0:STREAMS-1];
  wire [STREAMS-1:0] fch_have = {wt_have, ix_have, of_have};
  wire [BADDR_W-1:0] fch_size[0:STREAMS-1];

  assign fch_last[0] = of_last;
  assign fch_last[1] = ix_last;
  assign fch_last[2] = wt_last;
  assign fch_free[0] = of_free;
  assign fch_free[1] = ix_free;
  assign fch_free[2] = wt_free;
  assign fch_size[0] = {{(BADDR_W - 6) {1'b0}}, 6'd16};
  assign fch_size[1] = {{(BADDR_W - 6) {1'b0}}, 6'd32};
  assign fch_size[2] = {{(BADDR_W - 6) {1'b0}}, 6'd16};

  // BURST SIZE PER STREAM
  reg [STREAMS-1:0] fch_ready;
  reg [3:0] fch_len[0:STREAMS-1];
  reg [BADDR_W-1:0] fch_avail;
  reg [BADDR_W-1:0] fch_space;
  reg [PAGE_W:0] fch_to_page;
  integer s;

  always @(*) begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      fch_avail   = fch_last[s] - fch_next[s];
      fch_space   = fch_free[s] + fch_size[s] - fch_next[s];
      fch_to_page = PAGE_BEATS[PAGE_W:0] - {1'b0, fch_next[s][PAGE_W-1:0]};
      fch_len[s]  = BURST_MAX[3:0];
      if (fch_avail < BURST_MAX - 1) fch_len[s] = fch_avail[3:0] + 4'd1;
      if (fch_space < {{(BADDR_W - 4) {1'b0}}, fch_len[s]}) fch_len[s] = fch_space[3:0];
      if (fch_to_page < {{(PAGE_W - 3) {1'b0}}, fch_len[s]}) fch_len[s] = fch_to_page[3:0];
      fch_ready[s] = fch_init[s] && fch_have[s] && !job_cut && !job_start &&
                     (fch_next[s] <= fch_last[s]) && (fch_len[s] != 4'd0);
    end
  end

  // STREAM CHOICE
  wire [STREAMS-1:0] fch_grant;
  wire fch_issue_ready;
  wire fch_take = (|fch_grant) && fch_issue_ready;
  wire [1:0] fch_pick = {fch_grant[2], fch_grant[1]};

  emb_rr_arb #(
      .N(STREAMS)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (fch_ready),
      .take (fch_take),
      .grant(fch_grant)
  );

  wire [SLOT_W-1:0] fch_pick_slot =
      (fch_pick == 2'd1) ? fch_next[1][SLOT_W-1:0] : {1'b0, fch_next[fch_pick][SLOT_W-2:0]};

  // BURSTS AND RETURNS
  wire ret_valid;
  wire [1:0] ret_stream;
  wire [SLOT_W-1:0] ret_slot;
  wire [DATA_W-1:0] ret_data;
  wire [1:0] ret_resp;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beats are placed by slot, so the end of a burst is not needed here.
  wire ret_last;
  wire [2*BXP_CTRL_IDS-1:0] id_streams;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BXP_CTRL_IDS-1:0] id_busy;

  emb_crd_issue #(
      .ADDR_W  (ADDR_W),
      .LEN_W   (AXI_LEN_W),
      .REQ_ID_W(CTRL_ID_W),
      .ID_BASE (BXP_CTRL_ID_BASE),
      .IDS     (BXP_CTRL_IDS),
      .ID_W    (ID_W),
      .CTX_W   (2),
      .POS_W   (SLOT_W),
      .DATA_W  (DATA_W)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (|fch_grant),
      .issue_ready  (fch_issue_ready),
      .issue_addr   ({fch_next[fch_pick], {BEAT_SHIFT{1'b0}}}),
      .issue_len    ({4'd0, fch_len[fch_pick] - 4'd1}),
      .issue_ctx    (fch_pick),
      .issue_pos    (fch_pick_slot),
      .crd_req_valid(crd_req_valid),
      .crd_req_ready(crd_req_ready),
      .crd_req_addr (crd_req_addr),
      .crd_req_len  (crd_req_len),
      .crd_req_id   (crd_req_id),
      .crd_ret_valid(crd_ret_valid),
      .crd_ret_id   (crd_ret_id[ID_W-1:0]),
      .crd_ret_data (crd_ret_data),
      .crd_ret_resp (crd_ret_resp),
      .crd_ret_last (crd_ret_last),
      .ret_valid    (ret_valid),
      .ret_ctx      (ret_stream),
      .ret_pos      (ret_slot),
      .ret_data     (ret_data),
      .ret_resp     (ret_resp),
      .ret_last     (ret_last),
      .id_busy      (id_busy),
      .id_ctx_all   (id_streams)
  );

  // STREAM POINTER UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_init <= {STREAMS{1'b0}};
      for (s = 0; s < STREAMS; s = s + 1) begin
        fch_next[s] <= {BADDR_W{1'b0}};
      end
    end else begin
      if (fch_take) begin
        fch_next[fch_pick] <= fch_next[fch_pick] + {{(BADDR_W - 4) {1'b0}}, fch_len[fch_pick]};
      end
      if (job_start) begin
        fch_next[0] <= of_first;
        fch_init    <= 3'b001;
      end
      if (!fch_init[1] && ix_have) begin
        fch_next[1] <= ix_first;
        fch_init[1] <= 1'b1;
      end
      if (!fch_init[2] && wt_have) begin
        fch_next[2] <= wt_first;
        fch_init[2] <= 1'b1;
      end
    end
  end

  // BEAT PLACEMENT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en     <= {STREAMS{1'b0}};
      wr_slot   <= {SLOT_W{1'b0}};
      err_valid <= 1'b0;
      err_code  <= ERR_CTRL_SLVERR;
    end else begin
      wr_en     <= {STREAMS{1'b0}};
      err_valid <= 1'b0;
      if (ret_valid) begin
        wr_en[ret_stream] <= 1'b1;
        wr_slot <= ret_slot;
        if (ret_resp[1]) begin
          err_valid <= 1'b1;
          err_code  <= ret_resp[0] ? ERR_CTRL_DECERR : ERR_CTRL_SLVERR;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ret_valid) begin
      wr_data <= ret_data;
    end
  end

  assign fetch_busy = (|id_busy) || crd_req_valid || ret_valid || (|wr_en);

endmodule
