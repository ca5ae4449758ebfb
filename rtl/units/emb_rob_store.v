// Reorder buffer beat storage in eight one-port banks with a write buffer per bank.
module emb_rob_store (
    clk,
    rst_n,
    wr_valid,
    wr_addr,
    wr_data,
    rd_addr,
    rd_block,
    rd_en,
    rd_data
);

  `include "emb_defs.vh"

  localparam BANKS = 8;
  localparam BANK_W = 3;
  localparam BANK_DEPTH = ROB_BEATS / BANKS;
  localparam ROW_ADDR_W = ROB_ADDR_W - BANK_W;

  input wire clk;
  input wire rst_n;

  // R BEAT WRITE, NO READY
  input wire wr_valid;
  input wire [ROB_ADDR_W-1:0] wr_addr;
  input wire [DATA_W-1:0] wr_data;

  // DELIVERY READ
  input wire [ROB_ADDR_W-1:0] rd_addr;
  output wire rd_block;
  input wire rd_en;
  output wire [DATA_W-1:0] rd_data;

  genvar bank;

  wire [BANK_W-1:0] wr_bank = wr_addr[BANK_W-1:0];
  wire [BANK_W-1:0] rd_bank = rd_addr[BANK_W-1:0];
  wire [ROW_ADDR_W-1:0] wr_line = wr_addr[ROB_ADDR_W-1:BANK_W];
  wire [ROW_ADDR_W-1:0] rd_line = rd_addr[ROB_ADDR_W-1:BANK_W];

  wire [BANKS-1:0] wb_valid;
  wire [BANKS-1:0] wb_hit;
  wire [BANKS*DATA_W-1:0] wb_data;
  wire [BANKS*DATA_W-1:0] bank_rdata;

  // A read that meets a write to its bank while that bank's buffer is full must
  // wait, because the buffer has no room for the write it displaces.
  assign rd_block = wr_valid && (wr_bank == rd_bank) && wb_valid[rd_bank];

  // BANKS
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg                   buf_valid_q;
      reg  [ROW_ADDR_W-1:0] buf_line_q;
      reg  [    DATA_W-1:0] buf_data_q;
      wire                  bank_wr = wr_valid && (wr_bank == bank);
      wire                  bank_rd = rd_en && (rd_bank == bank);
      wire                  ram_en = bank_rd || buf_valid_q || bank_wr;
      wire                  ram_we = !bank_rd;
      wire [ROW_ADDR_W-1:0] ram_addr = bank_rd ? rd_line : (buf_valid_q ? buf_line_q : wr_line);
      wire [    DATA_W-1:0] ram_wdata = buf_valid_q ? buf_data_q : wr_data;

      // WRITE BUFFER
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_valid_q <= 1'b0;
          buf_line_q  <= {ROW_ADDR_W{1'b0}};
        end else if (bank_rd) begin
          if (bank_wr) begin
            buf_valid_q <= 1'b1;
            buf_line_q  <= wr_line;
          end
        end else if (buf_valid_q) begin
          buf_valid_q <= bank_wr;
          if (bank_wr) begin
            buf_line_q <= wr_line;
          end
        end
      end

      always @(posedge clk) begin
        if (bank_wr && (bank_rd || buf_valid_q)) begin
          buf_data_q <= wr_data;
        end
      end

      emb_ram_1p #(
          .WIDTH (DATA_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(ROW_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(bank_rdata[bank*DATA_W+:DATA_W])
      );

      assign wb_valid[bank]               = buf_valid_q;
      assign wb_hit[bank]                 = buf_valid_q && (buf_line_q == rd_line);
      assign wb_data[bank*DATA_W+:DATA_W] = buf_data_q;
    end
  endgenerate

  // READ RETURN
  // A beat still in its bank's write buffer is taken from there. The buffer is
  // not written in the cycle of the read, so it still holds the beat a cycle later.
  reg              rd_bypass_q;
  reg [BANK_W-1:0] rd_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bypass_q <= 1'b0;
      rd_bank_q   <= {BANK_W{1'b0}};
    end else if (rd_en) begin
      rd_bypass_q <= wb_hit[rd_bank];
      rd_bank_q   <= rd_bank;
    end
  end

  assign rd_data = rd_bypass_q ? wb_data[rd_bank_q*DATA_W+:DATA_W] : bank_rdata[rd_bank_q*DATA_W+:DATA_W];

endmodule
