// Random traffic on one emb_ram_1p shape against a reference array.
module ram_check_1p #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8,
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
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_mem   [DEPTH];
  logic [WIDTH-1:0] ref_rdata;
  logic             ref_valid;

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        ref_mem[addr] <= wdata;
      end else begin
        ref_rdata <= ref_mem[addr];
        ref_valid <= 1'b1;
      end
    end
  end

  // Both sides hold their last read, so the output is compared in every cycle.
  always_ff @(negedge clk) begin
    if (ref_valid && !done) begin
      if (rdata !== ref_rdata) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display("ERROR ram_1p %0dx%0d: rdata %h expected %h at %0t", WIDTH, DEPTH, rdata,
                   ref_rdata, $time);
        end
      end
    end
  end

  // STIMULUS
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    en        = 1'b0;
    we        = 1'b0;
    addr      = '0;
    wdata     = '0;
    done      = 1'b0;
    errors    = 0;
    reads     = 0;
    ref_valid = 1'b0;
    wait (start);

    // Fill every word so that no read sees an unwritten one.
    for (int word = 0; word < DEPTH; word++) begin
      @(posedge clk);
      en    <= 1'b1;
      we    <= 1'b1;
      addr  <= ADDR_W'(word);
      wdata <= random_word();
    end

    // Reads, writes and idle cycles, with runs of idle cycles to test the hold.
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      en    <= ($urandom_range(99) < 60);
      we    <= ($urandom_range(99) < 40);
      addr  <= ADDR_W'($urandom_range(DEPTH - 1));
      wdata <= random_word();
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
