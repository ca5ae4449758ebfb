// Slice intake queue: a 1R1W RAM behind a four-entry output buffer.
module emb_rc_intake #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 32,
    parameter ADDR_W = 5
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_enable,
    input  wire             in_valid,
    output reg              in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [WIDTH-1:0] next_data
);

  // A RAM word reaches the head three cycles after its read is decided, and
  // four words in the buffer keep one token a cycle.
  localparam OUT_DEPTH = 4;

  reg [ADDR_W-1:0] iq_wr_ptr_q;
  reg [ADDR_W-1:0] iq_rd_ptr_q;
  reg [ADDR_W:0] iq_ram_count_q;  // written to the RAM and not yet read
  reg iq_write_q;  // a word is written to the RAM in this cycle
  reg [WIDTH-1:0] iq_write_data_q;
  reg iq_read_en_q;  // the RAM is read in this cycle
  reg iq_read_q;  // a RAM read returns in this cycle
  wire [2:0] iq_out_level;
  wire [2:0] iq_out_level_next;
  wire [WIDTH-1:0] iq_rdata;
  wire iq_push = in_valid && in_ready;

  // A token that finds the RAM path empty skips it, so an idle queue adds no cycle.
  wire              iq_direct = iq_push && (iq_ram_count_q == {(ADDR_W + 1) {1'b0}}) && !iq_write_q
                                && !iq_read_en_q && !iq_read_q && (iq_out_level < OUT_DEPTH[2:0]);
  wire iq_ram_write = iq_push && !iq_direct;

  // RAM REQUESTS
  // The write and the read enable both leave from flops, because each drives
  // every macro of the RAM. A taken word is written a cycle later, and a read
  // is decided a cycle ahead from the counts of the next cycle.
  wire [ADDR_W:0] iq_ram_count_next = iq_ram_count_q + {{ADDR_W{1'b0}}, iq_write_q} - {{ADDR_W{1'b0}}, iq_read_en_q};
  wire            iq_read_next = (iq_ram_count_next != {(ADDR_W + 1) {1'b0}})
                                 && ({1'b0, iq_out_level_next} + {3'b000, iq_read_en_q} < OUT_DEPTH[3:0]);

  // A word counts from its push until it leaves the output buffer: in the
  // write register, in the RAM until its read, in the read return and in the
  // buffer. The ready flop takes the count of the next cycle.
  wire [ADDR_W+1:0] iq_total_next = {1'b0, iq_ram_count_next} + {{(ADDR_W + 1) {1'b0}}, iq_ram_write}
                                    + {{(ADDR_W + 1) {1'b0}}, iq_read_en_q}
                                    + {{(ADDR_W - 1) {1'b0}}, iq_out_level_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_wr_ptr_q    <= {ADDR_W{1'b0}};
      iq_rd_ptr_q    <= {ADDR_W{1'b0}};
      iq_ram_count_q <= {(ADDR_W + 1) {1'b0}};
      iq_write_q     <= 1'b0;
      iq_read_en_q   <= 1'b0;
      iq_read_q      <= 1'b0;
      in_ready       <= 1'b0;
    end else begin
      in_ready       <= in_enable && (iq_total_next < DEPTH[ADDR_W+1:0]);
      iq_write_q     <= iq_ram_write;
      iq_read_en_q   <= iq_read_next;
      iq_read_q      <= iq_read_en_q;
      iq_ram_count_q <= iq_ram_count_next;
      if (iq_write_q) begin
        iq_wr_ptr_q <= iq_wr_ptr_q + 1'b1;
      end
      if (iq_read_en_q) begin
        iq_rd_ptr_q <= iq_rd_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (iq_ram_write) begin
      iq_write_data_q <= in_data;
    end
  end

  // STORAGE
  emb_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (iq_write_q),
      .wr_addr(iq_wr_ptr_q),
      .wr_data(iq_write_data_q),
      .rd_en  (iq_read_en_q),
      .rd_addr(iq_rd_ptr_q),
      .rd_data(iq_rdata)
  );

  // OUTPUT BUFFER
  // Kept in flops, with the head of the next cycle worked out here, because
  // the row fence registers its answer for that head.
  reg [WIDTH-1:0] ob_mem_q[0:OUT_DEPTH-1];
  reg [1:0] ob_wr_ptr_q;
  reg [1:0] ob_rd_ptr_q;
  reg [2:0] ob_count_q;
  wire ob_push = iq_direct || iq_read_q;
  wire ob_pop = out_ready && out_valid;
  wire [WIDTH-1:0] ob_in_data = iq_read_q ? iq_rdata : in_data;
  wire [1:0] ob_rd_next = ob_rd_ptr_q + 1'b1;

  assign iq_out_level = ob_count_q;
  assign iq_out_level_next = ob_count_q + {2'b00, ob_push} - {2'b00, ob_pop};
  assign out_valid = (ob_count_q != 3'd0);
  assign out_data = ob_mem_q[ob_rd_ptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ob_wr_ptr_q <= 2'd0;
      ob_rd_ptr_q <= 2'd0;
      ob_count_q  <= 3'd0;
    end else begin
      if (ob_push) begin
        ob_wr_ptr_q <= ob_wr_ptr_q + 1'b1;
      end
      if (ob_pop) begin
        ob_rd_ptr_q <= ob_rd_next;
      end
      ob_count_q <= iq_out_level_next;
    end
  end

  always @(posedge clk) begin
    if (ob_push) begin
      ob_mem_q[ob_wr_ptr_q] <= ob_in_data;
    end
  end

  // NEXT HEAD
  // With no word to come the value is that of the input and is not used.
  wire ob_keep = out_valid && !ob_pop;
  wire ob_second = ob_pop && (ob_count_q > 3'd1);

  assign next_data = ob_keep ? out_data : (ob_second ? ob_mem_q[ob_rd_next] : ob_in_data);

endmodule
