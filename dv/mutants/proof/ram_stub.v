module emb_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    parameter HOLD   = 0
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);
  (* keep *) wire [WIDTH-1:0] proof_rdata;
  (* keep *) wire [ADDR_W+WIDTH+1:0] proof_request = en ? {1'b1, we, addr, we ? wdata : {WIDTH{1'b0}}} : 0;

  // The read word is free in the cycle after a read. A user that sets HOLD may read it later,
  // so there the word is kept until the next read, as the macro tiles keep it.
  generate
    if (HOLD != 0) begin : g_hold
      reg             fresh_q;
      reg [WIDTH-1:0] hold_q;

      always @(posedge clk) begin
        fresh_q <= en && !we;
        if (fresh_q) hold_q <= proof_rdata;
      end

      assign rdata = fresh_q ? proof_rdata : hold_q;
    end else begin : g_free
      assign rdata = proof_rdata;
    end
  endgenerate
endmodule

module emb_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    parameter HOLD   = 0
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);
  (* keep *) wire [WIDTH-1:0] proof_rdata;
  (* keep *) wire [2*ADDR_W+WIDTH+1:0] proof_request = {wr_en, wr_en ? {wr_addr, wr_data} : {(ADDR_W + WIDTH) {1'b0}},
      rd_en, rd_en ? rd_addr : {ADDR_W{1'b0}}};

  generate
    if (HOLD != 0) begin : g_hold
      reg             fresh_q;
      reg [WIDTH-1:0] hold_q;

      always @(posedge clk) begin
        fresh_q <= rd_en;
        if (fresh_q) hold_q <= proof_rdata;
      end

      assign rd_data = fresh_q ? proof_rdata : hold_q;
    end else begin : g_free
      assign rd_data = proof_rdata;
    end
  endgenerate
endmodule

// The mask rides along with the data, so the request names every written bit and its mask.
module emb_ram_1r1w_mask #(
    parameter WIDTH     = 64,
    parameter DEPTH     = 64,
    parameter ADDR_W    = 6,
    parameter FLOP_BITS = 4096,
    parameter HOLD      = 0
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);
  wire [2*WIDTH-1:0] word;

  emb_ram_1r1w #(
      .WIDTH (2 * WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .HOLD  (HOLD)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data({wr_mask, wr_data & wr_mask}),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(word)
  );

  assign rd_data = word[WIDTH-1:0];
endmodule
