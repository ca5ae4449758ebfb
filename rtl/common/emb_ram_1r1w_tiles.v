// Array of ASAP7 register-file macros behind emb_ram_1r1w.
`ifdef EMB_MACROS
module emb_ram_1r1w_tiles #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    parameter HOLD   = 0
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

  // MACRO SHAPES
  // 0 fakeregfile_128x64, 1 fakeregfile_64x64, 2 fakeregfile_32x46
  localparam KINDS = 3;

  function integer macro_depth;
    input integer kind;
    case (kind)
      0:       macro_depth = 128;
      1:       macro_depth = 64;
      default: macro_depth = 32;
    endcase
  endfunction

  function integer macro_addr_w;
    input integer kind;
    case (kind)
      0:       macro_addr_w = 7;
      1:       macro_addr_w = 6;
      default: macro_addr_w = 5;
    endcase
  endfunction

  function integer macro_width;
    input integer kind;
    case (kind)
      0:       macro_width = 64;
      1:       macro_width = 64;
      default: macro_width = 46;
    endcase
  endfunction

  // Cell area in square microns from the platform Liberty files, rounded.
  function integer macro_area;
    input integer kind;
    case (kind)
      0:       macro_area = 275;
      1:       macro_area = 229;
      default: macro_area = 82;
    endcase
  endfunction

  `include "emb_ram_tiles.vh"

  // ADDRESS SPLIT
  // Zeros above the address give a shallow array row 0 and a zero-extended word address. The
  // top zeros are never used, hence the waiver.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W+MACRO_AW-1:0] wr_addr_ext = {{MACRO_AW{1'b0}}, wr_addr};
  wire [ADDR_W+MACRO_AW-1:0] rd_addr_ext = {{MACRO_AW{1'b0}}, rd_addr};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [       MACRO_AW-1:0] wr_word = wr_addr_ext[MACRO_AW-1:0];
  wire [          ROW_W-1:0] wr_row = wr_addr_ext[MACRO_AW+:ROW_W];
  wire [       MACRO_AW-1:0] rd_word = rd_addr_ext[MACRO_AW-1:0];
  wire [          ROW_W-1:0] rd_row = rd_addr_ext[MACRO_AW+:ROW_W];

  reg  [          PAD_W-1:0] wr_pad;
  reg  [          PAD_W-1:0] wr_mask_pad;

  always @(*) begin
    wr_pad = {PAD_W{1'b0}};
    wr_pad[WIDTH-1:0] = wr_data;
    wr_mask_pad = {PAD_W{1'b0}};
    wr_mask_pad[WIDTH-1:0] = wr_mask;
  end

  // MACROS
  wire [ROWS*PAD_W-1:0] row_rd_data;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_wr = wr_en && (wr_row == row[ROW_W-1:0]);
      wire row_rd = rd_en && (rd_row == row[ROW_W-1:0]);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr),
              .waddr_in (wr_word),
              .wdata_in (wr_pad[col*MACRO_W+:MACRO_W]),
              .wmask_in (wr_mask_pad[col*MACRO_W+:MACRO_W]),
              .rclk     (clk),
              .ren_in   (row_rd),
              .raddr_in (rd_word),
              .rdata_out(row_rd_data[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr),
              .waddr_in (wr_word),
              .wdata_in (wr_pad[col*MACRO_W+:MACRO_W]),
              .wmask_in (wr_mask_pad[col*MACRO_W+:MACRO_W]),
              .rclk     (clk),
              .ren_in   (row_rd),
              .raddr_in (rd_word),
              .rdata_out(row_rd_data[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr),
              .waddr_in (wr_word),
              .wdata_in (wr_pad[col*MACRO_W+:MACRO_W]),
              .wmask_in (wr_mask_pad[col*MACRO_W+:MACRO_W]),
              .rclk     (clk),
              .ren_in   (row_rd),
              .raddr_in (rd_word),
              .rdata_out(row_rd_data[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

  // READ ROW SELECT AND HOLD
  emb_ram_tile_read #(
      .WIDTH(WIDTH),
      .ROWS (ROWS),
      .PAD_W(PAD_W),
      .ROW_W(ROW_W),
      .HOLD (HOLD)
  ) u_read (
      .clk      (clk),
      .rd_take  (rd_en),
      .rd_row   (rd_row),
      .row_rdata(row_rd_data),
      .rdata    (rd_data)
  );

endmodule
`endif
