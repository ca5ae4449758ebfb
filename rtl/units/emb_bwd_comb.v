// Combining datapath: scale a gradient chunk and add it into its store word.
module emb_bwd_comb (
    clk,
    rst_n,
    op_valid,
    op_half,
    op_addr,
    op_chunk,
    op_elems,
    op_scale,
    op_new,
    op_last,
    busy_addr,
    busy_valid,
    gb_rd_en,
    gb_rd_chunk,
    gb_rd_data,
    st_rd_en,
    st_rd_half,
    st_rd_addr,
    st_rd_data,
    st_wr_en,
    st_wr_half,
    st_wr_addr,
    st_wr_data,
    done_valid,
    done_half
);

  `include "emb_defs.vh"

  localparam CHUNK_BITS = LANES * 32;
  localparam STAGES = 7;  // issue, buffer read, two multiply stages, three add stages
  localparam HAZ_STAGES = 4;

  input wire clk;
  input wire rst_n;

  input wire op_valid;
  input wire op_half;
  input wire [STORE_ADDR_W-1:0] op_addr;
  input wire [GBUF_ADDR_W-1:0] op_chunk;
  input wire [LANE_W:0] op_elems;  // elements of the chunk below the dimension, 1 to LANES
  input wire [31:0] op_scale;
  input wire op_new;
  input wire op_last;  // last operation of its token
  output wire [HAZ_STAGES*(STORE_ADDR_W+1)-1:0] busy_addr;
  output wire [HAZ_STAGES-1:0] busy_valid;

  output wire gb_rd_en;
  output wire [GBUF_ADDR_W-1:0] gb_rd_chunk;
  input wire [CHUNK_BITS-1:0] gb_rd_data;

  output wire st_rd_en;
  output wire st_rd_half;
  output wire [STORE_ADDR_W-1:0] st_rd_addr;
  input wire [CHUNK_BITS-1:0] st_rd_data;

  output wire st_wr_en;
  output wire st_wr_half;
  output wire [STORE_ADDR_W-1:0] st_wr_addr;
  output wire [CHUNK_BITS-1:0] st_wr_data;

  output wire done_valid;
  output wire done_half;

  // OPERATION PIPELINE, STAGE 1 TO 6
  reg [STAGES-1:1] pipe_valid;
  reg [STAGES-1:1] pipe_half;
  /* verilator lint_off UNUSEDSIGNAL */
  // The new-row flag is read at the add stage only.
  reg [STAGES-1:1] pipe_new;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [STAGES-1:1] pipe_last;
  reg [STORE_ADDR_W-1:0] pipe_addr[1:STAGES-2];  // the store takes the write address in stage 5
  reg [LANE_W:0] elems_s1;
  reg [LANE_W:0] elems_s2;
  reg [LANE_W:0] elems_s3;
  reg [31:0] scale_s1;
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= {(STAGES - 1) {1'b0}};
      pipe_half  <= {(STAGES - 1) {1'b0}};
      pipe_new   <= {(STAGES - 1) {1'b0}};
      pipe_last  <= {(STAGES - 1) {1'b0}};
      elems_s1   <= {(LANE_W + 1) {1'b0}};
      elems_s2   <= {(LANE_W + 1) {1'b0}};
      elems_s3   <= {(LANE_W + 1) {1'b0}};
      scale_s1   <= 32'd0;
      for (s = 1; s < STAGES - 1; s = s + 1) begin
        pipe_addr[s] <= {STORE_ADDR_W{1'b0}};
      end
    end else begin
      pipe_valid <= {pipe_valid[STAGES-2:1], op_valid};
      pipe_half <= {pipe_half[STAGES-2:1], op_half};
      pipe_new <= {pipe_new[STAGES-2:1], op_new};
      pipe_last <= {pipe_last[STAGES-2:1], op_last};
      pipe_addr[1] <= op_addr;
      for (s = 2; s < STAGES - 1; s = s + 1) begin
        pipe_addr[s] <= pipe_addr[s-1];
      end
      elems_s1 <= op_elems;
      elems_s2 <= elems_s1;
      elems_s3 <= elems_s2;
      scale_s1 <= op_scale;
    end
  end

  genvar h;
  generate
    for (h = 0; h < HAZ_STAGES; h = h + 1) begin : g_haz
      assign busy_addr[h*(STORE_ADDR_W+1)+:STORE_ADDR_W+1] = {pipe_half[h+1], pipe_addr[h+1]};
      assign busy_valid[h] = pipe_valid[h+1];
    end
  endgenerate

  // GRADIENT READ
  assign gb_rd_en    = op_valid;
  assign gb_rd_chunk = op_chunk;

  // SCALE
  wire [CHUNK_BITS-1:0] prod_s3;
  genvar e;
  generate
    for (e = 0; e < LANES; e = e + 1) begin : g_mul
      emb_fp32_mul u_mul (
          .clk (clk),
          .en  (1'b1),
          .a   (gb_rd_data[e*32+:32]),
          .b   (scale_s1),
          .prod(prod_s3[e*32+:32])
      );
    end
  endgenerate

  // STORE READ REQUEST
  // The store registers the request and reads in stage 2, one cycle before the product.
  assign st_rd_en   = pipe_valid[1];
  assign st_rd_half = pipe_half[1];
  assign st_rd_addr = pipe_addr[1];

  // ADD, A NEW ROW ADDS -0 SO THAT ITS FIRST CONTRIBUTION IS TAKEN AS IS
  // Lanes past the dimension add +0 to +0 whatever the scale, because the sum of
  // squares reads them.
  generate
    for (e = 0; e < LANES; e = e + 1) begin : g_add
      wire lane_on = (e < elems_s3);
      wire [31:0] add_new = lane_on ? prod_s3[e*32+:32] : 32'd0;
      wire [31:0] add_old = !lane_on ? 32'd0 : pipe_new[3] ? BWD_ADD_IDENTITY : st_rd_data[e*32+:32];

      emb_fp32_add u_add (
          .clk(clk),
          .en (1'b1),
          .a  (add_new),
          .b  (add_old),
          .sum(st_wr_data[e*32+:32])
      );
    end
  endgenerate

  // STORE WRITE, REQUESTED IN STAGE 5 AND WRITTEN IN STAGE 6
  assign st_wr_en   = pipe_valid[5];
  assign st_wr_half = pipe_half[5];
  assign st_wr_addr = pipe_addr[5];
  assign done_valid = pipe_valid[6] && pipe_last[6];
  assign done_half  = pipe_half[6];

endmodule
