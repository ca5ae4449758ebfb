// Control read return path, beat placement per control ID.
module emb_idx_ret (
    clk,
    rst_n,
    job_gen,
    oid_wr_en,
    oid_wr_id,
    oid_wr_ctx,
    oid_wr_slot,
    cid_wr_en,
    cid_wr_id,
    cid_wr_ctx,
    cid_wr_wgt,
    cid_wr_i64,
    cid_wr_p0,
    cid_wr_lane_lo,
    cid_wr_lane_hi,
    cid_wr_last,
    crd_ret_valid,
    crd_ret_id,
    crd_ret_data,
    crd_ret_resp,
    crd_ret_last,
    off_wr_en,
    off_wr_slot,
    off_wr_data,
    buf_wr_idx_en,
    buf_wr_wgt_en,
    buf_wr_addr,
    buf_wr_idx_data,
    buf_wr_wgt_data,
    err_valid,
    err_ctx,
    err_gen,
    err_code,
    r_off_last,
    r_oid,
    r_chk_last,
    r_cid
);

  `include "emb_defs.vh"

  localparam BANKS = BEAT_BYTES / 4;
  localparam BANK_W = BEAT_SHIFT - 2;
  localparam BANK_AW = 10 - BANK_W;
  localparam OFF_IDS = 8;
  localparam CHK_IDS = 32;
  localparam CHK_ID_BASE = 16;
  localparam CHK_ID_W = 5;

  input wire clk;
  input wire rst_n;
  input wire [IDX_JOBS-1:0] job_gen;
  input wire oid_wr_en;
  input wire [2:0] oid_wr_id;
  input wire [IDX_JOB_W-1:0] oid_wr_ctx;
  input wire [4:0] oid_wr_slot;
  input wire cid_wr_en;
  input wire [CHK_ID_W-1:0] cid_wr_id;
  input wire [IDX_JOB_W-1:0] cid_wr_ctx;
  input wire cid_wr_wgt;
  input wire cid_wr_i64;
  input wire [9:0] cid_wr_p0;
  input wire [BANK_W-1:0] cid_wr_lane_lo;
  input wire [BANK_W-1:0] cid_wr_lane_hi;
  input wire [3:0] cid_wr_last;
  input wire crd_ret_valid;
  input wire [CTRL_ID_W-1:0] crd_ret_id;
  input wire [DATA_W-1:0] crd_ret_data;
  input wire [1:0] crd_ret_resp;
  input wire crd_ret_last;
  output wire off_wr_en;
  output wire [4:0] off_wr_slot;
  output wire [DATA_W-1:0] off_wr_data;
  output reg [BANKS-1:0] buf_wr_idx_en;
  output reg [BANKS-1:0] buf_wr_wgt_en;
  output reg [BANKS*BANK_AW-1:0] buf_wr_addr;
  output reg [BANKS*33-1:0] buf_wr_idx_data;
  output reg [BANKS*32-1:0] buf_wr_wgt_data;
  output wire err_valid;
  output wire [IDX_JOB_W-1:0] err_ctx;
  output wire err_gen;
  output wire [ERR_CODE_W-1:0] err_code;
  output wire r_off_last;  // last beat of an offset burst written this cycle
  output wire [2:0] r_oid;
  output wire r_chk_last;  // last beat of a chunk burst written this cycle
  output wire [CHK_ID_W-1:0] r_cid;

  integer i;

  // PLACEMENT PER CONTROL ID
  reg [OFF_IDS*IDX_JOB_W-1:0] oid_ctx;
  reg [OFF_IDS-1:0] oid_gen;
  reg [OFF_IDS*5-1:0] oid_slot;
  reg [OFF_IDS*4-1:0] oid_cnt;
  reg [CHK_IDS-1:0] cid_wgt;
  reg [CHK_IDS*IDX_JOB_W-1:0] cid_ctx;
  reg [CHK_IDS-1:0] cid_gen;
  reg [CHK_IDS-1:0] cid_i64;
  reg [CHK_IDS*10-1:0] cid_p0;  // ring position of lane 0 of the first beat
  reg [CHK_IDS*BANK_W-1:0] cid_lane_lo;
  reg [CHK_IDS*BANK_W-1:0] cid_lane_hi;
  reg [CHK_IDS*4-1:0] cid_last;
  reg [CHK_IDS*4-1:0] cid_cnt;

  wire ret_off = (crd_ret_id < CHK_ID_BASE[CTRL_ID_W-1:0]);
  wire [2:0] ret_oid = crd_ret_id[2:0];
  /* verilator lint_off UNUSEDSIGNAL */
  // Chunk IDs end at 47, so the top bit of the difference is always zero.
  wire [CTRL_ID_W-1:0] ret_cid_full = crd_ret_id - CHK_ID_BASE[CTRL_ID_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHK_ID_W-1:0] ret_cid = ret_cid_full[CHK_ID_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oid_ctx     <= {(OFF_IDS * IDX_JOB_W) {1'b0}};
      oid_gen     <= {OFF_IDS{1'b0}};
      oid_slot    <= {(OFF_IDS * 5) {1'b0}};
      oid_cnt     <= {(OFF_IDS * 4) {1'b0}};
      cid_wgt     <= {CHK_IDS{1'b0}};
      cid_ctx     <= {(CHK_IDS * IDX_JOB_W) {1'b0}};
      cid_gen     <= {CHK_IDS{1'b0}};
      cid_i64     <= {CHK_IDS{1'b0}};
      cid_p0      <= {(CHK_IDS * 10) {1'b0}};
      cid_lane_lo <= {(CHK_IDS * BANK_W) {1'b0}};
      cid_lane_hi <= {(CHK_IDS * BANK_W) {1'b0}};
      cid_last    <= {(CHK_IDS * 4) {1'b0}};
      cid_cnt     <= {(CHK_IDS * 4) {1'b0}};
    end else begin
      // beat counters
      if (crd_ret_valid && ret_off) begin
        oid_cnt[ret_oid*4+:4] <= crd_ret_last ? 4'd0 : oid_cnt[ret_oid*4+:4] + 4'd1;
      end
      if (crd_ret_valid && !ret_off) begin
        cid_cnt[ret_cid*4+:4] <= crd_ret_last ? 4'd0 : cid_cnt[ret_cid*4+:4] + 4'd1;
      end

      // allocation
      if (oid_wr_en) begin
        oid_ctx[oid_wr_id*IDX_JOB_W+:IDX_JOB_W] <= oid_wr_ctx;
        oid_gen[oid_wr_id]                      <= job_gen[oid_wr_ctx];
        oid_slot[oid_wr_id*5+:5]                <= oid_wr_slot;
      end
      if (cid_wr_en) begin
        cid_wgt[cid_wr_id]                      <= cid_wr_wgt;
        cid_ctx[cid_wr_id*IDX_JOB_W+:IDX_JOB_W] <= cid_wr_ctx;
        cid_gen[cid_wr_id]                      <= job_gen[cid_wr_ctx];
        cid_i64[cid_wr_id]                      <= cid_wr_i64;
        cid_p0[cid_wr_id*10+:10]                <= cid_wr_p0;
        cid_lane_lo[cid_wr_id*BANK_W+:BANK_W]   <= cid_wr_lane_lo;
        cid_lane_hi[cid_wr_id*BANK_W+:BANK_W]   <= cid_wr_lane_hi;
        cid_last[cid_wr_id*4+:4]                <= cid_wr_last;
      end
    end
  end

  // RETURN INPUT REGISTER
  wire r_valid;
  wire [CTRL_ID_W-1:0] r_id;
  wire [DATA_W-1:0] r_data;
  wire [1:0] r_resp;
  wire r_last;

  emb_crd_ret #(
      .ID_W  (CTRL_ID_W),
      .DATA_W(DATA_W)
  ) u_ret (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_ret_valid(crd_ret_valid),
      .crd_ret_id   (crd_ret_id),
      .crd_ret_data (crd_ret_data),
      .crd_ret_resp (crd_ret_resp),
      .crd_ret_last (crd_ret_last),
      .ret_valid    (r_valid),
      .ret_id       (r_id),
      .ret_data     (r_data),
      .ret_resp     (r_resp),
      .ret_last     (r_last)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTRL_ID_W-1:0] r_cid_full = r_id - CHK_ID_BASE[CTRL_ID_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire r_is_off = (r_id < CHK_ID_BASE[CTRL_ID_W-1:0]);

  assign r_oid      = r_id[2:0];
  assign r_cid      = r_cid_full[CHK_ID_W-1:0];
  assign r_off_last = r_valid && r_last && r_is_off;
  assign r_chk_last = r_valid && r_last && !r_is_off;

  // Placement of the beat in the return register
  reg [          3:0] r_cnt;
  reg [          4:0] r_slot;
  reg [IDX_JOB_W-1:0] r_ctx;
  reg                 r_gen;
  reg                 r_wgt;
  reg                 r_i64;
  reg [          9:0] r_p0;
  reg [   BANK_W-1:0] r_lane_lo;
  reg [   BANK_W-1:0] r_lane_hi;
  reg [          3:0] r_lastbeat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_cnt      <= 4'd0;
      r_slot     <= 5'd0;
      r_ctx      <= {IDX_JOB_W{1'b0}};
      r_gen      <= 1'b0;
      r_wgt      <= 1'b0;
      r_i64      <= 1'b0;
      r_p0       <= 10'd0;
      r_lane_lo  <= {BANK_W{1'b0}};
      r_lane_hi  <= {BANK_W{1'b0}};
      r_lastbeat <= 4'd0;
    end else if (crd_ret_valid) begin
      if (ret_off) begin
        r_cnt  <= oid_cnt[ret_oid*4+:4];
        r_slot <= oid_slot[ret_oid*5+:5] + {1'b0, oid_cnt[ret_oid*4+:4]};
        r_ctx  <= oid_ctx[ret_oid*IDX_JOB_W+:IDX_JOB_W];
        r_gen  <= oid_gen[ret_oid];
      end else begin
        r_cnt      <= cid_cnt[ret_cid*4+:4];
        r_ctx      <= cid_ctx[ret_cid*IDX_JOB_W+:IDX_JOB_W];
        r_gen      <= cid_gen[ret_cid];
        r_wgt      <= cid_wgt[ret_cid];
        r_i64      <= cid_i64[ret_cid];
        r_p0       <= cid_p0[ret_cid*10+:10];
        r_lane_lo  <= cid_lane_lo[ret_cid*BANK_W+:BANK_W];
        r_lane_hi  <= cid_lane_hi[ret_cid*BANK_W+:BANK_W];
        r_lastbeat <= cid_last[ret_cid*4+:4];
      end
    end
  end

  // OFFSET BEAT WRITE
  // The enable has its own flop because it reaches every macro of the offset RAM.
  reg r_off_wr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_off_wr <= 1'b0;
    end else begin
      r_off_wr <= crd_ret_valid && ret_off;
    end
  end

  assign off_wr_en   = r_off_wr;
  assign off_wr_slot = r_slot;
  assign off_wr_data = r_data;

  // INDEX AND WEIGHT BEAT WRITE, ROTATED ONTO THE BANKS
  wire [9:0] r_pb = r_p0 + (r_i64 && !r_wgt ? ({6'd0, r_cnt} << (BANK_W - 1)) : ({6'd0, r_cnt} << BANK_W));
  reg [BANK_W-1:0] bank_lane;
  reg [BANK_W:0] bank_pos;
  reg bank_ok;
  reg [63:0] bank_v64;
  reg [31:0] bank_v32;

  always @(*) begin
    buf_wr_idx_en   = {BANKS{1'b0}};
    buf_wr_wgt_en   = {BANKS{1'b0}};
    buf_wr_addr     = {(BANKS * BANK_AW) {1'b0}};
    buf_wr_idx_data = {(BANKS * 33) {1'b0}};
    buf_wr_wgt_data = {(BANKS * 32) {1'b0}};
    for (i = 0; i < BANKS; i = i + 1) begin
      bank_lane = i[BANK_W-1:0] - r_pb[BANK_W-1:0];
      bank_ok = (r_wgt || !r_i64 || !bank_lane[BANK_W-1]) &&
          ((r_cnt != 4'd0) || (bank_lane >= r_lane_lo)) &&
          ((r_cnt != r_lastbeat) || (bank_lane <= r_lane_hi));
      bank_pos = {1'b0, r_pb[BANK_W-1:0]} + {1'b0, bank_lane};
      buf_wr_addr[i*BANK_AW+:BANK_AW] = r_pb[9:BANK_W] + {{(BANK_AW - 1) {1'b0}}, bank_pos[BANK_W]};
      bank_v64 = r_data[{bank_lane[BANK_W-2:0], 6'd0}+:64];
      bank_v32 = r_data[{bank_lane, 5'd0}+:32];
      buf_wr_idx_data[i*33+:33] = r_i64 ? {(|bank_v64[63:32]), bank_v64[31:0]} : {bank_v32[31], bank_v32};
      buf_wr_wgt_data[i*32+:32] = bank_v32;
      buf_wr_idx_en[i] = r_valid && !r_is_off && !r_wgt && bank_ok;
      buf_wr_wgt_en[i] = r_valid && !r_is_off && r_wgt && bank_ok;
    end
  end

  // CONTROL READ ERRORS
  assign err_valid = r_valid && r_resp[1];
  assign err_ctx   = r_ctx;
  assign err_gen   = r_gen;
  assign err_code  = r_resp[0] ? ERR_CTRL_DECERR : ERR_CTRL_SLVERR;

endmodule
