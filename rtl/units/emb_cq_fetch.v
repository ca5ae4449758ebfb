// Command prefetch into per-ring buffers over the control read port.
module emb_cq_fetch (
    clk,
    rst_n,
    init_done,
    ring_cmd_base,
    ring_size,
    ring_pi,
    ring_ci,
    ring_fetch_en,
    ring_drop,
    pop_valid,
    pop_ring,
    head_valid,
    head_barrier,
    head_bwd,
    head_table,
    head_bad,
    fetch_idle,
    rd_en,
    rd_ring,
    rd_data,
    crd_req_valid,
    crd_req_ready,
    crd_req_addr,
    crd_req_len,
    crd_req_id,
    crd_ret_valid,
    crd_ret_id,
    crd_ret_data,
    crd_ret_resp,
    crd_ret_last
);

  `include "emb_defs.vh"

  localparam BEATS = CMD_W / DATA_W;  // 1 large, 2 small
  localparam SLOT_W = 2;
  localparam CNT_W = 3;  // 0 to RING_PREFETCH
  localparam BUF_ADDR_W = RING_W + SLOT_W;
  localparam BUF_DEPTH = NUM_RINGS * RING_PREFETCH;
  localparam SIZE_W = 4;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [NUM_RINGS*ADDR_W-1:0] ring_cmd_base;
  input wire [NUM_RINGS*SIZE_W-1:0] ring_size;
  input wire [NUM_RINGS*RING_IDX_W-1:0] ring_pi;
  input wire [NUM_RINGS*RING_IDX_W-1:0] ring_ci;
  input wire [NUM_RINGS-1:0] ring_fetch_en;
  input wire [NUM_RINGS-1:0] ring_drop;
  input wire pop_valid;
  input wire [RING_W-1:0] pop_ring;
  output wire [NUM_RINGS-1:0] head_valid;
  output wire [NUM_RINGS-1:0] head_barrier;
  output wire [NUM_RINGS-1:0] head_bwd;
  output wire [NUM_RINGS*8-1:0] head_table;
  output wire [NUM_RINGS-1:0] head_bad;
  output wire [NUM_RINGS-1:0] fetch_idle;
  input wire rd_en;
  input wire [RING_W-1:0] rd_ring;
  output wire [CMD_W-1:0] rd_data;
  output wire crd_req_valid;
  input wire crd_req_ready;
  output wire [ADDR_W-1:0] crd_req_addr;
  output wire [AXI_LEN_W-1:0] crd_req_len;
  output wire [CTRL_ID_W-1:0] crd_req_id;
  input wire crd_ret_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only IDs below CQ_CTRL_IDS reach this unit, and bit 1 of the response alone
  // marks an error. Command bursts have a known length, so the beat count
  // marks the last beat.
  input wire [CTRL_ID_W-1:0] crd_ret_id;
  input wire [DATA_W-1:0] crd_ret_data;
  input wire [1:0] crd_ret_resp;
  input wire crd_ret_last;
  /* verilator lint_on UNUSEDSIGNAL */

  integer r;

  // PER-RING STATE
  reg [NUM_RINGS*RING_IDX_W-1:0] fch_ptr_q;  // next command to request
  reg [NUM_RINGS-1:0] fch_resync_q;
  reg [NUM_RINGS*CNT_W-1:0] fch_inflight_q;  // requested, not yet returned
  reg [NUM_RINGS*CNT_W-1:0] fch_discard_q;  // of those, to be dropped
  reg [NUM_RINGS*CNT_W-1:0] fch_filled_q;
  reg [NUM_RINGS*SLOT_W-1:0] fch_head_q;
  reg [NUM_RINGS*SLOT_W-1:0] fch_wr_q;
  reg [NUM_RINGS-1:0] fch_beat_q;
  reg [NUM_RINGS-1:0] fch_err_q;
  reg [NUM_RINGS-1:0] fch_halt_q;  // a failed command is buffered, fetch no further
  reg [BUF_DEPTH-1:0] fch_bad_q;
  reg [BUF_DEPTH-1:0] fch_barrier_q;
  reg [BUF_DEPTH-1:0] fch_bwd_q;
  reg [BUF_DEPTH*8-1:0] fch_table_q;

  genvar ring;
  generate
    for (ring = 0; ring < NUM_RINGS; ring = ring + 1) begin : g_head
      wire [BUF_ADDR_W-1:0] head_slot = {ring[RING_W-1:0], fch_head_q[ring*SLOT_W+:SLOT_W]};
      assign head_valid[ring] = (fch_filled_q[ring*CNT_W+:CNT_W] != {CNT_W{1'b0}});
      assign head_barrier[ring] = fch_barrier_q[head_slot];
      assign head_bwd[ring] = fch_bwd_q[head_slot];
      assign head_table[ring*8+:8] = fch_table_q[head_slot*8+:8];
      assign head_bad[ring] = fch_bad_q[head_slot];
      assign fetch_idle[ring]      = (fch_inflight_q[ring*CNT_W+:CNT_W] == {CNT_W{1'b0}}) &&
          !fch_resync_q[ring];
    end
  endgenerate

  // REQUEST SELECTION
  // One ring is picked, its burst is sized in the next cycle and then held in the
  // request register until accepted. Buffer room is reserved when it is loaded.
  reg req_valid_q;
  reg [ADDR_W-1:0] req_addr_q;
  reg [AXI_LEN_W-1:0] req_len_q;
  reg [RING_W-1:0] req_ring_q;
  reg pick_valid_q;
  reg [RING_W-1:0] pick_ring_q;
  reg [NUM_RINGS-1:0] fch_eligible;
  wire [NUM_RINGS-1:0] fch_grant;
  wire pick_take = !pick_valid_q && !req_valid_q && (|fch_eligible);

  always @* begin
    for (r = 0; r < NUM_RINGS; r = r + 1) begin
      fch_eligible[r] = init_done && ring_fetch_en[r] && !fch_resync_q[r] && !ring_drop[r] &&
          !fch_halt_q[r] &&
          (fch_ptr_q[r*RING_IDX_W+:RING_IDX_W] != ring_pi[r*RING_IDX_W+:RING_IDX_W]) &&
          ((fch_filled_q[r*CNT_W+:CNT_W] + fch_inflight_q[r*CNT_W+:CNT_W]) < RING_PREFETCH);
    end
  end

  emb_rr_arb #(
      .N(NUM_RINGS)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (fch_eligible),
      .take (pick_take),
      .grant(fch_grant)
  );

  reg [RING_W-1:0] grant_ring;

  always @* begin
    grant_ring = {RING_W{1'b0}};
    for (r = 0; r < NUM_RINGS; r = r + 1) begin
      if (fch_grant[r]) begin
        grant_ring = r[RING_W-1:0];
      end
    end
  end

  // RETURNS
  // Every burst of a ring uses the ring's own ID, so its commands return in
  // request order and fill the buffer in order. A command that returns with an
  // error is buffered as failed, and the commands behind it are discarded, so
  // the ring stops when the failed command reaches the head.
  wire [RING_W-1:0] ret_ring = crd_ret_id[RING_W-1:0];
  wire ret_beat = (BEATS == 1) ? 1'b0 : fch_beat_q[ret_ring];
  wire ret_cmd_end = crd_ret_valid && ((BEATS == 1) || ret_beat);
  wire ret_discard = (fch_discard_q[ret_ring*CNT_W+:CNT_W] != {CNT_W{1'b0}});
  wire ret_err = fch_err_q[ret_ring] || crd_ret_resp[1];
  wire ret_write = crd_ret_valid && !ret_discard;
  wire ret_fill = ret_cmd_end && !ret_discard;
  wire ret_fault = ret_fill && ret_err;
  wire [BUF_ADDR_W-1:0] ret_slot = {ret_ring, fch_wr_q[ret_ring*SLOT_W+:SLOT_W]};
  wire [NUM_RINGS-1:0] ferr_here = ret_fault ? ({{(NUM_RINGS - 1) {1'b0}}, 1'b1} << ret_ring) : {NUM_RINGS{1'b0}};

  // BURST SIZE, AT MOST ONE RING WRAP OR 4 KB PAGE
  function [CNT_W-1:0] clamp4;
    input [RING_IDX_W:0] value;
    begin
      clamp4 = (value > RING_PREFETCH) ? RING_PREFETCH[CNT_W-1:0] : value[CNT_W-1:0];
    end
  endfunction

  wire [RING_IDX_W-1:0] sz_ptr = fch_ptr_q[pick_ring_q*RING_IDX_W+:RING_IDX_W];
  wire [SIZE_W-1:0] sz_size_raw = ring_size[pick_ring_q*SIZE_W+:SIZE_W];
  wire [SIZE_W-1:0] sz_size = (sz_size_raw == {SIZE_W{1'b0}}) ? 4'd1 : sz_size_raw;
  wire [RING_IDX_W:0] sz_entries = {{RING_IDX_W{1'b0}}, 1'b1} << sz_size;
  wire [RING_IDX_W-1:0] sz_mask = sz_entries[RING_IDX_W-1:0] - 1'b1;
  wire [RING_IDX_W-1:0] sz_slot = sz_ptr & sz_mask;
  wire [ADDR_W-1:0] sz_addr = ring_cmd_base[pick_ring_q*ADDR_W+:ADDR_W] + {{(ADDR_W - RING_IDX_W - 6) {1'b0}}, sz_slot, 6'd0};
  wire [RING_IDX_W-1:0] sz_avail = ring_pi[pick_ring_q*RING_IDX_W+:RING_IDX_W] - sz_ptr;
  wire [RING_IDX_W:0] sz_to_wrap = sz_entries - {1'b0, sz_slot};
  wire [6:0] sz_to_page = 7'd64 - {1'b0, sz_addr[11:6]};
  wire [CNT_W-1:0] sz_room = RING_PREFETCH[CNT_W-1:0] - fch_filled_q[pick_ring_q*CNT_W+:CNT_W] -
      fch_inflight_q[pick_ring_q*CNT_W+:CNT_W];
  wire [CNT_W-1:0] sz_a = clamp4({1'b0, sz_avail});
  wire [CNT_W-1:0] sz_b = clamp4(sz_to_wrap);
  wire [CNT_W-1:0] sz_c = clamp4({{(RING_IDX_W - 6) {1'b0}}, sz_to_page});
  wire [CNT_W-1:0] sz_ab = (sz_a < sz_b) ? sz_a : sz_b;
  wire [CNT_W-1:0] sz_abc = (sz_ab < sz_c) ? sz_ab : sz_c;
  wire [CNT_W-1:0] sz_count = (sz_abc < sz_room) ? sz_abc : sz_room;
  wire sz_load = pick_valid_q && (sz_count != {CNT_W{1'b0}}) && ring_fetch_en[pick_ring_q] &&
      !ring_drop[pick_ring_q] && !fch_resync_q[pick_ring_q] && !fch_halt_q[pick_ring_q] &&
      !ferr_here[pick_ring_q];
  wire [AXI_LEN_W-1:0] sz_beats = (BEATS == 1) ? {{(AXI_LEN_W - CNT_W) {1'b0}}, sz_count} :
      {{(AXI_LEN_W - CNT_W - 1) {1'b0}}, sz_count, 1'b0};
  wire [AXI_LEN_W-1:0] sz_len = sz_beats - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_ring_q  <= {RING_W{1'b0}};
      req_valid_q  <= 1'b0;
      req_addr_q   <= {ADDR_W{1'b0}};
      req_len_q    <= {AXI_LEN_W{1'b0}};
      req_ring_q   <= {RING_W{1'b0}};
    end else begin
      pick_valid_q <= pick_take;
      if (pick_take) begin
        pick_ring_q <= grant_ring;
      end
      if (sz_load) begin
        req_valid_q <= 1'b1;
        req_addr_q  <= sz_addr;
        req_len_q   <= sz_len;
        req_ring_q  <= pick_ring_q;
      end else if (crd_req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign crd_req_valid = req_valid_q;
  assign crd_req_addr  = req_addr_q;
  assign crd_req_len   = req_len_q;
  assign crd_req_id    = {{(CTRL_ID_W - RING_W) {1'b0}}, req_ring_q};

  // COMMAND BUFFER, ONE RAM PER BEAT OF A COMMAND
  wire [BUF_ADDR_W-1:0] rd_slot = {rd_ring, fch_head_q[rd_ring*SLOT_W+:SLOT_W]};

  genvar beat;
  generate
    for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_bank
      emb_ram_1r1w #(
          .WIDTH (DATA_W),
          .DEPTH (BUF_DEPTH),
          .ADDR_W(BUF_ADDR_W)
      ) u_buf (
          .clk    (clk),
          .wr_en  (ret_write && (ret_beat == beat)),
          .wr_addr(ret_slot),
          .wr_data(crd_ret_data),
          .rd_en  (rd_en),
          .rd_addr(rd_slot),
          .rd_data(rd_data[beat*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // POINTER UPDATE
  reg [NUM_RINGS*CNT_W-1:0] nxt_inflight;
  reg [NUM_RINGS*CNT_W-1:0] nxt_filled;
  reg [NUM_RINGS-1:0] nxt_drop;
  reg [CNT_W-1:0] upd_inflight;
  reg [CNT_W-1:0] upd_filled;

  always @* begin
    for (r = 0; r < NUM_RINGS; r = r + 1) begin
      upd_inflight = fch_inflight_q[r*CNT_W+:CNT_W];
      upd_filled   = fch_filled_q[r*CNT_W+:CNT_W];
      if (ret_cmd_end && (ret_ring == r[RING_W-1:0])) begin
        upd_inflight = upd_inflight - 1'b1;
      end
      if (ret_fill && (ret_ring == r[RING_W-1:0])) begin
        upd_filled = upd_filled + 1'b1;
      end
      if (sz_load && (pick_ring_q == r[RING_W-1:0])) begin
        upd_inflight = upd_inflight + sz_count;
      end
      if (pop_valid && (pop_ring == r[RING_W-1:0])) begin
        upd_filled = upd_filled - 1'b1;
      end
      nxt_inflight[r*CNT_W+:CNT_W] = upd_inflight;
      nxt_filled[r*CNT_W+:CNT_W]   = upd_filled;
      nxt_drop[r]                  = ring_drop[r];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_ptr_q      <= {NUM_RINGS * RING_IDX_W{1'b0}};
      fch_inflight_q <= {NUM_RINGS * CNT_W{1'b0}};
      fch_discard_q  <= {NUM_RINGS * CNT_W{1'b0}};
      fch_filled_q   <= {NUM_RINGS * CNT_W{1'b0}};
      fch_head_q     <= {NUM_RINGS * SLOT_W{1'b0}};
      fch_wr_q       <= {NUM_RINGS * SLOT_W{1'b0}};
      fch_bad_q      <= {BUF_DEPTH{1'b0}};
      fch_barrier_q  <= {BUF_DEPTH{1'b0}};
      fch_bwd_q      <= {BUF_DEPTH{1'b0}};
      fch_table_q    <= {BUF_DEPTH * 8{1'b0}};

      // Flags that the ring loop below updates are reset by the same loop, so that its index
      // also has a reset value and elaboration infers no register for it.
      for (r = 0; r < NUM_RINGS; r = r + 1) begin
        fch_resync_q[r] <= 1'b0;
        fch_beat_q[r]   <= 1'b0;
        fch_err_q[r]    <= 1'b0;
        fch_halt_q[r]   <= 1'b0;
      end
    end else begin
      // side fields of the first beat
      if (ret_fill) begin
        fch_bad_q[ret_slot] <= ret_err;
      end
      if (ret_write && !ret_beat) begin
        fch_barrier_q[ret_slot] <= crd_ret_data[CMD_FLAGS_LSB+FLAG_BARRIER];
        fch_bwd_q[ret_slot] <= (crd_ret_data[CMD_OPCODE_LSB+:8] == OP_BWD);
        fch_table_q[ret_slot*8+:8] <= crd_ret_data[CMD_TABLE_LSB+:8];
      end
      for (r = 0; r < NUM_RINGS; r = r + 1) begin
        if (crd_ret_valid && (ret_ring == r[RING_W-1:0])) begin
          if (BEATS > 1) begin
            fch_beat_q[r] <= !fch_beat_q[r];
          end
          fch_err_q[r] <= ret_cmd_end ? 1'b0 : ret_err;
          if (ret_cmd_end && ret_discard) begin
            fch_discard_q[r*CNT_W+:CNT_W] <= fch_discard_q[r*CNT_W+:CNT_W] - 1'b1;
          end
          if (ret_fill) begin
            fch_wr_q[r*SLOT_W+:SLOT_W] <= fch_wr_q[r*SLOT_W+:SLOT_W] + 1'b1;
          end
        end
        if (sz_load && (pick_ring_q == r[RING_W-1:0])) begin
          fch_ptr_q[r*RING_IDX_W+:RING_IDX_W] <= fch_ptr_q[r*RING_IDX_W+:RING_IDX_W] +
              {{(RING_IDX_W - CNT_W) {1'b0}}, sz_count};
        end
        if (pop_valid && (pop_ring == r[RING_W-1:0])) begin
          fch_head_q[r*SLOT_W+:SLOT_W] <= fch_head_q[r*SLOT_W+:SLOT_W] + 1'b1;
        end
        fch_inflight_q[r*CNT_W+:CNT_W] <= nxt_inflight[r*CNT_W+:CNT_W];
        fch_filled_q[r*CNT_W+:CNT_W] <= nxt_filled[r*CNT_W+:CNT_W];

        // A drop discards everything still in flight and refetches from CI.
        fch_resync_q[r] <= nxt_drop[r];
        if (ferr_here[r]) begin
          fch_halt_q[r] <= 1'b1;
          fch_discard_q[r*CNT_W+:CNT_W] <= nxt_inflight[r*CNT_W+:CNT_W];
        end
        if (nxt_drop[r]) begin
          fch_halt_q[r] <= 1'b0;
          fch_discard_q[r*CNT_W+:CNT_W] <= nxt_inflight[r*CNT_W+:CNT_W];
          fch_filled_q[r*CNT_W+:CNT_W]  <= {CNT_W{1'b0}};
          fch_head_q[r*SLOT_W+:SLOT_W]  <= {SLOT_W{1'b0}};
          fch_wr_q[r*SLOT_W+:SLOT_W]    <= {SLOT_W{1'b0}};
        end else if (fch_resync_q[r]) begin
          fch_ptr_q[r*RING_IDX_W+:RING_IDX_W] <= ring_ci[r*RING_IDX_W+:RING_IDX_W];
        end
      end
    end
  end

endmodule
