// Index and weight stream buffer, one element per bank word.
module emb_idx_sbuf (
    clk,
    wr_idx_en,
    wr_wgt_en,
    wr_addr,
    wr_idx_data,
    wr_wgt_data,
    rd_en,
    rd_p,
    rd_idx,
    rd_wgt
);

  `include "emb_defs.vh"

  localparam BANKS = BEAT_BYTES / 4;
  localparam BANK_W = BEAT_SHIFT - 2;
  localparam BANK_AW = 10 - BANK_W;
  localparam BANK_DEPTH = 1024 / BANKS;

  input wire clk;
  input wire [BANKS-1:0] wr_idx_en;
  input wire [BANKS-1:0] wr_wgt_en;
  input wire [BANKS*BANK_AW-1:0] wr_addr;
  input wire [BANKS*33-1:0] wr_idx_data;
  input wire [BANKS*32-1:0] wr_wgt_data;
  input wire rd_en;
  input wire [9:0] rd_p;
  output wire [32:0] rd_idx;
  output wire [31:0] rd_wgt;

  wire [BANKS*33-1:0] idx_rd_data;
  wire [BANKS*32-1:0] wgt_rd_data;
  reg  [  BANK_W-1:0] rd_bank_q;

  // BANKS
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_rd = rd_en && (rd_p[BANK_W-1:0] == bank);

      emb_ram_1r1w #(
          .WIDTH (33),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_AW)
      ) u_idx_ram (
          .clk    (clk),
          .wr_en  (wr_idx_en[bank]),
          .wr_addr(wr_addr[bank*BANK_AW+:BANK_AW]),
          .wr_data(wr_idx_data[bank*33+:33]),
          .rd_en  (bank_rd),
          .rd_addr(rd_p[9:BANK_W]),
          .rd_data(idx_rd_data[bank*33+:33])
      );

      emb_ram_1r1w #(
          .WIDTH (32),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_AW)
      ) u_wgt_ram (
          .clk    (clk),
          .wr_en  (wr_wgt_en[bank]),
          .wr_addr(wr_addr[bank*BANK_AW+:BANK_AW]),
          .wr_data(wr_wgt_data[bank*32+:32]),
          .rd_en  (bank_rd),
          .rd_addr(rd_p[9:BANK_W]),
          .rd_data(wgt_rd_data[bank*32+:32])
      );
    end
  endgenerate

  // OUTPUT BANK SELECT
  always @(posedge clk) begin
    if (rd_en) rd_bank_q <= rd_p[BANK_W-1:0];
  end

  assign rd_idx = idx_rd_data[rd_bank_q*33+:33];
  assign rd_wgt = wgt_rd_data[rd_bank_q*32+:32];

endmodule
