// Class members are read through handles, which -Wall does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package bwd_tb_pkg;

  // TEST SETTINGS
  class bwd_cfg;
    string name;
    int jobs;
    int dims[$];
    int max_bags;
    int max_len;
    int rows;  // table rows, small for many duplicates
    int oob_pct;  // per mille of indices out of range
    int policy;  // 0 zero, 1 fault
    int bad_offsets;
    int grad_error;
    int cancel_at;  // cycles after dispatch, 0 for none
    int lat_min;
    int lat_max;
    int ready_pct;
    int ev_ready_pct;
    int special;  // per mille of special gradient values
    int long_tokens;  // one long job with this many indices, 30% duplicates
    int check_rate;
    int reset_mid;  // reset in the middle of every other job, which is then dropped
    int back_to_back;  // dispatch every job as soon as the expander takes it
    int fwd_reads;  // per mille of cycles that raise a forward index read beside the job
    int req_ready_pct;  // control read acceptance per cycle
    int b2b_cancel_pct;  // back to back: percent of jobs cancelled within cancel_at cycles
    int b2b_ctrl_error;  // back to back: the second job's first offset beat returns SLVERR
    int slot_reuse;  // slot 1 job left mid-beat, then a job whose beats alias it
    int offset_wrap;  // one job whose offsets fill the offset buffer many times over

    function new(string test_name);
      name = test_name;
      jobs = 12;
      dims = '{4, 17, 64, 100, 128, 1024};
      max_bags = 8;
      max_len = 10;
      rows = 40;
      oob_pct = 0;
      policy = 0;
      bad_offsets = 0;
      grad_error = 0;
      cancel_at = 0;
      lat_min = 10;
      lat_max = 80;
      ready_pct = 70;
      ev_ready_pct = 60;
      special = 5;
      long_tokens = 0;
      check_rate = 0;
      reset_mid = 0;
      back_to_back = 0;
      fwd_reads = 0;
      req_ready_pct = 85;
      b2b_cancel_pct = 0;
      b2b_ctrl_error = 0;
      slot_reuse = 0;
      offset_wrap = 0;
    endfunction
  endclass

  // ONE EXPECTED ROW
  class bwd_row;
    int unsigned row;
    int unsigned bag;
    int unsigned pos;
    int unsigned data[$];
    int unsigned sumsq;
  endclass

  // ONE JOB
  class bwd_job;
    int tag;
    int dim;
    int pool;
    int idx64;
    int policy;
    int unsigned rows;
    int nbags;
    longint offsets[$];
    longint indices[$];
    int unsigned weights[$];
    longint off_addr;
    longint idx_addr;
    longint wgt_addr;
    longint grad_addr;
    int unsigned grad_stride;
    bwd_row want[$];
    int exp_events[$];  // code, bag, pos, fault per event
    bit cut;  // the job faults or is cancelled
    bit exact;  // rows must match exactly, else a prefix
    bit ctrl_error;  // one offset beat returns SLVERR
    int cancel_delay;  // cycles from dispatch to cq_cancel, 0 for none
    longint dispatched_at;  // -1 until the dispatch handshake
    int got_rows;
    bit got_end;
    bit got_done;
    int done_bags;
    int exp_bags;
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */

module bwd_tb;

  import bwd_tb_pkg::*;

  `include "emb_defs.vh"

  import "DPI-C" function int unsigned bwd_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bwd_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bwd_recip(input int unsigned n);

  localparam int STALL_LIMIT = 40000;
  localparam int ELEMS_BEAT = DATA_W / 32;

  // CLOCK AND RESET
  bit   clk;
  logic rst_n;

  always #5 clk = !clk;

  // DUT PORTS
  logic bdsp_valid;
  wire bdsp_ready;
  logic [TAG_W-1:0] bdsp_tag;
  logic [CMD_W-1:0] bdsp_cmd;
  logic [ROWS_W-1:0] bdsp_rows;
  logic [DIM_W-1:0] bdsp_dim;
  logic bdsp_policy;
  wire bxp_done_valid;
  wire [TAG_W-1:0] bxp_done_tag;
  wire [BAG_W-1:0] bxp_done_bags;
  wire [NUM_TAGS-1:0] bxp_tag_busy;
  wire [NUM_TAGS-1:0] bwd_tag_busy;
  logic [NUM_TAGS-1:0] cq_cancel;
  wire bxp_req_valid, bxp_req_ready, bwd_req_valid, bwd_req_ready;
  wire [ADDR_W-1:0] bxp_req_addr, bwd_req_addr;
  wire [AXI_LEN_W-1:0] bxp_req_len, bwd_req_len;
  wire [CTRL_ID_W-1:0] bxp_req_id, bwd_req_id;
  wire bxp_ret_valid, bwd_ret_valid;
  wire req_valid;
  logic req_ready;
  wire [ADDR_W-1:0] req_addr;
  wire [AXI_LEN_W-1:0] req_len;
  wire [CTRL_ID_W-1:0] req_id;
  logic ret_valid;
  logic [CTRL_ID_W-1:0] ret_id;
  logic [DATA_W-1:0] ret_data;
  logic [1:0] ret_resp;
  logic ret_last;
  wire cq_req_ready, idx_req_ready, cq_ret_valid, idx_ret_valid;
  logic idx_req_valid = 1'b0;
  wire bbg_valid, bbg_ready;
  wire [TAG_W-1:0] bbg_tag;
  wire [TID_W-1:0] bbg_ring;
  wire [ADDR_W-1:0] bbg_addr;
  wire [DIM_W-1:0] bbg_dim;
  wire btk_valid, btk_ready;
  wire [TAG_W-1:0] btk_tag;
  wire [BAG_W-1:0] btk_bag;
  wire [POS_W-1:0] btk_pos;
  wire [31:0] btk_row, btk_scale;
  wire btk_skip, btk_bag_last, btk_end, btk_cut;
  wire bop_valid;
  logic bop_ready;
  wire bop_head;
  wire [TAG_W-1:0] bop_tag;
  wire [31:0] bop_row;
  wire [BAG_W-1:0] bop_bag;
  wire [POS_W-1:0] bop_pos;
  wire [31:0] bop_sumsq;
  wire [DATA_W-1:0] bop_data;
  wire bop_last, bop_end;
  wire [1:0] ev_valid;
  logic [1:0] ev_ready;
  wire [2*ERR_CODE_W-1:0] ev_code;
  wire [2*TAG_W-1:0] ev_tag;
  wire [2*TID_W-1:0] ev_ring;
  wire [2*BAG_W-1:0] ev_bag;
  wire [2*POS_W-1:0] ev_pos;
  wire [1:0] ev_fault, ev_zero;

  emb_crd_arb u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .cq_req_valid (1'b0),
      .cq_req_ready (cq_req_ready),
      .cq_req_addr  ({ADDR_W{1'b0}}),
      .cq_req_len   ({AXI_LEN_W{1'b0}}),
      .cq_req_id    ({CTRL_ID_W{1'b0}}),
      .cq_ret_valid (cq_ret_valid),
      .idx_req_valid(idx_req_valid),
      .idx_req_ready(idx_req_ready),
      .idx_req_addr (48'h0_8000_0000),
      .idx_req_len  ({AXI_LEN_W{1'b0}}),
      .idx_req_id   (6'd8),
      .idx_ret_valid(idx_ret_valid),
      .bxp_req_valid(bxp_req_valid),
      .bxp_req_ready(bxp_req_ready),
      .bxp_req_addr (bxp_req_addr),
      .bxp_req_len  (bxp_req_len),
      .bxp_req_id   (bxp_req_id),
      .bxp_ret_valid(bxp_ret_valid),
      .bwd_req_valid(bwd_req_valid),
      .bwd_req_ready(bwd_req_ready),
      .bwd_req_addr (bwd_req_addr),
      .bwd_req_len  (bwd_req_len),
      .bwd_req_id   (bwd_req_id),
      .bwd_ret_valid(bwd_ret_valid),
      .fwd_rows     (1'b0),
      .bwd_read_limit('0),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_addr     (req_addr),
      .req_len      (req_len),
      .req_id       (req_id),
      .ret_valid    (ret_valid),
      .ret_id       (ret_id)
  );

  emb_bxp u_bxp (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (1'b1),
      .bdsp_valid    (bdsp_valid),
      .bdsp_ready    (bdsp_ready),
      .bdsp_tag      (bdsp_tag),
      .bdsp_ring     ({RING_W{1'b0}}),
      .bdsp_cmd      (bdsp_cmd),
      .bdsp_base     ({ADDR_W{1'b0}}),
      .bdsp_rows     (bdsp_rows),
      .bdsp_dim      (bdsp_dim),
      .bdsp_stride   ({STRIDE_W{1'b0}}),
      .bdsp_fmt      (FMT_FP32),
      .bdsp_scale    (1'b0),
      .bdsp_policy   (bdsp_policy),
      .bdsp_class    ({CLASS_W{1'b0}}),
      .bdsp_version  ({VER_W{1'b0}}),
      .bdsp_epoch    ({EPOCH_W{1'b0}}),
      .bxp_done_valid(bxp_done_valid),
      .bxp_done_tag  (bxp_done_tag),
      .bxp_done_bags (bxp_done_bags),
      .bxp_tag_busy  (bxp_tag_busy),
      .cq_cancel     (cq_cancel),
      .crd_req_valid (bxp_req_valid),
      .crd_req_ready (bxp_req_ready),
      .crd_req_addr  (bxp_req_addr),
      .crd_req_len   (bxp_req_len),
      .crd_req_id    (bxp_req_id),
      .crd_ret_valid (bxp_ret_valid),
      .crd_ret_id    (ret_id),
      .crd_ret_data  (ret_data),
      .crd_ret_resp  (ret_resp),
      .crd_ret_last  (ret_last),
      .bbg_valid     (bbg_valid),
      .bbg_ready     (bbg_ready),
      .bbg_tag       (bbg_tag),
      .bbg_ring      (bbg_ring),
      .bbg_addr      (bbg_addr),
      .bbg_dim       (bbg_dim),
      .btk_valid     (btk_valid),
      .btk_ready     (btk_ready),
      .btk_tag       (btk_tag),
      .btk_bag       (btk_bag),
      .btk_pos       (btk_pos),
      .btk_row       (btk_row),
      .btk_scale     (btk_scale),
      .btk_skip      (btk_skip),
      .btk_bag_last  (btk_bag_last),
      .btk_end       (btk_end),
      .btk_cut       (btk_cut),
      .ev_valid      (ev_valid[0]),
      .ev_ready      (ev_ready[0]),
      .ev_code       (ev_code[0+:ERR_CODE_W]),
      .ev_tag        (ev_tag[0+:TAG_W]),
      .ev_ring       (ev_ring[0+:TID_W]),
      .ev_bag        (ev_bag[0+:BAG_W]),
      .ev_pos        (ev_pos[0+:POS_W]),
      .ev_fault      (ev_fault[0]),
      .ev_zero       (ev_zero[0])
  );

  emb_bwd u_bwd (
      .clk          (clk),
      .rst_n        (rst_n),
      .bbg_valid    (bbg_valid),
      .bbg_ready    (bbg_ready),
      .bbg_tag      (bbg_tag),
      .bbg_ring     (bbg_ring),
      .bbg_addr     (bbg_addr),
      .bbg_dim      (bbg_dim),
      .btk_valid    (btk_valid),
      .btk_ready    (btk_ready),
      .btk_tag      (btk_tag),
      .btk_bag      (btk_bag),
      .btk_pos      (btk_pos),
      .btk_row      (btk_row),
      .btk_scale    (btk_scale),
      .btk_skip     (btk_skip),
      .btk_bag_last (btk_bag_last),
      .btk_end      (btk_end),
      .btk_cut      (btk_cut),
      .cq_cancel    (cq_cancel),
      .bwd_tag_busy (bwd_tag_busy),
      .crd_req_valid(bwd_req_valid),
      .crd_req_ready(bwd_req_ready),
      .crd_req_addr (bwd_req_addr),
      .crd_req_len  (bwd_req_len),
      .crd_req_id   (bwd_req_id),
      .crd_ret_valid(bwd_ret_valid),
      .crd_ret_id   (ret_id),
      .crd_ret_data (ret_data),
      .crd_ret_resp (ret_resp),
      .crd_ret_last (ret_last),
      .bop_valid    (bop_valid),
      .bop_ready    (bop_ready),
      .bop_head     (bop_head),
      .bop_tag      (bop_tag),
      .bop_row      (bop_row),
      .bop_bag      (bop_bag),
      .bop_pos      (bop_pos),
      .bop_sumsq    (bop_sumsq),
      .bop_data     (bop_data),
      .bop_last     (bop_last),
      .bop_end      (bop_end),
      .ev_valid     (ev_valid[1]),
      .ev_ready     (ev_ready[1]),
      .ev_code      (ev_code[ERR_CODE_W+:ERR_CODE_W]),
      .ev_tag       (ev_tag[TAG_W+:TAG_W]),
      .ev_ring      (ev_ring[TID_W+:TID_W]),
      .ev_bag       (ev_bag[BAG_W+:BAG_W]),
      .ev_pos       (ev_pos[POS_W+:POS_W]),
      .ev_fault     (ev_fault[1]),
      .ev_zero      (ev_zero[1])
  );

  // RUN STATE
  int seed;
  string build_name;
  int errors;
  int verbose;
  bwd_cfg cfg;
  bwd_job jobs_by_tag[NUM_TAGS];
  bwd_job all_jobs[$];
  longint cycle;
  longint last_progress;
  longint alloc_next;
  int err_beat_pending;  // gradient beat address (beats) that returns SLVERR, -1 for none
  bit stalled;  // a job hit the cycle watchdog, so the test stops at once
  longint err_beat_addr;

  `include "dv/unit/unit_verdict.svh"

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %s: %s (cycle %0d)", cfg.name, msg, cycle);
    $fflush();
  endtask

  // MEMORY
  int unsigned mem[longint];

  function automatic int unsigned mem_word(longint byte_addr);
    longint w = byte_addr >> 2;
    if (mem.exists(w)) return mem[w];
    return 32'hDEAD_0000 ^ 32'(w);
  endfunction

  function automatic longint alloc(longint bytes);
    longint a = alloc_next;
    alloc_next = alloc_next + ((bytes + 4095) / 4096) * 4096 + 4096 * $urandom_range(0, 1);
    return a;
  endfunction

  // CONTROL READ MODEL
  typedef struct {
    longint addr;
    int beats;
    int id;
    longint ready_at;
    int sent;
  } burst_t;
  burst_t bursts[$];

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      burst_t b;
      b.addr = longint'(req_addr);
      b.beats = int'(req_len) + 1;
      b.id = int'(req_id);
      b.ready_at = cycle + $urandom_range(cfg.lat_min, cfg.lat_max);
      b.sent = 0;
      bursts.push_back(b);
      if ((req_addr & 48'hFFF) + 48'((int'(req_len) + 1) * BEAT_BYTES) > 48'h1000)
        fail($sformatf("burst at %h crosses 4 KB", req_addr));
    end
  end

  task automatic drive_returns();
    int pick;
    int cand[$];
    ret_valid = 0;
    ret_last = 0;
    ret_resp = RESP_OKAY;
    if ($urandom_range(0, 99) < 10) return;
    cand.delete();
    foreach (bursts[i]) begin
      bit older = 0;
      for (int j = 0; j < i; j++) if (bursts[j].id == bursts[i].id) older = 1;
      if (!older && bursts[i].ready_at <= cycle) cand.push_back(i);
    end
    if (cand.size() == 0) return;
    pick = cand[$urandom_range(0, cand.size() - 1)];
    begin
      longint beat_addr = bursts[pick].addr + longint'(bursts[pick].sent * BEAT_BYTES);
      ret_valid = 1;
      ret_id = CTRL_ID_W'(bursts[pick].id);
      for (int w = 0; w < BEAT_BYTES / 4; w++) ret_data[w*32+:32] = mem_word(beat_addr + 4 * w);
      if (err_beat_pending != 0 && beat_addr == err_beat_addr) begin
        ret_resp = RESP_SLVERR;
        err_beat_pending = 0;
      end
      bursts[pick].sent++;
      ret_last = (bursts[pick].sent == bursts[pick].beats);
      if (verbose && ret_resp != RESP_OKAY) $display("error beat at %h id %0d", beat_addr, ret_id);
      if (ret_last) bursts.delete(pick);
    end
  endtask

  // RANDOM VALUES
  function automatic int unsigned rand_fp32();
    int r = $urandom_range(0, 999);
    if (r < cfg.special) begin
      case ($urandom_range(0, 5))
        0: return 32'h7FC0_0000 | $urandom_range(1, 255);
        1: return 32'h7F80_0000;
        2: return 32'h8000_0000;
        3: return $urandom_range(1, 32'h007F_FFFF);
        4: return 32'hFF80_0000;
        default: return 32'h0000_0000;
      endcase
    end
    return {1'($urandom_range(0, 1)), 8'($urandom_range(110, 140)), 23'($urandom())};
  endfunction

  // REFERENCE: TOKENS, SEGMENTS, COMBINED ROWS
  function automatic int unsigned grad_elem(bwd_job j, int bag, int e);
    return mem_word(j.grad_addr + longint'(bag) * j.grad_stride + 4 * e);
  endfunction

  function automatic int segcap(int dim);
    int k = (dim + LANES - 1) / LANES;
    int cap = STORE_WORDS / k;
    return (cap > SEGCAP_MAX) ? SEGCAP_MAX : cap;
  endfunction

  function automatic int unsigned row_sumsq(int unsigned data[$], int dim);
    int k = (dim + LANES - 1) / LANES;
    int unsigned total = 0;
    for (int c = 0; c < k; c++) begin
      int unsigned level[$];
      int unsigned chunk_sum;
      for (int e = 0; e < LANES; e++) begin
        int idx = c * LANES + e;
        int unsigned x = (idx < dim) ? data[idx] : 32'd0;
        level.push_back(bwd_mul(x, x));
      end
      while (level.size() > 1) begin
        int unsigned next[$];
        for (int p = 0; p < level.size(); p += 2) next.push_back(bwd_add(level[p], level[p+1]));
        level = next;
      end
      chunk_sum = level[0];
      total = (c == 0) ? chunk_sum : bwd_add(total, chunk_sum);
    end
    return total;
  endfunction

  task automatic reference(bwd_job j);
    int unsigned slot_of[int unsigned];
    bwd_row seg[$];
    int cap = segcap(j.dim);
    bit stop = 0;
    j.want.delete();
    j.exp_events.delete();
    j.cut = 0;
    j.exp_bags = j.nbags;
    for (int b = 0; b < j.nbags && !stop; b++) begin
      longint lo = j.offsets[b];
      longint hi = j.offsets[b+1];
      int unsigned scale;
      bit bad_lo = (j.idx64 != 0) ? (lo < 0 || lo >= 64'h1_0000_0000) : (lo[31] != 0);
      bit bad_hi = (j.idx64 != 0) ? (hi < 0 || hi >= 64'h1_0000_0000) : (hi[31] != 0);
      if (b == 0 && bad_lo) begin
        j.exp_events.push_back(ERR_BAD_OFFSETS);
        j.exp_events.push_back(0);
        j.exp_events.push_back(0);
        j.exp_events.push_back(1);
        j.cut = 1;
        j.exp_bags = 0;
        stop = 1;
        break;
      end
      if (bad_hi || hi < lo) begin
        j.exp_events.push_back(ERR_BAD_OFFSETS);
        j.exp_events.push_back(b);
        j.exp_events.push_back(0);
        j.exp_events.push_back(1);
        j.cut = 1;
        j.exp_bags = b;
        stop = 1;
        break;
      end
      scale = (j.pool == POOL_MEAN) ? bwd_recip(32'(hi - lo)) : 32'h3F80_0000;
      for (longint k = lo; k < hi; k++) begin
        longint idx = j.indices[k];
        bit oob = idx < 0 || idx >= longint'(j.rows);
        if (oob) begin
          j.exp_events.push_back(ERR_INDEX_RANGE);
          j.exp_events.push_back(b);
          j.exp_events.push_back(int'(k));
          j.exp_events.push_back(j.policy);
          if (j.policy == 1) begin
            j.cut = 1;
            j.exp_bags = b;
            stop = 1;
            break;
          end
          continue;
        end
        begin
          int unsigned s = (j.pool == POOL_WSUM) ? j.weights[k] : scale;
          int unsigned r = int'(idx[31:0]);
          bwd_row row;
          if (slot_of.exists(r)) begin
            row = seg[slot_of[r]];
            for (int e = 0; e < j.dim; e++)
              row.data[e] = bwd_add(row.data[e], bwd_mul(grad_elem(j, b, e), s));
          end else begin
            if (seg.size() == cap) begin
              foreach (seg[q]) j.want.push_back(seg[q]);
              seg.delete();
              slot_of.delete();
            end
            row = new();
            row.row = r;
            row.bag = b;
            row.pos = int'(k);
            for (int e = 0; e < j.dim; e++) row.data.push_back(bwd_mul(grad_elem(j, b, e), s));
            slot_of[r] = seg.size();
            seg.push_back(row);
          end
        end
      end
    end
    if (!j.cut) foreach (seg[q]) j.want.push_back(seg[q]);
    foreach (j.want[q]) j.want[q].sumsq = row_sumsq(j.want[q].data, j.dim);
  endtask

  // JOB GENERATION
  function automatic bwd_job make_job(int tag, int tokens_long);
    bwd_job j = new();
    int ntok;
    longint recent[$];
    j.tag = tag;
    j.cancel_delay = 0;
    j.dispatched_at = -1;
    j.dim = cfg.dims[$urandom_range(0, cfg.dims.size() - 1)];
    j.pool = $urandom_range(0, 2);
    j.idx64 = $urandom_range(0, 1);
    j.policy = cfg.policy;
    j.rows = (tokens_long > 0) ? 4000000 : cfg.rows;
    if (tokens_long > 0) begin
      j.nbags = tokens_long / 32;
    end else begin
      j.nbags = $urandom_range(0, cfg.max_bags);
    end
    j.offsets.delete();
    j.offsets.push_back($urandom_range(0, 5));
    for (int b = 0; b < j.nbags; b++) begin
      int len = (tokens_long > 0) ? 32 : $urandom_range(0, cfg.max_len);
      j.offsets.push_back(j.offsets[b] + len);
    end
    ntok = int'(j.offsets[j.nbags]);
    for (int k = 0; k < ntok; k++) begin
      longint idx;
      if (tokens_long > 0) begin
        if (recent.size() > 0 && $urandom_range(0, 99) < 30)
          idx = recent[$urandom_range(0, recent.size() - 1)];
        else idx = $urandom_range(0, 3999999);
        recent.push_back(idx);
        if (recent.size() > 64) void'(recent.pop_front());
      end else begin
        idx = $urandom_range(0, j.rows - 1);
      end
      if ($urandom_range(0, 999) < cfg.oob_pct) begin
        case ($urandom_range(0, 2))
          0: idx = longint'(j.rows) + $urandom_range(0, 3);
          1: idx = -1 - $urandom_range(0, 5);
          default: idx = (j.idx64 != 0) ? 64'h1_0000_0001 : longint'(j.rows);
        endcase
      end
      j.indices.push_back(idx);
      j.weights.push_back(rand_fp32());
    end
    if (cfg.bad_offsets != 0 && j.nbags > 0) begin
      int b = $urandom_range(0, j.nbags);
      case ($urandom_range(0, 1))
        0: j.offsets[b] = -5;
        default: if (b > 0) j.offsets[b] = j.offsets[b-1] - 1;
      endcase
    end
    return j;
  endfunction

  task automatic place_job(bwd_job j);
    int isize = (j.idx64 != 0) ? 8 : 4;
    int ntok = j.indices.size();
    j.off_addr = alloc((j.nbags + 1) * isize + 64) + isize * $urandom_range(0, 7);
    j.idx_addr = alloc(ntok * isize + 64) + isize * $urandom_range(0, 7);
    j.wgt_addr = alloc(ntok * 4 + 64) + 4 * $urandom_range(0, 7);
    j.grad_stride = ((4 * j.dim + 63) / 64) * 64 + 64 * $urandom_range(0, 1);
    j.grad_addr = alloc(longint'(j.nbags + 1) * j.grad_stride + 64) + 64 * $urandom_range(0, 3);
    for (int b = 0; b <= j.nbags; b++) begin
      longint a = j.off_addr + b * isize;
      mem[a>>2] = int'(j.offsets[b][31:0]);
      if (isize == 8) mem[(a>>2)+1] = int'(j.offsets[b][63:32]);
    end
    for (int k = 0; k < ntok; k++) begin
      longint a = j.idx_addr + k * isize;
      mem[a>>2] = int'(j.indices[k][31:0]);
      if (isize == 8) mem[(a>>2)+1] = int'(j.indices[k][63:32]);
      mem[(j.wgt_addr>>2)+k] = j.weights[k];
    end
    for (int b = 0; b < j.nbags; b++)
      for (int e = 0; e < j.dim; e++)
        mem[(j.grad_addr + longint'(b) * j.grad_stride + 4 * e) >> 2] = rand_fp32();
  endtask

  task automatic dispatch(bwd_job j);
    @(negedge clk);
    bdsp_cmd = '0;
    bdsp_cmd[CMD_OPCODE_LSB+:8] = OP_BWD;
    bdsp_cmd[CMD_FLAGS_LSB+FLAG_IDX64] = j.idx64[0];
    bdsp_cmd[CMD_FLAGS_LSB+FLAG_WEIGHTS] = (j.pool == POOL_WSUM);
    bdsp_cmd[CMD_MODE_LSB+:2] = 2'(j.pool);
    bdsp_cmd[CMD_NBAGS_LSB+:32] = 32'(j.nbags);
    bdsp_cmd[CMD_OFFS_LSB+:64] = 64'(j.off_addr);
    bdsp_cmd[CMD_IDX_LSB+:64] = 64'(j.idx_addr);
    bdsp_cmd[CMD_WGT_LSB+:64] = 64'(j.wgt_addr);
    bdsp_cmd[CMD_OUT_LSB+:64] = 64'(j.grad_addr);
    bdsp_cmd[CMD_OSTRIDE_LSB+:32] = j.grad_stride;
    bdsp_tag = TAG_W'(j.tag);
    bdsp_rows = j.rows;
    bdsp_dim = DIM_W'(j.dim);
    bdsp_policy = j.policy[0];
    bdsp_valid = 1;
    #1;
    while (!bdsp_ready && cycle - last_progress < STALL_LIMIT) @(negedge clk);
    @(posedge clk);
    j.dispatched_at = cycle;
    #1;
    bdsp_valid = 0;
  endtask

  // BACK-TO-BACK CANCELS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        bwd_job j;
        j = jobs_by_tag[t];
        if (j != null && j.cancel_delay > 0 && j.dispatched_at >= 0 &&
            cycle >= j.dispatched_at + j.cancel_delay)
          cq_cancel[t] = 1;
      end
    end
  end

  // OUTPUT MONITOR
  bwd_job cur_job;
  bwd_row cur_row;
  int cur_beat;
  longint data_beats;
  longint first_beat_cycle;
  longint last_beat_cycle;
  longint ev_seen[2][$];

  function automatic bwd_job job_of(int tag);
    return jobs_by_tag[tag];
  endfunction

  always @(posedge clk) begin
    if (rst_n && bop_valid && bop_ready) begin
      bwd_job j;
      j = job_of(int'(bop_tag));
      last_progress = cycle;
      if (j == null) fail($sformatf("bop item for idle tag %0d", bop_tag));
      else if (bop_end) begin
        if (!bop_last || bop_head) fail("job end item without last or with head");
        if (j.got_end) fail("second job end");
        j.got_end = 1;
        if (j.exact && j.got_rows != j.want.size())
          fail($sformatf("tag %0d: %0d rows, expected %0d", j.tag, j.got_rows, j.want.size()));
      end else if (bop_head) begin
        if (j.got_rows >= j.want.size()) fail($sformatf("tag %0d: extra row %0d", j.tag, bop_row));
        else begin
          cur_row = j.want[j.got_rows];
          if (bop_row != cur_row.row || bop_bag != cur_row.bag || bop_pos != cur_row.pos)
            fail($sformatf("tag %0d row %0d: got row %0d bag %0d pos %0d, expected %0d %0d %0d",
                           j.tag, j.got_rows, bop_row, bop_bag, bop_pos, cur_row.row, cur_row.bag,
                           cur_row.pos));
          if (bop_sumsq != cur_row.sumsq)
            fail($sformatf("tag %0d row %0d: sumsq %h expected %h", j.tag, cur_row.row, bop_sumsq,
                           cur_row.sumsq));
        end
        cur_beat = 0;
      end else begin
        if (data_beats == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        data_beats++;
        if (cur_row != null) begin
          for (int e = 0; e < ELEMS_BEAT; e++) begin
            int idx;
            idx = cur_beat * ELEMS_BEAT + e;
            if (idx < j.dim && bop_data[e*32+:32] != cur_row.data[idx])
              fail($sformatf("tag %0d row %0d element %0d: %h expected %h", j.tag, cur_row.row,
                             idx, bop_data[e*32+:32], cur_row.data[idx]));
          end
          if (bop_last != ((cur_beat + 1) * ELEMS_BEAT >= j.dim))
            fail($sformatf("tag %0d row %0d: last flag at beat %0d", j.tag, cur_row.row, cur_beat));
        end
        cur_beat++;
        if (bop_last) begin
          j.got_rows++;
          cur_row = null;
        end
      end
    end
    if (rst_n && bxp_done_valid) begin
      bwd_job j;
      j = job_of(int'(bxp_done_tag));
      if (j == null) fail("done for idle tag");
      else begin
        j.got_done = 1;
        j.done_bags = int'(bxp_done_bags);
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (rst_n && ev_valid[s] && ev_ready[s]) begin
        if (verbose) $display("event %0d: code %0d tag %0d bag %0d pos %0d fault %0d", s,
                              ev_code[s*ERR_CODE_W+:ERR_CODE_W], ev_tag[s*TAG_W+:TAG_W],
                              ev_bag[s*BAG_W+:BAG_W], ev_pos[s*POS_W+:POS_W], ev_fault[s]);
        ev_seen[s].push_back(longint'(ev_code[s*ERR_CODE_W+:ERR_CODE_W]));
        ev_seen[s].push_back(longint'(ev_bag[s*BAG_W+:BAG_W]));
        ev_seen[s].push_back(longint'(ev_pos[s*POS_W+:POS_W]));
        ev_seen[s].push_back(longint'(ev_fault[s]));
        ev_seen[s].push_back(longint'(ev_tag[s*TAG_W+:TAG_W]));
      end
    end
  end

  always @(posedge clk) begin
    if (verbose && u_bxp.or_rd_q)
      $display("offset elem %0d lo %h hi %h bad %0d lane %0d beat %h", u_bxp.u_offs.or_elem,
               u_bxp.u_offs.or_lo, u_bxp.u_offs.or_hi, u_bxp.u_offs.or_bad, u_bxp.u_offs.or_lane_q,
               u_bxp.or_beat);
    if (verbose && u_bxp.fw_en != 0)
      $display("write stream %b slot %0d", u_bxp.fw_en, u_bxp.fw_slot);
  end

  longint prof_drain, prof_emit, prof_wait_sq, prof_wait_ch, prof_fill_wait, prof_close_wait;
  always @(posedge clk) begin
    if (u_bwd.drain_busy) prof_drain++;
    if (bop_valid) prof_emit++;
    if (u_bwd.u_drain.busy && !u_bwd.u_drain.em_in_row && u_bwd.u_drain.em_row != u_bwd.u_drain.dr_count && !u_bwd.u_drain.sq_f_valid) prof_wait_sq++;
    if (u_bwd.u_drain.busy && u_bwd.u_drain.em_in_row && !u_bwd.u_drain.ch_f_valid) prof_wait_ch++;
    if (btk_valid && !btk_ready) prof_fill_wait++;
    if (u_bwd.close_pending && !u_bwd.other_half_free) prof_close_wait++;
  end

  // SCATTER IDLE BETWEEN JOBS
  // Counted from the end token of a job to the first chunk operation after a token of the next
  // job, so the tail of the earlier job's operations is not idle.
  int gap_armed;
  int gap_next_seen;
  int gap_count;
  int gap_total;
  int gap_max;
  int gap_boundaries;
  int gap_end_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_armed = 0;
      gap_next_seen = 0;
    end else begin
      if (gap_armed != 0 && !u_bwd.is_op) gap_count++;
      if (gap_armed != 0 && gap_next_seen != 0 && u_bwd.is_op) begin
        gap_total += gap_count;
        if (gap_count > gap_max) gap_max = gap_count;
        gap_boundaries++;
        gap_armed = 0;
      end
      if (btk_valid && btk_ready) begin
        if (btk_end) begin
          gap_armed = 1;
          gap_next_seen = 0;
          gap_count = 0;
          gap_end_tag = int'(btk_tag);
        end else if (gap_armed != 0 && int'(btk_tag) != gap_end_tag && !btk_skip) begin
          gap_next_seen = 1;
        end
      end
    end
  end

  // NEXT-JOB PATHS REACHED
  int next_cuts;
  int next_read_errors;
  int next_started;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_bxp.sl_live[!u_bxp.cur] && !u_bxp.sl_cut[!u_bxp.cur] && !u_bxp.sl_init[!u_bxp.cur] &&
          u_bxp.cq_cancel[u_bxp.sl_tag[!u_bxp.cur]])
        next_cuts++;
      if (u_bxp.fe_next_hold) next_read_errors++;
      if (u_bxp.u_offs.or_start && u_bxp.u_offs.or_next_slot != u_bxp.cur) next_started++;
    end
  end

  // BUSY COVERAGE OF THE HAND-OFF
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        bwd_job j;
        j = jobs_by_tag[t];
        if (j != null && !j.got_end && j.got_done && !bwd_tag_busy[t])
          fail($sformatf("tag %0d: no busy between done and job end", t));
      end
    end
  end

  // FORWARD INDEX READS BESIDE THE BACKWARD UNITS
  // Every requester gets one burst per turn, so a waiting forward read lets at most the two
  // backward requesters go first.
  int idx_wait_grants;
  int idx_wait_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      idx_wait_grants <= 0;
    end else if (idx_req_valid) begin
      if (idx_req_ready) begin
        if (idx_wait_grants > idx_wait_max) idx_wait_max = idx_wait_grants;
        idx_wait_grants <= 0;
      end else if ((bxp_req_valid && bxp_req_ready) || (bwd_req_valid && bwd_req_ready)) begin
        idx_wait_grants <= idx_wait_grants + 1;
      end
    end
  end

  `include "dv/unit/bwd/crd_arb_order.svh"

  // A burst that waited for ready was decided in an earlier cycle.
  bit arb_waited;

  always @(posedge clk) begin
    if (!rst_n) begin
      arb_order_reset();
      arb_waited = 0;
    end else if (req_valid) begin
      automatic bit [3:0] waiting = {bwd_req_valid, bxp_req_valid, idx_req_valid, 1'b0};
      automatic bit [3:0] served = {bwd_req_ready, bxp_req_ready, idx_req_ready, cq_req_ready};
      if (req_ready) begin
        automatic int want = arb_order_want(waiting);
        if (!arb_waited && !served[want])
          fail($sformatf("arbiter served %b, the order after %0d gives %0d", served, arb_last,
                         want));
        arb_order_serve(waiting, served);
      end
      arb_waited = !req_ready;
    end
  end

  // Draws only in the tests that use these reads, so the other tests keep their stimulus.
  always @(posedge clk) begin
    if (!rst_n) idx_req_valid <= 0;
    else if (idx_req_valid && idx_req_ready) idx_req_valid <= 0;
    else if (!idx_req_valid && cfg.fwd_reads != 0) begin
      if ($urandom_range(0, 999) < cfg.fwd_reads) idx_req_valid <= 1;
    end
  end

  // DRIVERS
  always @(negedge clk) begin
    cycle++;
    if (verbose && cycle % 20000 == 0) begin
      $display("cycle %0d bdsp %0d/%0d live %0d cut %0d ended %0d btk %0d/%0d end %0d bbg %0d/%0d bop %0d/%0d wkbag %0d have %0d bq %0d rc %0d oract %0d ore %0d fb %0d",
               cycle, bdsp_valid, bdsp_ready, u_bxp.job_live, u_bxp.job_cut, u_bxp.job_ended,
               btk_valid, btk_ready, btk_end, bbg_valid, bbg_ready, bop_valid, bop_ready,
               u_bxp.wk_bag, u_bxp.u_walk.wk_have, u_bxp.bq_level, u_bxp.rc_count,
               u_bxp.u_offs.or_active, u_bxp.u_offs.or_elem, u_bxp.fetch_busy);
      $display("  ixhave %0d ixfirst %h ixlast %h ibeat %h wbeat %h ixv %h wtv %h init %b next1 %h next2 %h wtlast %h p0 %0d lim %0d",
               u_bxp.ix_have_q, u_bxp.ix_first_q[u_bxp.cur], u_bxp.ix_last_q[u_bxp.cur],
               u_bxp.wk_ibeat, u_bxp.wk_wbeat, u_bxp.u_walk.ix_valid, u_bxp.u_walk.wt_valid,
               u_bxp.u_fetch.fch_init, u_bxp.u_fetch.fch_next[1], u_bxp.u_fetch.fch_next[2],
               u_bxp.wt_last_q[u_bxp.cur], u_bxp.sl_p0[u_bxp.cur], u_bxp.sl_limit[u_bxp.cur]);
      $fflush();
    end
    bop_ready = ($urandom_range(0, 99) < cfg.ready_pct);
    req_ready = ($urandom_range(0, 99) < cfg.req_ready_pct);
    ev_ready[0] = ($urandom_range(0, 99) < cfg.ev_ready_pct);
    ev_ready[1] = ($urandom_range(0, 99) < cfg.ev_ready_pct);
    if (rst_n) drive_returns();
    else ret_valid = 0;
  end

  // TEST SEQUENCE
  task automatic reset_dut();
    rst_n = 0;
    bdsp_valid = 0;
    cq_cancel = '0;
    bursts.delete();
    repeat (5) @(posedge clk);
    #1 rst_n = 1;
    @(posedge clk);
  endtask

  task automatic wait_job(bwd_job j);
    last_progress = cycle;
    while (!(j.got_done && j.got_end) && cycle - last_progress < STALL_LIMIT) begin
      @(posedge clk);
      if (bxp_done_valid || (btk_valid && btk_ready) || (bop_valid && bop_ready)) last_progress = cycle;
    end
    if (!(j.got_done && j.got_end)) begin
      fail($sformatf("tag %0d: watchdog, done %0d end %0d rows %0d/%0d", j.tag, j.got_done,
                     j.got_end, j.got_rows, j.want.size()));
      stalled = 1;
    end
  endtask

  task automatic check_events(bwd_job j, int source_events[$]);
    // source 0 events of the job, compared in order
    int n = 0;
    for (int q = 0; q + 4 < ev_seen[0].size(); q += 5) begin
      if (ev_seen[0][q+4] != j.tag) continue;
      if (4 * n + 3 >= source_events.size()) begin
        fail($sformatf("tag %0d: extra expander event code %0d", j.tag, ev_seen[0][q]));
      end else if (ev_seen[0][q] != source_events[4*n] || ev_seen[0][q+1] != source_events[4*n+1] ||
                   ev_seen[0][q+2] != source_events[4*n+2] ||
                   ev_seen[0][q+3] != source_events[4*n+3]) begin
        fail($sformatf("tag %0d event %0d: code %0d bag %0d pos %0d fault %0d, expected %0d %0d %0d %0d",
                       j.tag, n, ev_seen[0][q], ev_seen[0][q+1], ev_seen[0][q+2], ev_seen[0][q+3],
                       source_events[4*n], source_events[4*n+1], source_events[4*n+2],
                       source_events[4*n+3]));
      end
      n++;
    end
    if (4 * n != source_events.size())
      fail($sformatf("tag %0d: %0d expander events, expected %0d", j.tag, n,
                     source_events.size() / 4));
  endtask

  task automatic run_back_to_back(int first_tag);
    bwd_job batch[$];
    for (int n = 0; n < cfg.jobs; n++) begin
      bwd_job j = make_job((first_tag + n) % NUM_TAGS, cfg.long_tokens);
      jobs_by_tag[j.tag] = j;
      place_job(j);
      reference(j);
      j.exact = 1;
      j.ctrl_error = 0;
      if (cfg.b2b_ctrl_error != 0 && n == 1 && j.nbags > 0) begin
        err_beat_addr = j.off_addr & ~longint'(BEAT_BYTES - 1);
        err_beat_pending = 1;
        j.ctrl_error = 1;
        j.exact = 0;
      end
      if ($urandom_range(0, 99) < cfg.b2b_cancel_pct) begin
        j.cancel_delay = $urandom_range(1, cfg.cancel_at);
        j.exact = 0;
      end
      batch.push_back(j);
    end
    fork
      foreach (batch[q]) dispatch(batch[q]);
    join_none
    foreach (batch[q]) begin
      wait_job(batch[q]);
      if (stalled) break;
      if (batch[q].exact) begin
        if (batch[q].got_done && batch[q].done_bags != batch[q].exp_bags)
          fail($sformatf("tag %0d: done bags %0d expected %0d", batch[q].tag, batch[q].done_bags,
                         batch[q].exp_bags));
        check_events(batch[q], batch[q].exp_events);
      end
      if (batch[q].ctrl_error) begin
        int found = 0;
        for (int e = 0; e + 4 < ev_seen[0].size(); e += 5)
          if (ev_seen[0][e+4] == batch[q].tag && ev_seen[0][e] == ERR_CTRL_SLVERR &&
              ev_seen[0][e+3] == 1)
            found++;
        if (found != 1) fail($sformatf("tag %0d: %0d offset read error events", batch[q].tag, found));
      end
    end
    repeat (3) @(posedge clk);
    if (bxp_tag_busy != 0 || bwd_tag_busy != 0) fail("busy after the jobs ended");
    cq_cancel = '0;
    foreach (batch[q]) begin
      jobs_by_tag[batch[q].tag] = null;
      all_jobs.push_back(batch[q]);
    end
  endtask

  // DIRECTED JOBS
  function automatic bwd_job fixed_job(int tag, int idx64, longint offsets[$], int idx_lo,
                                       int idx_hi);
    bwd_job j = new();
    longint ntok = 0;
    j.tag = tag;
    j.cancel_delay = 0;
    j.dispatched_at = -1;
    j.dim = 4;
    j.pool = POOL_SUM;
    j.idx64 = idx64;
    j.policy = 0;
    j.rows = cfg.rows;
    j.nbags = offsets.size() - 1;
    j.offsets = offsets;
    foreach (offsets[b]) if (offsets[b] > ntok) ntok = offsets[b];
    for (longint k = 0; k < ntok; k++) begin
      j.indices.push_back(longint'($urandom_range(idx_lo, idx_hi)));
      j.weights.push_back(rand_fp32());
    end
    return j;
  endfunction

  // Places the offsets and indices again at the given addresses, after place_job.
  task automatic move_job(bwd_job j, longint off_addr, longint idx_addr);
    int isize = (j.idx64 != 0) ? 8 : 4;
    j.off_addr = off_addr;
    j.idx_addr = idx_addr;
    for (int b = 0; b <= j.nbags; b++) begin
      longint a = off_addr + b * isize;
      mem[a>>2] = int'(j.offsets[b][31:0]);
      if (isize == 8) mem[(a>>2)+1] = int'(j.offsets[b][63:32]);
    end
    foreach (j.indices[k]) begin
      longint a = idx_addr + k * isize;
      mem[a>>2] = int'(j.indices[k][31:0]);
      if (isize == 8) mem[(a>>2)+1] = int'(j.indices[k][63:32]);
    end
  endtask

  // Slot reuse: jobs alternate between the two slots, and the job in slot 1 stops on a bad
  // offset in mid-beat after reading part of an index beat. The next job in slot 1 has its
  // first offset and index beats at the same buffer places, and the slow memory returns them
  // long after the job becomes current, so a beat left valid from the earlier job is read.
  // Offset wrap: one job of empty bags, with one index every 128 bags, whose INT64 offsets pass
  // through the 16-beat offset buffer three times. The token of each index waits for its
  // gradient row while the buffer fills, and the 16 beats after it take the reader 256 cycles,
  // less than the 300 to 600 of the memory, so the reader then waits on the refill.
  task automatic run_directed();
    bwd_job batch[$];
    longint offs[$];
    if (cfg.offset_wrap != 0) begin
      offs.push_back(2);
      for (int b = 0; b < 400; b++) offs.push_back(offs[b] + ((b % 128 == 127) ? 1 : 0));
      batch.push_back(fixed_job(0, 1, offs, 0, cfg.rows - 1));
    end else begin
      offs = {0, 3, 6};
      batch.push_back(fixed_job(0, 0, offs, 0, cfg.rows - 1));
      offs = {0, 2, -5, 1};
      batch.push_back(fixed_job(1, 0, offs, 0, cfg.rows / 2 - 1));
      offs = {0};
      batch.push_back(fixed_job(2, 0, offs, 0, cfg.rows - 1));
      offs = {1, 4};
      batch.push_back(fixed_job(3, 0, offs, cfg.rows / 2, cfg.rows - 1));
    end
    foreach (batch[q]) begin
      place_job(batch[q]);
      jobs_by_tag[batch[q].tag] = batch[q];
    end
    if (cfg.slot_reuse != 0) begin
      longint off_base = alloc(2 * 16 * BEAT_BYTES);
      longint idx_base = alloc(2 * 32 * BEAT_BYTES);
      move_job(batch[1], off_base, idx_base);
      move_job(batch[3], off_base + 16 * BEAT_BYTES, idx_base + 32 * BEAT_BYTES);
    end
    foreach (batch[q]) begin
      reference(batch[q]);
      batch[q].exact = 1;
      batch[q].ctrl_error = 0;
    end
    fork
      foreach (batch[q]) dispatch(batch[q]);
    join_none
    foreach (batch[q]) begin
      wait_job(batch[q]);
      if (stalled) break;
      if (batch[q].got_done && batch[q].done_bags != batch[q].exp_bags)
        fail($sformatf("tag %0d: done bags %0d expected %0d", batch[q].tag, batch[q].done_bags,
                       batch[q].exp_bags));
      check_events(batch[q], batch[q].exp_events);
    end
    repeat (3) @(posedge clk);
    if (bxp_tag_busy != 0 || bwd_tag_busy != 0) fail("busy after the jobs ended");
    foreach (batch[q]) begin
      jobs_by_tag[batch[q].tag] = null;
      all_jobs.push_back(batch[q]);
    end
  endtask

  task automatic run_test();
    longint start_cycle;
    int next_tag = 0;
    if (!test_selected(cfg.name)) return;
    errors = 0;
    data_beats = 0;
    idx_wait_max = 0;
    gap_total = 0;
    next_cuts = 0;
    next_read_errors = 0;
    next_started = 0;
    gap_max = 0;
    gap_boundaries = 0;
    ev_seen[0].delete();
    ev_seen[1].delete();
    mem.delete();
    alloc_next = 64'h1_0000_0000;
    err_beat_pending = 0;
    stalled = 0;
    reset_dut();
    start_cycle = cycle;
    if (cfg.slot_reuse != 0 || cfg.offset_wrap != 0) run_directed();
    else if (cfg.back_to_back != 0) run_back_to_back(next_tag);
    else
    for (int n = 0; n < cfg.jobs; n++) begin
      bwd_job j = make_job(next_tag, cfg.long_tokens);
      jobs_by_tag[next_tag] = j;
      next_tag = (next_tag + 1) % NUM_TAGS;
      place_job(j);
      reference(j);
      j.exact = 1;
      if (cfg.grad_error != 0 && j.nbags > 0) begin
        int b = $urandom_range(0, j.nbags - 1);
        err_beat_addr = (j.grad_addr + longint'(b) * j.grad_stride) & ~longint'(BEAT_BYTES - 1);
        err_beat_pending = (j.offsets[b+1] > j.offsets[b]) ? 1 : 0;
        if (err_beat_pending != 0) j.exact = 0;
      end
      if (cfg.cancel_at != 0) j.exact = 0;
      if (verbose) begin
        $display("job tag %0d dim %0d pool %0d idx64 %0d bags %0d tokens %0d rows %0d", j.tag, j.dim,
                 j.pool, j.idx64, j.nbags, j.indices.size(), j.want.size());
        $fflush();
      end
      dispatch(j);
      if (cfg.cancel_at != 0) begin
        fork
          begin
            automatic int t = j.tag;
            repeat ($urandom_range(1, cfg.cancel_at)) @(posedge clk);
            cq_cancel[t] = 1;
          end
        join_none
      end
      if (cfg.reset_mid != 0 && n % 2 == 0) begin
        repeat ($urandom_range(20, 600)) @(posedge clk);
        reset_dut();
        if (bxp_tag_busy != 0 || bwd_tag_busy != 0 || bop_valid || btk_valid)
          fail("state left after reset");
        jobs_by_tag[j.tag] = null;
        continue;
      end
      wait_job(j);
      if (stalled) break;
      if (j.got_done && j.exact && j.done_bags != j.exp_bags)
        fail($sformatf("tag %0d: done bags %0d expected %0d", j.tag, j.done_bags, j.exp_bags));
      if (j.exact) check_events(j, j.exp_events);
      if (cfg.grad_error != 0 && !j.exact) begin
        int found = 0;
        for (int q = 0; q + 4 < ev_seen[1].size(); q += 5)
          if (ev_seen[1][q+4] == j.tag && ev_seen[1][q] == ERR_CTRL_SLVERR && ev_seen[1][q+3] == 1)
            found++;
        if (found != 1) fail($sformatf("tag %0d: %0d gradient error events", j.tag, found));
      end
      repeat (3) @(posedge clk);
      if (bxp_tag_busy != 0 || bwd_tag_busy != 0) fail("busy after the job ended");
      cq_cancel = '0;
      jobs_by_tag[j.tag] = null;
      all_jobs.push_back(j);
    end
    if (cfg.check_rate != 0) begin
      real rate = real'(data_beats) / real'(cycle - start_cycle);
      real steady = real'(data_beats) / real'(last_beat_cycle - first_beat_cycle + 1);
      if (verbose) $display("drain %0d emit %0d wait_sq %0d wait_ch %0d btk_stall %0d close_wait %0d", prof_drain, prof_emit, prof_wait_sq, prof_wait_ch, prof_fill_wait, prof_close_wait);
      $display("METRIC bwd_beats_per_cycle test=%s build=%s value=%0.3f target=0.6", cfg.name,
               build_name, rate);
      $display("METRIC bwd_beats_per_cycle_first_to_last test=%s build=%s value=%0.3f", cfg.name,
               build_name, steady);
      if (rate < 0.6) fail($sformatf("row beats per cycle %0.3f below 0.6", rate));
    end
    if (cfg.check_rate != 0 && cfg.back_to_back != 0)
      $display("METRIC bwd_scatter_idle_between_jobs test=%s build=%s boundaries=%0d total=%0d max=%0d",
               cfg.name, build_name, gap_boundaries, gap_total, gap_max);
    if (cfg.back_to_back != 0)
      $display("METRIC bwd_next_job_paths test=%s build=%s offsets_ahead=%0d cancels=%0d read_errors=%0d",
               cfg.name, build_name, next_started, next_cuts, next_read_errors);
    if (cfg.fwd_reads != 0) begin
      $display("METRIC crd_idx_wait_grants test=%s build=%s max=%0d limit=2", cfg.name, build_name,
               idx_wait_max);
      if (idx_wait_max > 2) fail($sformatf("forward read waited for %0d other bursts", idx_wait_max));
    end
    test_verdict(cfg.name, build_name, seed, errors, $sformatf("cycles=%0d", cycle - start_cycle));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    read_test_args();
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    build_name = (LANES == 32) ? "large" : "small";
    cfg = new("init");
    rst_n = 0;
    bdsp_valid = 0;
    cq_cancel = '0;
    ret_valid = 0;

    cfg = new("bwd_basic");
    run_test();

    cfg = new("bwd_segments");
    cfg.jobs = 4;
    cfg.dims = '{4, 128, 1024};
    cfg.max_bags = 40;
    cfg.max_len = 24;
    cfg.rows = 700;
    run_test();

    cfg = new("bwd_zero_policy");
    cfg.oob_pct = 100;
    run_test();

    cfg = new("bwd_fault_policy");
    cfg.oob_pct = 30;
    cfg.policy = 1;
    run_test();

    cfg = new("bwd_bad_offsets");
    cfg.bad_offsets = 1;
    cfg.jobs = 8;
    run_test();

    cfg = new("bwd_grad_error");
    cfg.grad_error = 1;
    cfg.jobs = 6;
    run_test();

    cfg = new("bwd_cancel");
    cfg.cancel_at = 300;
    cfg.jobs = 6;
    cfg.max_bags = 30;
    run_test();

    cfg = new("bwd_reset");
    cfg.reset_mid = 1;
    cfg.jobs = 8;
    cfg.max_bags = 30;
    run_test();

    cfg = new("bwd_throughput");
    cfg.jobs = 1;
    cfg.dims = '{128};
    cfg.long_tokens = 3200;
    cfg.lat_min = 150;
    cfg.lat_max = 400;
    cfg.ready_pct = 100;
    cfg.special = 0;
    cfg.check_rate = 1;
    run_test();

    cfg = new("bwd_arb_share");
    cfg.jobs = 4;
    cfg.max_bags = 30;
    cfg.req_ready_pct = 30;
    cfg.fwd_reads = 300;
    cfg.back_to_back = 1;
    run_test();

    cfg = new("bwd_throughput_jobs");
    cfg.jobs = 4;
    cfg.dims = '{128};
    cfg.long_tokens = 2048;
    cfg.lat_min = 150;
    cfg.lat_max = 400;
    cfg.ready_pct = 100;
    cfg.special = 0;
    cfg.check_rate = 1;
    cfg.back_to_back = 1;
    cfg.fwd_reads = 60;
    run_test();

    cfg = new("bwd_b2b_fault_policy");
    cfg.jobs = 8;
    cfg.max_bags = 30;
    cfg.oob_pct = 20;
    cfg.policy = 1;
    cfg.back_to_back = 1;
    run_test();

    cfg = new("bwd_b2b_bad_offsets");
    cfg.jobs = 8;
    cfg.max_bags = 30;
    cfg.bad_offsets = 1;
    cfg.back_to_back = 1;
    run_test();

    cfg = new("bwd_b2b_cancel");
    cfg.jobs = 10;
    cfg.max_bags = 30;
    cfg.cancel_at = 600;
    cfg.b2b_cancel_pct = 50;
    cfg.back_to_back = 1;
    run_test();

    cfg = new("bwd_b2b_ctrl_error");
    cfg.jobs = 4;
    cfg.max_bags = 30;
    cfg.back_to_back = 1;
    cfg.b2b_ctrl_error = 1;
    run_test();

    cfg = new("bxp_slot_reuse");
    cfg.slot_reuse = 1;
    cfg.lat_min = 150;
    cfg.lat_max = 400;
    run_test();

    cfg = new("bxp_offset_wrap");
    cfg.offset_wrap = 1;
    cfg.lat_min = 300;
    cfg.lat_max = 600;
    cfg.ready_pct = 100;
    run_test();

    $display("%0d passed, %0d failed, %0d known", tests_passed, tests_failed, tests_known);
    if (tests_known > 0) $display("known issues failing:%s", known_text);
    if (tests_failed > 0 || tests_passed + tests_known == 0) $fatal(1, "backward unit test failed");
    $finish;
  end

endmodule
