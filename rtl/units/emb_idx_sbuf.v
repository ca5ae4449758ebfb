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
  localparam WORD_W = 64;  // index in the upper half, weight in the lower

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

  wire [BANKS*WORD_W-1:0] bank_rd_data;
  reg [WORD_W-1:0] lane_word;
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

      // An index flagged out of range is stored as all ones, which is at or above the rows of
      // any table. That frees the 33rd bit, so index and weight fit one 64-bit macro word.
      wire bank_flag = wr_idx_data[bank*33+32];
      wire [31:0] bank_idx = bank_flag ? 32'hFFFF_FFFF : wr_idx_data[bank*33+:32];
      wire [WORD_W-1:0] bank_mask = {{32{wr_idx_en[bank]}}, {32{wr_wgt_en[bank]}}};

      // Every bank is one macro, although a large build bank holds exactly 4,096 bits and would
      // stay in flops by default, because the flop banks would be most of the unit's cells. The
      // row stage takes the word in the cycle after the read, and no hold is needed.
      emb_ram_1r1w_mask #(
          .WIDTH    (WORD_W),
          .DEPTH    (BANK_DEPTH),
          .ADDR_W   (BANK_AW),
          .FLOP_BITS(0),
          .HOLD     (0)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_idx_en[bank] || wr_wgt_en[bank]),
          .wr_addr(wr_addr[bank*BANK_AW+:BANK_AW]),
          .wr_mask(bank_mask),
          .wr_data({bank_idx, wr_wgt_data[bank*32+:32]}),
          .rd_en  (bank_rd),
          .rd_addr(bank_addr),
          .rd_data(bank_rd_data[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // OUTPUT BANK SELECT PER LANE
  always @(posedge clk) begin
    for (lane = 0; lane < IDX_LANES; lane = lane + 1) begin
      if (rd_en_q[lane]) rd_bank_q[lane*BANK_W+:BANK_W] <= rd_p_q[lane*10+:BANK_W];
    end
  end

  // The flag comes back from the all-ones word. An INT64 index of 2^32 - 1 is then flagged
  // too, which gives the same out-of-range result.
  always @(*) begin
    for (lane = 0; lane < IDX_LANES; lane = lane + 1) begin
      lane_word = bank_rd_data[rd_bank_q[lane*BANK_W+:BANK_W]*WORD_W+:WORD_W];
      rd_idx[lane*33+:33] = {(&lane_word[63:32]), lane_word[63:32]};
      rd_wgt[lane*32+:32] = lane_word[31:0];
    end
  end

endmodule
