// Row cache unit testbench with a behavioural reference of lines and MSHRs.
/* verilator lint_off UNUSEDSIGNAL */
module rc_tb;

  `include "emb_defs.vh"

  localparam int ROW_ENTRIES_W = 8;
  localparam int LINE_BEATS = PIECE_BEATS;
  localparam int SB = RC_SECTOR_BEATS;
  localparam int MAX_PIECES = 4096;
  localparam int STALL_LIMIT = 20000;
  localparam int TEST_CYCLE_LIMIT = 50000;  // the longest test takes under 10,000

  // CLOCK AND RESET
  bit clk;
  logic rst_n;

  always #5 clk = !clk;

  // DUT PORTS
  logic lkp_valid;
  wire lkp_ready;
  logic [ADDR_W-1:0] lkp_addr;
  logic [PIECE_BEATS_W-1:0] lkp_beats;
  logic [ROB_ADDR_W-1:0] lkp_start;
  logic [ROW_ENTRIES_W-1:0] lkp_row;
  logic [TAG_W-1:0] lkp_tag;
  logic [TABLE_W-1:0] lkp_table;
  logic [VER_W-1:0] lkp_version;
  logic [CLASS_W-1:0] lkp_class;
  logic lkp_nocache;
  wire iss_valid;
  wire [ADDR_W-1:0] iss_addr;
  wire [PIECE_BEATS_W-1:0] iss_beats;
  wire [ROB_ADDR_W-1:0] iss_start;
  wire [ROW_ENTRIES_W-1:0] iss_row;
  wire [TAG_W-1:0] iss_tag;
  wire iss_mshr_valid;
  wire [RC_MSHR_W-1:0] iss_mshr;
  wire [RC_LBEAT_W-1:0] iss_lbeat;
  logic iss_credit;
  wire [MSHRS-1:0] mshr_merged;
  logic drp_valid;
  logic [RC_MSHR_W-1:0] drp_mshr;
  logic [NUM_TAGS-1:0] cq_cancel;
  logic fil_valid;
  logic [RC_MSHR_W-1:0] fil_mshr;
  logic [RC_LBEAT_W-1:0] fil_lbeat;
  logic fil_last;
  logic [DATA_W-1:0] fil_data;
  logic [1:0] fil_resp;
  logic rwr_next;
  wire cwr_valid;
  wire [ROB_ADDR_W-1:0] cwr_addr;
  wire [ROW_ENTRIES_W-1:0] cwr_row;
  wire [DATA_W-1:0] cwr_data;
  wire [1:0] cwr_resp;
  logic [NUM_CLASSES*CACHE_WAYS-1:0] class_mask;
  logic [RC_VT-1:0] bwd_busy;
  logic bwd_start_valid;
  logic [TABLE_W-1:0] bwd_start_table;
  logic [VER_W-1:0] bwd_start_version;
  logic [RC_VT-1:0] ver_dead;
  wire sweep_wrap;
  logic inv_valid;
  logic inv_any;
  logic [TABLE_W-1:0] inv_table;
  logic [VER_W-1:0] inv_version;
  logic [ADDR_W-1:0] inv_addr;
  logic [BAG_BYTES_W-1:0] inv_bytes;
  logic inv_state_valid;
  logic [ADDR_W-1:0] inv_state_addr;
  wire inv_ready;
  wire [31:0] rc_hits;
  wire [31:0] rc_misses;
  wire [31:0] rc_merges;
  wire [31:0] rc_bypass;

  emb_rc #(
      .ROW_W(ROW_ENTRIES_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .lkp_valid(lkp_valid),
      .lkp_ready(lkp_ready),
      .lkp_addr(lkp_addr),
      .lkp_beats(lkp_beats),
      .lkp_start(lkp_start),
      .lkp_row(lkp_row),
      .lkp_tag(lkp_tag),
      .lkp_table(lkp_table),
      .lkp_version(lkp_version),
      .lkp_class(lkp_class),
      .lkp_nocache(lkp_nocache),
      .iss_valid(iss_valid),
      .iss_addr(iss_addr),
      .iss_beats(iss_beats),
      .iss_start(iss_start),
      .iss_row(iss_row),
      .iss_tag(iss_tag),
      .iss_mshr_valid(iss_mshr_valid),
      .iss_mshr(iss_mshr),
      .iss_lbeat(iss_lbeat),
      .iss_credit(iss_credit),
      .mshr_merged(mshr_merged),
      .drp_valid(drp_valid),
      .drp_mshr(drp_mshr),
      .cq_cancel(cq_cancel),
      .fil_valid(fil_valid),
      .fil_mshr(fil_mshr),
      .fil_lbeat(fil_lbeat),
      .fil_last(fil_last),
      .fil_data(fil_data),
      .fil_resp(fil_resp),
      .rwr_next(rwr_next),
      .cwr_valid(cwr_valid),
      .cwr_addr(cwr_addr),
      .cwr_row(cwr_row),
      .cwr_data(cwr_data),
      .cwr_resp(cwr_resp),
      .class_mask(class_mask),
      .bwd_busy(bwd_busy),
      .bwd_start_valid(bwd_start_valid),
      .bwd_start_table(bwd_start_table),
      .bwd_start_version(bwd_start_version),
      .ver_dead(ver_dead),
      .sweep_wrap(sweep_wrap),
      .inv_valid(inv_valid),
      .inv_any(inv_any),
      .inv_table(inv_table),
      .inv_version(inv_version),
      .inv_addr(inv_addr),
      .inv_bytes(inv_bytes),
      .inv_state_valid(inv_state_valid),
      .inv_state_addr(inv_state_addr),
      .inv_ready(inv_ready),
      .rc_hits(rc_hits),
      .rc_misses(rc_misses),
      .rc_merges(rc_merges),
      .rc_bypass(rc_bypass)
  );

  // TEST KNOBS
  int cancelled_reads;  // reads of a cancelled tag that were still sent
  int seed;
  string build_name;
  int errors;
  int lat_min;
  int lat_max;
  int err_pct;  // percent of reads with an error beat
  int iss_stall_pct;
  int r_gap_pct;
  int lkp_gap_pct;
  longint cycle;

  // MEMORY
  // A beat is a hash of (table, version, beat address, write generation), so a
  // stale or aliased line shows up as wrong data.
  int unsigned mem_gen[longint];

  function automatic longint line_key(int tbl, int ver, longint line);
    return (longint'(tbl) << 50) | (longint'(ver) << 48) | line;
  endfunction

  function automatic logic [DATA_W-1:0] mem_beat(int tbl, int ver, longint beat_addr);
    logic [DATA_W-1:0] data;
    int unsigned h;
    longint line = beat_addr >> (8 - BEAT_SHIFT);
    int unsigned gen = mem_gen.exists(line_key(tbl, ver, line)) ? mem_gen[line_key(tbl, ver, line)] : 0;
    h = 32'h9E37_79B9 ^ (tbl * 32'h85EB_CA6B) ^ (ver * 32'hC2B2_AE35) ^ int'(beat_addr) ^ int'(beat_addr >> 32) * 7 ^ gen * 32'h27D4_EB2F;
    for (int w = 0; w < DATA_W / 32; w++) begin
      h = h * 32'h0019_660D + 32'h3C6E_F35F;
      data[w*32+:32] = h ^ (h >> 13);
    end
    return data;
  endfunction

  // PIECES
  typedef struct {
    int tbl;
    int ver;
    int cls;
    longint addr;
    int beats;
    int start;
    int row;
    bit nocache;
    longint t_lookup;
    longint t_first;
    longint t_last;
    bit issued;
    bit cut;
    bit read_err;
    bit done;
    logic [DATA_W-1:0] expect_data[8];
    logic [DATA_W-1:0] got_data[8];
    logic [1:0] got_resp[8];
    bit written[8];
  } piece_t;

  piece_t pieces[MAX_PIECES];
  int piece_count;
  int rob_owner[ROB_BEATS];  // piece that owns each ROB beat, -1 when free
  int rob_tail;
  int rob_used;
  int live_queue[$];  // pieces in allocation order, freed from the head
  int send_queue[$];  // pieces waiting for lookup

  // READS IN MEMORY
  typedef struct {
    int piece;
    bit fill;
    int mshr;
    int lbeat;
    int beats;
    int next;
    longint due;
    int err_beat;
    logic [1:0] err_resp;
    longint line;
    int tbl;
    int ver;
    longint t_issue;
    longint t_done;
  } read_t;

  read_t reads[$];
  read_t finished_fills[$];  // fills already returned, for the error legality check

  // REFERENCE OF LINES AND MSHRS
  // A line may hit only after a clean fill of it has returned, and until an
  // invalidation, a sweep or an errored or stale fill says otherwise.
  bit ref_clean[longint];  // (table, version, line): a clean fill returned and nothing removed it since

  function automatic longint piece_line(int p);
    return pieces[p].addr >> 8;
  endfunction

  // LOOKUP DRIVER
  int lkp_piece;
  longint last_issue_lookup;
  int nocache_count;

  task automatic drive_lookup();
    lkp_valid = 1'b0;
    lkp_nocache = 1'b0;
    lkp_piece = -1;
    if (send_queue.size() == 0 || !lkp_ready || ($urandom_range(99) < lkp_gap_pct)) return;
    begin
      int p = send_queue[0];
      if (rob_used + pieces[p].beats > ROB_BEATS) return;
      void'(send_queue.pop_front());
      pieces[p].start = rob_tail;
      pieces[p].row = p % 256;
      for (int b = 0; b < pieces[p].beats; b++) begin
        rob_owner[(rob_tail+b)%ROB_BEATS] = p;
        pieces[p].written[b] = 0;
        pieces[p].expect_data[b] = mem_beat(pieces[p].tbl, pieces[p].ver,
                                            (pieces[p].addr >> BEAT_SHIFT) + b);
      end
      rob_tail = (rob_tail + pieces[p].beats) % ROB_BEATS;
      rob_used += pieces[p].beats;
      pieces[p].t_lookup = cycle + 1;
      pieces[p].t_first = -1;
      live_queue.push_back(p);
      lkp_valid = 1'b1;
      lkp_addr = pieces[p].addr;
      lkp_beats = pieces[p].beats[PIECE_BEATS_W-1:0];
      lkp_start = pieces[p].start[ROB_ADDR_W-1:0];
      lkp_row = pieces[p].row[ROW_ENTRIES_W-1:0];
      lkp_tag = p[TAG_W-1:0];
      lkp_table = pieces[p].tbl[TABLE_W-1:0];
      lkp_version = pieces[p].ver[VER_W-1:0];
      lkp_class = pieces[p].cls[CLASS_W-1:0];
      lkp_nocache = pieces[p].nocache;
      lkp_piece = p;
    end
  endtask

  // ISSUE CONSUMER AND MEMORY
  // emb_rd's issue queue is modelled here: reads arrive from the cache's issue
  // register, and the credit and the drop of a popped read reach the cache a
  // cycle after the pop, as from emb_rd's flops.
  typedef struct {
    longint addr;
    logic [PIECE_BEATS_W-1:0] beats;
    logic [ROB_ADDR_W-1:0] start;
    logic [ROW_ENTRIES_W-1:0] row;
    logic [TAG_W-1:0] tag;
    logic mshr_valid;
    logic [RC_MSHR_W-1:0] mshr;
    logic [RC_LBEAT_W-1:0] lbeat;
  } iss_entry_t;
  iss_entry_t iss_queue[$];
  iss_entry_t ie;
  logic credit_next;
  logic drp_next;
  logic [RC_MSHR_W-1:0] drp_next_mshr;

  // Returns 1 when the read is dropped.
  function automatic bit take_issue();
    int p;
    read_t rd;
    p = rob_owner[ie.start];
    if (p < 0 || pieces[p].start != int'(ie.start)) begin
      $display("ERROR issue for ROB beat %0d that no piece starts", ie.start);
      errors++;
      return 0;
    end
    if (ie.beats != pieces[p].beats[PIECE_BEATS_W-1:0] || ie.row != pieces[p].row[ROW_ENTRIES_W-1:0]
        || (ie.addr >> BEAT_SHIFT) != (pieces[p].addr >> BEAT_SHIFT)) begin
      $display("ERROR issue fields differ from piece %0d", p);
      errors++;
    end
    if (ie.mshr_valid && (ie.addr[BEAT_SHIFT-1:0] != 0 || int'(ie.lbeat) != int'((pieces[p].addr >> BEAT_SHIFT) % LINE_BEATS))) begin
      $display("ERROR fill read of piece %0d not beat aligned or wrong line beat", p);
      errors++;
    end
    if (pieces[p].nocache && ie.mshr_valid) begin
      $display("ERROR optimizer piece %0d issued as a fill", p);
      errors++;
    end
    // every read leaves in lookup order, whatever it was decided to be
    if (pieces[p].t_lookup < last_issue_lookup) begin
      $display("ERROR piece %0d issued after a piece looked up later", p);
      errors++;
    end
    last_issue_lookup = pieces[p].t_lookup;
    if (cq_cancel[ie.tag] && !(ie.mshr_valid && mshr_merged[ie.mshr])) begin
      // dropped as emb_rd drops it: the ROB row is cut and no read is made
      pieces[p].cut = 1;
      for (int b = 0; b < pieces[p].beats; b++) begin
        pieces[p].written[b] = 1;
        pieces[p].got_resp[b] = RESP_OKAY;
      end
      return 1;
    end
    if (cq_cancel[ie.tag]) cancelled_reads++;
    pieces[p].issued = 1;
    rd.piece = p;
    rd.fill = ie.mshr_valid;
    rd.mshr = ie.mshr;
    rd.lbeat = ie.lbeat;
    rd.beats = pieces[p].beats;
    rd.next = 0;
    rd.due = cycle + $urandom_range(lat_max, lat_min);
    rd.err_beat = ($urandom_range(99) < err_pct) ? $urandom_range(rd.beats - 1) : -1;
    rd.err_resp = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
    rd.line = piece_line(p);
    rd.tbl = pieces[p].tbl;
    rd.ver = pieces[p].ver;
    rd.t_issue = cycle;
    rd.t_done = -1;
    if (rd.err_beat >= 0) pieces[p].read_err = 1;
    reads.push_back(rd);
    return 0;
  endfunction

  // R beat chosen in cycle t is written in cycle t + 1, as in emb_rd.
  bit r_stage_valid;
  int r_stage_read;
  read_t r_stage;
  logic [DATA_W-1:0] r_stage_data;
  logic [1:0] r_stage_resp;
  bit r_stage_last;

  task automatic pick_r_beat();
    int ready[$];
    rwr_next = 1'b0;
    r_stage_valid = 0;
    if ($urandom_range(99) < r_gap_pct) return;
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i].due <= cycle) ready.push_back(i);
    end
    if (ready.size() == 0) return;
    begin
      int i = ready[$urandom_range(ready.size() - 1)];
      int p = reads[i].piece;
      int b = reads[i].next;
      r_stage_valid = 1;
      r_stage = reads[i];
      r_stage_resp = (b == reads[i].err_beat) ? reads[i].err_resp : RESP_OKAY;
      r_stage_data = (b == reads[i].err_beat) ? {(DATA_W / 32) {32'hDEAD_BEEF}} : pieces[p].expect_data[b];
      r_stage_last = (b == reads[i].beats - 1);
      r_stage.next = b;
      rwr_next = 1'b1;
      reads[i].next++;
      if (reads[i].next == reads[i].beats) begin
        read_t done_rd = reads[i];
        done_rd.t_done = cycle + 1;
        if (done_rd.fill) begin
          finished_fills.push_back(done_rd);
          if (done_rd.err_beat < 0) ref_clean[line_key(done_rd.tbl, done_rd.ver, done_rd.line)] = 1;
          else ref_clean.delete(line_key(done_rd.tbl, done_rd.ver, done_rd.line));
        end
        reads.delete(i);
      end
    end
  endtask

  // ROB MODEL WRITES
  task automatic rob_write(int addr, int row, logic [DATA_W-1:0] data, logic [1:0] resp, string who);
    int p = rob_owner[addr];
    int b;
    if (p < 0) begin
      $display("ERROR %s write to free ROB beat %0d", who, addr);
      errors++;
      return;
    end
    b = (addr - pieces[p].start + ROB_BEATS) % ROB_BEATS;
    if (row != pieces[p].row) begin
      $display("ERROR %s write to beat %0d with row %0d, piece %0d has row %0d", who, addr, row, p, pieces[p].row);
      errors++;
    end
    if (pieces[p].written[b]) begin
      $display("ERROR %s writes beat %0d of piece %0d twice", who, b, p);
      errors++;
    end
    pieces[p].written[b] = 1;
    if (pieces[p].t_first < 0) pieces[p].t_first = cycle;
    pieces[p].t_last = cycle;
    pieces[p].got_data[b] = data;
    pieces[p].got_resp[b] = resp;
  endtask

  // COMPLETION CHECK
  function automatic bit merge_error_legal(int p);
    foreach (finished_fills[i]) begin
      if (finished_fills[i].err_beat >= 0 && finished_fills[i].tbl == pieces[p].tbl
          && finished_fills[i].ver == pieces[p].ver && finished_fills[i].line == piece_line(p)
          && pieces[finished_fills[i].piece].t_lookup <= pieces[p].t_lookup
          && finished_fills[i].t_done >= pieces[p].t_lookup) begin
        return 1;
      end
    end
    foreach (reads[i]) begin
      if (reads[i].fill && reads[i].err_beat >= 0 && reads[i].tbl == pieces[p].tbl
          && reads[i].ver == pieces[p].ver && reads[i].line == piece_line(p)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic check_pieces();
    while (live_queue.size() > 0) begin
      int p = live_queue[0];
      bit all = 1;
      bit row_err = 0;
      for (int b = 0; b < pieces[p].beats; b++) all &= pieces[p].written[b];
      if (!all) break;
      void'(live_queue.pop_front());
      for (int b = 0; b < pieces[p].beats; b++) row_err |= (pieces[p].got_resp[b] != RESP_OKAY);
      if (pieces[p].nocache && !pieces[p].cut && !pieces[p].issued) begin
        $display("ERROR optimizer piece %0d served without a read", p);
        errors++;
      end
      if (pieces[p].cut) begin
        // a cut row carries no data
      end else if (pieces[p].issued) begin
        if (row_err != pieces[p].read_err) begin
          $display("ERROR piece %0d read error %0d but row error %0d", p, pieces[p].read_err, row_err);
          errors++;
        end
      end else if (row_err && !merge_error_legal(p)) begin
        $display("ERROR piece %0d served by the cache with an error that no fill of its line had", p);
        errors++;
      end
      if (!row_err && !pieces[p].cut) begin
        for (int b = 0; b < pieces[p].beats; b++) begin
          if (pieces[p].got_data[b] !== pieces[p].expect_data[b]) begin
            if (errors < 20)
              $display("ERROR piece %0d (table %0d version %0d addr %h) beat %0d data mismatch, issued %0d",
                       p, pieces[p].tbl, pieces[p].ver, pieces[p].addr, b, pieces[p].issued);
            errors++;
            break;
          end
        end
      end
      for (int b = 0; b < pieces[p].beats; b++) rob_owner[(pieces[p].start+b)%ROB_BEATS] = -1;
      rob_used -= pieces[p].beats;
      pieces[p].done = 1;
    end
  endtask

  // CLOCKED BEHAVIOUR
  // Inputs are driven after the negative edge from the state the DUT shows
  // after the positive edge, so they are stable at the next positive edge.
  bit fil_next_valid;
  read_t fil_next;
  logic [DATA_W-1:0] fil_next_data;
  logic [1:0] fil_next_resp;
  bit fil_next_last;
  bit running;

  always @(posedge clk) begin
    if (running) begin
      cycle++;
      // The cache's ROB write and the R write never share a cycle.
      if (cwr_valid && fil_next_valid) begin
        $display("ERROR cache ROB write in the cycle of an R beat write");
        errors++;
      end
      if (cwr_valid) rob_write(int'(cwr_addr), int'(cwr_row), cwr_data, cwr_resp, "cache");
      if (fil_next_valid) begin
        rob_write((pieces[fil_next.piece].start + fil_next.next) % ROB_BEATS, pieces[fil_next.piece].row,
                  fil_next_data, fil_next_resp, "R");
      end
      check_pieces();
    end
  end

  // WALKED LINES
  // Lines that a walk has in its C stage, in order.
  longint walked[$];

  // The answer can come in the cycle of the last line's C stage, so lines are
  // taken at the falling edge, before the answer is sampled.
  always @(negedge clk) begin
    if (running && u_dut.c_inv_q) walked.push_back(longint'(u_dut.c_line_q));
  end

  always @(negedge clk) begin
    if (running) begin
      // R write stage of the beat picked one cycle ago
      fil_next_valid = r_stage_valid;
      fil_next = r_stage;
      fil_next_data = r_stage_data;
      fil_next_resp = r_stage_resp;
      fil_next_last = r_stage_last;
      fil_valid = r_stage_valid && r_stage.fill;
      fil_mshr = r_stage.mshr[RC_MSHR_W-1:0];
      fil_lbeat = RC_LBEAT_W'(r_stage.lbeat + r_stage.next);
      fil_last = r_stage_last;
      fil_data = r_stage_data;
      fil_resp = r_stage_resp;
      pick_r_beat();
      iss_credit = credit_next;
      drp_valid = drp_next;
      drp_mshr = drp_next_mshr;
      credit_next = 1'b0;
      drp_next = 1'b0;
      if (iss_valid) begin
        iss_queue.push_back('{iss_addr, iss_beats, iss_start, iss_row, iss_tag, iss_mshr_valid, iss_mshr, iss_lbeat});
      end
      if (iss_queue.size() > RC_ISSQ) begin
        $display("ERROR %0d reads in an issue queue of %0d", iss_queue.size(), RC_ISSQ);
        errors++;
      end
      if (iss_queue.size() != 0 && $urandom_range(99) >= iss_stall_pct) begin
        ie = iss_queue.pop_front();
        credit_next = 1'b1;
        drp_next = take_issue() && ie.mshr_valid;
        drp_next_mshr = ie.mshr;
      end
      drive_lookup();
    end
  end

  // HELPERS
  function automatic longint make_addr(int set, int tag, int lbeat);
    return (longint'(tag) << (8 + RC_SET_W)) | (longint'(set) << 8) | (longint'(lbeat) << BEAT_SHIFT);
  endfunction

  function automatic int add_piece(int tbl, int ver, int cls, longint addr, int beats);
    int p = piece_count;
    piece_count++;
    pieces[p].tbl = tbl;
    pieces[p].ver = ver;
    pieces[p].cls = cls;
    pieces[p].addr = addr;
    pieces[p].beats = beats;
    pieces[p].issued = 0;
    pieces[p].nocache = 0;
    pieces[p].cut = 0;
    pieces[p].read_err = 0;
    pieces[p].done = 0;
    send_queue.push_back(p);
    return p;
  endfunction

  task automatic wait_idle();
    int stall = 0;
    while ((send_queue.size() != 0 || live_queue.size() != 0 || reads.size() != 0 || u_dut.u_mshr.mshr_busy
            || r_stage_valid || fil_next_valid) && stall < STALL_LIMIT) begin
      @(posedge clk);
      stall++;
    end
    if (stall >= STALL_LIMIT) begin
      $display("ERROR no progress: %0d to send, %0d live, %0d reads", send_queue.size(), live_queue.size(), reads.size());
      errors++;
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // One invalidation as emb_inv presents it: held until the answer, then low
  // for a single cycle before the caller may present the next. inv_state_addr
  // is driven whether or not the state word is valid, as emb_inv drives it.
  // Before the answer the walk must have taken the lines of the range in
  // order and then the state word's line, and no line after it.
  task automatic invalidate(bit any, int tbl, int ver, longint addr, int bytes, bit state = 0,
                            longint state_addr = 0);
    int c = 0;
    int readies = 0;
    longint lines[$];
    longint answered[$];
    bit order_ok;
    for (longint l = addr >> 8; l <= (addr + bytes - 1) >> 8; l++) lines.push_back(l);
    if (state) lines.push_back(state_addr >> 8);
    @(negedge clk);
    walked.delete();
    inv_any = any;
    inv_table = tbl[TABLE_W-1:0];
    inv_version = ver[VER_W-1:0];
    inv_addr = addr[ADDR_W-1:0];
    inv_bytes = BAG_BYTES_W'(bytes);
    inv_state_valid = state;
    inv_state_addr = state_addr[ADDR_W-1:0];
    inv_valid = 1'b1;
    while (readies == 0 && c < 200) begin
      @(posedge clk);
      c++;
      if (inv_ready) begin
        readies++;
        answered = walked;
      end
    end
    @(negedge clk);
    inv_valid = 1'b0;
    if (readies != 1) begin
      $display("ERROR invalidation of %h not answered", addr);
      errors++;
    end
    @(posedge clk);
    if (inv_ready) begin
      $display("ERROR invalidation of %h answered twice", addr);
      errors++;
    end

    // walk order and the answer after the last line
    order_ok = (answered.size() == lines.size()) && (walked.size() == lines.size());
    foreach (lines[i]) if (order_ok && answered[i] != lines[i]) order_ok = 0;
    if (readies == 1 && !order_ok) begin
      $display("ERROR invalidation of %h (%0d bytes, state %0d at %h): %0d lines walked before the answer, %0d in all, %0d expected",
               addr, bytes, state, state_addr, answered.size(), walked.size(), lines.size());
      foreach (walked[i]) $display("  walked line %h", walked[i]);
      errors++;
    end
  endtask

  // Memory written over lines first to last for the given tables and versions.
  task automatic write_lines(int tbls[], int vers[], longint first, longint last);
    for (longint l = first; l <= last; l++) begin
      foreach (tbls[i]) mem_gen[line_key(tbls[i], vers[i], l)] = mem_gen.exists(line_key(tbls[i], vers[i], l))
                                                              ? mem_gen[line_key(tbls[i], vers[i], l)] + 1 : 1;
    end
  endtask

  task automatic wait_issued(int p);
    int c = 0;
    while (!pieces[p].issued && c < STALL_LIMIT) begin
      @(posedge clk);
      c++;
    end
  endtask

  task automatic reset_dut();
    running = 0;
    rst_n = 1'b0;
    lkp_valid = 1'b0;
    iss_credit = 1'b0;
    credit_next = 1'b0;
    drp_next = 1'b0;
    drp_next_mshr = '0;
    iss_queue.delete();
    drp_valid = 1'b0;
    drp_mshr = '0;
    cq_cancel = '0;
    cancelled_reads = 0;
    fil_valid = 1'b0;
    rwr_next = 1'b0;
    class_mask = {(NUM_CLASSES * CACHE_WAYS) {1'b1}};
    bwd_busy = '0;
    bwd_start_valid = 1'b0;
    bwd_start_table = '0;
    bwd_start_version = '0;
    ver_dead = '0;
    inv_valid = 1'b0;
    inv_any = 1'b0;
    inv_table = '0;
    inv_version = '0;
    inv_addr = '0;
    inv_bytes = '0;
    inv_state_valid = 1'b0;
    inv_state_addr = '0;
    walked.delete();
    piece_count = 0;
    nocache_count = 0;
    last_issue_lookup = 0;
    lkp_nocache = 1'b0;
    rob_tail = 0;
    rob_used = 0;
    live_queue.delete();
    send_queue.delete();
    reads.delete();
    finished_fills.delete();
    ref_clean.delete();
    mem_gen.delete();
    r_stage_valid = 0;
    fil_next_valid = 0;
    for (int i = 0; i < ROB_BEATS; i++) rob_owner[i] = -1;
    lat_min = 20;
    lat_max = 60;
    err_pct = 0;
    iss_stall_pct = 10;
    r_gap_pct = 10;
    lkp_gap_pct = 10;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    running = 1;
  endtask

  // COUNTER EXPECTATIONS
  int base_hits, base_misses, base_merges, base_bypass;

  task automatic mark_counters();
    base_hits = rc_hits;
    base_misses = rc_misses;
    base_merges = rc_merges;
    base_bypass = rc_bypass;
  endtask

  task automatic expect_counters(string what, int hits, int misses, int merges, int bypass);
    int dh = rc_hits - base_hits;
    int dm = rc_misses - base_misses;
    int dg = rc_merges - base_merges;
    int db = rc_bypass - base_bypass;
    if ((hits >= 0 && dh != hits) || (misses >= 0 && dm != misses) || (merges >= 0 && dg != merges)
        || (bypass >= 0 && db != bypass)) begin
      $display("ERROR %s: hits %0d misses %0d merges %0d bypass %0d, expected %0d %0d %0d %0d", what, dh,
               dm, dg, db, hits, misses, merges, bypass);
      errors++;
    end
  endtask

  // The four counters add up to the pieces looked up, optimizer reads not counted.
  task automatic check_counter_sum();
    if (rc_hits + rc_misses + rc_merges + rc_bypass != piece_count - nocache_count) begin
      $display("ERROR counters add up to %0d for %0d pieces and %0d optimizer reads",
               rc_hits + rc_misses + rc_merges + rc_bypass, piece_count, nocache_count);
      errors++;
    end
  endtask

  function automatic int opt_piece(int tbl, int ver, longint addr, int beats);
    int p = add_piece(tbl, ver, 0, addr, beats);
    pieces[p].nocache = 1;
    nocache_count++;
    return p;
  endfunction

  // One whole line of the given set and tag.
  function automatic int line_piece(int tbl, int ver, int cls, int set, int tag);
    return add_piece(tbl, ver, cls, make_addr(set, tag, 0), LINE_BEATS);
  endfunction

  // TESTS
  // Distinct lines, then the same lines again: every second lookup hits.
  task automatic test_hits();
    mark_counters();
    for (int i = 0; i < 24; i++) void'(line_piece(1, 0, 0, i % RC_SETS, 100 + i));
    wait_idle();
    expect_counters("first pass", 0, 24, 0, 0);
    mark_counters();
    for (int r = 0; r < 3; r++) for (int i = 0; i < 24; i++) void'(line_piece(1, 0, 0, i % RC_SETS, 100 + i));
    wait_idle();
    expect_counters("second pass", 72, 0, 0, 0);
    // partial pieces of present lines hit too
    mark_counters();
    for (int i = 0; i < 8; i++) void'(add_piece(1, 0, 0, make_addr(i % RC_SETS, 100 + i, LINE_BEATS / 2), LINE_BEATS / 2));
    wait_idle();
    expect_counters("partial pieces", 8, 0, 0, 0);
    // ways read by queued hits are released once read: a full set still takes new lines
    lkp_gap_pct = 0;
    mark_counters();
    for (int i = 0; i < CACHE_WAYS; i++) void'(line_piece(1, 1, 0, 9, 2000 + i));
    wait_idle();
    for (int i = 0; i < CACHE_WAYS; i++) void'(line_piece(1, 1, 0, 9, 2000 + i));
    wait_idle();
    for (int i = 0; i < CACHE_WAYS; i++) void'(line_piece(1, 1, 0, 9, 3000 + i));
    wait_idle();
    expect_counters("set refilled after hits", CACHE_WAYS, 2 * CACHE_WAYS, 0, 0);
    lkp_gap_pct = 10;
    // hit latency of a lone piece, counted from the edge that takes the lookup
    begin
      int p = line_piece(1, 0, 0, 0, 100);
      wait_idle();
      $display("METRIC rc_hit_latency build=%s first_beat=%0d last_beat=%0d beats=%0d", build_name,
               pieces[p].t_first - pieces[p].t_lookup, pieces[p].t_last - pieces[p].t_lookup, pieces[p].beats);
      if (pieces[p].t_first - pieces[p].t_lookup != 2 || pieces[p].t_last - pieces[p].t_first != pieces[p].beats - 1) begin
        $display("ERROR a lone hit wrote its beats %0d to %0d cycles after its lookup, expected 2 to %0d",
                 pieces[p].t_first - pieces[p].t_lookup, pieces[p].t_last - pieces[p].t_lookup, pieces[p].beats + 1);
        errors++;
      end
    end
  endtask

  // One line looked up many times while its fill is slow: one miss, the rest merge.
  task automatic test_merges();
    lat_min = 400;
    lat_max = 400;
    lkp_gap_pct = 0;
    mark_counters();
    for (int i = 0; i < 20; i++) void'(line_piece(2, 1, 0, 3, 7));
    for (int i = 0; i < 10; i++) void'(add_piece(2, 1, 0, make_addr(3, 7, SB), SB));
    wait_idle();
    expect_counters("merges", 0, 1, 29, 0);
    mark_counters();
    void'(line_piece(2, 1, 0, 3, 7));
    wait_idle();
    expect_counters("after the fill", 1, 0, 0, 0);
  endtask

  // More misses than MSHRs: the rest are non-allocating reads.
  task automatic test_mshr_overflow();
    lat_min = 3000;
    lat_max = 3000;
    lkp_gap_pct = 0;
    mark_counters();
    for (int i = 0; i < 100; i++) void'(add_piece(3, 0, 0, make_addr(i % RC_SETS, 200 + i, 0), SB));
    wait_idle();
    expect_counters("overflow", 0, MSHRS, 0, 100 - MSHRS);
  endtask

  // An errored fill with merged requests: all take the error, nothing is installed.
  task automatic test_error_fill();
    lat_min = 300;
    lat_max = 300;
    lkp_gap_pct = 0;
    err_pct = 100;
    mark_counters();
    for (int i = 0; i < 4; i++) void'(line_piece(4, 2, 0, 5, 9));
    wait_idle();
    expect_counters("errored fill", 0, 1, 3, 0);
    for (int p = piece_count - 4; p < piece_count; p++) begin
      bit any = 0;
      for (int b = 0; b < pieces[p].beats; b++) any |= (pieces[p].got_resp[b] != RESP_OKAY);
      if (!any) begin
        $display("ERROR piece %0d merged into an errored fill got no error", p);
        errors++;
      end
    end
    err_pct = 0;
    lat_min = 20;
    lat_max = 40;
    mark_counters();
    void'(line_piece(4, 2, 0, 5, 9));
    wait_idle();
    void'(line_piece(4, 2, 0, 5, 9));
    wait_idle();
    expect_counters("after the errored fill", 1, 1, 0, 0);
  endtask

  // Two classes with disjoint masks share a set, and a class with no way never allocates.
  task automatic test_class_masks();
    class_mask = '0;
    class_mask[0*8+:8] = 8'h0F;
    class_mask[1*8+:8] = 8'hF0;
    mark_counters();
    for (int i = 0; i < 4; i++) void'(line_piece(5, 0, 0, 2, 300 + i));
    for (int i = 0; i < 4; i++) void'(line_piece(5, 0, 1, 2, 400 + i));
    wait_idle();
    expect_counters("fill both classes", 0, 8, 0, 0);
    // four new class 0 lines evict only class 0 ways
    mark_counters();
    for (int i = 0; i < 4; i++) void'(line_piece(5, 0, 0, 2, 500 + i));
    wait_idle();
    expect_counters("class 0 replaces", 0, 4, 0, 0);
    mark_counters();
    for (int i = 0; i < 4; i++) void'(line_piece(5, 0, 1, 2, 400 + i));
    for (int i = 0; i < 4; i++) void'(line_piece(5, 0, 0, 2, 500 + i));
    wait_idle();
    expect_counters("both classes still cached", 8, 0, 0, 0);
    mark_counters();
    for (int i = 0; i < 6; i++) void'(line_piece(5, 0, 2, 4, 600 + i));
    wait_idle();
    for (int i = 0; i < 6; i++) void'(line_piece(5, 0, 2, 4, 600 + i));
    wait_idle();
    expect_counters("empty mask", 0, 0, 0, 12);
    // a mask change never changes data, only where lines go
    lkp_gap_pct = 0;
    for (int i = 0; i < 300; i++) begin
      void'(line_piece(5, 0, $urandom_range(2), $urandom_range(RC_SETS - 1), 700 + $urandom_range(40)));
      if (i % 30 == 0) class_mask[$urandom_range(2)*8+:8] = 8'($urandom);
    end
    wait_idle();
  endtask

  // A dead version stops hitting, and a fill in flight when it dies installs nothing.
  task automatic test_sweep();
    int wraps;
    mark_counters();
    for (int i = 0; i < 16; i++) void'(line_piece(6, 1, 0, i % RC_SETS, 800 + i));
    wait_idle();
    expect_counters("version 1 cached", 0, 16, 0, 0);
    // a slow fill of another line of the version
    lat_min = 600;
    lat_max = 600;
    void'(line_piece(6, 1, 0, 20 % RC_SETS, 900));
    wait_cycles(40);
    ver_dead[6*VERSIONS+1] = 1'b1;
    wraps = 0;
    while (wraps < 2) begin
      @(posedge clk);
      if (sweep_wrap) wraps++;
    end
    wait_idle();
    ver_dead[6*VERSIONS+1] = 1'b0;
    lat_min = 20;
    lat_max = 40;
    // The slot is reused: its old lines must not hit, and memory holds new data.
    for (int i = 0; i < 16; i++) mem_gen[line_key(6, 1, make_addr(i % RC_SETS, 800 + i, 0) >> 8)] = 1;
    mem_gen[line_key(6, 1, make_addr(20 % RC_SETS, 900, 0) >> 8)] = 1;
    mark_counters();
    for (int i = 0; i < 16; i++) void'(line_piece(6, 1, 0, i % RC_SETS, 800 + i));
    void'(line_piece(6, 1, 0, 20 % RC_SETS, 900));
    wait_idle();
    expect_counters("after the sweep", 0, 17, 0, 0);
    // sweep_wrap keeps coming whatever the traffic
    wraps = 0;
    for (int c = 0; c < 4 * RC_SETS; c++) begin
      @(posedge clk);
      if (sweep_wrap) wraps++;
    end
    if (wraps != 4) begin
      $display("ERROR %0d sweep wraps in %0d cycles", wraps, 4 * RC_SETS);
      errors++;
    end
  endtask

  // An invalidation removes the lines that hold bytes of its range, of every
  // version, and answers once.
  task automatic test_invalidate();
    int readies;
    mark_counters();
    for (int i = 0; i < 8; i++) void'(line_piece(7, 3, 0, (10 + i) % RC_SETS, 1000));
    void'(line_piece(7, 2, 0, 11 % RC_SETS, 1000));
    wait_idle();
    // lines 11 to 13 of version 3 hold bytes of the range
    inv_table = 7;
    inv_version = 3;
    inv_addr = make_addr(11 % RC_SETS, 1000, 0) + 40;
    inv_bytes = 13'(2 * 256);
    inv_valid = 1'b1;
    readies = 0;
    for (int c = 0; c < 60; c++) begin
      @(posedge clk);
      if (inv_ready) begin
        readies++;
        if (c > 50) inv_valid = 1'b0;
      end
      if (c == 30) inv_valid = 1'b0;
    end
    if (readies != 1) begin
      $display("ERROR %0d invalidate answers", readies);
      errors++;
    end
    for (int i = 1; i <= 3; i++) mem_gen[line_key(7, 3, make_addr((10 + i) % RC_SETS, 1000, 0) >> 8)] = 5;
    mark_counters();
    for (int i = 0; i < 8; i++) void'(line_piece(7, 3, 0, (10 + i) % RC_SETS, 1000));
    void'(line_piece(7, 2, 0, 11 % RC_SETS, 1000));
    wait_idle();
    expect_counters("after the invalidation", 5, 4, 0, 0);
  endtask

  // A fill in flight across a backward job installs nothing, and nothing merges
  // into it once the job has started.
  task automatic test_generations();
    longint l;
    lat_min = 500;
    lat_max = 500;
    lkp_gap_pct = 0;
    mark_counters();
    void'(line_piece(8, 0, 0, 6, 1100));
    wait_cycles(20);
    bwd_start_valid = 1'b1;
    bwd_start_table = 8;
    bwd_start_version = 0;
    bwd_busy[8*VERSIONS+0] = 1'b1;
    @(negedge clk);
    bwd_start_valid = 1'b0;
    // the row is rewritten by the backward job
    l = make_addr(6, 1100, 0) >> 8;
    mem_gen[line_key(8, 0, l)] = 3;
    lat_min = 30;
    lat_max = 30;
    // a miss while the job is in flight neither merges nor allocates
    void'(line_piece(8, 0, 0, 6, 1100));
    wait_cycles(50);
    bwd_busy[8*VERSIONS+0] = 1'b0;
    // the job has retired: a miss must not merge into the old fill
    void'(line_piece(8, 0, 0, 6, 1100));
    wait_idle();
    expect_counters("generation", 0, 2, 0, 1);
    mark_counters();
    void'(line_piece(8, 0, 0, 6, 1100));
    wait_idle();
    expect_counters("line of the new generation", 1, 0, 0, 0);
  endtask

  // A cancelled job's miss is dropped with its MSHR unless another piece merged
  // into it, and nothing merges into the MSHR of a cancelled piece.
  task automatic test_cancel();
    lat_min = 200;
    lat_max = 300;
    lkp_gap_pct = 0;
    iss_stall_pct = 60;
    for (int i = 0; i < 200; i++) begin
      // three pieces in a row share a line, so merges meet cancels
      void'(line_piece(9, 0, 0, (i / 3) % RC_SETS, 4000 + i / 3));
      if (i == 60) begin
        while (send_queue.size() > 20) @(posedge clk);
        cq_cancel = 16'h00F0;
      end
    end
    wait_idle();
    cq_cancel = '0;
    $display("METRIC rc_cancel build=%s cancelled_reads_sent=%0d", build_name, cancelled_reads);
    // lines of dropped fills were not installed, others were
    lat_min = 20;
    lat_max = 40;
    for (int i = 0; i < 67; i++) void'(line_piece(9, 0, 0, i % RC_SETS, 4000 + i));
    wait_idle();
  endtask

  // Optimizer reads of cached and filling lines are read from memory, in
  // lookup order, and leave no line behind.
  task automatic test_nocache();
    mark_counters();
    for (int i = 0; i < 16; i++) void'(line_piece(10, 0, 0, i % RC_SETS, 5000 + i));
    wait_idle();
    expect_counters("lines cached", 0, 16, 0, 0);
    mark_counters();
    for (int i = 0; i < 16; i++) begin
      void'(opt_piece(10, 0, make_addr(i % RC_SETS, 5000 + i, 0), LINE_BEATS));
      void'(line_piece(10, 0, 0, i % RC_SETS, 5000 + i));
      void'(opt_piece(10, 0, make_addr(i % RC_SETS, 5000 + i, 1) + 4, 1));
    end
    wait_idle();
    expect_counters("optimizer reads of cached lines", 16, 0, 0, 0);
    // a slow fill: optimizer reads of its line neither merge nor wait for it
    lat_min = 400;
    lat_max = 400;
    lkp_gap_pct = 0;
    mark_counters();
    void'(line_piece(10, 1, 0, 7, 5100));
    for (int i = 0; i < 6; i++) void'(opt_piece(10, 1, make_addr(7, 5100, 0), LINE_BEATS));
    void'(line_piece(10, 1, 0, 7, 5100));
    wait_idle();
    expect_counters("optimizer reads beside a fill", 0, 1, 1, 0);
    // lines read only by optimizer reads are not cached
    lat_min = 20;
    lat_max = 40;
    for (int i = 0; i < 8; i++) void'(opt_piece(10, 2, make_addr(i, 5200, 0), LINE_BEATS));
    wait_idle();
    mark_counters();
    for (int i = 0; i < 8; i++) void'(line_piece(10, 2, 0, i, 5200));
    wait_idle();
    expect_counters("after optimizer reads only", 0, 8, 0, 0);
    // mixed with random forward traffic and errors, optimizer reads still all go to memory
    err_pct = 5;
    lkp_gap_pct = 20;
    for (int i = 0; i < 1500; i++) begin
      int set = $urandom_range(RC_SETS - 1);
      int lb0 = $urandom_range(LINE_BEATS - 1);
      int beats = $urandom_range(LINE_BEATS - lb0, 1);
      if ($urandom_range(3) == 0) void'(opt_piece(11, 0, make_addr(set, 60 + $urandom_range(3), lb0), beats));
      else void'(add_piece(11, 0, 0, make_addr(set, 60 + $urandom_range(3), lb0), beats));
    end
    wait_idle();
  endtask

  // Invalidations driven as emb_opt drives them: the request is held until
  // the answer, then dropped for two cycles, and the next follows. Lookups run
  // between them. Every line holding a byte of a range is gone afterwards, and
  // the lines beside it stay.
  task automatic test_opt_invalidate();
    int rows = 24;
    longint row_addr[24];
    int row_bytes[24];
    int readies;
    lkp_gap_pct = 0;
    for (int r = 0; r < rows; r++) begin
      // rows of 4 to 1,024 FP32 elements, some starting inside a line
      row_bytes[r] = 4 * ((r % 4 == 0) ? 1024 : $urandom_range(256, 1));
      row_addr[r] = make_addr((3 * r) % RC_SETS, 6000 + r, 0) + 64 * $urandom_range(3) * (r % 2);
    end
    for (int r = 0; r < rows; r++) begin
      longint first = row_addr[r] >> 8;
      longint last = (row_addr[r] + row_bytes[r] - 1) >> 8;
      for (longint l = first - 1; l <= last + 1; l++) void'(add_piece(12, 1, 0, l << 8, LINE_BEATS));
    end
    wait_idle();
    mark_counters();
    for (int r = 0; r < rows; r++) begin
      longint first = row_addr[r] >> 8;
      longint last = (row_addr[r] + row_bytes[r] - 1) >> 8;
      int c = 0;
      @(negedge clk);
      inv_table = 12;
      inv_version = 1;
      inv_addr = row_addr[r];
      inv_bytes = BAG_BYTES_W'(row_bytes[r]);
      inv_valid = 1'b1;
      // forward lookups of other lines keep coming meanwhile
      void'(line_piece(12, 0, 0, r % RC_SETS, 7000 + r));
      readies = 0;
      while (readies == 0 && c < 200) begin
        @(posedge clk);
        c++;
        if (inv_ready) readies++;
      end
      @(negedge clk);
      inv_valid = 1'b0;
      if (readies != 1) begin
        $display("ERROR invalidation %0d not answered", r);
        errors++;
      end
      for (int k = 0; k < 2; k++) begin
        @(posedge clk);
        if (inv_ready) begin
          $display("ERROR invalidation %0d answered twice", r);
          errors++;
        end
      end
      for (longint l = first; l <= last; l++) mem_gen[line_key(12, 1, l)] = 9;
    end
    wait_idle();
    for (int r = 0; r < rows; r++) begin
      longint first = row_addr[r] >> 8;
      longint last = (row_addr[r] + row_bytes[r] - 1) >> 8;
      for (longint l = first - 1; l <= last + 1; l++) void'(add_piece(12, 1, 0, l << 8, LINE_BEATS));
    end
    wait_idle();
  endtask

  // An address invalidation after a write clears the walked lines of every table
  // and version and stales the misses in flight on them, whatever their table.
  // Its table and version fields are ignored, and the lines beside the range stay.
  task automatic test_addr_invalidate();
    longint base = make_addr(4, 8000, 0);
    longint first = base >> 8;
    longint last = (base + 64 + 4096 - 1) >> 8;
    longint far = make_addr(20 % RC_SETS, 8100, 0);
    int late;
    int slow;
    for (longint l = first - 1; l <= last + 1; l++) begin
      void'(add_piece(13, 0, 0, l << 8, LINE_BEATS));
      void'(add_piece(14, 1, 0, l << 8, LINE_BEATS));
    end
    wait_idle();

    // misses in flight across the walk, one of them slow enough to outlast it
    lkp_gap_pct = 0;
    lat_min = 600;
    lat_max = 600;
    mark_counters();
    slow = add_piece(15, 0, 0, last << 8, LINE_BEATS);
    wait_issued(slow);
    lat_min = 100;
    lat_max = 160;
    for (int i = 0; i < 5; i++) void'(add_piece(15, 0, 0, (first + 3 * i) << 8, LINE_BEATS));
    void'(add_piece(15, 0, 0, first << 8, LINE_BEATS));
    void'(add_piece(16, 0, 0, far, LINE_BEATS));
    while (send_queue.size() != 0) @(posedge clk);
    wait_cycles(125);

    // write, then walk, with the fields of table 16 that must not matter
    write_lines('{13, 14, 15}, '{0, 1, 0}, first, last);
    invalidate(1, 16, 0, base + 64, 4096);
    if (pieces[slow].t_first >= 0) begin
      $display("ERROR the slow fill returned before the walk ended");
      errors++;
    end

    // nothing merges into the stale fill of the last line
    late = add_piece(15, 0, 0, last << 8, LINE_BEATS);
    wait_idle();
    expect_counters("misses across the walk", 0, 8, 1, 0);

    mark_counters();
    for (longint l = first; l <= last; l++) begin
      void'(add_piece(13, 0, 0, l << 8, LINE_BEATS));
      void'(add_piece(14, 1, 0, l << 8, LINE_BEATS));
    end
    for (int i = 0; i < 5; i++) void'(add_piece(15, 0, 0, (first + 3 * i) << 8, LINE_BEATS));
    wait_idle();
    expect_counters("walked lines", 0, 2 * (last - first + 1) + 5, 0, 0);
    mark_counters();
    void'(add_piece(13, 0, 0, (first - 1) << 8, LINE_BEATS));
    void'(add_piece(14, 1, 0, (first - 1) << 8, LINE_BEATS));
    void'(add_piece(13, 0, 0, (last + 1) << 8, LINE_BEATS));
    void'(add_piece(14, 1, 0, (last + 1) << 8, LINE_BEATS));
    void'(add_piece(16, 0, 0, far, LINE_BEATS));
    void'(add_piece(15, 0, 0, last << 8, LINE_BEATS));
    wait_idle();
    expect_counters("lines kept", 6, 0, 0, 0);
  endtask

  // The optimizer's walk also clears the walked lines of other tables and
  // versions and stales their misses on them. It still stales every miss of
  // its own table and version, walked or not.
  task automatic test_opt_walk_misses();
    longint base = make_addr(9, 8500, 0);
    longint first = base >> 8;
    longint last = first + 2;
    longint far_own = make_addr(25 % RC_SETS, 8600, 0);
    longint far_other = make_addr(26 % RC_SETS, 8600, 0);
    int pending[3];
    for (longint l = first - 1; l <= last + 1; l++) begin
      void'(add_piece(17, 1, 0, l << 8, LINE_BEATS));
      void'(add_piece(18, 0, 0, l << 8, LINE_BEATS));
    end
    wait_idle();

    lkp_gap_pct = 0;
    lat_min = 400;
    lat_max = 400;
    pending[0] = add_piece(17, 1, 0, far_own, LINE_BEATS);
    pending[1] = add_piece(18, 0, 0, far_other, LINE_BEATS);
    pending[2] = add_piece(19, 0, 0, (first + 1) << 8, LINE_BEATS);
    foreach (pending[i]) wait_issued(pending[i]);
    write_lines('{17, 18, 19}, '{1, 0, 0}, first, last);
    invalidate(0, 17, 1, base, 3 * 256);
    wait_idle();

    lat_min = 20;
    lat_max = 40;
    mark_counters();
    for (longint l = first; l <= last; l++) begin
      void'(add_piece(17, 1, 0, l << 8, LINE_BEATS));
      void'(add_piece(18, 0, 0, l << 8, LINE_BEATS));
    end
    void'(add_piece(19, 0, 0, (first + 1) << 8, LINE_BEATS));
    void'(add_piece(17, 1, 0, far_own, LINE_BEATS));
    wait_idle();
    expect_counters("walked lines and own misses", 0, 8, 0, 0);
    mark_counters();
    void'(add_piece(17, 1, 0, (first - 1) << 8, LINE_BEATS));
    void'(add_piece(18, 0, 0, (first - 1) << 8, LINE_BEATS));
    void'(add_piece(17, 1, 0, (last + 1) << 8, LINE_BEATS));
    void'(add_piece(18, 0, 0, (last + 1) << 8, LINE_BEATS));
    void'(add_piece(18, 0, 0, far_other, LINE_BEATS));
    wait_idle();
    expect_counters("lines kept", 5, 0, 0, 0);
  endtask

  // The optimizer's walk of an Adagrad row takes the line of the row's state
  // word after the row's lines. It clears the sectors that any table and
  // version hold on that line and stales the misses in flight on it, and the
  // lines beside it stay.
  task automatic test_state_walk();
    longint base = make_addr(5, 8700, 0) + 128;
    int bytes = 3 * 256;
    longint first = base >> 8;
    longint last = (base + bytes - 1) >> 8;
    longint state = make_addr(14, 8800, 0) + 4 * 37;
    longint sline = state >> 8;
    longint beside = make_addr(14, 8801, 0) >> 8;  // same set, other tag
    int slow;
    for (longint l = first - 1; l <= last + 1; l++) begin
      void'(add_piece(20, 1, 0, l << 8, LINE_BEATS));
      void'(add_piece(21, 0, 0, l << 8, LINE_BEATS));
    end
    for (longint l = sline - 1; l <= sline + 1; l++) void'(add_piece(22, 1, 0, l << 8, LINE_BEATS));
    void'(add_piece(22, 1, 0, beside << 8, LINE_BEATS));
    void'(add_piece(23, 0, 0, (sline << 8) + (SB << BEAT_SHIFT), 2 * SB));
    wait_idle();

    // misses on the state line in flight across the walk, one slower than it
    lkp_gap_pct = 0;
    lat_min = 600;
    lat_max = 600;
    mark_counters();
    slow = add_piece(24, 0, 0, sline << 8, LINE_BEATS);
    wait_issued(slow);
    lat_min = 103;
    lat_max = 150;
    wait_issued(add_piece(25, 0, 0, sline << 8, LINE_BEATS));
    wait_cycles(100);

    // the row of table 20 and its state word are written, then walked
    write_lines('{20, 21}, '{1, 0}, first, last);
    write_lines('{22, 23, 24, 25}, '{1, 0, 0, 0}, sline, sline);
    invalidate(0, 20, 1, base, bytes, 1, state);
    if (pieces[slow].t_first >= 0) begin
      $display("ERROR the slow fill of the state line returned before the walk ended");
      errors++;
    end

    // nothing merges into the stale fill, and a later miss installs
    void'(add_piece(24, 0, 0, sline << 8, LINE_BEATS));
    wait_idle();
    expect_counters("misses on the state line across the walk", 0, 3, 0, 0);

    mark_counters();
    for (longint l = first; l <= last; l++) begin
      void'(add_piece(20, 1, 0, l << 8, LINE_BEATS));
      void'(add_piece(21, 0, 0, l << 8, LINE_BEATS));
    end
    void'(add_piece(22, 1, 0, sline << 8, LINE_BEATS));
    void'(add_piece(23, 0, 0, (sline << 8) + (SB << BEAT_SHIFT), 2 * SB));
    void'(add_piece(25, 0, 0, sline << 8, LINE_BEATS));
    void'(add_piece(24, 0, 0, sline << 8, LINE_BEATS));
    wait_idle();
    expect_counters("walked lines and the state line", 1, 2 * (last - first + 1) + 3, 0, 0);

    mark_counters();
    void'(add_piece(20, 1, 0, (first - 1) << 8, LINE_BEATS));
    void'(add_piece(21, 0, 0, (first - 1) << 8, LINE_BEATS));
    void'(add_piece(20, 1, 0, (last + 1) << 8, LINE_BEATS));
    void'(add_piece(21, 0, 0, (last + 1) << 8, LINE_BEATS));
    void'(add_piece(22, 1, 0, (sline - 1) << 8, LINE_BEATS));
    void'(add_piece(22, 1, 0, (sline + 1) << 8, LINE_BEATS));
    void'(add_piece(22, 1, 0, beside << 8, LINE_BEATS));
    wait_idle();
    expect_counters("lines kept", 7, 0, 0, 0);
  endtask

  // With inv_state_valid low the line of inv_state_addr is left alone, on an
  // optimizer walk and on an address walk: its sectors still hit and a miss
  // in flight on it still installs.
  task automatic test_state_unset();
    for (int any = 0; any < 2; any++) begin
      longint base = make_addr(7, 8900 + any, 0);
      longint first = base >> 8;
      longint last = first + 1;
      longint state = make_addr(12, 9000 + any, 0) + 4 * 3;
      longint sline = state >> 8;
      int slow;
      for (longint l = first; l <= last; l++) void'(add_piece(26, 0, 0, l << 8, LINE_BEATS));
      void'(add_piece(26, 0, 0, sline << 8, LINE_BEATS));
      void'(add_piece(27, 1, 0, (sline << 8) + (SB << BEAT_SHIFT), 2 * SB));
      wait_idle();

      lkp_gap_pct = 0;
      lat_min = 300;
      lat_max = 300;
      slow = add_piece(28, 0, 0, sline << 8, LINE_BEATS);
      wait_issued(slow);
      write_lines('{26}, '{0}, first, last);
      invalidate(any, 29, 0, base, 2 * 256, 0, state);
      wait_idle();

      lat_min = 20;
      lat_max = 60;
      mark_counters();
      for (longint l = first; l <= last; l++) void'(add_piece(26, 0, 0, l << 8, LINE_BEATS));
      void'(add_piece(26, 0, 0, sline << 8, LINE_BEATS));
      void'(add_piece(27, 1, 0, (sline << 8) + (SB << BEAT_SHIFT), 2 * SB));
      void'(add_piece(28, 0, 0, sline << 8, LINE_BEATS));
      wait_idle();
      expect_counters($sformatf("state line with the valid low, inv_any %0d", any), 3, 2, 0, 0);
    end
  endtask

  // Random traffic over a few lines of two tables and two versions, with a
  // write and its address invalidation every hundred pieces. Lookups are held
  // back from the write to the end of the walk, so every later piece must see
  // the written data; data only. With state words the walks come every fifty
  // pieces, half of them optimizer walks, three quarters of which also write
  // and walk a state word among the same lines. The other walks carry a state
  // address with the valid low.
  task automatic addr_inv_random(bit state_words);
    int period = state_words ? 50 : 100;
    lat_min = 5;
    lat_max = 300;
    err_pct = 5;
    lkp_gap_pct = 20;
    iss_stall_pct = 20;
    r_gap_pct = 20;
    for (int i = 0; i < 2000; i++) begin
      int set = $urandom_range(RC_SETS - 1);
      int lb0 = $urandom_range(LINE_BEATS - 1);
      int beats = $urandom_range(LINE_BEATS - lb0, 1);
      void'(add_piece($urandom_range(1), $urandom_range(1), 0, make_addr(set, 40 + $urandom_range(3), lb0), beats));
      if (i % period == period - 1) begin
        longint addr = make_addr($urandom_range(RC_SETS - 1), 40 + $urandom_range(3), 0) + 4 * $urandom_range(63);
        int bytes = $urandom_range(4096, 1);
        bit any = ($urandom_range(3) != 0);
        bit state = 0;
        longint state_addr = 0;
        if (state_words) begin
          any = $urandom_range(1);
          state = !any && ($urandom_range(3) != 0);
          state_addr = make_addr($urandom_range(RC_SETS - 1), 40 + $urandom_range(3), 0) + 4 * $urandom_range(63);
        end
        while (send_queue.size() != 0) @(posedge clk);
        write_lines('{0, 0, 1, 1}, '{0, 1, 0, 1}, addr >> 8, (addr + bytes - 1) >> 8);
        if (state) write_lines('{0, 0, 1, 1}, '{0, 1, 0, 1}, state_addr >> 8, state_addr >> 8);
        invalidate(any, $urandom_range(1), $urandom_range(1), addr, bytes, state, state_addr);
      end
    end
    wait_idle();
    check_counter_sum();
  endtask

  task automatic test_addr_inv_random();
    addr_inv_random(0);
  endtask

  task automatic test_state_inv_random();
    addr_inv_random(1);
  endtask

  // Mixed random traffic with errors, masks, deaths and invalidations; data only.
  task automatic test_random();
    lat_min = 5;
    lat_max = 300;
    err_pct = 5;
    lkp_gap_pct = 20;
    iss_stall_pct = 20;
    r_gap_pct = 20;
    for (int i = 0; i < 3000; i++) begin
      int tbl = $urandom_range(1);
      int ver = $urandom_range(1);
      int set = $urandom_range(RC_SETS - 1);
      int lb0 = $urandom_range(LINE_BEATS - 1);
      int beats = $urandom_range(LINE_BEATS - lb0, 1);
      void'(add_piece(tbl, ver, $urandom_range(1), make_addr(set, 40 + $urandom_range(3), lb0), beats));
      if (i % 200 == 0) class_mask[0+:16] = 16'($urandom);
      if (i % 100 == 99) begin
        while (send_queue.size() > 0) @(posedge clk);
      end
    end
    wait_idle();
    check_counter_sum();
  endtask

  // RUNNER
  `include "dv/unit/unit_verdict.svh"

  // CYCLE WATCHDOG
  // Some tests wait without a bound, so a stalled cache is stopped by cycles here rather than by
  // the wall-clock limit, which does not count as a failure.
  string test_name;
  longint test_start;

  always @(posedge clk) begin
    if (running && (cycle - test_start > TEST_CYCLE_LIMIT)) begin
      $display("FAIL %s build=%s seed=%0d watchdog at cycle %0d", test_name, build_name, seed, cycle);
      $fatal(1, "emb_rc unit test watchdog");
    end
  end

  task automatic run(string name);
    int err_before;
    reset_dut();
    test_name = name;
    test_start = cycle;
    err_before = errors;
    case (name)
      "rc_hits": test_hits();
      "rc_merges": test_merges();
      "rc_mshr_overflow": test_mshr_overflow();
      "rc_error_fill": test_error_fill();
      "rc_class_masks": test_class_masks();
      "rc_sweep": test_sweep();
      "rc_invalidate": test_invalidate();
      "rc_generations": test_generations();
      "rc_cancel": test_cancel();
      "rc_random": test_random();
      "rc_nocache": test_nocache();
      "rc_opt_invalidate": test_opt_invalidate();
      "rc_addr_invalidate": test_addr_invalidate();
      "rc_opt_walk_misses": test_opt_walk_misses();
      "rc_addr_inv_random": test_addr_inv_random();
      "rc_state_walk": test_state_walk();
      "rc_state_unset": test_state_unset();
      "rc_state_inv_random": test_state_inv_random();
      default: begin
        $display("ERROR unknown test %s", name);
        errors++;
      end
    endcase
    if (name != "rc_random" && name != "rc_addr_inv_random" && name != "rc_state_inv_random") check_counter_sum();
    test_verdict(name, build_name, seed, errors - err_before,
                 $sformatf("pieces=%0d hits=%0d misses=%0d merges=%0d bypass=%0d cycles=%0d",
                           piece_count, rc_hits, rc_misses, rc_merges, rc_bypass, cycle));
    // The errors of a listed known issue do not count against the tests after it.
    if (is_known(name)) errors = err_before;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    read_test_args();
    void'($urandom(seed));
    build_name = EMB_BUILD_SMALL ? "small" : "large";
    errors = 0;
    cycle = 0;
    running = 0;
    rst_n = 1'b0;
    if (only_test != "") begin
      run(only_test);
    end else begin
      run("rc_hits");
      run("rc_merges");
      run("rc_mshr_overflow");
      run("rc_error_fill");
      run("rc_class_masks");
      run("rc_sweep");
      run("rc_invalidate");
      run("rc_generations");
      run("rc_cancel");
      run("rc_random");
      run("rc_nocache");
      run("rc_opt_invalidate");
      run("rc_addr_invalidate");
      run("rc_opt_walk_misses");
      run("rc_addr_inv_random");
      run("rc_state_walk");
      run("rc_state_unset");
      run("rc_state_inv_random");
    end
    $display("%0d passed, %0d failed, %0d known", tests_passed, tests_failed, tests_known);
    if (tests_failed > 0 || tests_passed + tests_known == 0) $fatal(1, "emb_rc unit test failed");
    $finish;
  end

endmodule
