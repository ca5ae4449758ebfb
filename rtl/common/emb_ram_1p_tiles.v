// Array of ASAP7 one-port SRAM macros behind emb_ram_1p.
`ifdef EMB_MACROS
module emb_ram_1p_tiles #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    parameter HOLD   = 0
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // MACRO SHAPES
  // 0 fakeram7_256x256, 1 fakeram7_64x256, 2 fakeram7_2048x39, 3 fakeram_256x128,
  // 4 fakeram_256x64
  localparam KINDS = 5;

  function integer macro_depth;
    input integer kind;
    case (kind)
      0:       macro_depth = 256;
      1:       macro_depth = 64;
      2:       macro_depth = 2048;
      3:       macro_depth = 256;
      default: macro_depth = 256;
    endcase
  endfunction

  function integer macro_addr_w;
    input integer kind;
    case (kind)
      0:       macro_addr_w = 8;
      1:       macro_addr_w = 6;
      2:       macro_addr_w = 11;
      3:       macro_addr_w = 8;
      default: macro_addr_w = 8;
    endcase
  endfunction

  function integer macro_width;
    input integer kind;
    case (kind)
      0:       macro_width = 256;
      1:       macro_width = 256;
      2:       macro_width = 39;
      3:       macro_width = 128;
      default: macro_width = 64;
    endcase
  endfunction

  // Cell area in square microns from the platform Liberty files, rounded.
  function integer macro_area;
    input integer kind;
    case (kind)
      0:       macro_area = 2752;
      1:       macro_area = 1517;
      2:       macro_area = 3354;
      3:       macro_area = 1376;
      default: macro_area = 688;
    endcase
  endfunction

  `include "emb_ram_tiles.vh"

  // ADDRESS SPLIT
  // Zeros above the address give a shallow array row 0 and a zero-extended word address. The
  // top zeros are never used, hence the waiver.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W+MACRO_AW-1:0] addr_ext = {{MACRO_AW{1'b0}}, addr};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [       MACRO_AW-1:0] word = addr_ext[MACRO_AW-1:0];
  wire [          ROW_W-1:0] row_sel = addr_ext[MACRO_AW+:ROW_W];

  reg  [          PAD_W-1:0] wdata_pad;

  always @(*) begin
    wdata_pad = {PAD_W{1'b0}};
    wdata_pad[WIDTH-1:0] = wdata;
  end

  // MACROS
  wire [ROWS*PAD_W-1:0] row_rdata;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_en = en && (row_sel == row[ROW_W-1:0]);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (KIND == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(word),
              .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end else if (KIND == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(word),
              .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end else if (KIND == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(word),
              .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end else if (KIND == 3) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(word),
              .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(word),
              .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

  // READ ROW SELECT AND HOLD
  wire rd_take = en && !we;

  emb_ram_tile_read #(
      .WIDTH(WIDTH),
      .ROWS (ROWS),
      .PAD_W(PAD_W),
      .ROW_W(ROW_W),
      .HOLD (HOLD)
  ) u_read (
      .clk      (clk),
      .rd_take  (rd_take),
      .rd_row   (row_sel),
      .row_rdata(row_rdata),
      .rdata    (rdata)
  );

endmodule
`endif
