// Random traffic on one emb_ram_1p shape against a reference array.
module ram_check_1p #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8,
    parameter int HOLD   = 0,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   reads
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  emb_ram_1p #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .HOLD  (HOLD)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  ram_reference #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .HOLD  (HOLD),
      .NAME  ("ram_1p")
  ) u_reference (
      .clk    (clk),
      .done   (done),
      .wr_en  (en && we),
      .wr_addr(addr),
      .wr_mask('1),
      .wr_data(wdata),
      .rd_en  (en && !we),
      .rd_addr(addr),
      .rd_data(rdata),
      .errors (errors)
  );

  // STIMULUS
  initial begin
    en    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    done  = 1'b0;
    reads = 0;
    wait (start);

    // Fill every word so that no read sees an unwritten one.
    for (int word = 0; word < DEPTH; word++) begin
      @(posedge clk);
      en    <= 1'b1;
      we    <= 1'b1;
      addr  <= ADDR_W'(word);
      wdata <= WIDTH'(ram_check_pkg::random_bits(WIDTH));
    end

    // Reads, writes and idle cycles, with runs of idle cycles to test the hold.
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      en    <= ($urandom_range(99) < 60);
      we    <= ($urandom_range(99) < 40);
      addr  <= ADDR_W'($urandom_range(DEPTH - 1));
      wdata <= WIDTH'(ram_check_pkg::random_bits(WIDTH));
      if (en && !we) begin
        reads <= reads + 1;
      end
      if ($urandom_range(99) < 3) begin
        en <= 1'b0;
        repeat ($urandom_range(8)) @(posedge clk);
      end
    end

    @(posedge clk);
    en <= 1'b0;
    repeat (2) @(posedge clk);
    done <= 1'b1;
  end

endmodule
