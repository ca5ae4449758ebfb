// Random traffic on one emb_ram_1r1w or emb_ram_1r1w_mask shape against a reference array.
module ram_check_1r1w #(
    parameter int WIDTH     = 64,
    parameter int DEPTH     = 128,
    parameter int ADDR_W    = 7,
    parameter int HOLD      = 0,
    parameter int MASK      = 0,     // emb_ram_1r1w_mask with random write masks
    parameter int FLOP_BITS = 4096,  // emb_ram_1r1w_mask only
    parameter int CYCLES    = 20000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   reads,
    output int   collisions,
    output int   partial_writes
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_mask;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  if (MASK != 0) begin : g_mask
    emb_ram_1r1w_mask #(
        .WIDTH    (WIDTH),
        .DEPTH    (DEPTH),
        .ADDR_W   (ADDR_W),
        .FLOP_BITS(FLOP_BITS),
        .HOLD     (HOLD)
    ) u_dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_mask(wr_mask),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_plain
    emb_ram_1r1w #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W),
        .HOLD  (HOLD)
    ) u_dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

  ram_reference #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .HOLD  (HOLD),
      .NAME  ((MASK != 0) ? "ram_1r1w_mask" : "ram_1r1w")
  ) u_reference (
      .clk    (clk),
      .done   (done),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .errors (errors)
  );

  // Masks are all ones, one half, the other half or random bits, so the halves of a word are
  // written apart as the stream buffer does.
  function automatic logic [WIDTH-1:0] random_mask();
    logic [WIDTH-1:0] half = '0;
    for (int bit_index = 0; bit_index < WIDTH / 2; bit_index++) begin
      half[bit_index] = 1'b1;
    end
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return half;
      2: return ~half;
      default: return WIDTH'(ram_check_pkg::random_bits(WIDTH));
    endcase
  endfunction

  // STIMULUS
  initial begin
    wr_en          = 1'b0;
    wr_addr        = '0;
    wr_mask        = '1;
    wr_data        = '0;
    rd_en          = 1'b0;
    rd_addr        = '0;
    done           = 1'b0;
    reads          = 0;
    collisions     = 0;
    partial_writes = 0;
    wait (start);

    // Fill every word so that no read sees an unwritten bit.
    for (int word = 0; word < DEPTH; word++) begin
      @(posedge clk);
      wr_en   <= 1'b1;
      wr_addr <= ADDR_W'(word);
      wr_mask <= '1;
      wr_data <= WIDTH'(ram_check_pkg::random_bits(WIDTH));
    end

    // A quarter of the reads go to the word being written.
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [ADDR_W-1:0] next_wr_addr;
      logic [ WIDTH-1:0] next_wr_mask;
      logic              next_wr_en;
      logic              next_rd_en;
      @(posedge clk);
      next_wr_en   = ($urandom_range(99) < 50);
      next_rd_en   = ($urandom_range(99) < 50);
      next_wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      next_wr_mask = (MASK != 0) ? random_mask() : '1;
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_mask <= next_wr_mask;
      wr_data <= WIDTH'(ram_check_pkg::random_bits(WIDTH));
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
      if (next_wr_en && !(&next_wr_mask)) begin
        partial_writes <= partial_writes + 1;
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
