// Behavioural core of the register-file macro models.
module emb_regfile_model #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // The Liberty files give no rule for a read of the word being written. We assume the old
  // word, which is what emb_ram_1r1w promises.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
