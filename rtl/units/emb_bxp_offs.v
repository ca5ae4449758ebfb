// Backward expander offset reader: bag lengths of both job slots from the offset buffer.
module emb_bxp_offs (
    clk,
    rst_n,
    cur_slot,
    job_done,
    bdsp_fire,
    bdsp_slot,
    slot_live,
    slot_cut,
    slot_idx64,
    slot_nbags,
    slot_off_base,
    of_wr_en,
    of_wr_addr,
    wr_data,
    bq_room,
    or_slot,
    or_beat,
    or_wait,
    or_rd_q,
    or_push,
    or_push_bad,
    or_push_slot,
    or_push_n,
    p0_valid,
    p0,
    limit
);

  `include "emb_defs.vh"

  localparam BADDR_W = ADDR_W - BEAT_SHIFT;
  localparam JOBS = 2;
  localparam OF_BEATS = 16;

  input wire clk;
  input wire rst_n;

  // JOB SLOTS
  input wire cur_slot;
  input wire job_done;
  input wire bdsp_fire;
  input wire bdsp_slot;
  input wire [JOBS-1:0] slot_live;
  input wire [JOBS-1:0] slot_cut;
  input wire [JOBS-1:0] slot_idx64;
  input wire [JOBS*BAG_W-1:0] slot_nbags;
  input wire [JOBS*ADDR_W-1:0] slot_off_base;

  // OFFSET BUFFER WRITES
  input wire of_wr_en;
  input wire [4:0] of_wr_addr;  // job slot, beat
  input wire [DATA_W-1:0] wr_data;

  // BAG LENGTHS
  input wire bq_room;
  output reg or_slot;
  output wire [BADDR_W-1:0] or_beat;
  output wire [JOBS-1:0] or_wait;  // offsets not yet taken by the reader
  output reg or_rd_q;
  output reg or_push;
  output reg or_push_bad;
  output reg or_push_slot;
  output reg [31:0] or_push_n;

  // FIRST AND LAST INDEX OF EACH SLOT
  output wire [JOBS-1:0] p0_valid;
  output wire [JOBS*32-1:0] p0;
  output wire [JOBS*32-1:0] limit;

  reg or_active;
  reg [BAG_W:0] or_elem;
  reg [ADDR_W-1:0] or_addr;
  reg [31:0] or_prev;
  reg [JOBS*OF_BEATS-1:0] of_valid;
  reg [BEAT_SHIFT-1:2] or_lane_q;
  reg [JOBS-1:0] sl_or_wait;
  reg [JOBS-1:0] sl_p0_valid;
  reg [31:0] sl_p0[0:JOBS-1];
  reg [31:0] sl_limit[0:JOBS-1];
  wire [BAG_W-1:0] sl_nbags[0:JOBS-1];
  wire [ADDR_W-1:0] sl_off_base[0:JOBS-1];
  integer s;

  genvar g;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_slot
      assign sl_nbags[g] = slot_nbags[g*BAG_W+:BAG_W];
      assign sl_off_base[g] = slot_off_base[g*ADDR_W+:ADDR_W];
      assign p0[g*32+:32] = sl_p0[g];
      assign limit[g*32+:32] = sl_limit[g];
    end
  endgenerate

  assign or_wait  = sl_or_wait;
  assign p0_valid = sl_p0_valid;
  assign or_beat  = or_addr[ADDR_W-1:BEAT_SHIFT];

  // OFFSET BUFFER
  // Each half holds one job slot, and the slot is the top address bit.
  wire or_rd_en;
  wire [DATA_W-1:0] of_rd_data;

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (JOBS * OF_BEATS),
      .ADDR_W(5)
  ) u_of_ram (
      .clk    (clk),
      .wr_en  (of_wr_en),
      .wr_addr(of_wr_addr),
      .wr_data(wr_data),
      .rd_en  (or_rd_en),
      .rd_addr({or_slot, or_beat[3:0]}),
      .rd_data(of_rd_data)
  );

  // OFFSET READER
  // The reader moves on to the next job once the current one's offsets are read or it is cut.
  wire or_idx64 = slot_idx64[or_slot];
  wire [ADDR_W-1:0] or_isize = or_idx64 ? 48'd8 : 48'd4;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte addresses of which only the beat number is used.
  wire [ADDR_W-1:0] or_next_addr = or_addr + or_isize;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BADDR_W-1:0] or_next_beat = or_next_addr[ADDR_W-1:BEAT_SHIFT];
  wire [4:0] or_vbeat = {or_slot, or_beat[3:0]};
  wire or_go = or_active && !or_rd_q && !slot_cut[or_slot] && of_valid[or_vbeat] && bq_room;
  wire [31:0] or_lo = of_rd_data[{or_lane_q[BEAT_SHIFT-1:2], 5'd0}+:32];
  wire [31:0] or_hi = of_rd_data[{or_lane_q[BEAT_SHIFT-1:3], 6'd32}+:32];
  wire or_bad = or_idx64 ? (or_hi != 32'd0) : or_lo[31];
  wire or_first = (or_elem == {(BAG_W + 1) {1'b0}});
  wire or_last_elem = (or_elem == {1'b0, sl_nbags[or_slot]});
  wire or_free = !or_rd_q && (!or_active || slot_cut[or_slot] || !slot_live[or_slot]);
  wire or_next_slot = sl_or_wait[cur_slot] ? cur_slot : ~cur_slot;
  wire or_start = or_free && sl_or_wait[or_next_slot] && slot_live[or_next_slot];

  assign or_rd_en = or_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_slot      <= 1'b0;
      or_active    <= 1'b0;
      or_rd_q      <= 1'b0;
      or_elem      <= {(BAG_W + 1) {1'b0}};
      or_addr      <= {ADDR_W{1'b0}};
      or_lane_q    <= {(BEAT_SHIFT - 2) {1'b0}};
      or_prev      <= 32'd0;
      of_valid     <= {(JOBS * OF_BEATS) {1'b0}};
      or_push      <= 1'b0;
      or_push_bad  <= 1'b0;
      or_push_slot <= 1'b0;
      or_push_n    <= 32'd0;
      sl_p0_valid  <= {JOBS{1'b0}};
      sl_or_wait   <= {JOBS{1'b0}};
      for (s = 0; s < JOBS; s = s + 1) begin
        sl_p0[s]    <= 32'd0;
        sl_limit[s] <= 32'd0;
      end
    end else begin
      or_push     <= 1'b0;
      or_push_bad <= 1'b0;

      // The finished job's half is cleared first, so that beats and reads of the other job in
      // the same cycle keep their own updates.
      if (job_done) begin
        of_valid <= of_valid & (cur_slot ? {{OF_BEATS{1'b0}}, {OF_BEATS{1'b1}}} :
                                           {{OF_BEATS{1'b1}}, {OF_BEATS{1'b0}}});
      end
      if (of_wr_en) begin
        of_valid[of_wr_addr] <= 1'b1;
      end
      if (or_go) begin
        or_rd_q   <= 1'b1;
        or_lane_q <= or_addr[BEAT_SHIFT-1:2];
      end
      if (or_rd_q) begin
        or_rd_q      <= 1'b0;
        or_elem      <= or_elem + 1'b1;
        or_addr      <= or_addr + or_isize;
        or_push_slot <= or_slot;
        if (or_last_elem || (or_next_beat != or_beat)) begin
          of_valid[or_vbeat] <= 1'b0;
        end
        if (or_last_elem || or_bad || (!or_first && (or_lo < or_prev))) begin
          or_active <= 1'b0;
        end
        if (or_bad || (!or_first && (or_lo < or_prev))) begin
          or_push     <= 1'b1;
          or_push_bad <= 1'b1;
        end else if (or_first) begin
          sl_p0[or_slot]       <= or_lo;
          sl_p0_valid[or_slot] <= 1'b1;
          sl_limit[or_slot]    <= or_lo;
          or_prev              <= or_lo;
        end else begin
          or_push           <= 1'b1;
          or_push_n         <= or_lo - or_prev;
          or_prev           <= or_lo;
          sl_limit[or_slot] <= or_lo;
        end
      end
      if (bdsp_fire) begin
        sl_or_wait[bdsp_slot]  <= 1'b1;
        sl_p0_valid[bdsp_slot] <= 1'b0;
      end
      if (job_done) begin
        sl_p0_valid[cur_slot] <= 1'b0;
        sl_or_wait[cur_slot]  <= 1'b0;
        if (or_slot == cur_slot) begin
          or_active <= 1'b0;
        end
      end
      if (or_start) begin
        or_slot                  <= or_next_slot;
        or_active                <= (sl_nbags[or_next_slot] != {BAG_W{1'b0}});
        or_elem                  <= {(BAG_W + 1) {1'b0}};
        or_addr                  <= sl_off_base[or_next_slot];
        sl_or_wait[or_next_slot] <= 1'b0;
      end
    end
  end

endmodule
