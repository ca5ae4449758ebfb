// Flop-based FIFO with the head word visible combinationally.
module emb_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    output wire              in_ready,
    input  wire [ WIDTH-1:0] in_data,
    output wire              out_valid,
    input  wire              out_ready,
    output wire [ WIDTH-1:0] out_data,
    output wire [  ADDR_W:0] level
);

  reg  [ WIDTH-1:0] fifo_mem [0:DEPTH-1];
  reg  [ADDR_W-1:0] fifo_wr_ptr;
  reg  [ADDR_W-1:0] fifo_rd_ptr;
  reg  [  ADDR_W:0] fifo_count;

  wire              fifo_push = in_valid && in_ready;
  wire              fifo_pop = out_valid && out_ready;

  assign in_ready  = (fifo_count != DEPTH[ADDR_W:0]);
  assign out_valid = (fifo_count != {(ADDR_W + 1) {1'b0}});
  assign out_data  = fifo_mem[fifo_rd_ptr];
  assign level     = fifo_count;

  // POINTERS
  // Both wrap at DEPTH, which need not be a power of two.
  localparam LAST = DEPTH - 1;
  wire [ADDR_W-1:0] fifo_wr_next = (fifo_wr_ptr == LAST[ADDR_W-1:0]) ? {ADDR_W{1'b0}} :
      fifo_wr_ptr + 1'b1;
  wire [ADDR_W-1:0] fifo_rd_next = (fifo_rd_ptr == LAST[ADDR_W-1:0]) ? {ADDR_W{1'b0}} :
      fifo_rd_ptr + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {ADDR_W{1'b0}};
      fifo_rd_ptr <= {ADDR_W{1'b0}};
      fifo_count  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= fifo_wr_next;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_next;
      end
      case ({
        fifo_push, fifo_pop
      })
        2'b10:   fifo_count <= fifo_count + 1'b1;
        2'b01:   fifo_count <= fifo_count - 1'b1;
        default: fifo_count <= fifo_count;
      endcase
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= in_data;
    end
  end

endmodule
