// One half of the combining store, built as banks of one macro row with registered inputs.
module emb_bwd_store (
    clk,
    rst_n,
    rd_req,
    rd_req_addr,
    rd_data,
    wr_req,
    wr_req_addr,
    wr_data
);

  `include "emb_defs.vh"

  localparam CHUNK_BITS = LANES * 32;
  // A bank is one row of fakeregfile_128x64 macros, so the address register of a bank drives
  // 16 macros on the large build and 8 on the small one.
  localparam BANK_WORDS = 128;
  localparam BANK_AW = 7;
  localparam BANKS = STORE_WORDS / BANK_WORDS;
  localparam BANK_SEL_W = STORE_ADDR_W - BANK_AW;

  input wire clk;
  input wire rst_n;

  input wire rd_req;  // read in the next cycle
  input wire [STORE_ADDR_W-1:0] rd_req_addr;
  output wire [CHUNK_BITS-1:0] rd_data;  // two cycles after the request
  input wire wr_req;  // write in the next cycle
  input wire [STORE_ADDR_W-1:0] wr_req_addr;
  input wire [CHUNK_BITS-1:0] wr_data;  // in the cycle of the write

  wire [BANK_SEL_W-1:0] rd_req_bank = rd_req_addr[STORE_ADDR_W-1:BANK_AW];
  wire [BANK_SEL_W-1:0] wr_req_bank = wr_req_addr[STORE_ADDR_W-1:BANK_AW];
  wire [CHUNK_BITS-1:0] bank_rd_data[0:BANKS-1];

  // BANKS
  // Each bank loads its address registers only for its own accesses. The copies then have
  // different enables, so synthesis does not merge them into one register of 64 loads.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire rd_hit = rd_req && (rd_req_bank == bank[BANK_SEL_W-1:0]);
      wire wr_hit = wr_req && (wr_req_bank == bank[BANK_SEL_W-1:0]);
      reg rd_en_q;
      reg [BANK_AW-1:0] rd_word_q;
      reg wr_en_q;
      reg [BANK_AW-1:0] wr_word_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_en_q   <= 1'b0;
          rd_word_q <= {BANK_AW{1'b0}};
          wr_en_q   <= 1'b0;
          wr_word_q <= {BANK_AW{1'b0}};
        end else begin
          rd_en_q <= rd_hit;
          wr_en_q <= wr_hit;
          if (rd_hit) begin
            rd_word_q <= rd_req_addr[BANK_AW-1:0];
          end
          if (wr_hit) begin
            wr_word_q <= wr_req_addr[BANK_AW-1:0];
          end
        end
      end

      emb_ram_1r1w #(
          .WIDTH (CHUNK_BITS),
          .DEPTH (BANK_WORDS),
          .ADDR_W(BANK_AW)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_en_q),
          .wr_addr(wr_word_q),
          .wr_data(wr_data),
          .rd_en  (rd_en_q),
          .rd_addr(rd_word_q),
          .rd_data(bank_rd_data[bank])
      );
    end
  endgenerate

  // READ BANK SELECT
  reg [BANK_SEL_W-1:0] rd_bank_q;  // bank read in this cycle
  reg [BANK_SEL_W-1:0] data_bank_q;  // bank whose word is on rd_data

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q   <= {BANK_SEL_W{1'b0}};
      data_bank_q <= {BANK_SEL_W{1'b0}};
    end else begin
      if (rd_req) begin
        rd_bank_q <= rd_req_bank;
      end
      data_bank_q <= rd_bank_q;
    end
  end

  assign rd_data = bank_rd_data[data_bank_q];

endmodule
