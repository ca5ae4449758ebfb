// Read row select and optional word hold behind a tiled RAM.
`ifdef EMB_MACROS
module emb_ram_tile_read #(
    parameter WIDTH = 32,
    parameter ROWS  = 1,
    parameter PAD_W = 32,
    parameter ROW_W = 1,
    parameter HOLD  = 0
) (
    input  wire                  clk,
    input  wire                  rd_take,
    input  wire [     ROW_W-1:0] rd_row,
    input  wire [ROWS*PAD_W-1:0] row_rdata,
    output wire [     WIDTH-1:0] rdata
);

  // ROW SELECT
  // The flops here need no reset. rd_fresh_q is loaded from the read enable in every cycle,
  // and the row and held word are used only after a read has loaded them.
  reg  [ROW_W-1:0] rd_row_q;

  // The zero padding of the last column is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] rd_row_data = row_rdata[rd_row_q*PAD_W+:PAD_W];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rd_take) begin
      rd_row_q <= rd_row;
    end
  end

  // WORD HOLD
  // The macro output is undefined after a cycle without a read. Users that keep using the
  // word after that set HOLD, and the last word read is then kept in flops.
  generate
    if (HOLD != 0) begin : g_hold
      reg             rd_fresh_q;
      reg [WIDTH-1:0] rd_hold_q;

      always @(posedge clk) begin
        rd_fresh_q <= rd_take;
        if (rd_fresh_q) begin
          rd_hold_q <= rd_row_data[WIDTH-1:0];
        end
      end

      assign rdata = rd_fresh_q ? rd_row_data[WIDTH-1:0] : rd_hold_q;
    end else begin : g_direct
      assign rdata = rd_row_data[WIDTH-1:0];
    end
  endgenerate

endmodule
`endif
