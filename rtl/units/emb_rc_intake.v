// Slice intake queue: a 1R1W RAM behind a four-entry output buffer.
module emb_rc_intake #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 32,
    parameter ADDR_W = 5
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  // A RAM word reaches the head two cycles after its read, so four words keep one token a cycle.
  localparam OUT_DEPTH = 4;

  reg [ADDR_W-1:0] iq_wr_ptr_q;
  reg [ADDR_W-1:0] iq_rd_ptr_q;
  reg [ADDR_W:0] iq_ram_count_q;  // in the RAM and not yet read
  reg iq_read_q;  // a RAM read returns in this cycle
  wire [2:0] iq_out_level;
  wire [WIDTH-1:0] iq_rdata;
  wire iq_push = in_valid && in_ready;

  // A token that finds the RAM empty skips it, so an idle queue adds no cycle.
  wire              iq_direct = iq_push && (iq_ram_count_q == {(ADDR_W + 1) {1'b0}}) && !iq_read_q
                                && (iq_out_level < OUT_DEPTH[2:0]);
  wire iq_ram_write = iq_push && !iq_direct;
  wire              iq_ram_read = (iq_ram_count_q != {(ADDR_W + 1) {1'b0}})
                                  && ({1'b0, iq_out_level} + {3'b000, iq_read_q} < OUT_DEPTH[3:0]);
  wire [  ADDR_W+1:0] iq_total = {1'b0, iq_ram_count_q} + {{(ADDR_W + 1) {1'b0}}, iq_read_q}
                                 + {{(ADDR_W - 1) {1'b0}}, iq_out_level};

  assign in_ready = (iq_total < DEPTH[ADDR_W+1:0]);

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_wr_ptr_q    <= {ADDR_W{1'b0}};
      iq_rd_ptr_q    <= {ADDR_W{1'b0}};
      iq_ram_count_q <= {(ADDR_W + 1) {1'b0}};
      iq_read_q      <= 1'b0;
    end else begin
      iq_read_q <= iq_ram_read;
      if (iq_ram_write) begin
        iq_wr_ptr_q <= iq_wr_ptr_q + 1'b1;
      end
      if (iq_ram_read) begin
        iq_rd_ptr_q <= iq_rd_ptr_q + 1'b1;
      end
      iq_ram_count_q <= iq_ram_count_q + {{ADDR_W{1'b0}}, iq_ram_write} - {{ADDR_W{1'b0}}, iq_ram_read};
    end
  end

  // STORAGE
  emb_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (iq_ram_write),
      .wr_addr(iq_wr_ptr_q),
      .wr_data(in_data),
      .rd_en  (iq_ram_read),
      .rd_addr(iq_rd_ptr_q),
      .rd_data(iq_rdata)
  );

  // OUTPUT BUFFER
  /* verilator lint_off UNUSEDSIGNAL */
  // Room in the buffer is checked before a word is sent to it.
  wire iq_out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  emb_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (iq_direct || iq_read_q),
      .in_ready (iq_out_in_ready),
      .in_data  (iq_read_q ? iq_rdata : in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (iq_out_level)
  );

endmodule
