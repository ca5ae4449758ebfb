module emb_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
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
  assign rdata = proof_rdata;
endmodule

module emb_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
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
  assign rd_data = proof_rdata;
endmodule
