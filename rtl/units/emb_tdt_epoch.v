// Epoch counter, tagged per-epoch retire counters and the oldest live epoch.
module emb_tdt_epoch (
    clk,
    rst_n,
    commit_apply,
    inc_valid,
    dec_valid,
    dec_slot,
    epoch,
    epoch_slot,
    oldest
);

  `include "emb_defs.vh"

  localparam SLOT_W = 5;  // EPOCH_COUNTERS = 17
  localparam COUNT_W = 5;  // 0 to NUM_TAGS
  localparam TREE_N = 32;
  localparam NODE_W = 1 + EPOCH_W + EPOCH_W;  // live, age, tag

  input wire clk;
  input wire rst_n;
  input wire commit_apply;
  input wire inc_valid;
  input wire dec_valid;
  input wire [SLOT_W-1:0] dec_slot;
  output wire [EPOCH_W-1:0] epoch;
  output wire [SLOT_W-1:0] epoch_slot;
  output wire [EPOCH_W-1:0] oldest;

  reg     [               EPOCH_W-1:0] epoch_q;
  reg     [                SLOT_W-1:0] epoch_slot_q;
  reg     [EPOCH_COUNTERS*EPOCH_W-1:0] epoch_tag_q;
  reg     [EPOCH_COUNTERS*COUNT_W-1:0] epoch_count_q;

  // FREE COUNTER FOR THE NEXT EPOCH
  // A counter that is zero and not current is taken first. The current counter is
  // retagged only when every other one holds jobs, which needs all 16 tags, so no
  // dispatch can add to it in that cycle.
  reg     [        EPOCH_COUNTERS-1:0] epoch_zero;
  reg     [                SLOT_W-1:0] epoch_new_slot;
  integer                              i;

  always @* begin
    epoch_new_slot = epoch_slot_q;
    for (i = 0; i < EPOCH_COUNTERS; i = i + 1) begin
      epoch_zero[i] = (epoch_count_q[i*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}});
    end
    for (i = EPOCH_COUNTERS - 1; i >= 0; i = i - 1) begin
      if (epoch_zero[i] && (i[SLOT_W-1:0] != epoch_slot_q)) begin
        epoch_new_slot = i[SLOT_W-1:0];
      end
    end
  end

  // COUNTERS
  genvar counter;

  generate
    for (counter = 0; counter < EPOCH_COUNTERS; counter = counter + 1) begin : g_count
      wire [COUNT_W-1:0] jobs = epoch_count_q[counter*COUNT_W+:COUNT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          epoch_count_q[counter*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else begin
          case ({
            inc_valid && (epoch_slot_q == counter[SLOT_W-1:0]),
            dec_valid && (dec_slot == counter[SLOT_W-1:0])
          })
            2'b10:   epoch_count_q[counter*COUNT_W+:COUNT_W] <= jobs + 1'b1;
            2'b01:   epoch_count_q[counter*COUNT_W+:COUNT_W] <= jobs - 1'b1;
            default: ;
          endcase
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q      <= {EPOCH_W{1'b0}};
      epoch_slot_q <= {SLOT_W{1'b0}};
      epoch_tag_q  <= {EPOCH_COUNTERS * EPOCH_W{1'b0}};
    end else begin
      if (commit_apply) begin
        epoch_q <= epoch_q + 1'b1;
        epoch_slot_q <= epoch_new_slot;
        epoch_tag_q[epoch_new_slot*EPOCH_W+:EPOCH_W] <= epoch_q + 1'b1;
      end
    end
  end

  assign epoch      = epoch_q;
  assign epoch_slot = epoch_slot_q;

  // OLDEST LIVE EPOCH
  // The minimum is a compare tree over ages (EPOCH - tag), registered every two
  // levels. Its result lags the counters by four cycles and is never newer than
  // the true oldest epoch.
  function [NODE_W-1:0] older;
    input [NODE_W-1:0] a;
    input [NODE_W-1:0] b;
    begin
      if (a[NODE_W-1] && (!b[NODE_W-1] || (a[2*EPOCH_W-1:EPOCH_W] >= b[2*EPOCH_W-1:EPOCH_W]))) begin
        older = a;
      end else begin
        older = b;
      end
    end
  endfunction

  reg [     TREE_N*NODE_W-1:0] old_leaf;
  reg [     TREE_N*NODE_W-1:0] old_leaf_q;
  reg [           EPOCH_W-1:0] old_epoch_s1;
  reg [           EPOCH_W-1:0] old_epoch_s2;
  reg [           EPOCH_W-1:0] old_epoch_s3;
  reg [ (TREE_N/4)*NODE_W-1:0] old_s2;
  reg [(TREE_N/16)*NODE_W-1:0] old_s3;
  reg [           EPOCH_W-1:0] oldest_q;
  reg [ (TREE_N/2)*NODE_W-1:0] old_l1;
  reg [ (TREE_N/4)*NODE_W-1:0] old_l2;
  reg [ (TREE_N/8)*NODE_W-1:0] old_l3;
  reg [(TREE_N/16)*NODE_W-1:0] old_l4;
  reg [            NODE_W-1:0] old_l5;

  always @* begin
    for (i = 0; i < TREE_N; i = i + 1) begin
      if (i < EPOCH_COUNTERS) begin
        old_leaf[i*NODE_W+:NODE_W] = {
          !epoch_zero[i], epoch_q - epoch_tag_q[i*EPOCH_W+:EPOCH_W], epoch_tag_q[i*EPOCH_W+:EPOCH_W]
        };
      end else begin
        old_leaf[i*NODE_W+:NODE_W] = {NODE_W{1'b0}};
      end
    end
  end

  always @* begin
    for (i = 0; i < TREE_N / 2; i = i + 1) begin
      old_l1[i*NODE_W+:NODE_W] =
          older(old_leaf_q[(2*i)*NODE_W+:NODE_W], old_leaf_q[(2*i+1)*NODE_W+:NODE_W]);
    end
    for (i = 0; i < TREE_N / 4; i = i + 1) begin
      old_l2[i*NODE_W+:NODE_W] =
          older(old_l1[(2*i)*NODE_W+:NODE_W], old_l1[(2*i+1)*NODE_W+:NODE_W]);
    end
    for (i = 0; i < TREE_N / 8; i = i + 1) begin
      old_l3[i*NODE_W+:NODE_W] =
          older(old_s2[(2*i)*NODE_W+:NODE_W], old_s2[(2*i+1)*NODE_W+:NODE_W]);
    end
    for (i = 0; i < TREE_N / 16; i = i + 1) begin
      old_l4[i*NODE_W+:NODE_W] =
          older(old_l3[(2*i)*NODE_W+:NODE_W], old_l3[(2*i+1)*NODE_W+:NODE_W]);
    end
    old_l5 = older(old_s3[0+:NODE_W], old_s3[NODE_W+:NODE_W]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_leaf_q   <= {TREE_N * NODE_W{1'b0}};
      old_epoch_s1 <= {EPOCH_W{1'b0}};
      old_epoch_s2 <= {EPOCH_W{1'b0}};
      old_epoch_s3 <= {EPOCH_W{1'b0}};
      old_s2       <= {(TREE_N / 4) * NODE_W{1'b0}};
      old_s3       <= {(TREE_N / 16) * NODE_W{1'b0}};
      oldest_q     <= {EPOCH_W{1'b0}};
    end else begin
      old_leaf_q   <= old_leaf;
      old_epoch_s1 <= epoch_q;
      old_s2       <= old_l2;
      old_epoch_s2 <= old_epoch_s1;
      old_s3       <= old_l4;
      old_epoch_s3 <= old_epoch_s2;
      oldest_q     <= old_l5[NODE_W-1] ? old_l5[EPOCH_W-1:0] : old_epoch_s3;
    end
  end

  assign oldest = oldest_q;

endmodule
