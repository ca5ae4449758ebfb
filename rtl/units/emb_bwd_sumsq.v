// Sum of squares of combined rows: add tree within a chunk, chunk sums in order.
module emb_bwd_sumsq (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_slot,
    in_first,
    in_last,
    out_valid,
    out_sum
);

  `include "emb_defs.vh"

  localparam CHUNK_BITS = LANES * 32;
  localparam TREE_LAT = 2 + 3 * LANE_W;  // squares, then one add per tree level
  localparam LOOP_LAT = 3;
  localparam META_W = 4;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [CHUNK_BITS-1:0] in_data;
  input wire in_slot;  // row of the interleaved pair
  input wire in_first;  // chunk 0 of the row
  input wire in_last;  // last chunk of the row
  output reg out_valid;
  output reg [31:0] out_sum;

  // SQUARES
  wire [CHUNK_BITS-1:0] tree_level[0:LANE_W];
  genvar e;
  genvar l;
  generate
    for (e = 0; e < LANES; e = e + 1) begin : g_sq
      emb_fp32_mul u_sq (
          .clk (clk),
          .en  (1'b1),
          .a   (in_data[e*32+:32]),
          .b   (in_data[e*32+:32]),
          .prod(tree_level[0][e*32+:32])
      );
    end

    // ADD TREE, PAIRS OF ADJACENT LANES FIRST
    for (l = 1; l <= LANE_W; l = l + 1) begin : g_level
      for (e = 0; e < (LANES >> l); e = e + 1) begin : g_add
        emb_fp32_add u_add (
            .clk(clk),
            .en (1'b1),
            .a  (tree_level[l-1][(2*e)*32+:32]),
            .b  (tree_level[l-1][(2*e+1)*32+:32]),
            .sum(tree_level[l][e*32+:32])
        );
      end
      if ((LANES >> l) < LANES) begin : g_pad
        assign tree_level[l][CHUNK_BITS-1:(LANES>>l)*32] = {(CHUNK_BITS - (LANES >> l) * 32) {1'b0}};
      end
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // Only lane 0 of the last level holds the chunk sum.
  wire [CHUNK_BITS-1:0] tree_out = tree_level[LANE_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] chunk_sum = tree_out[31:0];

  // META ALONG THE TREE
  reg [META_W*TREE_LAT-1:0] tree_meta;
  wire [META_W-1:0] meta_in = {in_valid, in_slot, in_first, in_last};
  wire [META_W-1:0] meta_out = tree_meta[META_W*(TREE_LAT-1)+:META_W];
  wire cs_valid = meta_out[3];
  wire cs_slot = meta_out[2];
  wire cs_first = meta_out[1];
  wire cs_last = meta_out[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_meta <= {(META_W * TREE_LAT) {1'b0}};
    end else begin
      tree_meta <= {tree_meta[META_W*(TREE_LAT-1)-1:0], meta_in};
    end
  end

  // CHUNK-ORDER LOOP, TWO ROWS INTERLEAVED
  // A row's chunk sums come at least four cycles apart, so the three-stage add has
  // returned the row's running sum before its next chunk sum arrives.
  reg [31:0] loop_acc[0:1];
  reg [LOOP_LAT-1:0] loop_valid;
  reg [LOOP_LAT-1:0] loop_slot;
  reg [LOOP_LAT-1:0] loop_last;
  wire [31:0] loop_sum;
  wire loop_go = cs_valid && !cs_first;

  emb_fp32_add u_loop (
      .clk(clk),
      .en (1'b1),
      .a  (loop_acc[cs_slot]),
      .b  (chunk_sum),
      .sum(loop_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid  <= {LOOP_LAT{1'b0}};
      loop_slot   <= {LOOP_LAT{1'b0}};
      loop_last   <= {LOOP_LAT{1'b0}};
      loop_acc[0] <= 32'd0;
      loop_acc[1] <= 32'd0;
      out_valid   <= 1'b0;
      out_sum     <= 32'd0;
    end else begin
      loop_valid <= {loop_valid[LOOP_LAT-2:0], loop_go};
      loop_slot  <= {loop_slot[LOOP_LAT-2:0], cs_slot};
      loop_last  <= {loop_last[LOOP_LAT-2:0], cs_last};
      out_valid  <= 1'b0;
      if (cs_valid && cs_first) begin
        if (cs_last) begin
          out_valid <= 1'b1;
          out_sum   <= chunk_sum;
        end else begin
          loop_acc[cs_slot] <= chunk_sum;
        end
      end
      if (loop_valid[LOOP_LAT-1]) begin
        if (loop_last[LOOP_LAT-1]) begin
          out_valid <= 1'b1;
          out_sum   <= loop_sum;
        end else begin
          loop_acc[loop_slot[LOOP_LAT-1]] <= loop_sum;
        end
      end
    end
  end

endmodule
