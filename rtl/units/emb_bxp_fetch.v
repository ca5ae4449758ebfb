// Backward expander control reads: offset, index and weight bursts of both job slots.
module emb_bxp_fetch (
    clk,
    rst_n,
    cur_slot,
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
    err_job,
    fetch_busy
);

  `include "emb_defs.vh"

  localparam BADDR_W = ADDR_W - BEAT_SHIFT;
  localparam JOBS = 2;
  localparam KINDS = 3;  // offsets, indices, weights
  localparam STREAMS = JOBS * KINDS;
  localparam SLOT_W = 5;
  localparam CTX_W = 3;  // job slot, stream kind
  localparam BURST_MAX = 8;
  localparam PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam PAGE_W = 12 - BEAT_SHIFT;
  localparam ID_W = 3;

  input wire clk;
  input wire rst_n;
  input wire cur_slot;
  input wire [JOBS-1:0] job_start;
  input wire [JOBS-1:0] job_cut;
  input wire [JOBS-1:0] of_have;
  input wire [JOBS*BADDR_W-1:0] of_first;
  input wire [JOBS*BADDR_W-1:0] of_last;
  input wire [JOBS*BADDR_W-1:0] of_free;
  input wire [JOBS-1:0] ix_have;
  input wire [JOBS*BADDR_W-1:0] ix_first;
  input wire [JOBS*BADDR_W-1:0] ix_last;
  input wire [JOBS*BADDR_W-1:0] ix_free;
  input wire [JOBS-1:0] wt_have;
  input wire [JOBS*BADDR_W-1:0] wt_first;
  input wire [JOBS*BADDR_W-1:0] wt_last;
  input wire [JOBS*BADDR_W-1:0] wt_free;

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

  output reg [KINDS-1:0] wr_en;
  output reg [SLOT_W:0] wr_slot;  // job slot above the ring slot
  output reg [DATA_W-1:0] wr_data;
  output reg err_valid;
  output reg [ERR_CODE_W-1:0] err_code;
  output reg err_job;
  output wire [JOBS-1:0] fetch_busy;

  // STREAM POINTERS
  // Stream j * KINDS + k is kind k of job slot j.
  reg [BADDR_W-1:0] fch_next[0:STREAMS-1];
  reg [STREAMS-1:0] fch_init;  // next pointer loaded for this job
  wire [BADDR_W-1:0] fch_last[0:STREAMS-1];
  wire [BADDR_W-1:0] fch_free[0:STREAMS-1];
  wire [BADDR_W-1:0] fch_size[0:STREAMS-1];
  wire [STREAMS-1:0] fch_have;
  wire [STREAMS-1:0] fch_stop;

  genvar g;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_job
      assign fch_last[g*KINDS+0] = of_last[g*BADDR_W+:BADDR_W];
      assign fch_last[g*KINDS+1] = ix_last[g*BADDR_W+:BADDR_W];
      assign fch_last[g*KINDS+2] = wt_last[g*BADDR_W+:BADDR_W];
      assign fch_free[g*KINDS+0] = of_free[g*BADDR_W+:BADDR_W];
      assign fch_free[g*KINDS+1] = ix_free[g*BADDR_W+:BADDR_W];
      assign fch_free[g*KINDS+2] = wt_free[g*BADDR_W+:BADDR_W];
      assign fch_size[g*KINDS+0] = {{(BADDR_W - 6) {1'b0}}, 6'd16};
      assign fch_size[g*KINDS+1] = {{(BADDR_W - 6) {1'b0}}, 6'd32};
      assign fch_size[g*KINDS+2] = {{(BADDR_W - 6) {1'b0}}, 6'd16};
      assign fch_have[g*KINDS+:KINDS] = {wt_have[g], ix_have[g], of_have[g]};
      assign fch_stop[g*KINDS+:KINDS] = {KINDS{job_cut[g] || job_start[g]}};
    end
  endgenerate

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
      fch_ready[s] = fch_init[s] && fch_have[s] && !fch_stop[s] &&
                     (fch_next[s] <= fch_last[s]) && (fch_len[s] != 4'd0);
    end
  end

  // STREAM CHOICE
  // The job being expanded goes first, and the next job's streams fill the turns it leaves.
  wire [STREAMS-1:0] fch_cur_mask = cur_slot ? {{KINDS{1'b1}}, {KINDS{1'b0}}} :
                                               {{KINDS{1'b0}}, {KINDS{1'b1}}};
  wire [STREAMS-1:0] fch_ready_cur = fch_ready & fch_cur_mask;
  wire [STREAMS-1:0] fch_req = (|fch_ready_cur) ? fch_ready_cur : fch_ready;
  wire [STREAMS-1:0] fch_grant;
  wire fch_issue_ready;
  wire fch_take = (|fch_grant) && fch_issue_ready;
  wire fch_pick_job = |fch_grant[2*KINDS-1:KINDS];
  wire [1:0] fch_pick_kind = {fch_grant[2] | fch_grant[5], fch_grant[1] | fch_grant[4]};
  wire [2:0] fch_pick = fch_pick_job ? {1'b0, fch_pick_kind} + 3'd3 : {1'b0, fch_pick_kind};

  emb_rr_arb #(
      .N(STREAMS)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (fch_req),
      .take (fch_take),
      .grant(fch_grant)
  );

  wire [SLOT_W-1:0] fch_pick_slot =
      (fch_pick_kind == 2'd1) ? fch_next[fch_pick][SLOT_W-1:0] :
                                {1'b0, fch_next[fch_pick][SLOT_W-2:0]};

  // BURSTS AND RETURNS
  wire ret_valid;
  wire [CTX_W-1:0] ret_ctx;
  wire [SLOT_W-1:0] ret_slot;
  wire [DATA_W-1:0] ret_data;
  wire [1:0] ret_resp;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beats are placed by slot, so the end of a burst is not needed here.
  wire ret_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX_W*BXP_CTRL_IDS-1:0] id_ctx;
  wire [BXP_CTRL_IDS-1:0] id_busy;

  emb_crd_issue #(
      .ADDR_W  (ADDR_W),
      .LEN_W   (AXI_LEN_W),
      .REQ_ID_W(CTRL_ID_W),
      .ID_BASE (BXP_CTRL_ID_BASE),
      .IDS     (BXP_CTRL_IDS),
      .ID_W    (ID_W),
      .CTX_W   (CTX_W),
      .POS_W   (SLOT_W),
      .DATA_W  (DATA_W)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (|fch_grant),
      .issue_ready  (fch_issue_ready),
      .issue_addr   ({fch_next[fch_pick], {BEAT_SHIFT{1'b0}}}),
      .issue_len    ({4'd0, fch_len[fch_pick] - 4'd1}),
      .issue_ctx    ({fch_pick_job, fch_pick_kind}),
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
      .ret_ctx      (ret_ctx),
      .ret_pos      (ret_slot),
      .ret_data     (ret_data),
      .ret_resp     (ret_resp),
      .ret_last     (ret_last),
      .id_busy      (id_busy),
      .id_ctx_all   (id_ctx)
  );

  // STREAM POINTER UPDATE
  integer j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < STREAMS; s = s + 1) begin
        fch_next[s] <= {BADDR_W{1'b0}};
      end
      for (j = 0; j < JOBS; j = j + 1) begin
        fch_init[j*KINDS+:KINDS] <= {KINDS{1'b0}};
      end
    end else begin
      if (fch_take) begin
        fch_next[fch_pick] <= fch_next[fch_pick] + {{(BADDR_W - 4) {1'b0}}, fch_len[fch_pick]};
      end
      for (j = 0; j < JOBS; j = j + 1) begin
        if (job_start[j]) begin
          fch_next[j*KINDS]        <= of_first[j*BADDR_W+:BADDR_W];
          fch_init[j*KINDS+:KINDS] <= 3'b001;
        end
        if (!fch_init[j*KINDS+1] && ix_have[j]) begin
          fch_next[j*KINDS+1] <= ix_first[j*BADDR_W+:BADDR_W];
          fch_init[j*KINDS+1] <= 1'b1;
        end
        if (!fch_init[j*KINDS+2] && wt_have[j]) begin
          fch_next[j*KINDS+2] <= wt_first[j*BADDR_W+:BADDR_W];
          fch_init[j*KINDS+2] <= 1'b1;
        end
      end
    end
  end

  // BEAT PLACEMENT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en     <= {KINDS{1'b0}};
      wr_slot   <= {(SLOT_W + 1) {1'b0}};
      err_valid <= 1'b0;
      err_code  <= ERR_CTRL_SLVERR;
      err_job   <= 1'b0;
    end else begin
      wr_en     <= {KINDS{1'b0}};
      err_valid <= 1'b0;
      if (ret_valid) begin
        wr_en[ret_ctx[1:0]] <= 1'b1;
        wr_slot <= {ret_ctx[2], ret_slot};
        err_job <= ret_ctx[2];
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

  // BUSY PER JOB SLOT
  reg [JOBS-1:0] id_job_busy;
  integer i;

  always @(*) begin
    id_job_busy = {JOBS{1'b0}};
    for (i = 0; i < BXP_CTRL_IDS; i = i + 1) begin
      if (id_busy[i]) id_job_busy[id_ctx[i*CTX_W+2]] = 1'b1;
    end
  end

  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_busy
      assign fetch_busy[g] = id_job_busy[g] || (ret_valid && (ret_ctx[2] == g)) ||
                             ((|wr_en) && (wr_slot[SLOT_W] == g));
    end
  endgenerate

endmodule
