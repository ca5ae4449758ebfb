`timescale 1ns / 1ps
// Optimizer unit testbench with slice, memory and write-engine models.
/* verilator lint_off DECLFILENAME */
module opt_tb;

  `include "emb_defs.vh"

  localparam int P = NUM_PORTS;
  localparam int BB = BEAT_BYTES;
  localparam int LANES32 = DATA_W / 32;

  // REFERENCE NUMERICS
  import "DPI-C" function int unsigned emb_f32_add(input int unsigned a, input int unsigned b);
  import "DPI-C" function int unsigned emb_f32_mul(input int unsigned a, input int unsigned b);
  import "DPI-C" function int unsigned emb_rsqrt(input int unsigned x);
  import "DPI-C" function int unsigned emb_recip_u32(input int unsigned n);
  import "DPI-C" function int unsigned emb_f16_to_f32(input shortint unsigned h);
  import "DPI-C" function int unsigned emb_bf16_to_f32(input shortint unsigned h);
  import "DPI-C" function shortint unsigned emb_f32_to_f16(input int unsigned f);
  import "DPI-C" function shortint unsigned emb_f32_to_bf16(input int unsigned f);

  bit clk = 0;
  always #1 clk = ~clk;
  logic rst_n;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic bdsp_valid;
  logic bdsp_ready = 1;
  logic [TAG_W-1:0] bdsp_tag;
  logic [RING_W-1:0] bdsp_ring;
  logic [CMD_W-1:0] bdsp_cmd;
  logic [ADDR_W-1:0] bdsp_base;
  logic [DIM_W-1:0] bdsp_dim;
  logic [STRIDE_W-1:0] bdsp_stride;
  logic [FMT_W-1:0] bdsp_fmt;
  logic bdsp_policy;
  logic [VER_W-1:0] bdsp_version;
  logic [NUM_TAGS-1:0] cq_cancel;
  logic bop_valid;
  wire bop_ready;
  logic bop_head;
  logic [TAG_W-1:0] bop_tag;
  logic [31:0] bop_row;
  logic [31:0] bop_bag;
  logic [31:0] bop_pos;
  logic [31:0] bop_sumsq;
  logic [DATA_W-1:0] bop_data;
  logic bop_last;
  logic bop_end;
  wire [P-1:0] orq_valid;
  logic [P-1:0] orq_ready;
  wire [P*ADDR_W-1:0] orq_addr;
  wire [P*PIECE_BEATS_W-1:0] orq_beats;
  wire [P-1:0] orq_row_first;
  wire [P-1:0] orq_row_last;
  wire [P*TAG_W-1:0] orq_tag;
  wire [P*6-1:0] orq_entry;
  wire [P-1:0] orq_state;
  logic [P-1:0] odl_valid;
  logic [P*DATA_W-1:0] odl_data;
  logic [P*6-1:0] odl_entry;
  logic [P-1:0] odl_state;
  logic [P-1:0] odl_first;
  logic [P-1:0] odl_last;
  logic [P*6-1:0] odl_offset;
  logic [P*2-1:0] odl_resp;
  logic [P-1:0] odl_cut;
  logic [P*TAG_W-1:0] odl_tag;
  wire inv_valid;
  wire [TABLE_W-1:0] inv_table;
  wire [VER_W-1:0] inv_version;
  wire [ADDR_W-1:0] inv_addr;
  wire [12:0] inv_bytes;
  wire inv_state_valid;
  wire [ADDR_W-1:0] inv_state_addr;
  logic [P-1:0] inv_ready;
  wire wfn_set_valid;
  wire [5:0] wfn_set_entry;
  wire [ADDR_W-1:0] wfn_set_addr;
  wire [ADDR_W-1:0] wfn_set_last;
  wire wfn_set_state_valid;
  wire [ADDR_W-1:0] wfn_set_state;
  wire wfn_clr_valid;
  wire [5:0] wfn_clr_entry;
  logic [P*16-1:0] fnc_passed;
  logic [P*16-1:0] fnc_delivered;
  wire [P-1:0] opt_aw_push;
  wire [P-1:0] opt_aw_room;
  wire [P*ADDR_W-1:0] opt_aw_addr;
  wire [P*8-1:0] opt_aw_beats_a;
  wire [P*8-1:0] opt_aw_beats_b;
  wire [P*6-1:0] opt_aw_entry;
  wire [P-1:0] opt_aw_final;
  wire [P-1:0] opt_w_push;
  wire [P-1:0] opt_w_room;
  wire [P*DATA_W-1:0] opt_w_data;
  wire [P*STRB_W-1:0] opt_w_strb;
  wire [P-1:0] opt_w_last;
  wire [P-1:0] opt_b_valid;
  wire [P*6-1:0] opt_b_entry;
  wire [P-1:0] opt_b_final;
  wire [P-1:0] opt_b_err;
  wire [NUM_TAGS-1:0] opt_tag_busy;
  wire ev_valid;
  logic ev_ready;
  wire [7:0] ev_code;
  wire [TAG_W-1:0] ev_tag;
  wire [TID_W-1:0] ev_ring;
  wire [31:0] ev_bag;
  wire [31:0] ev_pos;
  wire ev_fault;
  wire ev_zero;

  // AXI write channels
  wire [P*8-1:0] awid;
  wire [P*ADDR_W-1:0] awaddr;
  wire [P*8-1:0] awlen;
  wire [P-1:0] awvalid;
  logic [P-1:0] awready;
  wire [P*DATA_W-1:0] wdata;
  wire [P*STRB_W-1:0] wstrb;
  wire [P-1:0] wlast;
  wire [P-1:0] wvalid;
  logic [P-1:0] wready;
  logic [P*8-1:0] bid;
  logic [P*2-1:0] bresp;
  logic [P-1:0] bvalid;
  wire [P-1:0] bready;

  emb_opt dut (.*);

  for (genvar gp = 0; gp < P; gp++) begin : g_wr
    /* verilator lint_off PINCONNECTEMPTY */
    emb_out_wr #(
        .HAS_RECORDS(0)
    ) u_wr (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_done     (1'b1),
        .bag_push      (1'b0),
        .bag_room      (),
        .bag_addr      ('0),
        .bag_beats_a   ('0),
        .bag_beats_b   ('0),
        .bag_tag       ('0),
        .bag_number    ('0),
        .rec_push      (1'b0),
        .rec_room      (),
        .rec_addr      ('0),
        .w_push        (1'b0),
        .w_in_ready    (),
        .w_data        ('0),
        .w_strb        ('0),
        .w_single      (1'b0),
        .w_last        (1'b0),
        .w_level       (),
        .opt_aw_push   (opt_aw_push[gp]),
        .opt_aw_room   (opt_aw_room[gp]),
        .opt_aw_addr   (opt_aw_addr[gp*ADDR_W+:ADDR_W]),
        .opt_aw_beats_a(opt_aw_beats_a[gp*8+:8]),
        .opt_aw_beats_b(opt_aw_beats_b[gp*8+:8]),
        .opt_aw_entry  (opt_aw_entry[gp*6+:6]),
        .opt_aw_final  (opt_aw_final[gp]),
        .opt_w_push    (opt_w_push[gp]),
        .opt_w_room    (opt_w_room[gp]),
        .opt_w_data    (opt_w_data[gp*DATA_W+:DATA_W]),
        .opt_w_strb    (opt_w_strb[gp*STRB_W+:STRB_W]),
        .opt_w_last    (opt_w_last[gp]),
        .opt_b_valid   (opt_b_valid[gp]),
        .opt_b_entry   (opt_b_entry[gp*6+:6]),
        .opt_b_final   (opt_b_final[gp]),
        .opt_b_err     (opt_b_err[gp]),
        .m_axi_awid    (awid[gp*8+:8]),
        .m_axi_awaddr  (awaddr[gp*ADDR_W+:ADDR_W]),
        .m_axi_awlen   (awlen[gp*8+:8]),
        .m_axi_awvalid (awvalid[gp]),
        .m_axi_awready (awready[gp]),
        .m_axi_wdata   (wdata[gp*DATA_W+:DATA_W]),
        .m_axi_wstrb   (wstrb[gp*STRB_W+:STRB_W]),
        .m_axi_wlast   (wlast[gp]),
        .m_axi_wvalid  (wvalid[gp]),
        .m_axi_wready  (wready[gp]),
        .m_axi_bid     (bid[gp*8+:8]),
        .m_axi_bresp   (bresp[gp*2+:2]),
        .m_axi_bvalid  (bvalid[gp]),
        .m_axi_bready  (bready[gp]),
        .bag_done      (),
        .bag_done_tag  (),
        .cpl_done      (),
        .cpl_done_err  (),
        .ev_valid      (),
        .ev_ready      (1'b1),
        .ev_entry      ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Fence copy of one slice, checked against the set entries
  logic fnc_check_valid;
  logic [ADDR_W-1:0] fnc_check_addr;
  logic [ADDR_W-1:0] fnc_check_last;
  wire fnc_stall;

  emb_fence u_fence (
      .clk                (clk),
      .rst_n              (rst_n),
      .wfn_set_valid      (wfn_set_valid),
      .wfn_set_entry      (wfn_set_entry),
      .wfn_set_addr       (wfn_set_addr),
      .wfn_set_last       (wfn_set_last),
      .wfn_set_state_valid(wfn_set_state_valid),
      .wfn_set_state      (wfn_set_state),
      .wfn_clr_valid      (wfn_clr_valid),
      .wfn_clr_entry      (wfn_clr_entry),
      .fnc_next_addr      (fnc_check_addr),
      .fnc_next_last      (fnc_check_last),
      .fnc_stall          (fnc_stall)
  );

  // TEST SETTINGS
  int seed = 1;
  int errors = 0;
  string test_name;
  int lat_min, lat_max;  // read latency
  int blat_min, blat_max;  // write response latency
  int orq_stall, aw_stall, w_stall, ev_stall;  // percent
  int fwd_rate;  // percent of cycles with a forward row per slice
  int fwd_max;  // forward row delivery latency
  int inv_max;  // invalidation response latency
  int inv_state_max;  // added by the state word's line of an Adagrad walk

  // MEMORY
  byte unsigned mem[longint];
  byte unsigned ref_mem[longint];

  function automatic byte unsigned rd8(longint a);
    if (mem.exists(a)) return mem[a];
    return 8'h00;
  endfunction

  // TABLE
  typedef struct {
    longint base;
    int rows;
    int dim;
    int stride;
    int fmt;
    int table_id;
    int version;
    longint state_base;
  } table_t;
  table_t tb;

  function automatic int esize();
    return (tb.fmt == FMT_FP32) ? 4 : 2;
  endfunction

  function automatic longint row_addr(int row);
    return tb.base + longint'(row) * tb.stride;
  endfunction

  // ERROR SETS
  bit row_err[int];  // row index to its read error
  bit state_err[int];
  bit write_err[int];
  int err_resp;

  function automatic int row_of(longint a);
    if (a >= tb.state_base && a < tb.state_base + 4 * longint'(tb.rows)) return int'((a - tb.state_base) / 4);
    return int'((a - tb.base) / tb.stride);
  endfunction

  // JOBS
  typedef struct {
    int tag;
    int adagrad;
    int policy;
    int unsigned lr;
    int unsigned eps;
    int n;
    int cancel_after;  // rows sent before the cancel, -1 for none
  } job_t;

  typedef struct {
    int tag;
    int row;
    int bag;
    int pos;
    int unsigned sumsq;
    int unsigned grad[];
  } occ_t;

  occ_t occs[$];
  job_t jobs[int];  // by tag
  bit tag_cancelled[int];

  // SLICE MODEL
  typedef struct {
    int entry;
    int tag;
    bit state;
    longint addr[$];
    int beats[$];
    longint ready;
    int resp;
    bit cut;
  } group_t;

  group_t port_groups[P][$];
  group_t building[P];
  bit building_open[P];

  // ENTRY MAP
  int entry_tag[64];
  longint entry_row_addr[64];
  longint entry_snap_cycle[64];
  int entry_snap[64][P];
  bit entry_set[64];
  longint fence_addr[64];
  bit fence_live[64];
  bit entry_fence_state_valid[64];

  // EVENTS SEEN
  typedef struct {
    int code;
    int tag;
    int bag;
    int pos;
    int fault;
    int zero;
  } event_t;
  event_t events[$];

  int write_beats;
  longint first_write_cycle, last_write_cycle;

  // FORWARD ROW COUNTERS
  int passed[P];
  int delivered[P];
  longint fwd_due[P][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < P; p++) begin
        if ($urandom_range(99) < fwd_rate) begin
          passed[p]++;
          fwd_due[p].push_back(cycle + $urandom_range(fwd_max, 20));
        end
        if (fwd_due[p].size() > 0 && fwd_due[p][0] <= cycle) begin
          void'(fwd_due[p].pop_front());
          delivered[p]++;
        end
        fnc_passed[p*16+:16] <= passed[p][15:0];
        fnc_delivered[p*16+:16] <= delivered[p][15:0];
      end
    end
  end

  // Fence copy check: a set entry holds, from the next cycle, a checked row that
  // has a 64-byte sector in common with the entry's row or holds its state word.
  // The fence answers from a flop for the row given a cycle before.
  bit model_fence_live[64];
  longint model_fence_addr[64];
  longint model_fence_last[64];
  bit model_fence_state_valid[64];
  longint model_fence_state[64];
  logic last_check_valid;
  logic [ADDR_W-1:0] last_check_addr;
  logic [ADDR_W-1:0] last_check_last;
  int fence_checks_held;

  function automatic bit fence_rule(int e, longint first, longint last);
    longint row_first = first / 64;
    longint row_last = last / 64;
    bit rows_meet = model_fence_addr[e] / 64 <= row_last && row_first <= model_fence_last[e] / 64;
    bit state_in = model_fence_state_valid[e] && row_first <= model_fence_state[e] / 64
        && model_fence_state[e] / 64 <= row_last;
    return rows_meet || state_in;
  endfunction

  always @(posedge clk) begin
    if (rst_n && last_check_valid) begin
      automatic bit expect_stall;
      expect_stall = 0;
      for (int e = 0; e < 64; e++)
        if (model_fence_live[e] && fence_rule(e, longint'(last_check_addr), longint'(last_check_last))) expect_stall = 1;
      if (fnc_stall !== expect_stall) begin
        errors++;
        $display("ERROR fence stall %0d for %h to %h, expected %0d", fnc_stall, last_check_addr, last_check_last,
                 expect_stall);
      end
      if (expect_stall) fence_checks_held++;
    end
    last_check_valid <= rst_n && fnc_check_valid;
    last_check_addr  <= fnc_check_addr;
    last_check_last  <= fnc_check_last;
    if (rst_n) begin
      if (wfn_set_valid) begin
        model_fence_live[wfn_set_entry] <= 1;
        model_fence_addr[wfn_set_entry] <= wfn_set_addr;
        model_fence_last[wfn_set_entry] <= wfn_set_last;
        model_fence_state_valid[wfn_set_entry] <= wfn_set_state_valid;
        model_fence_state[wfn_set_entry] <= wfn_set_state;
      end
      if (wfn_clr_valid) model_fence_live[wfn_clr_entry] <= 0;
    end
  end

  // Checked rows start a few sectors either side of an entry's row or state
  // word and run for up to four sectors, so some meet it and some just miss.
  always @(negedge clk) begin
    int pick;
    longint anchor;
    longint first;
    fnc_check_valid <= $urandom_range(1);
    pick = $urandom_range(63);
    anchor = model_fence_state_valid[pick] && $urandom_range(3) == 0 ? model_fence_state[pick] :
        ($urandom_range(1) ? model_fence_addr[pick] : model_fence_last[pick]);
    first = anchor + 64 * (longint'($urandom_range(6)) - 3) + longint'($urandom_range(63)) - 32;
    fnc_check_addr <= ADDR_W'(first);
    fnc_check_last <= ADDR_W'(first + longint'($urandom_range(4 * 64 - 1)));
  end

  // Fence snapshot and invalidation bookkeeping
  longint set_cycle_q[64];
  always @(posedge clk) begin
    if (rst_n) begin
      if (wfn_set_valid) begin
        automatic int r = row_of(wfn_set_addr);
        entry_row_addr[wfn_set_entry] = wfn_set_addr;
        entry_set[wfn_set_entry] <= 1;
        entry_snap_cycle[wfn_set_entry] <= cycle + 2;
        entry_row_walked[wfn_set_entry] = 0;
        entry_live[wfn_set_entry] = 1;
        entry_fence_state_valid[wfn_set_entry] = wfn_set_state_valid;
        if (longint'(wfn_set_addr) != row_addr(r) || longint'(wfn_set_last) != row_addr(r) + tb.dim * esize() - 1
            || (wfn_set_state_valid && longint'(wfn_set_state) != state_addr(r))) begin
          errors++;
          $display("ERROR %s: fence set of entry %0d: row %h to %h, state %0d at %h, for row %0d", test_name,
                   wfn_set_entry, wfn_set_addr, wfn_set_last, wfn_set_state_valid, wfn_set_state, r);
        end
      end
      if (wfn_clr_valid) entry_live[wfn_clr_entry] = 0;
      for (int e = 0; e < 64; e++) begin
        if (entry_set[e] && entry_snap_cycle[e] == cycle) begin
          for (int p = 0; p < P; p++) entry_snap[e][p] = int'(fnc_passed[p*16+:16]);
        end
      end
    end
  end

  // Invalidation responses
  bit inv_done_port[P];
  int inv_wait[P];
  logic inv_valid_d;
  always @(posedge clk) begin
    if (!rst_n) begin
      inv_ready <= '0;
      inv_valid_d <= 0;
      for (int p = 0; p < P; p++) begin
        inv_done_port[p] = 0;
        inv_wait[p] = 0;
      end
    end else begin
      inv_valid_d <= inv_valid;
      inv_ready <= '0;
      // A slice answers after the row's lines and, for Adagrad, the state word's line.
      if (inv_valid && !inv_valid_d) begin
        for (int p = 0; p < P; p++) begin
          inv_done_port[p] = 0;
          inv_wait[p] = $urandom_range(inv_max) + (inv_state_valid ? $urandom_range(inv_state_max, 1) : 0);
        end
      end
      if (inv_valid) begin
        for (int p = 0; p < P; p++) begin
          if (!inv_done_port[p]) begin
            if (inv_wait[p] == 0) begin
              inv_ready[p] <= 1;
              inv_done_port[p] = 1;
            end else inv_wait[p]--;
          end
        end
        if (inv_ready == {P{1'b1}} || (&(inv_ready | inv_done_mask()))) begin
        end
      end
      if (!inv_valid && inv_valid_d) walk_done(inv_addr_d, int'(inv_bytes_d), inv_state_valid_d, inv_state_addr_d);
    end
  end

  // WALKS
  // A row is walked once over its own bytes, and the walk of an Adagrad row also
  // names its state word. Walks are matched to entries by address.
  bit entry_row_walked[64];
  bit entry_live[64];  // from the fence set to the clear
  int row_walks;
  int state_walks;  // walks that named a state word

  function automatic longint state_addr(int row);
    return tb.state_base + 4 * longint'(row);
  endfunction

  function automatic void walk_done(longint a, int bytes, bit state_valid, longint state);
    for (int e = 0; e < 64; e++) begin
      if (entry_live[e] && !entry_row_walked[e] && entry_row_addr[e] == a) begin
        if (bytes != tb.dim * esize()) begin
          errors++;
          $display("ERROR %s: walk of the row of entry %0d at %h over %0d bytes, %0d expected", test_name, e, a,
                   bytes, tb.dim * esize());
        end
        if (state_valid != entry_fence_state_valid[e]
            || (state_valid && state != state_addr(row_of(entry_row_addr[e])))) begin
          errors++;
          $display("ERROR %s: walk of entry %0d at %h names state word %0d at %h, fence set %0d", test_name, e, a,
                   state_valid, state, entry_fence_state_valid[e]);
        end
        entry_row_walked[e] = 1;
        row_walks++;
        if (state_valid) state_walks++;
        return;
      end
    end
    errors++;
    $display("ERROR %s: walk at %h over %0d bytes names no row being updated", test_name, a, bytes);
  endfunction

  function automatic logic [P-1:0] inv_done_mask();
    logic [P-1:0] m;
    for (int p = 0; p < P; p++) m[p] = inv_done_port[p];
    return m;
  endfunction

  logic [ADDR_W-1:0] inv_addr_d;
  logic [12:0] inv_bytes_d;
  logic inv_state_valid_d;
  logic [ADDR_W-1:0] inv_state_addr_d;
  always @(posedge clk)
    if (inv_valid) begin
      inv_addr_d        <= inv_addr;
      inv_bytes_d       <= inv_bytes;
      inv_state_valid_d <= inv_state_valid;
      inv_state_addr_d  <= inv_state_addr;
    end

  // Read requests
  always @(posedge clk) begin
    if (!rst_n) begin
      orq_ready <= '0;
      for (int p = 0; p < P; p++) begin
        port_groups[p].delete();
        building_open[p] = 0;
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        if (orq_valid[p] && orq_ready[p]) begin
          automatic longint a = orq_addr[p*ADDR_W+:ADDR_W];
          if (orq_row_first[p]) begin
            building[p].entry = orq_entry[p*6+:6];
            building[p].tag = orq_tag[p*TAG_W+:TAG_W];
            building[p].state = orq_state[p];
            building[p].addr.delete();
            building[p].beats.delete();
            building[p].ready = 0;
            building[p].resp = RESP_OKAY;
            building[p].cut = 0;
            if (!orq_state[p]) begin
              entry_tag[orq_entry[p*6+:6]] = orq_tag[p*TAG_W+:TAG_W];
            end
          end
          building[p].addr.push_back(a);
          building[p].beats.push_back(int'(orq_beats[p*PIECE_BEATS_W+:PIECE_BEATS_W]));
          if (orq_row_last[p]) begin
            automatic longint due = cycle + $urandom_range(lat_max, lat_min);
            automatic int r = row_of(a);
            if (due > building[p].ready) building[p].ready = due;
            if (building[p].state ? state_err.exists(r) : row_err.exists(r)) building[p].resp = err_resp;
            if (tag_cancelled.exists(building[p].tag) && $urandom_range(1)) begin
              building[p].cut = 1;
              building[p].resp = RESP_SLVERR;
            end
            port_groups[p].push_back(building[p]);
          end
        end
        orq_ready[p] <= ($urandom_range(99) >= orq_stall);
      end
    end
  end

  // Deliveries, one beat per cycle per slice, whole rows in order
  int dl_piece[P];
  int dl_beat[P];
  always @(negedge clk) begin
    for (int p = 0; p < P; p++) begin
      odl_valid[p] <= 0;
      odl_first[p] <= 0;
      odl_last[p] <= 0;
      if (rst_n && port_groups[p].size() > 0 && port_groups[p][0].ready <= cycle) begin
        automatic group_t g = port_groups[p][0];
        odl_valid[p] <= 1;
        odl_entry[p*6+:6] <= 6'(g.entry);
        odl_tag[p*TAG_W+:TAG_W] <= TAG_W'(g.tag);
        odl_state[p] <= g.state;
        odl_resp[p*2+:2] <= 2'(g.resp);
        odl_cut[p] <= g.cut;
        if (g.resp != RESP_OKAY || g.cut) begin
          odl_first[p] <= 1;
          odl_last[p] <= 1;
          odl_data[p*DATA_W+:DATA_W] <= 'x;
          void'(port_groups[p].pop_front());
          dl_piece[p] = 0;
          dl_beat[p] = 0;
        end else begin
          automatic longint a = g.addr[dl_piece[p]];
          automatic longint beat_addr = (a / BB) * BB + longint'(dl_beat[p]) * BB;
          logic [DATA_W-1:0] d;
          for (int b = 0; b < BB; b++) d[b*8+:8] = rd8(beat_addr + b);
          odl_data[p*DATA_W+:DATA_W] <= d;
          odl_offset[p*6+:6] <= 6'(a % BB);
          odl_first[p] <= (dl_piece[p] == 0 && dl_beat[p] == 0);
          if (beat_addr == trace_addr) $display("  trace %0d: delivered elem0 %h to entry %0d", cycle, d[31:0], g.entry);
          if (dl_beat[p] + 1 == g.beats[dl_piece[p]]) begin
            dl_beat[p] = 0;
            if (dl_piece[p] + 1 == g.addr.size()) begin
              odl_last[p] <= 1;
              dl_piece[p] = 0;
              void'(port_groups[p].pop_front());
            end else dl_piece[p]++;
          end else dl_beat[p]++;
        end
      end
    end
  end

  // Write addresses seen by the write engines: invalidation and fence first
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < P; p++) begin
        if (opt_aw_push[p] && opt_aw_room[p]) begin
          automatic int e = int'(opt_aw_entry[p*6+:6]);
          automatic longint a = opt_aw_addr[p*ADDR_W+:ADDR_W];
          if (trace_addr != 0 && entry_row_addr[e] == trace_addr)
            $display("  trace %0d: aw entry %0d addr %h beats %0d+%0d final %0d", cycle, e, a,
                     opt_aw_beats_a[p*8+:8], opt_aw_beats_b[p*8+:8], opt_aw_final[p]);
          if (a == (entry_row_addr[e] / BB) * BB || a == (state_addr(row_of(entry_row_addr[e])) / BB) * BB) begin
            if (!entry_row_walked[e]) begin
              errors++;
              $display("ERROR %s: write of entry %0d at %h before its walk", test_name, e, a);
            end
            if (entry_fence_state_valid[e] != (jobs.exists(entry_tag[e]) && jobs[entry_tag[e]].adagrad != 0)) begin
              errors++;
              $display("ERROR %s: fence set of entry %0d with state flag %0d for tag %0d", test_name, e,
                       entry_fence_state_valid[e], entry_tag[e]);
            end
            for (int q = 0; q < P; q++) begin
              if (!entry_set[e] || cycle < entry_snap_cycle[e]
                  || 16'(int'(fnc_delivered[q*16+:16]) - entry_snap[e][q]) >= 16'h8000) begin
                errors++;
                $display("ERROR row write of entry %0d before the forward rows ahead of its fence", e);
              end
            end
          end
        end
      end
    end
  end

  // One read-modify-write per row: from the row read to the final write response
  int rmw_live[longint];
  longint trace_addr = 0;
  always @(posedge clk) begin
    if (!rst_n) rmw_live.delete();
    else begin
      for (int p = 0; p < P; p++) begin
        if (p == 0 && wfn_clr_valid) rmw_live.delete(entry_row_addr[wfn_clr_entry]);
      end
      for (int p = 0; p < P; p++) begin
        if (orq_valid[p] && orq_ready[p] && orq_row_first[p] && !orq_state[p]) begin
          automatic longint a = orq_addr[p*ADDR_W+:ADDR_W];
          if (rmw_live.exists(a)) begin
            errors++;
            $display("ERROR %s: read of row at %h while entry %0d updates it", test_name, a, rmw_live[a]);
          end
          rmw_live[a] = int'(orq_entry[p*6+:6]);
          if (a == trace_addr) $display("  trace %0d: read entry %0d port %0d tag %0d", cycle, orq_entry[p*6+:6], p, orq_tag[p*TAG_W+:TAG_W]);
        end
      end
    end
  end

  // AXI WRITE MEMORY
  typedef struct {
    longint addr;
    int beats;
    int id;
  } aw_t;
  aw_t aw_q[P][$];
  int w_beat[P];
  typedef struct {
    longint due;
    int id;
    int resp;
  } b_t;
  b_t b_q[P][$];
  bit burst_err[P];

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= '0;
      wready <= '0;
      bvalid <= '0;
      for (int p = 0; p < P; p++) begin
        aw_q[p].delete();
        b_q[p].delete();
        w_beat[p] = 0;
        burst_err[p] = 0;
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        if (awvalid[p] && awready[p]) begin
          aw_t a;
          a.addr = awaddr[p*ADDR_W+:ADDR_W];
          a.beats = int'(awlen[p*8+:8]) + 1;
          a.id = int'(awid[p*8+:8]);
          if (a.id != 2) begin
            errors++;
            $display("ERROR write ID %0d", a.id);
          end
          if ((a.addr & 4095) + a.beats * BB > 4096) begin
            errors++;
            $display("ERROR burst at %h of %0d beats crosses 4 KB", a.addr, a.beats);
          end
          aw_q[p].push_back(a);
        end
        if (wvalid[p] && wready[p]) begin
          if (aw_q[p].size() == 0) begin
            errors++;
            $display("ERROR write data before its address on port %0d", p);
          end else begin
            automatic longint ba = aw_q[p][0].addr + longint'(w_beat[p]) * BB;
            if (ba == trace_addr) $display("  trace %0d: W elem0 %h strb %h", cycle, wdata[p*DATA_W+:32], wstrb[p*STRB_W+:4]);
            for (int b = 0; b < BB; b++) begin
              if (wstrb[p*STRB_W+b]) begin
                mem[ba+b] = wdata[p*DATA_W+b*8+:8];
                if (write_err.exists(row_of(ba + b))) burst_err[p] = 1;
              end
            end
            write_beats++;
            if (first_write_cycle == 0) first_write_cycle = cycle;
            last_write_cycle = cycle;
            w_beat[p]++;
            if (wlast[p] != (w_beat[p] == aw_q[p][0].beats)) begin
              errors++;
              $display("ERROR wlast on beat %0d of %0d", w_beat[p], aw_q[p][0].beats);
            end
            if (w_beat[p] == aw_q[p][0].beats) begin
              b_t b;
              b.due = cycle + $urandom_range(blat_max, blat_min);
              b.id = aw_q[p][0].id;
              b.resp = burst_err[p] ? RESP_SLVERR : RESP_OKAY;
              b_q[p].push_back(b);
              void'(aw_q[p].pop_front());
              w_beat[p] = 0;
              burst_err[p] = 0;
            end
          end
        end
        if (bvalid[p] && bready[p]) void'(b_q[p].pop_front());
        awready[p] <= ($urandom_range(99) >= aw_stall);
        wready[p] <= ($urandom_range(99) >= w_stall);
      end
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (b_q[p].size() > 0 && b_q[p][0].due <= cycle) begin
        bvalid[p] <= 1;
        bid[p*8+:8] <= 8'(b_q[p][0].id);
        bresp[p*2+:2] <= 2'(b_q[p][0].resp);
      end else begin
        bvalid[p] <= 0;
      end
    end
  end

  // ERROR EVENTS AND THE JOB CONTROL MODEL
  always @(posedge clk) begin
    if (rst_n && ev_valid && ev_ready) begin
      event_t ev;
      ev.code = int'(ev_code);
      ev.tag = int'(ev_tag);
      ev.bag = int'(ev_bag);
      ev.pos = int'(ev_pos);
      ev.fault = int'(ev_fault);
      ev.zero = int'(ev_zero);
      events.push_back(ev);
      // A fault other than a write error cuts the job.
      if (ev_fault && ev_code != ERR_WRITE) begin
        cq_cancel[ev_tag] = 1'b1;
        tag_cancelled[int'(ev_tag)] = 1;
      end
    end
    ev_ready <= ($urandom_range(99) >= ev_stall);
  end

  // BUSY
  // A tag is busy from the first row handshake until every admitted row of it is done.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < P; p++) begin
        if (orq_valid[p] && !opt_tag_busy[orq_tag[p*TAG_W+:TAG_W]]) begin
          errors++;
          $display("ERROR read of tag %0d while it is not busy", orq_tag[p*TAG_W+:TAG_W]);
        end
        if (bvalid[p] && !opt_tag_busy[entry_tag[0]] && 0) begin
        end
      end
      if (bop_valid && bop_ready && !opt_tag_busy[bop_tag]) begin
        errors++;
        $display("ERROR row handshake of tag %0d while it is not busy", bop_tag);
      end
    end
  end

  // JOB DRIVER
  task automatic dispatch(int tag, int adagrad, int policy, int unsigned lr, int unsigned eps);
    logic [CMD_W-1:0] cmd = '0;
    cmd[CMD_OPCODE_LSB+:8] = OP_BWD;
    cmd[CMD_TABLE_LSB+:8] = 8'(tb.table_id);
    cmd[CMD_MODE_LSB+MODE_OPT_BIT] = adagrad[0];
    cmd[CMD_LR_LSB+:32] = lr;
    cmd[CMD_EPS_LSB+:32] = eps;
    cmd[CMD_STATE_LSB+:64] = 64'(tb.state_base);
    @(negedge clk);
    bdsp_valid = 1;
    bdsp_tag = TAG_W'(tag);
    bdsp_ring = RING_W'(tag % NUM_RINGS);
    bdsp_cmd = cmd;
    bdsp_base = ADDR_W'(tb.base);
    bdsp_dim = DIM_W'(tb.dim);
    bdsp_stride = STRIDE_W'(tb.stride);
    bdsp_fmt = FMT_W'(tb.fmt);
    bdsp_policy = policy[0];
    bdsp_version = VER_W'(tb.version);
    @(negedge clk);
    bdsp_valid = 0;
  endtask

  task automatic send_item(bit head, int tag, int row, int bag, int pos, int unsigned sumsq,
                           logic [DATA_W-1:0] data, bit last, bit end_item);
    bop_valid = 1;
    bop_head = head;
    bop_tag = TAG_W'(tag);
    bop_row = row;
    bop_bag = bag;
    bop_pos = pos;
    bop_sumsq = sumsq;
    bop_data = data;
    bop_last = last;
    bop_end = end_item;
    // Ready is sampled mid-cycle, where it is settled.
    forever begin
      @(negedge clk);
      if (bop_ready) break;
    end
    @(posedge clk);
    #0.1;
    bop_valid = 0;
  endtask

  function automatic int unsigned rand_f32(int lo_exp, int hi_exp);
    int unsigned s = $urandom_range(1);
    int unsigned e = $urandom_range(hi_exp, lo_exp);
    return (s << 31) | (e << 23) | ($urandom() & 32'h7F_FFFF);
  endfunction

  task automatic send_rows(int tag, occ_t list[$], int cancel_after);
    for (int k = 0; k < list.size(); k++) begin
      int gb = (tb.dim + LANES32 - 1) / LANES32;
      if (k == cancel_after) begin
        cq_cancel[tag] = 1'b1;
        tag_cancelled[tag] = 1;
      end
      send_item(1, tag, list[k].row, list[k].bag, list[k].pos, list[k].sumsq, '0, 0, 0);
      for (int b = 0; b < gb; b++) begin
        logic [DATA_W-1:0] d = '0;
        for (int l = 0; l < LANES32; l++) begin
          int el = b * LANES32 + l;
          d[l*32+:32] = (el < tb.dim) ? list[k].grad[el] : $urandom();
        end
        if ($urandom_range(9) == 0) begin
          bop_valid = 0;
          repeat ($urandom_range(3)) @(posedge clk);
          #0.1;
        end
        send_item(0, tag, 0, 0, 0, 0, d, b == gb - 1, 0);
      end
    end
    send_item(0, tag, 0, 0, 0, 0, '0, 1, 1);
  endtask

  // REFERENCE
  function automatic int unsigned ld_elem(ref byte unsigned m[longint], input longint a);
    int unsigned v = 0;
    int n = esize();
    for (int b = 0; b < n; b++) v |= int'(m.exists(a + b) ? m[a+b] : 8'h00) << (8 * b);
    if (tb.fmt == FMT_FP16) return emb_f16_to_f32(16'(v));
    if (tb.fmt == FMT_BF16) return emb_bf16_to_f32(16'(v));
    return v;
  endfunction

  function automatic void st_elem(ref byte unsigned m[longint], input longint a, input int unsigned v);
    int unsigned w = v;
    if (tb.fmt == FMT_FP16) w = emb_f32_to_f16(v);
    if (tb.fmt == FMT_BF16) w = emb_f32_to_bf16(v);
    for (int b = 0; b < esize(); b++) m[a+b] = 8'(w >> (8 * b));
  endfunction

  function automatic void apply(ref byte unsigned m[longint], input occ_t o, input job_t j);
    longint ra = row_addr(o.row);
    int unsigned coef = {~j.lr[31], j.lr[30:0]};
    if (j.adagrad) begin
      longint sa = tb.state_base + 4 * longint'(o.row);
      int unsigned st = 0;
      for (int b = 0; b < 4; b++) st |= int'(m.exists(sa + b) ? m[sa+b] : 8'h00) << (8 * b);
      st = emb_f32_add(st, emb_f32_mul(o.sumsq, emb_recip_u32(tb.dim)));
      for (int b = 0; b < 4; b++) m[sa+b] = 8'(st >> (8 * b));
      coef = emb_f32_mul(coef, emb_rsqrt(emb_f32_add(st, j.eps)));
    end
    for (int e = 0; e < tb.dim; e++) begin
      longint ea = ra + longint'(e) * esize();
      st_elem(m, ea, emb_f32_add(ld_elem(m, ea), emb_f32_mul(coef, o.grad[e])));
    end
  endfunction

  function automatic bit row_equal(ref byte unsigned a[longint], ref byte unsigned b[longint], input int row);
    longint ra = row_addr(row);
    longint sa = tb.state_base + 4 * longint'(row);
    for (int i = 0; i < tb.dim * esize(); i++) begin
      if ((a.exists(ra + i) ? a[ra+i] : 8'h00) != (b.exists(ra + i) ? b[ra+i] : 8'h00)) return 0;
    end
    for (int i = 0; i < 4; i++) begin
      if ((a.exists(sa + i) ? a[sa+i] : 8'h00) != (b.exists(sa + i) ? b[sa+i] : 8'h00)) return 0;
    end
    return 1;
  endfunction

  // RUN ONE TEST
  task automatic reset_all();
    rst_n = 0;
    bdsp_valid = 0;
    bop_valid = 0;
    bop_head = 0;
    bop_last = 0;
    bop_end = 0;
    cq_cancel = '0;
    fnc_passed = '0;
    fnc_delivered = '0;
    for (int p = 0; p < P; p++) begin
      passed[p] = 0;
      delivered[p] = 0;
      fwd_due[p].delete();
    end
    for (int e = 0; e < 64; e++) begin
      entry_set[e] = 0;
      entry_row_walked[e] = 0;
      entry_live[e] = 0;
      model_fence_live[e] = 0;
    end
    mem.delete();
    occs.delete();
    events.delete();
    jobs.delete();
    tag_cancelled.delete();
    row_err.delete();
    state_err.delete();
    write_err.delete();
    write_beats = 0;
    row_walks = 0;
    state_walks = 0;
    first_write_cycle = 0;
    last_write_cycle = 0;
    repeat (5) @(posedge clk);
    #0.1;
    rst_n = 1;
    repeat (2) @(posedge clk);
    #0.1;
  endtask

  task automatic setup_table(int fmt, int dim, int rows);
    int bytes;
    tb.fmt = fmt;
    tb.dim = dim;
    tb.rows = rows;
    tb.table_id = $urandom_range(NUM_TABLES - 1);
    tb.version = $urandom_range(VERSIONS - 1);
    bytes = dim * esize();
    if (bytes <= 8) tb.stride = 8 << $urandom_range(2);
    else if (bytes <= 16) tb.stride = 16 << $urandom_range(1);
    else if (bytes <= 32) tb.stride = 32;
    else tb.stride = ((bytes + 63) / 64) * 64 + 64 * $urandom_range(1);
    tb.base = 64'h1_0000_0000 + 4096 * longint'($urandom_range(255));
    tb.state_base = 64'h2_0000_0000 + 4 * longint'($urandom_range(1023));
    for (int r = 0; r < rows; r++) begin
      for (int e = 0; e < dim; e++) st_elem(mem, row_addr(r) + longint'(e) * esize(), rand_f32(110, 130));
      // Bytes between rows are filled too, so a stray strobe shows.
      for (int b = dim * esize(); b < tb.stride; b++) mem[row_addr(r)+b] = 8'($urandom());
      for (int b = 0; b < 4; b++) mem[tb.state_base+4*r+b] = 8'(rand_f32(115, 127) >> (8 * b));
    end
  endtask

  // Rows of one job: segments of distinct rows, later segments repeat some earlier rows.
  task automatic make_rows(input int tag, input int n, input int segment, input int dup_pct,
                           input int first_pos, output occ_t list[$]);
    int seg_rows[$];
    int prev_rows[$];
    list.delete();
    for (int k = 0; k < n; k++) begin
      occ_t o;
      int r;
      bit fresh;
      if (k % segment == 0) begin
        prev_rows = seg_rows;
        seg_rows.delete();
      end
      do begin
        fresh = 1;
        if (prev_rows.size() > 0 && $urandom_range(99) < dup_pct) r = prev_rows[$urandom_range(prev_rows.size() - 1)];
        else r = $urandom_range(tb.rows - 1);
        foreach (seg_rows[i]) if (seg_rows[i] == r) fresh = 0;
      end while (!fresh);
      seg_rows.push_back(r);
      o.tag = tag;
      o.row = r;
      o.bag = first_pos + k / 3;
      o.pos = first_pos + k;
      o.sumsq = rand_f32(120, 130) & 32'h7FFF_FFFF;
      o.grad = new[tb.dim];
      foreach (o.grad[e]) o.grad[e] = rand_f32(115, 128);
      list.push_back(o);
    end
  endtask

  task automatic wait_idle(int limit);
    int idle = 0;
    int waited = 0;
    while (idle < 50) begin
      @(posedge clk);
      waited++;
      if (opt_tag_busy == '0 && !ev_valid) idle++;
      else idle = 0;
      if (waited > limit) begin
        errors++;
        $display("ERROR %s: not idle after %0d cycles (busy %h)", test_name, limit, opt_tag_busy);
        break;
      end
    end
    #0.1;
  endtask

  // Compare every row with serial application. Rows of a cut job may stop at
  // any update, but each row and its state stop at the same one.
  task automatic check_rows(occ_t all[$]);
    byte unsigned ref_m[longint];
    int touched[int];
    int bad = 0;
    foreach (all[k]) touched[all[k].row] = 1;
    foreach (touched[r]) begin
      occ_t mine[$];
      bit ok;
      byte unsigned step[longint];
      foreach (all[k]) if (all[k].row == r) mine.push_back(all[k]);
      // Updates of cut jobs come first in a row's list. Any prefix of them
      // may have been applied, then every update of the other jobs.
      ok = 0;
      begin
        int ncut = 0;
        foreach (mine[k]) if (tag_cancelled.exists(mine[k].tag)) ncut = k + 1;
        for (int m = 0; m <= ncut && !ok; m++) begin
          step.delete();
          for (int b = 0; b < tb.dim * esize(); b++) step[row_addr(r)+b] = mem_orig[row_addr(r)+b];
          for (int b = 0; b < 4; b++) step[tb.state_base+4*r+b] = mem_orig[tb.state_base+4*r+b];
          if (!(row_err.exists(r) || state_err.exists(r))) begin
            foreach (mine[k]) begin
              if (k < ncut && k >= m) continue;
              apply(step, mine[k], jobs[mine[k].tag]);
            end
          end
          ok = row_equal(step, mem, r);
        end
      end
      if (!ok) begin
        bad++;
        if (bad <= 5) begin
          $display("ERROR %s: row %0d at %h differs from the reference (%0d updates)", test_name, r, row_addr(r), mine.size());
          foreach (mine[k]) begin
            byte unsigned alt[longint];
            alt = mem_orig;
            apply(alt, mine[k], jobs[mine[k].tag]);
            $display("  update %0d alone (tag %0d pos %0d) matches: %0d grad0 %h", k, mine[k].tag, mine[k].pos, row_equal(alt, mem, r), mine[k].grad[0]);
          end
          for (int e = 0; e < tb.dim * esize(); e += 4) begin
            longint a = row_addr(r) + e;
            if (step[a] != rd8(a) || step[a+1] != rd8(a+1)) begin
              $display("  byte %0d: memory %02x%02x%02x%02x reference %02x%02x%02x%02x original %02x%02x%02x%02x", e,
                       rd8(a+3), rd8(a+2), rd8(a+1), rd8(a), step[a+3], step[a+2], step[a+1], step[a],
                       mem_orig[a+3], mem_orig[a+2], mem_orig[a+1], mem_orig[a]);
            end
          end
        end
      end
    end
    // Bytes of rows never updated and bytes between rows are unchanged.
    for (int r = 0; r < tb.rows; r++) begin
      for (int b = (touched.exists(r) ? tb.dim * esize() : 0); b < tb.stride; b++) begin
        if (rd8(row_addr(r) + b) != mem_orig[row_addr(r)+b]) begin
          bad++;
          if (bad <= 5) $display("ERROR %s: byte %0d of row %0d changed", test_name, b, r);
          break;
        end
      end
    end
    errors += bad;
  endtask

  byte unsigned mem_orig[longint];
  int debug_row = -1;

  `include "dv/unit/unit_verdict.svh"

  // Build and seed on every verdict line, as dv/mutants/run.sh reads them
  function automatic string run_text();
    return $sformatf("build=%s seed=%0d", (EMB_BUILD_SMALL != 0) ? "small" : "large", seed);
  endfunction

  // Expected error records
  task automatic check_events(occ_t all[$]);
    int expect_n = 0;
    foreach (all[k]) begin
      int code = 0;
      bit found = 0;
      if (tag_cancelled.exists(all[k].tag)) continue;
      if (row_err.exists(all[k].row) || state_err.exists(all[k].row))
        code = (err_resp == RESP_DECERR) ? ERR_ROW_DECERR : ERR_ROW_SLVERR;
      else if (write_err.exists(all[k].row)) code = ERR_WRITE;
      if (code == 0) continue;
      expect_n++;
      foreach (events[i]) begin
        if (events[i].code == code && events[i].tag == all[k].tag && events[i].bag == all[k].bag
            && events[i].pos == all[k].pos) begin
          found = 1;
          if (events[i].fault != (code == ERR_WRITE ? 1 : jobs[all[k].tag].policy)) begin
            errors++;
            $display("ERROR %s: record of row %0d has fault %0d", test_name, all[k].row, events[i].fault);
          end
          // A failed read under the zero policy counts the row as replaced by zeros.
          if (events[i].zero != (code != ERR_WRITE && jobs[all[k].tag].policy == 0)) begin
            errors++;
            $display("ERROR %s: record of row %0d has zero %0d", test_name, all[k].row, events[i].zero);
          end
        end
      end
      if (!found) begin
        errors++;
        $display("ERROR %s: no record (code %0d) for row %0d at position %0d", test_name, code, all[k].row, all[k].pos);
      end
    end
    if (expect_n == 0 && events.size() != 0 && tag_cancelled.size() == 0) begin
      errors++;
      $display("ERROR %s: %0d unexpected records", test_name, events.size());
    end
  endtask

  // Every walk of an Adagrad job names its state word and no walk of an SGD job
  // does. Mixed jobs (2) have walks of both kinds.
  task automatic check_walks(int adagrad);
    if (row_walks == 0 || (adagrad == 1 && state_walks != row_walks) || (adagrad == 0 && state_walks != 0)
        || (adagrad == 2 && (state_walks == 0 || state_walks == row_walks))) begin
      errors++;
      $display("ERROR %s: %0d walks, %0d of them with the state word", test_name, row_walks, state_walks);
    end
  endtask

  // One test: jobs on one table, one after the other or two at once.
  task automatic run_test(string name, int fmt, int dim, int rows, int njobs, int n, int segment,
                          int dup_pct, int adagrad, int parallel, int cancel_after);
    occ_t all[$];
    occ_t lists[4][$];
    int start_errors = errors;
    test_name = name;
    reset_all();
    setup_table(fmt, dim, rows);
    mem_orig = mem;
    for (int j = 0; j < njobs; j++) begin
      job_t jb;
      jb.tag = 2 * j + 1;
      jb.adagrad = (adagrad == 2) ? (j % 2) : adagrad;
      jb.policy = $urandom_range(1);
      jb.lr = 32'h3C23_D70A;  // 0.01
      jb.eps = 32'h3089_705F;  // 1e-9
      jb.n = n;
      jobs[jb.tag] = jb;
      make_rows(jb.tag, n, segment, dup_pct, 1000 * j, lists[j]);
    end
    if (name == "read_error_row" || name == "read_error_state" || name == "read_error_fault") begin
      for (int j = 0; j < njobs; j++)
        for (int k = 0; k < n; k += 5) begin
          if (name == "read_error_state") state_err[lists[j][k].row] = 1;
          else row_err[lists[j][k].row] = 1;
        end
      for (int j = 0; j < njobs; j++) jobs[2*j+1].policy = (name == "read_error_fault");
    end
    if (name == "write_error") for (int k = 0; k < n; k += 7) write_err[lists[0][k].row] = 1;
    for (int j = 0; j < njobs; j++) dispatch(jobs[2*j+1].tag, jobs[2*j+1].adagrad, jobs[2*j+1].policy,
                                             jobs[2*j+1].lr, jobs[2*j+1].eps);
    repeat (30) @(posedge clk);
    #0.1;
    if (parallel) begin
      // Rows of two jobs interleave only job by job, as emb_bwd sends them.
      for (int j = 0; j < njobs; j++) send_rows(2 * j + 1, lists[j], j == 0 ? cancel_after : -1);
    end else begin
      for (int j = 0; j < njobs; j++) begin
        send_rows(2 * j + 1, lists[j], j == 0 ? cancel_after : -1);
        wait_idle(200000);
      end
    end
    wait_idle(400000);
    for (int j = 0; j < njobs; j++) foreach (lists[j][k]) all.push_back(lists[j][k]);
    occs = all;
    check_rows(all);
    check_events(all);
    check_walks(adagrad);
    if (name == "read_error_fault" && events.size() == 0) begin
      errors++;
      $display("ERROR %s: no fault record", name);
    end
    if (errors == start_errors)
      $display("PASS %s %s fmt=%0d dim=%0d rows=%0d", name, run_text(), fmt, dim, all.size());
    else $display("FAIL %s %s fmt=%0d dim=%0d (%0d errors)", name, run_text(), fmt, dim, errors - start_errors);
    $fflush();
  endtask

  // Abort in mid-job, then the same rows again, which must complete exactly.
  task automatic run_abort(int adagrad);
    occ_t first[$];
    occ_t second[$];
    occ_t all[$];
    int start_errors = errors;
    job_t jb;
    test_name = adagrad ? "abort_adagrad" : "abort_sgd";
    reset_all();
    setup_table(FMT_FP32, 128, 200);
    mem_orig = mem;
    jb.tag = 3;
    jb.adagrad = adagrad;
    jb.policy = 0;
    jb.lr = 32'h3C23_D70A;
    jb.eps = 32'h3089_705F;
    jb.n = 120;
    jobs[3] = jb;
    make_rows(3, 120, 40, 30, 0, first);
    dispatch(3, adagrad, 0, jb.lr, jb.eps);
    repeat (30) @(posedge clk);
    #0.1;
    fork
      send_rows(3, first, -1);
      begin
        repeat ($urandom_range(600, 200)) @(posedge clk);
        #0.1;
        cq_cancel[3] = 1'b1;
        tag_cancelled[3] = 1;
      end
    join
    wait_idle(400000);
    // The aborted job leaves nothing behind: the same rows update exactly.
    cq_cancel[3] = 1'b0;
    jb.tag = 5;
    jobs[5] = jb;
    make_rows(5, 60, 60, 0, 5000, second);
    foreach (second[k]) second[k].row = first[k].row;
    dispatch(5, adagrad, 0, jb.lr, jb.eps);
    repeat (30) @(posedge clk);
    #0.1;
    send_rows(5, second, -1);
    wait_idle(400000);
    foreach (first[k]) all.push_back(first[k]);
    foreach (second[k]) all.push_back(second[k]);
    check_rows(all);
    check_walks(adagrad);
    if (errors == start_errors) $display("PASS %s %s", test_name, run_text());
    else $display("FAIL %s %s (%0d errors)", test_name, run_text(), errors - start_errors);
    $fflush();
  endtask


  // LIFETIME PROBE
  // Mean cycles from admission to each step of an entry, and why headers wait.
  longint life_admit[64];
  longint life_sum[8];
  int life_rows;
  int wait_cycles[8];
  bit probe_on;

  always @(posedge clk) begin
    if (!rst_n || !probe_on) begin
    end else begin
      for (int e = 0; e < 64; e++) begin
        if (dut.admit && dut.free_entry == e) life_admit[e] = cycle;
      end
      for (int p = 0; p < P; p++) begin
        if (orq_valid[p] && orq_ready[p] && orq_row_first[p] && !orq_state[p])
          life_sum[0] += cycle - life_admit[orq_entry[p*6+:6]];
        if (opt_aw_push[p] && opt_aw_room[p] && opt_aw_addr[p*ADDR_W+:ADDR_W] == (entry_row_addr[opt_aw_entry[p*6+:6]] / BB) * BB)
          life_sum[5] += cycle - life_admit[opt_aw_entry[p*6+:6]];
      end
      if (dut.sel_take) life_sum[4] += cycle - life_admit[dut.sel_entry];
      if (dut.u_haz.rel_take) begin
        life_sum[6] += cycle - life_admit[dut.rel_entry];
        life_rows++;
      end
      if (dut.hdr_valid_q && !dut.admit) begin
        if (!dut.u_haz.free_any) wait_cycles[0]++;
        else if (!dut.u_haz.hdr_buf_room) wait_cycles[2]++;
        else if (!dut.u_haz.hdr_req_room) wait_cycles[3]++;
        else if (!dut.u_haz.inv_room) wait_cycles[4]++;
        else wait_cycles[5]++;
      end
      if (dut.admit && dut.u_haz.hdr_park) wait_cycles[1]++;
      if (!bop_valid) wait_cycles[6]++;
      wait_cycles[7]++;
    end
  end

  // Per-entry step times, from the entry flags
  logic [63:0] row_seen_q, inv_seen_q, drained_seen_q;
  always @(posedge clk) begin
    if (rst_n && probe_on) begin
      for (int e = 0; e < 64; e++) begin
        if (dut.ent_row_q[e] && !row_seen_q[e] && dut.u_haz.ent_valid_q[e]) life_sum[1] += cycle - life_admit[e];
        if (dut.ent_inv_q[e] && !inv_seen_q[e] && dut.u_haz.ent_valid_q[e]) life_sum[2] += cycle - life_admit[e];
        if (dut.ent_drained_q[e] && !drained_seen_q[e] && dut.u_haz.ent_valid_q[e]) life_sum[3] += cycle - life_admit[e];
      end
    end
    row_seen_q <= dut.ent_row_q & dut.u_haz.ent_valid_q;
    inv_seen_q <= dut.ent_inv_q & dut.u_haz.ent_valid_q;
    drained_seen_q <= dut.ent_drained_q & dut.u_haz.ent_valid_q;
  end

  function automatic void probe_report();
    if (life_rows == 0) return;
    $display("  lifetime mean cycles after admission: read %0.0f, row delivered %0.0f, invalidated %0.0f, fence passed %0.0f, update %0.0f, row AW %0.0f, released %0.0f (%0d rows)",
             real'(life_sum[0]) / life_rows, real'(life_sum[1]) / life_rows, real'(life_sum[2]) / life_rows,
             real'(life_sum[3]) / life_rows, real'(life_sum[4]) / life_rows, real'(life_sum[5]) / life_rows,
             real'(life_sum[6]) / life_rows, life_rows);
    $display("  header wait cycles: no entry %0d, buffer %0d, read queue %0d, invalidation queue %0d, other %0d; no input %0d of %0d; rows behind their predecessor %0d",
             wait_cycles[0], wait_cycles[2], wait_cycles[3], wait_cycles[4], wait_cycles[5],
             wait_cycles[6], wait_cycles[7], wait_cycles[1]);
  endfunction

  // Row write beats per cycle against one port's rate.
  task automatic run_throughput(int adagrad);
    occ_t list[$];
    job_t jb;
    real rate;
    int start_errors = errors;
    test_name = adagrad ? "throughput_adagrad" : "throughput_sgd";
    reset_all();
    setup_table(FMT_FP32, 128, 4000);
    mem_orig = mem;
    jb.tag = 1;
    jb.adagrad = adagrad;
    jb.policy = 0;
    jb.lr = 32'h3C23_D70A;
    jb.eps = 32'h3089_705F;
    jb.n = 600;
    jobs[1] = jb;
    make_rows(1, 600, 150, 30, 0, list);
    dispatch(1, adagrad, 0, jb.lr, jb.eps);
    repeat (30) @(posedge clk);
    #0.1;
    for (int k = 0; k < 8; k++) begin
      life_sum[k] = 0;
      wait_cycles[k] = 0;
    end
    life_rows = 0;
    probe_on = 1;
    send_rows(1, list, -1);
    wait_idle(400000);
    probe_on = 0;
    probe_report();
    check_rows(list);
    check_walks(adagrad);
    // State writes are not row beats.
    rate = real'(write_beats - (adagrad ? 600 : 0)) / real'(last_write_cycle - first_write_cycle + 1);
    $display("METRIC %s row_write_beats_per_cycle=%0.3f target=0.600", test_name, rate);
    if (rate < 0.6 && is_known(test_name)) $display("KNOWN %s below target", test_name);
    else if (rate < 0.6) begin
      errors++;
      $display("FAIL %s %s below target", test_name, run_text());
    end
    else if (errors == start_errors) $display("PASS %s %s", test_name, run_text());
    else $display("FAIL %s %s (%0d errors)", test_name, run_text(), errors - start_errors);
    $fflush();
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    read_test_args();
    void'($value$plusargs("trace=%h", trace_addr));
    lat_min = 20;
    lat_max = 120;
    blat_min = 10;
    blat_max = 80;
    orq_stall = 20;
    aw_stall = 20;
    w_stall = 20;
    ev_stall = 30;
    fwd_rate = 10;
    fwd_max = 200;
    inv_max = 6;
    inv_state_max = 2;
    err_resp = RESP_SLVERR;

    if (test_selected("sgd")) begin
      run_test("sgd_fp32", FMT_FP32, 128, 300, 2, 80, 30, 30, 0, 0, -1);
      run_test("sgd_fp32", FMT_FP32, 100, 300, 1, 60, 20, 30, 0, 0, -1);
      run_test("sgd_fp32", FMT_FP32, 4, 300, 1, 60, 20, 30, 0, 0, -1);
      run_test("sgd_fp32", FMT_FP32, 1024, 100, 1, 30, 10, 30, 0, 0, -1);
      run_test("sgd_fp16", FMT_FP16, 100, 300, 1, 60, 20, 30, 0, 0, -1);
      run_test("sgd_fp16", FMT_FP16, 4, 300, 1, 60, 20, 30, 0, 0, -1);
      run_test("sgd_bf16", FMT_BF16, 128, 300, 1, 60, 20, 30, 0, 0, -1);
      run_test("sgd_bf16", FMT_BF16, 8, 300, 1, 60, 20, 30, 0, 0, -1);
    end
    if (test_selected("adagrad")) begin
      run_test("adagrad_fp32", FMT_FP32, 128, 300, 2, 80, 30, 30, 1, 0, -1);
      run_test("adagrad_fp32", FMT_FP32, 100, 300, 1, 60, 20, 30, 1, 0, -1);
      run_test("adagrad_fp32", FMT_FP32, 1024, 100, 1, 30, 10, 30, 1, 0, -1);
      run_test("adagrad_fp16", FMT_FP16, 128, 300, 1, 60, 20, 30, 1, 0, -1);
      run_test("adagrad_bf16", FMT_BF16, 4, 300, 1, 60, 20, 30, 1, 0, -1);
      run_test("mixed_jobs", FMT_FP32, 16, 100, 2, 80, 20, 50, 2, 1, -1);
    end
    if (test_selected("hazard")) begin
      run_test("hazard", FMT_FP32, 64, 12, 1, 120, 6, 90, 1, 0, -1);
      run_test("hazard", FMT_FP16, 4, 8, 2, 100, 4, 90, 0, 1, -1);
    end
    // Invalidations and forward rows slower than the row reads, so the
    // write waits for them.
    if (test_selected("order")) begin
      inv_max = 600;
      inv_state_max = 600;
      run_test("slow_invalidation", FMT_FP32, 128, 300, 1, 60, 20, 30, 1, 0, -1);
      inv_max = 6;
      // Only the state word's line is slow, so the walks of the Adagrad job
      // take hundreds of cycles and those of the SGD job beside it a few.
      run_test("slow_state_line", FMT_FP32, 100, 300, 2, 60, 20, 30, 2, 1, -1);
      inv_state_max = 2;
      fwd_max = 1500;
      fwd_rate = 3;
      run_test("slow_forward_rows", FMT_FP32, 128, 300, 1, 60, 20, 30, 0, 0, -1);
      fwd_max = 200;
      fwd_rate = 10;
    end
    if (test_selected("errors")) begin
      run_test("read_error_row", FMT_FP32, 128, 300, 1, 60, 20, 0, 1, 0, -1);
      err_resp = RESP_DECERR;
      run_test("read_error_state", FMT_FP32, 100, 300, 1, 60, 20, 0, 1, 0, -1);
      err_resp = RESP_SLVERR;
      run_test("read_error_row", FMT_FP16, 32, 300, 1, 60, 20, 0, 0, 0, -1);
      run_test("read_error_fault", FMT_FP32, 128, 300, 1, 60, 20, 0, 1, 0, -1);
      run_test("write_error", FMT_FP32, 128, 300, 1, 60, 20, 0, 1, 0, -1);
    end
    if (test_selected("abort")) begin
      lat_min = 150;
      lat_max = 400;
      run_abort(0);
      run_abort(1);
      run_test("cancel_mid_job", FMT_FP32, 128, 300, 1, 80, 30, 30, 1, 0, 40);
      lat_min = 20;
      lat_max = 120;
    end
    if (test_selected("throughput")) begin
      lat_min = 150;
      lat_max = 400;
      blat_min = 150;
      blat_max = 400;
      orq_stall = 0;
      aw_stall = 0;
      w_stall = 0;
      run_throughput(0);
      run_throughput(1);
    end
    if (fence_checks_held == 0) begin
      errors++;
      $display("ERROR the fence copy held no checked row");
    end
    if (errors == 0) $display("PASS opt_tb %s all tests cycles=%0d", run_text(), cycle);
    else $fatal(1, "FAIL opt_tb %0d errors", errors);
    $finish;
  end

  always @(posedge clk) begin
    if (trace_addr != 0 && dut.u_wb.is_valid_q && dut.u_wb.is_addr == trace_addr)
      $display("  trace %0d: issue entry %0d tag %0d lr %h discard %0d base %0d", cycle, dut.u_wb.is_entry_q, dut.u_wb.is_tag_q,
               dut.job_lr_q[dut.u_wb.is_tag_q*32+:32], dut.u_wb.is_discard_q, dut.ent_base_q[dut.u_wb.is_entry_q*dut.u_haz.BUF_ADDR_W+:dut.u_haz.BUF_ADDR_W]);
    if (trace_addr != 0 && dut.u_wb.u_upd.sq_start && dut.u_wb.u_upd.hd_addr == trace_addr)
      $display("  trace %0d: start coef %h base %0d gbeats %0d", cycle, dut.u_wb.u_upd.hd_coef, dut.u_wb.u_upd.hd_base, dut.u_wb.u_upd.hd_gbeats);
    if (trace_addr != 0 && dut.grad_write && dut.u_haz.open_entry_q == 0)
      $display("  trace %0d: grad write port %0d ptr %0d elem0 %h", cycle, dut.u_haz.open_port_q, dut.u_haz.open_ptr_q, bop_data[31:0]);
  end

  // Cycle watchdog
  initial begin
    int limit = 20000000;
    void'($value$plusargs("max_cycles=%d", limit));
    wait (cycle > limit);
    $display("FAIL opt_tb %s watchdog at cycle %0d", run_text(), cycle);
    errors++;
    $display("  hdr %0d admit %0d match %0d free %0d buf %0d req %0d inv %0d ready %0d valid %h done %h row %h inv %h drained %h",
             dut.hdr_valid_q, dut.admit, |dut.u_haz.hdr_match, dut.u_haz.free_any, dut.u_haz.hdr_buf_room, dut.u_haz.hdr_req_room,
             dut.u_haz.inv_room, dut.job_ready_q[dut.hdr_tag_q], dut.u_haz.ent_valid_q, dut.u_haz.ent_done_q, dut.ent_row_q, dut.ent_inv_q, dut.ent_drained_q);
    $display("  sel %h slots %0d fence busy %0d grad %h order %h heads %h launch %h", dut.u_wb.sel_request, dut.u_wb.u_upd.slot_count,
             dut.u_addr.fn_busy_q, dut.ent_grad_q, dut.ord_valid, dut.ord_head, dut.u_haz.ent_launch_q);
    $fatal(1, "watchdog");
  end

  // Stall watchdog
  // A hung handshake would reach the cycle limit above only after the wall-clock limit of a
  // loaded machine, so a test also fails after this many cycles without a transfer.
  localparam int STALL_LIMIT = 50000;
  int quiet = 0;

  always @(posedge clk) begin
    if ((bop_valid && bop_ready) || |(orq_valid & orq_ready) || |odl_valid || |(awvalid & awready) ||
        |(wvalid & wready) || |(bvalid & bready))
      quiet <= 0;
    else quiet <= quiet + 1;
    if (quiet == STALL_LIMIT) begin
      $display("FAIL opt_tb %s no transfer for %0d cycles at cycle %0d", run_text(), STALL_LIMIT, cycle);
      $fflush();
      $fatal(1, "stall watchdog");
    end
  end

endmodule
/* verilator lint_on DECLFILENAME */
