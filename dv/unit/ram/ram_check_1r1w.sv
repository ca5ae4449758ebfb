// Random traffic on one emb_ram_1r1w shape against a reference array.
module ram_check_1r1w #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 128,
    parameter int ADDR_W = 7,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   reads,
    output int   collisions
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  emb_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // REFERENCE
  // A read of the word written in the same cycle returns the old word.
  logic [WIDTH-1:0] ref_mem     [DEPTH];
  logic [WIDTH-1:0] ref_rd_data;
  logic             ref_valid;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      ref_mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      ref_rd_data <= ref_mem[rd_addr];
      ref_valid   <= 1'b1;
    end
  end

  always_ff @(negedge clk) begin
    if (ref_valid && !done) begin
      if (rd_data !== ref_rd_data) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display("ERROR ram_1r1w %0dx%0d: rd_data %h expected %h at %0t", WIDTH, DEPTH, rd_data,
                   ref_rd_data, $time);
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
    wr_en      = 1'b0;
    wr_addr    = '0;
    wr_data    = '0;
    rd_en      = 1'b0;
    rd_addr    = '0;
    done       = 1'b0;
    errors     = 0;
    reads      = 0;
    collisions = 0;
    ref_valid  = 1'b0;
    wait (start);

    // Fill every word so that no read sees an unwritten one.
    for (int word = 0; word < DEPTH; word++) begin
      @(posedge clk);
      wr_en   <= 1'b1;
      wr_addr <= ADDR_W'(word);
      wr_data <= random_word();
    end

    // A quarter of the reads go to the word being written.
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [ADDR_W-1:0] next_wr_addr;
      logic              next_wr_en;
      logic              next_rd_en;
      @(posedge clk);
      next_wr_en   = ($urandom_range(99) < 50);
      next_rd_en   = ($urandom_range(99) < 50);
      next_wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
      rd_en   <= next_rd_en;
      if ($urandom_range(99) < 25) begin
        rd_addr <= next_wr_addr;
        if (next_wr_en && next_rd_en) begin
          collisions <= collisions + 1;
        end
      end else begin
        rd_addr <= ADDR_W'($urandom_range(DEPTH - 1));
      end
      if (next_rd_en) begin
        reads <= reads + 1;
      end
      if ($urandom_range(99) < 3) begin
        @(posedge clk);
        wr_en <= 1'b0;
        rd_en <= 1'b0;
        repeat ($urandom_range(8)) @(posedge clk);
      end
    end

    @(posedge clk);
    wr_en <= 1'b0;
    rd_en <= 1'b0;
    repeat (2) @(posedge clk);
    done <= 1'b1;
  end

endmodule
