// Read share and forward issue stalls over the two windows of the forward-beside-backward test.
module emb_beside_mon;

  `include "emb_defs.vh"

  localparam SOURCES = 7;
  localparam SRC_FWD_ROW = 0;
  localparam SRC_OPT = 1;
  localparam SRC_CMD = 2;
  localparam SRC_FWD_OFFS = 3;
  localparam SRC_FWD_IDX = 4;  // index and weight bursts
  localparam SRC_BXP = 5;
  localparam SRC_GRAD = 6;

  localparam STALLS = 9;
  localparam ST_ISSUE = 0;
  localparam ST_NO_JOB = 1;
  localparam ST_NO_BAG = 2;
  localparam ST_IDX_GRANT = 3;
  localparam ST_IDX_CREDIT = 4;
  localparam ST_IDX_FLIGHT = 5;
  localparam ST_SLICE_ROB = 6;
  localparam ST_SLICE_OTHER = 7;
  localparam ST_PICK = 8;

  string source_name[SOURCES] = '{"fwd_row", "opt", "cmd", "fwd_offs", "fwd_idx", "bxp", "grad"};
  string stall_name[STALLS] = '{"issue", "no_job", "no_bag", "idx_grant", "idx_credit",
                                "idx_flight", "slice_rob", "slice_other", "pick"};

  bit active;
  int warm;
  int window;
  string test_name;

  initial begin
    active = 0;
    warm = 4000;
    window = 20000;
    if ($value$plusargs("test=%s", test_name)) active = (test_name == "bwd_beside_fwd");
    void'($value$plusargs("tp_warm=%d", warm));
    void'($value$plusargs("tp_window=%d", window));
  end

  // WINDOWS
  // The steady window follows the start of forward traffic and the beside window the start of
  // backward traffic, each after the test's warm-up.
  longint phase_start[2] = '{-1, -1};
  bit fwd_seen, bwd_seen;
  int phase;

  always @(posedge emb_tb.clk) begin
    if (active && emb_tb.tp_running && !fwd_seen) begin
      fwd_seen <= 1;
      phase_start[0] <= emb_tb.cycle + warm;
    end
    if (active && emb_tb.bwd_feed_run && !bwd_seen) begin
      bwd_seen <= 1;
      phase_start[1] <= emb_tb.cycle + warm;
    end
  end

  always @(*) begin
    phase = -1;
    for (int w = 0; w < 2; w++)
      if (phase_start[w] >= 0 && emb_tb.cycle >= phase_start[w] &&
          emb_tb.cycle < phase_start[w] + window)
        phase = w;
  end

  // SOURCE OF EVERY READ ID
  bit tag_bwd[NUM_TAGS];
  int id_source[NUM_PORTS][NUM_IDS];
  longint beats[2][NUM_PORTS][SOURCES];
  longint fwd_rob_sum[2][NUM_PORTS];
  longint opt_rob_sum[2][NUM_PORTS];

  always @(posedge emb_tb.clk) begin
    if (emb_tb.dut.bdsp_valid && emb_tb.dut.bdsp_ready) tag_bwd[emb_tb.dut.bdsp_tag] <= 1;
    if (emb_tb.dut.dsp_valid && emb_tb.dut.dsp_ready) tag_bwd[emb_tb.dut.dsp_tag] <= 0;
  end

  function automatic int control_source(input int id);
    int control = id - CTRL_ID_BASE;
    if (control < CQ_CTRL_IDS) return SRC_CMD;
    if (control < 16) return SRC_FWD_OFFS;
    if (control < BXP_CTRL_ID_BASE) return SRC_FWD_IDX;
    if (control < BWD_CTRL_ID_BASE) return SRC_BXP;
    return SRC_GRAD;
  endfunction

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p++) begin : g_port
      wire row_take = emb_tb.dut.g_slice[p].u_slice.u_rd.row_take;
      wire [AXI_ID_W-1:0] row_id = emb_tb.dut.g_slice[p].u_slice.u_rd.fid_head;
      wire [TAG_W-1:0] row_tag = emb_tb.dut.g_slice[p].u_slice.u_rd.head_tag;
      wire r_take = emb_tb.dut.m_axi_rvalid[p] && emb_tb.dut.m_axi_rready[p];
      wire [AXI_ID_W-1:0] r_id = emb_tb.dut.m_axi_rid[p*AXI_ID_W+:AXI_ID_W];
      wire [ROB_ADDR_W:0] rob_free = emb_tb.dut.g_slice[p].u_slice.u_rd.rob_free_beats;
      wire [ROB_ADDR_W:0] rob_opt = emb_tb.dut.g_slice[p].u_slice.u_rd.rd_opt_beats_q;

      always @(posedge emb_tb.clk) begin
        if (row_take) id_source[p][row_id] <= tag_bwd[row_tag] ? SRC_OPT : SRC_FWD_ROW;
        if (phase >= 0) begin
          if (r_take)
            beats[phase][p][(p == 0 && r_id >= CTRL_ID_BASE) ? control_source(r_id)
                                                             : id_source[p][r_id]]++;
          fwd_rob_sum[phase][p] += ROB_BEATS - rob_free - rob_opt;
          opt_rob_sum[phase][p] += rob_opt;
        end
      end
    end
  endgenerate

  // BURST TIMES
  // Every row entry of the ROB is followed from allocation to release, and every burst from its
  // AR handshake to its last R beat. A row is counted in the window it is released in, and a
  // control burst in the window of its last beat. The due cycle of a burst is the memory model's
  // own, so due to first beat is the wait for the R channel.
  localparam TIMES = 8;
  localparam TM_ALLOC_HEAD = 0;  // allocation to the head of the issue queue
  localparam TM_HEAD_AR = 1;  // issue queue head to AR handshake
  localparam TM_AR_DUE = 2;  // latency drawn by the memory model
  localparam TM_DUE_FIRST = 3;  // due to first R beat
  localparam TM_FIRST_LAST = 4;
  localparam TM_LAST_REL = 5;  // last R beat to release by the ROB
  localparam TM_RESIDENCE = 6;  // allocation to release, per beat
  localparam TM_AR_FIRST = 7;

  localparam HEAD_STATES = 6;
  localparam HD_IDLE = 0;
  localparam HD_TAKE = 1;
  localparam HD_NO_ID = 2;
  localparam HD_CTRL_WON = 3;
  localparam HD_AR_BUSY = 4;
  localparam HD_OTHER = 5;

  localparam ROB_STATES = 7;
  localparam RB_EMPTY = 0;
  localparam RB_WAIT_FWD = 1;
  localparam RB_WAIT_OPT = 2;
  localparam RB_OUT_FULL = 3;
  localparam RB_DEQ_BLOCK = 4;
  localparam RB_DELIVER = 5;
  localparam RB_OTHER = 6;

  string time_name[TIMES] = '{"alloc_head", "head_ar", "ar_due", "due_first", "first_last",
                              "last_rel", "residence", "ar_first"};
  string head_name[HEAD_STATES] = '{"idle", "take", "no_id", "ctrl_won", "ar_busy", "other"};
  string rob_name[ROB_STATES] = '{"empty", "wait_fwd", "wait_opt", "out_full", "deq_block",
                                  "deliver", "other"};

  longint burst_count[2][NUM_PORTS][SOURCES];
  longint burst_beats[2][NUM_PORTS][SOURCES];
  longint row_hits[2][NUM_PORTS][SOURCES];
  longint time_sum[2][NUM_PORTS][SOURCES][TIMES];
  longint head_cycles[2][NUM_PORTS][2][HEAD_STATES];
  longint rob_cycles[2][NUM_PORTS][ROB_STATES];
  longint due_bursts_sum[2][NUM_PORTS];
  longint due_beats_sum[2][NUM_PORTS];
  longint due_fwd_beats_sum[2][NUM_PORTS];
  longint flight_fwd_sum[2][NUM_PORTS];
  longint flight_other_sum[2][NUM_PORTS];
  longint ctrl_wait[2][5];

  generate
    for (p = 0; p < NUM_PORTS; p++) begin : g_burst
      localparam ENTRIES = 512;
      longint row_alloc[ENTRIES];
      int row_src[ENTRIES];
      longint row_head[ENTRIES];
      longint row_ar[ENTRIES];
      longint row_due[ENTRIES];
      longint row_first[ENTRIES];
      longint row_last[ENTRIES];
      int id_row[NUM_IDS];
      longint id_ar[NUM_IDS];
      longint id_due[NUM_IDS];
      longint id_first[NUM_IDS];
      longint due_next[NUM_IDS];
      int due_bursts, due_beats, due_fwd_beats;

      wire alloc = emb_tb.dut.g_slice[p].u_slice.u_rd.alc_valid &&
          emb_tb.dut.g_slice[p].u_slice.u_rd.alc_first;
      wire alloc_row_kind = emb_tb.dut.g_slice[p].u_slice.u_rd.alc_opt ||
          (emb_tb.dut.g_slice[p].u_slice.u_rd.alc_kind == KIND_ROW);
      wire alloc_opt = emb_tb.dut.g_slice[p].u_slice.u_rd.alc_opt;
      wire [15:0] alloc_row = 16'(emb_tb.dut.g_slice[p].u_slice.u_rob.alc_row);
      wire iss_head = emb_tb.dut.g_slice[p].u_slice.u_rd.head_valid &&
          !emb_tb.dut.g_slice[p].u_slice.u_rd.head_cancel;
      wire [15:0] iss_row = 16'(emb_tb.dut.g_slice[p].u_slice.u_rd.head_row);
      wire row_take = emb_tb.dut.g_slice[p].u_slice.u_rd.row_take;
      wire crd_take = emb_tb.dut.g_slice[p].u_slice.u_rd.crd_take;
      wire fid_valid = emb_tb.dut.g_slice[p].u_slice.u_rd.fid_valid;
      wire ar_free = emb_tb.dut.g_slice[p].u_slice.u_rd.ar_free;
      wire [AXI_ID_W-1:0] fid_head = emb_tb.dut.g_slice[p].u_slice.u_rd.fid_head;
      wire ar_take = emb_tb.dut.m_axi_arvalid[p] && emb_tb.dut.m_axi_arready[p];
      wire [AXI_ID_W-1:0] ar_id = emb_tb.dut.m_axi_arid[p*AXI_ID_W+:AXI_ID_W];
      wire r_take = emb_tb.dut.m_axi_rvalid[p] && emb_tb.dut.m_axi_rready[p];
      wire r_last = emb_tb.dut.m_axi_rlast[p];
      wire [AXI_ID_W-1:0] r_id = emb_tb.dut.m_axi_rid[p*AXI_ID_W+:AXI_ID_W];
      wire release_row = emb_tb.dut.g_slice[p].u_slice.u_rob.rob_pop;
      wire release_data = emb_tb.dut.g_slice[p].u_slice.u_rob.rel_row ||
          emb_tb.dut.g_slice[p].u_slice.u_rob.rel_opt;
      wire [15:0] release_entry = 16'(emb_tb.dut.g_slice[p].u_slice.u_rob.head_row);
      wire [15:0] release_beats = 16'(emb_tb.dut.g_slice[p].u_slice.u_rob.rel_beats);
      wire rob_head_valid = emb_tb.dut.g_slice[p].u_slice.u_rob.head_valid;
      wire rob_head_row = emb_tb.dut.g_slice[p].u_slice.u_rob.head_is_row;
      wire rob_head_done = emb_tb.dut.g_slice[p].u_slice.u_rob.head_done;
      wire rob_head_opt = emb_tb.dut.g_slice[p].u_slice.u_rob.head_opt;
      wire rob_seq_space = emb_tb.dut.g_slice[p].u_slice.u_rob.seq_space;
      wire rob_rd_block = emb_tb.dut.g_slice[p].u_slice.u_rob.rd_block;
      wire rob_emit = emb_tb.dut.g_slice[p].u_slice.u_rob.emit_read ||
          emb_tb.dut.g_slice[p].u_slice.u_rob.emit_token;

      function automatic bit is_ctrl(input int id);
        return p == 0 && id >= CTRL_ID_BASE;
      endfunction

      // The beat on the R channel is the memory model's current slot from the cycle it is
      // presented, so its due cycle is sampled between clock edges.
      always @(negedge emb_tb.clk) begin
        int s;
        s = emb_tb.g_mem[p].u_mem.current;
        if (emb_tb.dut.m_axi_rvalid[p] && s >= 0 && emb_tb.g_mem[p].u_mem.slot_beat[s] == 0)
          due_next[r_id] = emb_tb.g_mem[p].u_mem.slot_due[s];
        due_bursts = 0;
        due_beats = 0;
        due_fwd_beats = 0;
        if (phase >= 0) begin
          for (int i = 0; i < emb_tb.g_mem[p].u_mem.busy_count; i++) begin
            int b, left, id;
            b = emb_tb.g_mem[p].u_mem.busy_list[i];
            id = int'(emb_tb.g_mem[p].u_mem.slot_id[b]);
            if (emb_tb.g_mem[p].u_mem.slot_due[b] <= emb_tb.cycle) begin
              left = int'(emb_tb.g_mem[p].u_mem.slot_len[b]) + 1 -
                     int'(emb_tb.g_mem[p].u_mem.slot_beat[b]);
              due_bursts++;
              due_beats += left;
              if (!is_ctrl(id) && id_source[p][id] == SRC_FWD_ROW) due_fwd_beats += left;
            end else if (!is_ctrl(id) && id_source[p][id] == SRC_FWD_ROW) begin
              flight_fwd_sum[phase][p]++;
            end else begin
              flight_other_sum[phase][p]++;
            end
          end
          due_bursts_sum[phase][p] += due_bursts;
          due_beats_sum[phase][p] += due_beats;
          due_fwd_beats_sum[phase][p] += due_fwd_beats;
        end
      end

      initial begin
        for (int i = 0; i < ENTRIES; i++) row_alloc[i] = -1;
        for (int i = 0; i < NUM_IDS; i++) id_ar[i] = -1;
      end

      always @(posedge emb_tb.clk) begin
        longint now;
        now = emb_tb.cycle;

        // release
        if (release_row) begin
          int e, k;
          e = int'(release_entry);
          k = row_src[e];
          if (phase >= 0 && release_data && row_alloc[e] >= 0) begin
            if (row_ar[e] >= 0 && row_last[e] >= 0) begin
              burst_count[phase][p][k]++;
              time_sum[phase][p][k][TM_ALLOC_HEAD] += row_head[e] - row_alloc[e];
              time_sum[phase][p][k][TM_HEAD_AR] += row_ar[e] - row_head[e];
              time_sum[phase][p][k][TM_AR_DUE] += row_due[e] - row_ar[e];
              time_sum[phase][p][k][TM_DUE_FIRST] += row_first[e] - row_due[e];
              time_sum[phase][p][k][TM_AR_FIRST] += row_first[e] - row_ar[e];
              time_sum[phase][p][k][TM_FIRST_LAST] += row_last[e] - row_first[e];
              time_sum[phase][p][k][TM_LAST_REL] += now - row_last[e];
            end else begin
              row_hits[phase][p][k]++;
            end
            burst_beats[phase][p][k] += release_beats;
            time_sum[phase][p][k][TM_RESIDENCE] += longint'(release_beats) * (now - row_alloc[e]);
          end
          row_alloc[e] = -1;
        end

        // allocation
        if (alloc) begin
          int e;
          e = int'(alloc_row);
          row_alloc[e] = alloc_row_kind ? now : -1;
          row_src[e] = alloc_opt ? SRC_OPT : SRC_FWD_ROW;
          row_head[e] = -1;
          row_ar[e] = -1;
          row_due[e] = -1;
          row_first[e] = -1;
          row_last[e] = -1;
        end

        // issue queue head
        if (iss_head && row_head[iss_row] < 0) row_head[iss_row] = now;
        if (phase >= 0) begin
          int state, k;
          k = (iss_head && row_src[iss_row] == SRC_OPT) ? 1 : 0;
          if (!iss_head) state = HD_IDLE;
          else if (row_take) state = HD_TAKE;
          else if (!fid_valid) state = HD_NO_ID;
          else if (!ar_free) state = HD_AR_BUSY;
          else if (crd_take) state = HD_CTRL_WON;
          else state = HD_OTHER;
          head_cycles[phase][p][k][state]++;
        end
        if (row_take) id_row[fid_head] = int'(iss_row);

        // AR handshake
        if (ar_take) begin
          id_ar[ar_id] = now;
          if (!is_ctrl(ar_id) && row_ar[id_row[ar_id]] < 0) row_ar[id_row[ar_id]] = now;
        end

        // R beats
        if (r_take) begin
          if (id_first[r_id] < id_ar[r_id]) begin
            id_first[r_id] = now;
            id_due[r_id] = due_next[r_id];
          end
          if (is_ctrl(r_id)) begin
            if (r_last && phase >= 0 && id_ar[r_id] >= 0) begin
              int k;
              k = control_source(r_id);
              burst_count[phase][p][k]++;
              time_sum[phase][p][k][TM_AR_DUE] += id_due[r_id] - id_ar[r_id];
              time_sum[phase][p][k][TM_DUE_FIRST] += id_first[r_id] - id_due[r_id];
              time_sum[phase][p][k][TM_AR_FIRST] += id_first[r_id] - id_ar[r_id];
              time_sum[phase][p][k][TM_FIRST_LAST] += now - id_first[r_id];
            end
          end else begin
            int e;
            e = id_row[r_id];
            if (row_first[e] < 0) begin
              row_first[e] = now;
              row_due[e] = due_next[r_id];
            end
            if (r_last) row_last[e] = now;
          end
          if (r_last) id_ar[r_id] = -1;
        end

        // ROB head
        if (phase >= 0) begin
          int state;
          if (!rob_head_valid) state = RB_EMPTY;
          else if (rob_emit) state = RB_DELIVER;
          else if (rob_head_row && !rob_head_done) state = rob_head_opt ? RB_WAIT_OPT : RB_WAIT_FWD;
          else if (!rob_seq_space) state = RB_OUT_FULL;
          else if (rob_rd_block) state = RB_DEQ_BLOCK;
          else state = RB_OTHER;
          rob_cycles[phase][p][state]++;
        end
      end
    end
  endgenerate

  // CONTROL READ REQUESTS WAITING FOR A GRANT
  always @(posedge emb_tb.clk) begin
    if (phase >= 0) begin
      if (emb_tb.dut.cq_crd_req_valid && !emb_tb.dut.cq_crd_req_ready) ctrl_wait[phase][0]++;
      if (emb_tb.dut.idx_crd_req_valid && !emb_tb.dut.idx_crd_req_ready) ctrl_wait[phase][1]++;
      if (emb_tb.dut.bxp_crd_req_valid && !emb_tb.dut.bxp_crd_req_ready) ctrl_wait[phase][2]++;
      if (emb_tb.dut.bwd_crd_req_valid && !emb_tb.dut.bwd_crd_req_ready) ctrl_wait[phase][3]++;
      if (emb_tb.dut.crd_req_valid && !emb_tb.dut.crd_req_ready) ctrl_wait[phase][4]++;
    end
  end

  // FORWARD ISSUE STALLS
  // One reason per cycle, the first that applies in this order.
  wire [IDX_LANES-1:0] issue = emb_tb.dut.u_idx.u_bag.s0_valid;
  wire [IDX_JOBS-1:0] job_live = emb_tb.dut.u_idx.job_live;
  wire [IDX_BAGS-1:0] ent_need = emb_tb.dut.u_idx.u_bag.ent_need;
  wire [IDX_BAGS-1:0] ent_ready = emb_tb.dut.u_idx.u_bag.ent_ready;
  wire [NUM_PORTS-1:0] cand_ok = emb_tb.dut.u_idx.u_bag.cand_ok;
  wire [NUM_PORTS-1:0] row_credit = emb_tb.dut.u_idx.u_bag.row_credit;
  wire idx_req = emb_tb.dut.idx_crd_req_valid;
  wire idx_grant = emb_tb.dut.idx_crd_req_ready;
  wire idx_held = |(emb_tb.dut.u_idx.u_fetch.cid_busy & ~emb_tb.dut.u_idx.u_fetch.cid_done);
  longint stalls[2][STALLS];
  longint idx_wait[2];
  longint bwd_req[2];
  longint fwd_head_wait[2];
  wire [NUM_PORTS-1:0] rob_short;

  generate
    for (p = 0; p < NUM_PORTS; p++) begin : g_rob
      assign rob_short[p] = emb_tb.dut.g_slice[p].u_slice.u_rd.tok_valid &&
          !emb_tb.dut.g_slice[p].u_slice.u_rd.alc_beats_ok;
    end
  endgenerate

  function automatic int stall_reason();
    if (|issue) return ST_ISSUE;
    if (job_live == '0) return ST_NO_JOB;
    if (ent_need == '0) return ST_NO_BAG;
    if ((ent_need & ent_ready) == '0) begin
      if (idx_req && !idx_grant) return ST_IDX_GRANT;
      if (idx_held) return ST_IDX_FLIGHT;
      return ST_IDX_CREDIT;
    end
    if ((cand_ok & ~row_credit) != '0) return (|(cand_ok & ~row_credit & rob_short)) ? ST_SLICE_ROB
                                                                                     : ST_SLICE_OTHER;
    return ST_PICK;
  endfunction

  wire [NUM_RINGS-1:0] head_valid = emb_tb.dut.u_ctl.u_cq.head_valid;
  wire [NUM_RINGS-1:0] head_bwd = emb_tb.dut.u_ctl.u_cq.head_bwd;

  always @(posedge emb_tb.clk) begin
    if (phase >= 0) begin
      stalls[phase][stall_reason()]++;
      if (idx_req && !idx_grant) idx_wait[phase]++;
      if (emb_tb.dut.bxp_crd_req_valid || emb_tb.dut.bwd_crd_req_valid) bwd_req[phase]++;
      if (emb_tb.dut.dsp_ready && !emb_tb.dut.dsp_valid && |(head_valid & ~head_bwd))
        fwd_head_wait[phase]++;
    end
  end

  // REPORT
  final begin
    string line;
    string label;
    if (active) begin
      for (int w = 0; w < 2; w++) begin
        label = (w == 0) ? "steady" : "beside";
        for (int q = 0; q < NUM_PORTS; q++) begin
          line = $sformatf("METRIC beside_rbeats_%s_p%0d", label, q);
          for (int k = 0; k < SOURCES; k++)
            line = {line, $sformatf(" %s=%0.4f", source_name[k], real'(beats[w][q][k]) / window)};
          line = {line, $sformatf(" rob_fwd=%0.1f rob_opt=%0.1f", real'(fwd_rob_sum[w][q]) / window,
                                  real'(opt_rob_sum[w][q]) / window)};
          $display("%s", line);
        end
        line = $sformatf("METRIC beside_issue_%s", label);
        for (int k = 0; k < STALLS; k++)
          line = {line, $sformatf(" %s=%0.4f", stall_name[k], real'(stalls[w][k]) / window)};
        line = {line, $sformatf(" idx_wait_grant=%0.4f bwd_crd_req=%0.4f fwd_head_wait=%0.4f",
                                real'(idx_wait[w]) / window, real'(bwd_req[w]) / window,
                                real'(fwd_head_wait[w]) / window)};
        $display("%s", line);
        for (int q = 0; q < NUM_PORTS; q++) begin
          for (int k = 0; k < SOURCES; k++) begin
            if (burst_count[w][q][k] == 0 && row_hits[w][q][k] == 0) continue;
            line = $sformatf("METRIC beside_burst_%s_p%0d_%s n=%0d hits=%0d", label, q, source_name[k],
                             burst_count[w][q][k], row_hits[w][q][k]);
            for (int t = 0; t < TIMES; t++) begin
              if (t == TM_RESIDENCE)
                line = {line, $sformatf(" %s=%0.1f", time_name[t], burst_beats[w][q][k] == 0 ? 0.0 :
                                        real'(time_sum[w][q][k][t]) / real'(burst_beats[w][q][k]))};
              else
                line = {line, $sformatf(" %s=%0.1f", time_name[t], burst_count[w][q][k] == 0 ? 0.0 :
                                        real'(time_sum[w][q][k][t]) / real'(burst_count[w][q][k]))};
            end
            $display("%s", line);
          end
          for (int k = 0; k < 2; k++) begin
            line = $sformatf("METRIC beside_isshead_%s_p%0d_%s", label, q, k ? "opt" : "fwd");
            for (int t = 0; t < HEAD_STATES; t++)
              line = {line, $sformatf(" %s=%0.4f", head_name[t], real'(head_cycles[w][q][k][t]) / window)};
            $display("%s", line);
          end
          line = $sformatf("METRIC beside_robhead_%s_p%0d", label, q);
          for (int t = 0; t < ROB_STATES; t++)
            line = {line, $sformatf(" %s=%0.4f", rob_name[t], real'(rob_cycles[w][q][t]) / window)};
          $display("%s", line);
          $display("METRIC beside_mem_%s_p%0d due_bursts=%0.2f due_beats=%0.2f due_fwd_beats=%0.2f flight_fwd=%0.2f flight_other=%0.2f",
                   label, q, real'(due_bursts_sum[w][q]) / window, real'(due_beats_sum[w][q]) / window,
                   real'(due_fwd_beats_sum[w][q]) / window, real'(flight_fwd_sum[w][q]) / window,
                   real'(flight_other_sum[w][q]) / window);
        end
        $display("METRIC beside_ctrl_wait_%s cq=%0.4f idx=%0.4f bxp=%0.4f bwd=%0.4f port=%0.4f", label,
                 real'(ctrl_wait[w][0]) / window, real'(ctrl_wait[w][1]) / window,
                 real'(ctrl_wait[w][2]) / window, real'(ctrl_wait[w][3]) / window,
                 real'(ctrl_wait[w][4]) / window);
      end
    end
  end

endmodule

bind emb_tb emb_beside_mon u_beside_mon ();
