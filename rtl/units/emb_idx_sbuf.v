// Index and weight stream buffer, one element per bank word, one read port per lane.
module emb_idx_sbuf (
    clk,
    rst_n,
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
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the two-lane read request register is reset.
  input wire rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BANKS-1:0] wr_idx_en;
  input wire [BANKS-1:0] wr_wgt_en;
  input wire [BANKS*BANK_AW-1:0] wr_addr;
  input wire [BANKS*33-1:0] wr_idx_data;
  input wire [BANKS*32-1:0] wr_wgt_data;
  input wire [IDX_LANES-1:0] rd_en;
  input wire [IDX_LANES*10-1:0] rd_p;
  output reg [IDX_LANES*33-1:0] rd_idx;
  output reg [IDX_LANES*32-1:0] rd_wgt;

  integer lane;

  wire [BANKS*33-1:0] idx_rd_data;
  wire [BANKS*32-1:0] wgt_rd_data;
  reg [IDX_LANES*BANK_W-1:0] rd_bank_q;
  wire [IDX_LANES-1:0] rd_en_q;
  wire [IDX_LANES*10-1:0] rd_p_q;

  // READ REQUEST REGISTER
  // With two lanes the lane picks of the issue stage take most of the cycle, so the reads are
  // registered here and the banks are read a cycle later. One lane leaves room for the read.
  generate
    if (IDX_LANES > 1) begin : g_read_reg
      reg [IDX_LANES-1:0] rd_en_r;
      reg [IDX_LANES*10-1:0] rd_p_r;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_en_r <= {IDX_LANES{1'b0}};
          rd_p_r  <= {(IDX_LANES * 10) {1'b0}};
        end else begin
          rd_en_r <= rd_en;
          if (|rd_en) rd_p_r <= rd_p;
        end
      end

      assign rd_en_q = rd_en_r;
      assign rd_p_q  = rd_p_r;
    end else begin : g_read_direct
      assign rd_en_q = rd_en;
      assign rd_p_q  = rd_p;
    end
  endgenerate

  // BANKS
  // The issue stage never reads one bank for two lanes in a cycle, so each bank takes the
  // address of the lane that reads it.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg bank_rd;
      reg [BANK_AW-1:0] bank_addr;
      integer l;

      always @(*) begin
        bank_rd   = 1'b0;
        bank_addr = {BANK_AW{1'b0}};
        for (l = IDX_LANES - 1; l >= 0; l = l - 1) begin
          if (rd_en_q[l] && (rd_p_q[l*10+:BANK_W] == bank)) begin
            bank_rd   = 1'b1;
            bank_addr = rd_p_q[l*10+BANK_W+:BANK_AW];
          end
        end
      end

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
          .rd_addr(bank_addr),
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
          .rd_addr(bank_addr),
          .rd_data(wgt_rd_data[bank*32+:32])
      );
    end
  endgenerate

  // OUTPUT BANK SELECT PER LANE
  always @(posedge clk) begin
    for (lane = 0; lane < IDX_LANES; lane = lane + 1) begin
      if (rd_en_q[lane]) rd_bank_q[lane*BANK_W+:BANK_W] <= rd_p_q[lane*10+:BANK_W];
    end
  end

  always @(*) begin
    for (lane = 0; lane < IDX_LANES; lane = lane + 1) begin
      rd_idx[lane*33+:33] = idx_rd_data[rd_bank_q[lane*BANK_W+:BANK_W]*33+:33];
      rd_wgt[lane*32+:32] = wgt_rd_data[rd_bank_q[lane*BANK_W+:BANK_W]*32+:32];
    end
  end

endmodule
