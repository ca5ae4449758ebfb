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
      wire [TAG_W-1:0] row_tag = emb_tb.dut.g_slice[p].u_slice.u_rd.iss_tag;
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
      end
    end
  end

endmodule

bind emb_tb emb_beside_mon u_beside_mon ();
