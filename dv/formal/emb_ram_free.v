// Two-port RAM stand-in whose read data is left free for the proofs.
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

  (* anyseq *) wire [WIDTH-1:0] free_data;

  assign rd_data = free_data;

endmodule
