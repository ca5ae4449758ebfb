// One-port RAM with a registered read.
module emb_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    // Only the macro tiles use HOLD, because the behavioural array always keeps its last read.
    /* verilator lint_off UNUSEDPARAM */
    parameter HOLD   = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Arrays of 4,096 bits or less stay in flops, larger ones are built from SRAM macros.
`ifdef EMB_MACROS
  localparam USE_MACROS = (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macros
`ifdef EMB_MACROS
      emb_ram_1p_tiles #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .HOLD  (HOLD)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
`endif
    end else begin : g_array
      // BEHAVIOURAL ARRAY
      reg [WIDTH-1:0] mem     [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
