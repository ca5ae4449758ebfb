// Testbench of the job table and completion record queues, with write responses at every distance from their record.
module cqjob_tb;

  `include "emb_defs.vh"

  localparam int STALL_LIMIT = 3000;
  localparam int DETAIL_LIMIT = 10;
  localparam int SIZE_W = 4;
  localparam int EPOCH_SLOT_W = 5;

  // CLOCK AND RESET
  bit clk;
  logic rst_n;
  logic init_done;

  always #5 clk = !clk;

  // DUT
  logic alloc_valid;
  logic [TAG_W-1:0] alloc_tag;
  logic [RING_W-1:0] alloc_ring;
  logic [RING_IDX_W-1:0] alloc_index;
  logic [7:0] alloc_table;
  logic [VER_W-1:0] alloc_version;
  logic [EPOCH_W-1:0] alloc_epoch;
  logic [EPOCH_SLOT_W-1:0] alloc_epoch_slot;
  logic [31:0] alloc_cookie;
  logic [STATUS_W-1:0] alloc_status;
  logic alloc_fwd;
  logic alloc_bwd;
  logic alloc_out_mem;
  logic alloc_irq;
  wire [NUM_TAGS-1:0] tag_free;
  wire [NUM_RINGS-1:0] ring_cq_room;
  wire [NUM_RINGS-1:0] ring_cq_empty;
  wire [NUM_RINGS-1:0] ring_jobs_idle;
  wire all_idle;
  logic idx_done_valid;
  logic [TAG_W-1:0] idx_done_tag;
  logic [BAG_W-1:0] idx_done_bags;
  logic [NUM_TAGS-1:0] idx_tag_busy;
  logic bxp_done_valid;
  logic [TAG_W-1:0] bxp_done_tag;
  logic [BAG_W-1:0] bxp_done_bags;
  logic [NUM_TAGS-1:0] bxp_tag_busy;
  logic [NUM_TAGS-1:0] out_tag_busy;
  logic [NUM_TAGS*32-1:0] out_first_seq;
  logic acc_valid;
  logic [TAG_W-1:0] acc_tag;
  logic [ERR_CODE_W-1:0] acc_code;
  logic acc_fault;
  logic acc_zero;
  wire [NUM_TAGS-1:0] cancel;
  wire [NUM_TAGS-1:0] cancel_abort;
  wire [RING_W-1:0] lk_ring;
  wire [7:0] lk_table;
  wire [31:0] lk_cookie;
  logic [NUM_RINGS*SIZE_W-1:0] ring_size;
  logic [NUM_RINGS*ADDR_W-1:0] ring_cpl_base;
  wire [NUM_RINGS*RING_IDX_W-1:0] cpl_pi;
  wire cpl_valid;
  logic cpl_ready;
  wire [ADDR_W-1:0] cpl_addr;
  wire [CPL_W-1:0] cpl_data;
  logic cpl_done;
  logic cpl_done_err;
  wire ret_valid;
  wire ret_fwd;
  wire ret_bwd;
  wire [TABLE_W-1:0] ret_table;
  wire [VER_W-1:0] ret_version;
  wire [EPOCH_SLOT_W-1:0] ret_epoch_slot;
  wire [NUM_RINGS-1:0] int_cpl;
  wire cerr_valid;
  wire [RING_W-1:0] cerr_ring;
  wire [TAG_W-1:0] cerr_tag;
  wire [7:0] cerr_table;
  wire [31:0] cerr_cookie;
  wire [RING_IDX_W-1:0] cerr_index;

  emb_cq_job u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .alloc_valid     (alloc_valid),
      .alloc_tag       (alloc_tag),
      .alloc_ring      (alloc_ring),
      .alloc_index     (alloc_index),
      .alloc_table     (alloc_table),
      .alloc_version   (alloc_version),
      .alloc_epoch     (alloc_epoch),
      .alloc_epoch_slot(alloc_epoch_slot),
      .alloc_cookie    (alloc_cookie),
      .alloc_status    (alloc_status),
      .alloc_fwd       (alloc_fwd),
      .alloc_bwd       (alloc_bwd),
      .alloc_out_mem   (alloc_out_mem),
      .alloc_irq       (alloc_irq),
      .tag_free        (tag_free),
      .ring_cq_room    (ring_cq_room),
      .ring_cq_empty   (ring_cq_empty),
      .ring_jobs_idle  (ring_jobs_idle),
      .all_idle        (all_idle),
      .idx_done_valid  (idx_done_valid),
      .idx_done_tag    (idx_done_tag),
      .idx_done_bags   (idx_done_bags),
      .idx_tag_busy    (idx_tag_busy),
      .bxp_done_valid  (bxp_done_valid),
      .bxp_done_tag    (bxp_done_tag),
      .bxp_done_bags   (bxp_done_bags),
      .bxp_tag_busy    (bxp_tag_busy),
      .bwd_tag_busy    ({NUM_TAGS{1'b0}}),
      .opt_tag_busy    ({NUM_TAGS{1'b0}}),
      .rd_tag_busy     ({(NUM_PORTS * NUM_TAGS) {1'b0}}),
      .out_tag_busy    (out_tag_busy),
      .out_first_seq   (out_first_seq),
      .acc_valid       (acc_valid),
      .acc_tag         (acc_tag),
      .acc_code        (acc_code),
      .acc_fault       (acc_fault),
      .acc_zero        (acc_zero),
      .abort_ring      ({NUM_RINGS{1'b0}}),
      .cancel          (cancel),
      .cancel_abort    (cancel_abort),
      .lk_tag          ({TAG_W{1'b0}}),
      .lk_ring         (lk_ring),
      .lk_table        (lk_table),
      .lk_cookie       (lk_cookie),
      .ring_size       (ring_size),
      .ring_cpl_base   (ring_cpl_base),
      .cpl_pi_set      ({NUM_RINGS{1'b0}}),
      .cpl_pi_value    ({RING_IDX_W{1'b0}}),
      .cpl_pi          (cpl_pi),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl_addr        (cpl_addr),
      .cpl_data        (cpl_data),
      .cpl_done        (cpl_done),
      .cpl_done_err    (cpl_done_err),
      .ret_valid       (ret_valid),
      .ret_fwd         (ret_fwd),
      .ret_bwd         (ret_bwd),
      .ret_table       (ret_table),
      .ret_version     (ret_version),
      .ret_epoch_slot  (ret_epoch_slot),
      .int_cpl         (int_cpl),
      .cerr_valid      (cerr_valid),
      .cerr_ring       (cerr_ring),
      .cerr_tag        (cerr_tag),
      .cerr_table      (cerr_table),
      .cerr_cookie     (cerr_cookie),
      .cerr_index      (cerr_index)
  );

  // TEST CONFIGURATION
  class cq_cfg;
    string name;
    int jobs = 3000;
    int rings_used = NUM_RINGS;
    int alloc_pct = 60;
    int fwd_pct = 40;
    int bwd_pct = 20;
    int bad_pct = 10;  // no-op slots that carry a dispatch failure status
    int done_pct = 20;  // chance per cycle that a running job finishes
    int busy_extra_max = 12;  // cycles out_tag_busy stays up after the done pulse
    int busy_delay_max = 0;  // cycles after dispatch before a unit raises its busy bit
    int acc_pct = 10;
    int ready_pct = 70;
    int err_pct = 10;
    int delay_weights[5] = '{25, 15, 10, 25, 25};  // 1, 2, 3, 4 to 8, 9 to 40 cycles
    int hold_permille = 10;  // chance per 1,000 cycles that responses stop for a while
    int hold_max = 60;
    bit need_all = 1;  // every response distance on both queue paths must be reached
    int depth_min = 0;  // records waiting for a response that the test must reach

    function new(string name);
      this.name = name;
    endfunction
  endclass

  // JOBS AND RECORDS
  class cq_rec;
    int tag;
    int ring;
    int index;
    int table_number;
    int version;
    int epoch;
    int cookie;
    int status;
    bit fwd;
    bit bwd;
    bit mem;
    bit irq;
    int bags;
    int zeros;
    int first_seq;
    bit done;
    longint alloc_cycle;
    longint busy_start;  // first cycle a busy input may be up
    longint busy_end;  // last cycle with a busy input up
    longint accept_cycle;
    longint resp_cycle;
    bit bypass;
    bit err;
  endclass

  // RUN STATE
  int seed;
  string build_name;
  int errors;
  int details;
  longint cycle;

  cq_rec by_tag[NUM_TAGS];  // job allocated to each tag, until the tag is seen free
  bit tag_taken[NUM_TAGS];
  cq_rec ring_jobs[NUM_RINGS][$];  // jobs without an accepted record, in command order
  cq_rec waiting[$];  // accepted records without a response, in order
  int ring_index[NUM_RINGS];
  int ring_count[NUM_RINGS];  // records reserved and not yet responded
  int ring_pi[NUM_RINGS];
  int ring_sizes[NUM_RINGS];
  longint ring_bases[NUM_RINGS];

  // Response distance buckets, bypass path then RAM path: 1, 2, 3, 4 to 8, 9 or more
  int hits_bypass[5];
  int hits_ram[5];
  int bypass_with_pop;  // a record took the bypass in the cycle the head was answered
  int depth_max;

  `include "dv/unit/unit_verdict.svh"

  // HELPERS
  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void error(string text);
    errors++;
    if (details < DETAIL_LIMIT) $display("  ERROR cycle %0d: %s", cycle, text);
    details++;
  endfunction

  function automatic int bucket(longint distance);
    if (distance <= 3) return int'(distance) - 1;
    if (distance <= 8) return 3;
    return 4;
  endfunction

  function automatic int pick_delay(cq_cfg cfg);
    int total = 0;
    int roll;
    foreach (cfg.delay_weights[k]) total += cfg.delay_weights[k];
    roll = $urandom_range(total - 1);
    foreach (cfg.delay_weights[k]) begin
      if (roll < cfg.delay_weights[k]) begin
        case (k)
          0: return 1;
          1: return 2;
          2: return 3;
          3: return $urandom_range(4, 8);
          default: return $urandom_range(9, 40);
        endcase
      end
      roll -= cfg.delay_weights[k];
    end
    return 1;
  endfunction

  function automatic int fault_status(int code);
    case (code)
      ERR_INDEX_RANGE: return ST_INDEX_FAULT;
      ERR_ROW_SLVERR, ERR_ROW_DECERR: return ST_ROW_FAULT;
      ERR_CTRL_SLVERR, ERR_CTRL_DECERR: return ST_CTRL_ERROR;
      ERR_WRITE: return ST_WRITE_ERROR;
      ERR_BAD_OFFSETS: return ST_BAD_OFFSETS;
      default: return ST_OK;
    endcase
  endfunction

  function automatic string rec_text(cq_rec j);
    return $sformatf(
        "ring %0d index %0d tag %0d status %0d bags %0d zeros %0d", j.ring, j.index, j.tag,
        j.status, j.bags, j.zeros);
  endfunction

  // RECORD CHECK
  function automatic void check_record(cq_rec j);
    int size = (ring_sizes[j.ring] == 0) ? 1 : ring_sizes[j.ring];
    int slot = j.index & ((1 << size) - 1);
    bit stream_first = j.fwd && !j.mem && (j.bags != 0);
    logic [CPL_W-1:0] want;
    want = '0;
    want[7:0] = 8'(j.status);
    want[15:8] = 8'(j.ring);
    want[23:16] = 8'(j.tag);
    want[24] = (j.zeros != 0);
    want[31] = (j.index >> size) & 1;
    want[63:32] = 32'(j.cookie);
    want[95:64] = 32'(j.epoch);
    want[127:96] = 32'(j.bags);
    want[159:128] = 32'(j.zeros);
    want[191:160] = stream_first ? 32'(j.first_seq) : 32'd0;
    want[207:192] = 16'(j.index);
    want[215:208] = 8'(j.table_number);
    want[223:216] = 8'(j.version);
    if (cpl_data !== want)
      error($sformatf("record of %s is %h, expected %h", rec_text(j), cpl_data, want));
    if (cpl_addr !== ADDR_W'(ring_bases[j.ring] + longint'(slot) * 32))
      error($sformatf("record of %s at %h, slot %0d", rec_text(j), cpl_addr, slot));
    if (!j.done || cycle <= j.busy_end)
      error($sformatf("record of %s sent before the job finished", rec_text(j)));
  endfunction

  // ONE TEST
  task automatic run_test(cq_cfg cfg);
    int made = 0;
    int accepted = 0;
    int answered = 0;
    int retired = 0;
    int quiet = 0;
    longint start;
    longint hold_until = 0;
    longint last_resp = 0;
    bit was_stalled = 0;
    logic [ADDR_W-1:0] stalled_addr;
    logic [CPL_W-1:0] stalled_data;
    cq_rec pending_done;  // record answered in the cycle being driven
    cq_rec answered_rec;

    errors = 0;
    details = 0;
    cycle = 0;
    foreach (by_tag[t]) begin
      by_tag[t] = null;
      tag_taken[t] = 0;
    end
    foreach (ring_jobs[r]) ring_jobs[r].delete();
    waiting.delete();
    foreach (hits_bypass[k]) begin
      hits_bypass[k] = 0;
      hits_ram[k] = 0;
    end
    bypass_with_pop = 0;
    depth_max = 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_index[r] = $urandom_range(0, 200);
      ring_count[r] = 0;
      ring_pi[r] = 0;
      ring_sizes[r] = (r == 1) ? 0 : $urandom_range(1, 6);
      ring_bases[r] = 64'h1_0000_0000 + longint'(r) * 64'h10_0000;
      ring_size[r*SIZE_W+:SIZE_W] = SIZE_W'(ring_sizes[r]);
      ring_cpl_base[r*ADDR_W+:ADDR_W] = ADDR_W'(ring_bases[r]);
    end
    pending_done = null;

    // reset and initialization
    rst_n <= 1'b0;
    init_done <= 1'b0;
    alloc_valid <= 1'b0;
    idx_done_valid <= 1'b0;
    bxp_done_valid <= 1'b0;
    idx_tag_busy <= '0;
    bxp_tag_busy <= '0;
    out_tag_busy <= '0;
    out_first_seq <= '0;
    acc_valid <= 1'b0;
    cpl_ready <= 1'b0;
    cpl_done <= 1'b0;
    cpl_done_err <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);
    init_done <= 1'b1;
    start = 0;

    while (1) begin
      bit progress = 0;

      @(posedge clk);
      cycle++;

      // QUEUE STATUS BEFORE THIS EDGE
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_cq_room[r] !== (ring_count[r] < CPL_QUEUE))
          error($sformatf("ring %0d room %b with %0d records", r, ring_cq_room[r], ring_count[r]));
        if (ring_cq_empty[r] !== (ring_count[r] == 0))
          error($sformatf("ring %0d empty %b with %0d records", r, ring_cq_empty[r], ring_count[r]));
        if (cpl_pi[r*RING_IDX_W+:RING_IDX_W] !== RING_IDX_W'(ring_pi[r]))
          error($sformatf(
                "ring %0d CPL_PI %0d, expected %0d", r, cpl_pi[r*RING_IDX_W+:RING_IDX_W], ring_pi[r]));
      end

      // WRITE RESPONSE IN THIS CYCLE
      if (cpl_done) begin
        answered_rec = pending_done;
        if (answered_rec == null) begin
          error("cpl_done driven with no record");
        end else begin
          if (cerr_valid !== answered_rec.err)
            error($sformatf("cerr_valid %b for %s", cerr_valid, rec_text(answered_rec)));
          if (answered_rec.err && (cerr_ring !== RING_W'(answered_rec.ring) ||
                                   cerr_tag !== TAG_W'(answered_rec.tag) ||
                                   cerr_table !== 8'(answered_rec.table_number) ||
                                   cerr_cookie !== 32'(answered_rec.cookie) ||
                                   cerr_index !== RING_IDX_W'(answered_rec.index)))
            error($sformatf(
                  "write error of %s reported as ring %0d tag %0d table %0d cookie %h index %0d",
                  rec_text(answered_rec), cerr_ring, cerr_tag, cerr_table, cerr_cookie, cerr_index));
          if (int_cpl !== (answered_rec.irq ? NUM_RINGS'(1) << answered_rec.ring : '0))
            error($sformatf("int_cpl %b for %s irq %b", int_cpl, rec_text(answered_rec),
                            answered_rec.irq));
          ring_pi[answered_rec.ring]++;
          ring_count[answered_rec.ring]--;
          answered++;
          progress = 1;
        end
      end else begin
        if (cerr_valid || int_cpl != '0) error("cerr_valid or int_cpl without cpl_done");
      end

      // RECORD HANDSHAKE
      if (was_stalled && (!cpl_valid || cpl_addr !== stalled_addr || cpl_data !== stalled_data))
        error("record changed or dropped while cpl_ready was low");
      was_stalled = cpl_valid && !cpl_ready;
      stalled_addr = cpl_addr;
      stalled_data = cpl_data;
      if (cpl_valid && cpl_ready) begin
        int ring = int'(cpl_data[15:8]);
        if (ring >= NUM_RINGS || ring_jobs[ring].size() == 0) begin
          error($sformatf("record for ring %0d, none expected: %h", ring, cpl_data));
        end else begin
          cq_rec j = ring_jobs[ring].pop_front();
          check_record(j);
          j.accept_cycle = cycle;
          j.bypass = u_dut.done_bypass;
          if (u_dut.done_bypass && u_dut.done_head_q && cpl_done) bypass_with_pop++;
          j.resp_cycle = cycle + longint'(pick_delay(cfg));
          if (j.resp_cycle <= last_resp) j.resp_cycle = last_resp + 1;
          last_resp = j.resp_cycle;
          j.err = chance(cfg.err_pct);
          waiting.push_back(j);
          if (waiting.size() > depth_max) depth_max = waiting.size();
        end
        accepted++;
        progress = 1;
      end
      if (ret_valid) begin
        retired++;
        progress = 1;
      end

      // JOBS FINISHED AT THIS EDGE
      if (idx_done_valid) by_tag[idx_done_tag].done = 1;
      if (bxp_done_valid) by_tag[bxp_done_tag].done = 1;
      if (acc_valid) begin
        cq_rec j = by_tag[acc_tag];
        if (acc_zero) j.zeros++;
        if (acc_fault && j.status == ST_OK) j.status = fault_status(int'(acc_code));
      end

      // TAGS SEEN FREE
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tag_free[t] && tag_taken[t] && by_tag[t].alloc_cycle < cycle) begin
          if (!by_tag[t].done || cycle <= by_tag[t].busy_end + 1)
            error($sformatf("tag %0d free before its job finished: %s", t, rec_text(by_tag[t])));
          tag_taken[t] = 0;
        end
      end
      if (alloc_valid) begin
        ring_count[alloc_ring]++;
        progress = 1;
      end

      // NEXT WRITE RESPONSE
      // The response of an accepted record is due no earlier than the cycle after its handshake.
      pending_done = null;
      if (cycle >= hold_until && $urandom_range(999) < cfg.hold_permille)
        hold_until = cycle + longint'($urandom_range(1, cfg.hold_max));
      if (waiting.size() > 0 && waiting[0].resp_cycle <= cycle + 1 && cycle >= hold_until) begin
        cq_rec j = waiting.pop_front();
        longint distance = cycle + 1 - j.accept_cycle;
        if (j.bypass) hits_bypass[bucket(distance)]++;
        else hits_ram[bucket(distance)]++;
        pending_done = j;
        cpl_done <= 1'b1;
        cpl_done_err <= j.err;
      end else begin
        cpl_done <= 1'b0;
        cpl_done_err <= chance(50);
      end
      cpl_ready <= chance(cfg.ready_pct);

      // BUSY INPUTS AND DONE PULSES
      idx_done_valid <= 1'b0;
      bxp_done_valid <= 1'b0;
      acc_valid <= 1'b0;
      begin
        int running[$];
        int live[$];
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (tag_taken[t] && !by_tag[t].done && (by_tag[t].fwd || by_tag[t].bwd) &&
              by_tag[t].busy_start < cycle)
            running.push_back(t);
          if (tag_taken[t] && by_tag[t].alloc_cycle < cycle && cycle + 1 <= by_tag[t].busy_end)
            live.push_back(t);
        end
        if (running.size() > 0 && chance(cfg.done_pct)) begin
          int t = running[$urandom_range(running.size()-1)];
          cq_rec j = by_tag[t];
          j.bags = chance(10) ? 0 : $urandom_range(1, 100000);
          j.busy_end = cycle + 2 + longint'($urandom_range(0, cfg.busy_extra_max));
          if (j.fwd) begin
            idx_done_valid <= 1'b1;
            idx_done_tag <= TAG_W'(t);
            idx_done_bags <= BAG_W'(j.bags);
          end else begin
            bxp_done_valid <= 1'b1;
            bxp_done_tag <= TAG_W'(t);
            bxp_done_bags <= BAG_W'(j.bags);
          end
          progress = 1;
        end
        if (live.size() > 0 && chance(cfg.acc_pct)) begin
          int t = live[$urandom_range(live.size()-1)];
          int codes[] = '{1, 2, 3, 4, 5, 6, 8};
          acc_valid <= 1'b1;
          acc_tag <= TAG_W'(t);
          acc_code <= ERR_CODE_W'(codes[$urandom_range(codes.size()-1)]);
          acc_fault <= chance(30);
          acc_zero <= chance(50);
        end
      end
      for (int t = 0; t < NUM_TAGS; t++) begin
        bit up = tag_taken[t] && by_tag[t].busy_start < cycle + 1 && cycle + 1 <= by_tag[t].busy_end;
        idx_tag_busy[t] <= up && by_tag[t].fwd && !by_tag[t].done;
        bxp_tag_busy[t] <= up && by_tag[t].bwd && !by_tag[t].done;
        out_tag_busy[t] <= up;
      end

      // ALLOCATION
      alloc_valid <= 1'b0;
      if (made < cfg.jobs && chance(cfg.alloc_pct)) begin
        int tags[$];
        int ring = $urandom_range(0, cfg.rings_used - 1);
        for (int t = 0; t < NUM_TAGS; t++) if (!tag_taken[t] && tag_free[t]) tags.push_back(t);
        if (tags.size() > 0 && ring_count[ring] < CPL_QUEUE) begin
          cq_rec j = new;
          int kind = $urandom_range(99);
          j.tag = tags[$urandom_range(tags.size()-1)];
          j.ring = ring;
          j.index = ring_index[ring] & 16'hFFFF;
          j.table_number = $urandom_range(0, 255);
          j.version = $urandom_range(0, (1 << VER_W) - 1);
          j.epoch = $urandom;
          j.cookie = $urandom;
          j.fwd = kind < cfg.fwd_pct;
          j.bwd = !j.fwd && kind < cfg.fwd_pct + cfg.bwd_pct;
          j.status = (!j.fwd && !j.bwd && chance(cfg.bad_pct)) ? $urandom_range(6, 9) : ST_OK;
          j.mem = chance(40);
          j.irq = chance(50);
          j.bags = 0;
          j.zeros = 0;
          j.first_seq = $urandom;
          j.done = !j.fwd && !j.bwd;
          j.alloc_cycle = cycle + 1;
          j.busy_start = j.alloc_cycle;
          if (cfg.busy_delay_max > 0) j.busy_start += longint'($urandom_range(0, cfg.busy_delay_max));
          j.busy_end = (j.fwd || j.bwd) ? 64'h7FFF_FFFF_FFFF_FFFF : cycle;
          ring_index[ring]++;
          by_tag[j.tag] = j;
          tag_taken[j.tag] = 1;
          ring_jobs[ring].push_back(j);
          alloc_valid <= 1'b1;
          alloc_tag <= TAG_W'(j.tag);
          alloc_ring <= RING_W'(j.ring);
          alloc_index <= RING_IDX_W'(j.index);
          alloc_table <= 8'(j.table_number);
          alloc_version <= VER_W'(j.version);
          alloc_epoch <= EPOCH_W'(j.epoch);
          alloc_epoch_slot <= EPOCH_SLOT_W'($urandom);
          alloc_cookie <= 32'(j.cookie);
          alloc_status <= STATUS_W'(j.status);
          alloc_fwd <= j.fwd;
          alloc_bwd <= j.bwd;
          alloc_out_mem <= j.mem;
          alloc_irq <= j.irq;
          out_first_seq[j.tag*32+:32] <= 32'(j.first_seq);
          made++;
        end
      end

      // END AND WATCHDOG
      if (made >= cfg.jobs && answered == made && pending_done == null) break;
      quiet = progress ? 0 : quiet + 1;
      if (quiet > STALL_LIMIT) begin
        error($sformatf(
              "watchdog: no progress for %0d cycles, %0d jobs made, %0d records accepted, %0d answered",
              quiet, made, accepted, answered));
        break;
      end
      if (errors > 0 && details >= DETAIL_LIMIT) break;
    end

    // TRAILING CYCLES
    alloc_valid <= 1'b0;
    cpl_done <= 1'b0;
    cpl_ready <= 1'b1;
    repeat (20) begin
      @(posedge clk);
      cycle++;
      if (errors == 0 && (cpl_valid || ret_valid)) error("record or retirement after the test ended");
    end
    if (errors == 0 && (!all_idle || ring_cq_empty != '1 || tag_free != '1 || ring_jobs_idle != '1))
      error($sformatf(
            "not idle at the end: all_idle %b ring_cq_empty %b tag_free %h ring_jobs_idle %b",
            all_idle, ring_cq_empty, tag_free, ring_jobs_idle));
    if (errors == 0 && retired != made)
      error($sformatf("%0d retirements for %0d jobs", retired, made));
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (errors == 0 && cpl_pi[r*RING_IDX_W+:RING_IDX_W] !== RING_IDX_W'(ring_pi[r]))
        error($sformatf("ring %0d CPL_PI %0d at the end, expected %0d", r,
                        cpl_pi[r*RING_IDX_W+:RING_IDX_W], ring_pi[r]));
    end

    // COVERAGE OF THE RESPONSE DISTANCES
    // A record behind another is answered two cycles after its handshake at the earliest.
    $display(
        "METRIC %s build=%s bypass_1=%0d bypass_2=%0d bypass_3=%0d bypass_4to8=%0d bypass_9up=%0d ram_2=%0d ram_3=%0d ram_4to8=%0d ram_9up=%0d bypass_with_pop=%0d depth_max=%0d",
        cfg.name, build_name, hits_bypass[0], hits_bypass[1], hits_bypass[2], hits_bypass[3],
        hits_bypass[4], hits_ram[1], hits_ram[2], hits_ram[3], hits_ram[4], bypass_with_pop,
        depth_max);
    if (errors == 0 && hits_ram[0] != 0)
      error("a record written to the queue RAM was answered one cycle after its handshake");
    if (errors == 0 && (hits_bypass[0] == 0 || bypass_with_pop == 0))
      error("no record was answered in the cycle after its bypass, or no bypass met a response");
    if (errors == 0 && cfg.need_all) begin
      if (hits_bypass[0] == 0 || hits_bypass[1] == 0 || hits_bypass[2] == 0 ||
          hits_bypass[3] == 0 || hits_bypass[4] == 0 || hits_ram[1] == 0 || hits_ram[2] == 0 ||
          hits_ram[3] == 0 || hits_ram[4] == 0 || bypass_with_pop == 0)
        error("a response distance was not reached");
    end
    if (errors == 0 && depth_max < cfg.depth_min)
      error($sformatf("at most %0d records waited, %0d needed", depth_max, cfg.depth_min));

    test_verdict(cfg.name, build_name, seed, errors, $sformatf("jobs=%0d cycles=%0d", made, cycle));
  endtask

  // TEST LIST
  task automatic run_selected(cq_cfg cfg);
    if (test_selected(cfg.name)) run_test(cfg);
  endtask

  initial begin
    cq_cfg cfg;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    read_test_args();
    void'($urandom(seed));
    build_name = (EMB_BUILD_SMALL != 0) ? "small" : "large";

    // Every response distance on both queue paths, with backpressure.
    cfg = new("cqjob_delays");
    run_selected(cfg);

    // Records back to back on two rings, answered at the earliest.
    cfg = new("cqjob_earliest");
    cfg.rings_used = 2;
    cfg.alloc_pct = 100;
    cfg.fwd_pct = 10;
    cfg.bwd_pct = 10;
    cfg.done_pct = 60;
    cfg.busy_extra_max = 0;
    cfg.acc_pct = 0;
    cfg.ready_pct = 100;
    cfg.delay_weights = '{70, 20, 10, 0, 0};
    cfg.hold_permille = 0;
    cfg.need_all = 0;
    run_selected(cfg);

    // Responses held back until every ring's queue is full, then released back to back.
    cfg = new("cqjob_held");
    cfg.jobs = 2000;
    cfg.alloc_pct = 90;
    cfg.ready_pct = 90;
    cfg.delay_weights = '{40, 10, 10, 20, 20};
    cfg.hold_permille = 3;
    cfg.hold_max = 400;
    cfg.depth_min = 2 * CPL_QUEUE;
    run_selected(cfg);

    // A unit may take the job some cycles before its first read, so its busy bit rises late,
    // and the job must still wait for its done pulse.
    cfg = new("cqjob_late_busy");
    cfg.jobs = 1000;
    cfg.done_pct = 10;
    cfg.busy_delay_max = 24;
    cfg.need_all = 0;
    run_selected(cfg);

    if (tests_known > 0) $display("known issues failing:%s", known_text);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed > 0 || tests_passed + tests_known == 0)
      $fatal(1, "job table and completion queue unit test failed");
    $finish;
  end

endmodule
