// Row CAM of the open scatter segment: SEGCAP_MAX entries of a 32-bit row number, looked up
// every cycle. The entries sit in identical banks of CAM_BANK_ENTRIES, so that a hierarchical
// synthesis maps one bank and reuses it instead of mapping the whole CAM as one block.
module emb_bwd_cam (
    clk,
    rst_n,
    clear,
    alloc,
    alloc_slot,
    key,
    match
);

  `include "emb_defs.vh"

  localparam BANK_ENTRIES = 64;
  localparam BANK_SLOT_W = 6;
  localparam BANKS = SEGCAP_MAX / BANK_ENTRIES;

  input wire clk;
  input wire rst_n;
  input wire clear;  // empties every entry; wins over alloc
  input wire alloc;  // writes key into entry alloc_slot and marks it valid
  input wire [SEG_SLOT_W-1:0] alloc_slot;
  input wire [31:0] key;
  output wire [SEGCAP_MAX-1:0] match;  // entry valid and holding key

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [SEG_SLOT_W-1:0] BASE = bank * BANK_ENTRIES;

      emb_bwd_cam_bank #(
          .ENTRIES(BANK_ENTRIES),
          .SLOT_W (BANK_SLOT_W)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .alloc     (alloc && (alloc_slot[SEG_SLOT_W-1:BANK_SLOT_W] ==
                                BASE[SEG_SLOT_W-1:BANK_SLOT_W])),
          .alloc_slot(alloc_slot[BANK_SLOT_W-1:0]),
          .key       (key),
          .match     (match[bank*BANK_ENTRIES+:BANK_ENTRIES])
      );
    end
  endgenerate

endmodule
