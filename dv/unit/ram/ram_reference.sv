// Reference array and read compare shared by the RAM wrapper checks.
package ram_check_pkg;

  function automatic logic [1023:0] random_bits(input int width);
    logic [1023:0] bits = '0;
    for (int bit_index = 0; bit_index < width; bit_index += 32) begin
      bits = (bits << 32) | 1024'($urandom());
    end
    return bits;
  endfunction

endpackage

module ram_reference #(
    parameter int    WIDTH  = 64,
    parameter int    DEPTH  = 128,
    parameter int    ADDR_W = 7,
    parameter int    HOLD   = 0,
    parameter string NAME   = "ram"
) (
    input  logic              clk,
    input  logic              done,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_mask,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    input  logic [ WIDTH-1:0] rd_data,
    output int                errors
);

  // REFERENCE
  // A read of the word written in the same cycle returns the old word.
  logic [WIDTH-1:0] ref_mem     [DEPTH];
  logic [WIDTH-1:0] ref_rd_data;
  logic             ref_valid;
  logic             ref_fresh;

  initial begin
    errors    = 0;
    ref_valid = 1'b0;
    ref_fresh = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      ref_mem[wr_addr] <= (ref_mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
    ref_fresh <= rd_en;
    if (rd_en) begin
      ref_rd_data <= ref_mem[rd_addr];
      ref_valid   <= 1'b1;
    end
  end

  // COMPARE
  // A wrapper with HOLD keeps its last read word, so it is compared in every cycle. Without
  // HOLD the word is defined only in the cycle after its read.
  always_ff @(negedge clk) begin
    if (ref_valid && ((HOLD != 0) || ref_fresh) && !done) begin
      if (rd_data !== ref_rd_data) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display("ERROR %s %0dx%0d hold=%0d: read %h expected %h at %0t", NAME, WIDTH, DEPTH,
                   HOLD, rd_data, ref_rd_data, $time);
        end
      end
    end
  end

endmodule
