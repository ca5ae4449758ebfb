// One bank of the row CAM. Each entry decodes its own write enable, so the row word is never
// written through a variable part-select of the bank.
module emb_bwd_cam_bank #(
    parameter ENTRIES = 64,
    parameter SLOT_W  = 6
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               alloc,
    input  wire [ SLOT_W-1:0] alloc_slot,
    input  wire [       31:0] key,
    output wire [ENTRIES-1:0] match
);

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [SLOT_W-1:0] SLOT = entry;
      wire write = alloc && (alloc_slot == SLOT);
      reg valid;
      reg [31:0] row;  // flops, compared every cycle

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid <= 1'b0;
        end else if (clear) begin
          valid <= 1'b0;
        end else if (write) begin
          valid <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (write) begin
          row <= key;
        end
      end

      assign match[entry] = valid && (row == key);
    end
  endgenerate

endmodule
