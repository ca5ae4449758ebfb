// Two-port RAM with a bit write mask, one write port and one registered read port.
module emb_ram_1r1w_mask #(
    parameter WIDTH     = 64,
    parameter DEPTH     = 64,
    parameter ADDR_W    = 6,
    // Only the macro mapping uses these two.
    /* verilator lint_off UNUSEDPARAM */
    parameter FLOP_BITS = 4096,  // larger arrays are built from macros
    parameter HOLD      = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef EMB_MACROS
  localparam USE_MACROS = (WIDTH * DEPTH > FLOP_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macros
`ifdef EMB_MACROS
      emb_ram_1r1w_tiles #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .HOLD  (HOLD)
      ) u_tiles (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_mask(wr_mask),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
`endif
    end else begin : g_array
      // BEHAVIOURAL ARRAY
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;
      integer         b;

      always @(posedge clk) begin
        if (wr_en) begin
          for (b = 0; b < WIDTH; b = b + 1) begin
            if (wr_mask[b]) begin
              mem[wr_addr][b] <= wr_data[b];
            end
          end
        end
      end

      // A read of the address being written returns the old word, as the macros do.
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
