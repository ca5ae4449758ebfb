// Row cache data banks, hit queue and the read job sequencer.
module emb_rc_data (
    clk,
    rst_n,
    hj_valid,
    hj_set,
    hj_way,
    hj_lbeat,
    hj_beats,
    hj_start,
    hj_row,
    hitq_count,
    rj_valid,
    rj_ready,
    rj_set,
    rj_way,
    rj_lbeat,
    rj_beats,
    rj_start,
    rj_row,
    rj_err,
    rj_resp,
    fil_valid,
    fil_set,
    fil_way,
    fil_lbeat,
    fil_data,
    rwr_next,
    ref_set,
    ref_ways,
    cwr_valid,
    cwr_addr,
    cwr_row,
    cwr_data,
    cwr_resp
);

  `include "emb_defs.vh"

  parameter ROW_W = 8;

  localparam JOB_W = RC_SET_W + RC_WAY_W + RC_LBEAT_W + PIECE_BEATS_W + ROB_ADDR_W + ROW_W + 1 + 2;
  localparam HQ_W = 3;  // log2(RC_HITQ) + 1

  input wire clk;
  input wire rst_n;

  // HIT FROM THE COMPARE STAGE
  input wire hj_valid;
  input wire [RC_SET_W-1:0] hj_set;
  input wire [RC_WAY_W-1:0] hj_way;
  input wire [RC_LBEAT_W-1:0] hj_lbeat;
  input wire [PIECE_BEATS_W-1:0] hj_beats;
  input wire [ROB_ADDR_W-1:0] hj_start;
  input wire [ROW_W-1:0] hj_row;
  output wire [HQ_W-1:0] hitq_count;

  // REPLAY OF A MERGED REQUEST
  input wire rj_valid;
  output wire rj_ready;
  input wire [RC_SET_W-1:0] rj_set;
  input wire [RC_WAY_W-1:0] rj_way;
  input wire [RC_LBEAT_W-1:0] rj_lbeat;
  input wire [PIECE_BEATS_W-1:0] rj_beats;
  input wire [ROB_ADDR_W-1:0] rj_start;
  input wire [ROW_W-1:0] rj_row;
  input wire rj_err;
  input wire [1:0] rj_resp;

  // FILL BEAT, NO READY
  input wire fil_valid;
  input wire [RC_SET_W-1:0] fil_set;
  input wire [RC_WAY_W-1:0] fil_way;
  /* verilator lint_off UNUSEDSIGNAL */
  // The large build has four beats per line, so the top bit stays zero there.
  input wire [RC_LBEAT_W-1:0] fil_lbeat;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DATA_W-1:0] fil_data;

  // R BEAT TAKES THE ROB WRITE PORT IN THE NEXT CYCLE
  input wire rwr_next;

  // WAYS NAMED BY READ JOBS IN A SET
  input wire [RC_SET_W-1:0] ref_set;
  output wire [CACHE_WAYS-1:0] ref_ways;

  // ROB WRITES
  output reg cwr_valid;
  output reg [ROB_ADDR_W-1:0] cwr_addr;
  output reg [ROW_W-1:0] cwr_row;
  output wire [DATA_W-1:0] cwr_data;
  output reg [1:0] cwr_resp;

  genvar bank;
  integer entry;

  // HIT QUEUE
  reg [JOB_W-1:0] hq_job_q[0:RC_HITQ-1];
  reg [RC_HITQ-1:0] hq_valid_q;
  reg [1:0] hq_head_q;
  reg [1:0] hq_tail_q;
  reg [HQ_W-1:0] hq_count_q;
  wire hq_empty = (hq_count_q == {HQ_W{1'b0}});
  wire hq_pop;
  wire hq_push;
  wire [JOB_W-1:0] hj_job = {hj_set, hj_way, hj_lbeat, hj_beats, hj_start, hj_row, 1'b0, RESP_OKAY};

  assign hitq_count = hq_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hq_valid_q <= {RC_HITQ{1'b0}};
      hq_head_q  <= 2'd0;
      hq_tail_q  <= 2'd0;
      hq_count_q <= {HQ_W{1'b0}};
    end else begin
      if (hq_push) begin
        hq_tail_q             <= hq_tail_q + 1'b1;
        hq_valid_q[hq_tail_q] <= 1'b1;
      end
      if (hq_pop) begin
        hq_head_q <= hq_head_q + 1'b1;
        hq_valid_q[hq_head_q] <= 1'b0;
      end
      hq_count_q <= hq_count_q + {{(HQ_W - 1) {1'b0}}, hq_push} - {{(HQ_W - 1) {1'b0}}, hq_pop};
    end
  end

  always @(posedge clk) begin
    if (hq_push) begin
      hq_job_q[hq_tail_q] <= hj_job;
    end
  end

  // SEQUENCER
  reg cur_valid_q;
  reg [JOB_W-1:0] cur_job_q;
  wire use_replay = !cur_valid_q && rj_valid;
  wire use_queue = !cur_valid_q && !rj_valid && !hq_empty;
  wire use_direct = !cur_valid_q && !rj_valid && hq_empty && hj_valid;
  wire [JOB_W-1:0] rj_job = {rj_set, rj_way, rj_lbeat, rj_beats, rj_start, rj_row, rj_err, rj_resp};
  wire [JOB_W-1:0] sel_job = cur_valid_q ? cur_job_q : (use_replay ? rj_job : (use_queue ? hq_job_q[hq_head_q] : hj_job));
  wire sel_valid = cur_valid_q || rj_valid || !hq_empty || hj_valid;

  wire [RC_SET_W-1:0] sel_set;
  wire [RC_WAY_W-1:0] sel_way;
  wire [RC_LBEAT_W-1:0] sel_lbeat;
  wire [PIECE_BEATS_W-1:0] sel_beats;
  wire [ROB_ADDR_W-1:0] sel_rob;
  wire [ROW_W-1:0] sel_row;
  wire sel_err;
  wire [1:0] sel_resp;

  assign {sel_set, sel_way, sel_lbeat, sel_beats, sel_rob, sel_row, sel_err, sel_resp} = sel_job;

  wire [1:0] sel_bank = sel_lbeat[RC_SECTOR_SHIFT+:2];
  wire [1:0] fil_bank = fil_lbeat[RC_SECTOR_SHIFT+:2];
  wire [RC_BANK_ADDR_W-1:0] sel_entry;
  wire [RC_BANK_ADDR_W-1:0] fil_entry;

  generate
    if (RC_SECTOR_SHIFT == 0) begin : g_entry_beat
      assign sel_entry = {sel_set, sel_way};
      assign fil_entry = {fil_set, fil_way};
    end else begin : g_entry_sector
      assign sel_entry = {sel_set, sel_way, sel_lbeat[0]};
      assign fil_entry = {fil_set, fil_way, fil_lbeat[0]};
    end
  endgenerate

  // A fill beat has no ready, so a read of its bank waits, and an R beat for the
  // ROB in the next cycle has the ROB write port.
  wire seq_go = sel_valid && !rwr_next && (sel_err || !(fil_valid && (fil_bank == sel_bank)));
  wire seq_last = (sel_beats == {{(PIECE_BEATS_W - 1) {1'b0}}, 1'b1});
  wire [JOB_W-1:0] next_job = {
    sel_set, sel_way, sel_lbeat + 1'b1, sel_beats - 1'b1, sel_rob + 1'b1, sel_row, sel_err, sel_resp
  };

  assign rj_ready = use_replay;
  assign hq_pop   = use_queue;
  assign hq_push  = hj_valid && !use_direct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (sel_valid) begin
      cur_valid_q <= !(seq_go && seq_last);
    end
  end

  always @(posedge clk) begin
    if (sel_valid) begin
      cur_job_q <= seq_go ? next_job : sel_job;
    end
  end

  // READ STAGE
  reg [1:0] rd_bank_q;
  reg rd_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cwr_valid <= 1'b0;
      cwr_addr  <= {ROB_ADDR_W{1'b0}};
      cwr_row   <= {ROW_W{1'b0}};
      cwr_resp  <= RESP_OKAY;
      rd_bank_q <= 2'd0;
      rd_err_q  <= 1'b0;
    end else begin
      cwr_valid <= seq_go;
      if (seq_go) begin
        cwr_addr  <= sel_rob;
        cwr_row   <= sel_row;
        cwr_resp  <= sel_err ? sel_resp : RESP_OKAY;
        rd_bank_q <= sel_bank;
        rd_err_q  <= sel_err;
      end
    end
  end

  // DATA BANKS
  wire [RC_SECTORS*DATA_W-1:0] bank_rdata;

  generate
    for (bank = 0; bank < RC_SECTORS; bank = bank + 1) begin : g_bank
      wire bank_wr = fil_valid && (fil_bank == bank);
      wire bank_rd = seq_go && !sel_err && (sel_bank == bank);

      emb_ram_1p #(
          .WIDTH (DATA_W),
          .DEPTH (1 << RC_BANK_ADDR_W),
          .ADDR_W(RC_BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_wr || bank_rd),
          .we   (bank_wr),
          .addr (bank_wr ? fil_entry : sel_entry),
          .wdata(fil_data),
          .rdata(bank_rdata[bank*DATA_W+:DATA_W])
      );
    end
  endgenerate

  assign cwr_data = rd_err_q ? {DATA_W{1'b0}} : bank_rdata[rd_bank_q*DATA_W+:DATA_W];

  // REFERENCED WAYS
  reg [CACHE_WAYS-1:0] ref_ways_c;
  reg [  RC_SET_W-1:0] ref_job_set;
  reg [  RC_WAY_W-1:0] ref_job_way;

  always @(*) begin
    ref_ways_c = {CACHE_WAYS{1'b0}};
    for (entry = 0; entry < RC_HITQ; entry = entry + 1) begin
      ref_job_set = hq_job_q[entry][JOB_W-1-:RC_SET_W];
      ref_job_way = hq_job_q[entry][JOB_W-1-RC_SET_W-:RC_WAY_W];
      if (hq_valid_q[entry] && (ref_job_set == ref_set)) begin
        ref_ways_c[ref_job_way] = 1'b1;
      end
    end
    if (cur_valid_q && (cur_job_q[JOB_W-1-:RC_SET_W] == ref_set)) begin
      ref_ways_c[cur_job_q[JOB_W-1-RC_SET_W-:RC_WAY_W]] = 1'b1;
    end
  end

  assign ref_ways = ref_ways_c;

endmodule
