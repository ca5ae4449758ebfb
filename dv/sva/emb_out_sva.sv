// Bound checkers for the output unit and its write engines.
module emb_out_sva #(
    parameter int PORTS  = 4,
    parameter int PORT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_done,
    input logic               res_valid,
    input logic               res_ready,
    input logic [        6:0] res_words,
    input logic [       12:0] res_bytes,
    input logic [        3:0] res_tag,
    input logic               res_mem,
    input logic [       47:0] res_mem_addr,
    input logic               res_first,
    input logic [       31:0] res_bag_number,
    input logic [        8:0] res_addr,
    input logic [        8:0] res_tail_q,
    input logic [        9:0] res_free_q,
    input logic               ow_s1_valid,
    input logic [        8:0] ow_s1_addr,
    input logic [      511:0] present_q,
    input logic               hd_issue,
    input logic               hd_bypass,
    input logic               hd_last,
    input logic [        8:0] rd_ptr_q,
    input logic               bq_rd_pending_q,
    input logic               pf_in_ready,
    input logic               st_push,
    input logic               st_in_ready,
    input logic               s2_valid_q,
    input logic               s2_stream_q,
    input logic               s2_rec_q,
    input logic [ PORT_W-1:0] s2_port_q,
    input logic               cpl_valid,
    input logic               cpl_ready,
    input logic               ev_valid,
    input logic               ev_ready,
    input logic [        3:0] ev_tag,
    input logic [       31:0] ev_bag,
    input logic               m_axis_tvalid,
    input logic               m_axis_tready,
    input logic               m_axis_tlast,
    input logic [       63:0] m_axis_tkeep,
    input logic [        7:0] m_axis_tuser,
    input logic [      511:0] m_axis_tdata,
    input logic [        2:0] m_axis_tid,
    input logic [  PORTS-1:0] ow_valid,
    input logic [  PORTS-1:0] ow_ready,
    input logic [  PORTS-1:0] ow_last,
    input logic [PORTS*9-1:0] ow_addr,
    input logic [  PORTS-1:0] wr_w_in_ready,
    input logic [  PORTS-1:0] m_axi_awvalid,
    input logic [  PORTS-1:0] m_axi_wvalid,
    input logic [  PORTS-1:0] m_axi_bready,
    input logic [      159:0] live_q,
    input logic [      159:0] live_next
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INITIALIZATION
  a_quiet_before_init :
  assert property (!init_done |-> !m_axis_tvalid && !(|m_axi_awvalid) && !(|m_axi_wvalid)
      && !(|m_axi_bready) && !res_ready && !cpl_ready);

  // RESERVATIONS
  a_res_stable :
  assert property (res_valid && !res_ready |=> res_valid && $stable(
      {res_words, res_bytes, res_tag, res_mem, res_mem_addr}
  ));
  a_res_words :
  assert property (res_valid |-> res_words >= 1 && res_words <= 64
      && res_words == 7'((res_bytes + 13'd63) >> 6) && res_bytes >= 8 && res_bytes <= 4096);
  a_res_align :
  assert property (res_valid && res_mem |-> res_mem_addr[5:0] == 6'd0);
  a_res_addr :
  assert property (res_addr == res_tail_q);
  a_free_range :
  assert property (res_free_q <= 10'd512);

  // Words reserved and not yet read
  logic [511:0] reserved;
  logic [511:0] last_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      if (res_valid && res_ready) begin
        for (int i = 0; i < 64; i++) begin
          if (i < res_words) reserved[9'(res_tail_q+i)] <= 1'b1;
        end
      end
      if (hd_issue) reserved[rd_ptr_q] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (ow_valid[p] && ow_ready[p]) last_shadow[ow_addr[p*9+:9]] <= ow_last[p];
    end
  end

  // WORD WRITES
  a_ow_one :
  assert property ($onehot0(ow_ready));
  a_ow_grant :
  assert property ((ow_ready & ~ow_valid) == '0);
  a_write_free :
  assert property (ow_s1_valid |-> !present_q[ow_s1_addr]);
  a_write_reserved :
  assert property (ow_s1_valid |-> reserved[ow_s1_addr]);
  a_read_present :
  assert property (hd_issue && !hd_bypass |-> present_q[rd_ptr_q]);
  a_last_word :
  assert property (hd_issue && !hd_bypass |-> last_shadow[rd_ptr_q] == hd_last);

  // Head cut-through: the word taken in this cycle is the one the head waits on
  a_bypass_word :
  assert property (hd_bypass |-> hd_issue && !present_q[rd_ptr_q] && reserved[rd_ptr_q]
      && (|(ow_valid & ow_ready)) && ((|(ow_ready & ow_last)) == hd_last));
  generate
    for (genvar p = 0; p < PORTS; p++) begin : g_bypass
      a_bypass_addr :
      assert property (hd_bypass && ow_ready[p] |-> ow_addr[p*9+:9] == rd_ptr_q);
    end
  endgenerate
  a_no_overlap :
  assert property (res_valid && res_ready |-> !reserved[res_tail_q]);

  generate
    for (genvar p = 0; p < PORTS; p++) begin : g_ow
      a_ow_stable :
      assert property (ow_valid[p] && !ow_ready[p] |=> ow_valid[p] && $stable(ow_addr[p*9+:9]));
    end
  endgenerate

  // INTERNAL QUEUES
  a_prefetch_room :
  assert property (bq_rd_pending_q |-> pf_in_ready);
  a_stream_room :
  assert property (st_push |-> st_in_ready);
  a_record_alone :
  assert property (s2_rec_q |-> !(s2_valid_q && !s2_stream_q && s2_port_q == '0));

  generate
    for (genvar p = 0; p < PORTS; p++) begin : g_wroom
      a_w_room :
      assert property ((s2_valid_q && !s2_stream_q && s2_port_q == PORT_W'(p)) || (p == 0 && s2_rec_q)
          |-> wr_w_in_ready[p]);
    end
  endgenerate

  // TAG COUNTERS
  generate
    for (genvar t = 0; t < 16; t++) begin : g_live
      a_no_underflow :
      assert property (live_q[t*10+:10] == 10'd0 |-> live_next[t*10+:10] <= 10'd1);
      a_no_overflow :
      assert property (live_q[t*10+:10] != 10'h3FF);
    end
  endgenerate

  // STREAM
  a_stream_stable :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tuser}
  ));
  a_keep_full :
  assert property (m_axis_tvalid && !m_axis_tlast |-> &m_axis_tkeep);
  a_keep_low :
  assert property (m_axis_tvalid |-> ((m_axis_tkeep + 64'd1) & m_axis_tkeep) == 64'd0 && m_axis_tkeep[0]);

  logic st_in_bag;
  logic [6:0] st_prev_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_in_bag <= 1'b0;
      st_prev_user <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      st_in_bag <= !m_axis_tlast;
      st_prev_user <= m_axis_tuser[6:0];
    end
  end

  a_first_flag :
  assert property (m_axis_tvalid |-> m_axis_tuser[7] == !st_in_bag);
  a_bag_user :
  assert property (m_axis_tvalid && st_in_bag |-> m_axis_tuser[6:0] == st_prev_user);

  // BAG NUMBERS
  // Bags reserved by the job that holds each tag, counted from its first bag.
  logic [15:0] job_open;
  logic [31:0] job_bags[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open <= '0;
      for (int t = 0; t < 16; t++) job_bags[t] <= '0;
    end else if (res_valid && res_ready) begin
      job_open[res_tag] <= 1'b1;
      job_bags[res_tag] <= res_first ? 32'd1 : job_bags[res_tag] + 32'd1;
    end
  end

  a_res_job_open :
  assert property (res_valid && !res_first |-> job_open[res_tag]);
  a_bag_number :
  assert property (res_valid && res_ready |-> res_bag_number == (res_first ? 32'd0 : job_bags[res_tag]));
  a_ev_bag_reserved :
  assert property (ev_valid |-> job_open[ev_tag] && ev_bag < job_bags[ev_tag]);

  // EVENTS AND RECORDS
  a_ev_hold :
  assert property (ev_valid && !ev_ready |=> ev_valid);
  a_cpl_hold :
  assert property (cpl_valid && !cpl_ready |=> cpl_valid);

endmodule

// Write engine of one port.
module emb_out_wr_sva #(
    parameter int HAS_RECORDS = 1,
    parameter int BEAT_BYTES  = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [ 7:0] m_axi_awid,
    input logic [47:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_wlast,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [ 7:0] m_axi_bid,
    input logic        bag_push,
    input logic [47:0] bag_addr,
    input logic [ 7:0] bag_beats_a,
    input logic [ 7:0] bag_beats_b,
    input logic [ 3:0] bag_tag,
    input logic        rec_push,
    input logic [47:0] rec_addr,
    input logic        aw_in_ready,
    input logic        trk_in_ready,
    input logic        wait_in_ready,
    input logic        bag_range_in_ready,
    input logic        bag_err_in_ready,
    input logic        rtrk_in_ready,
    input logic        w_push,
    input logic        w_in_ready,
    input logic        b_valid_q,
    input logic [ 1:0] b_kind_q,
    input logic        trk_valid,
    input logic        wait_valid,
    input logic        trk_final,
    input logic        bag_range_valid,
    input logic        bag_range_pop,
    input logic        bag_err_valid,
    input logic        rtrk_valid,
    input logic        otrk_valid,
    input logic        ev_push_bag,
    input logic        ev_in_ready,
    input logic        ev_valid,
    input logic        ev_ready,
    input logic        winv_valid,
    input logic [47:0] winv_addr,
    input logic [12:0] winv_bytes,
    input logic        winv_done,
    input logic [ 5:0] out_bags_q,
    input logic        bag_done,
    input logic [ 3:0] bag_done_tag,
    input logic        cpl_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PUSHES
  a_bag_room :
  assert property (bag_push |-> aw_in_ready && trk_in_ready && wait_in_ready && bag_range_in_ready);
  a_rec_room :
  assert property (rec_push |-> aw_in_ready && rtrk_in_ready && HAS_RECORDS != 0);
  a_push_one :
  assert property (!(bag_push && rec_push));
  a_w_room :
  assert property (w_push |-> w_in_ready);
  a_ev_room :
  assert property (ev_push_bag |-> ev_in_ready);
  a_err_room :
  assert property (trk_final |-> bag_err_in_ready);

  // AXI HANDSHAKES
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid);
  a_aw_page :
  assert property (m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * BEAT_BYTES <= 4096);
  a_aw_align :
  assert property (m_axi_awvalid |-> (m_axi_awaddr & 48'(BEAT_BYTES - 1)) == 48'd0);
  a_aw_id :
  assert property (m_axi_awvalid |-> m_axi_awid <= 8'd2);
  a_b_id :
  assert property (m_axi_bvalid && m_axi_bready |-> m_axi_bid == 8'd0 || m_axi_bid == 8'd2 ||
                   (HAS_RECORDS != 0 && m_axi_bid == 8'd1));
  a_bag_resp :
  assert property (b_valid_q && b_kind_q == 2'd0 |-> wait_valid);
  a_rec_resp :
  assert property (b_valid_q && b_kind_q == 2'd1 |-> rtrk_valid);
  a_opt_resp :
  assert property (b_valid_q && b_kind_q == 2'd2 |-> otrk_valid);
  a_ev_hold :
  assert property (ev_valid && !ev_ready |=> ev_valid);

  // TRACKING QUEUES
  a_range_answered :
  assert property (bag_range_pop |-> bag_range_valid);
  a_release_tracked :
  assert property (bag_done |-> trk_valid && bag_err_valid);

  // INVALIDATION REQUESTS
  a_winv_stable :
  assert property (winv_valid && !winv_done |=> winv_valid && $stable({winv_addr, winv_bytes}));
  a_winv_done :
  assert property (winv_done |-> winv_valid);
  a_winv_size :
  assert property (winv_valid |-> winv_bytes != 13'd0 && winv_bytes <= 13'd4096);
  a_winv_align :
  assert property (winv_valid |-> (winv_addr & 48'(BEAT_BYTES - 1)) == 48'd0);
  c_winv_joined :
  cover property (winv_done && out_bags_q >= 6'd2);
  c_winv_back :
  cover property (winv_done ##1 winv_valid);

  // Write data follows the bursts in order
  int unsigned aw_lengths [$];
  int unsigned w_lengths  [$];
  int unsigned beat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      beat_count <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_lengths.push_back(32'(m_axi_awlen) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_lengths.push_back(beat_count + 1);
          beat_count <= 0;
        end else begin
          beat_count <= beat_count + 1;
        end
      end
      if (aw_lengths.size() != 0 && w_lengths.size() != 0) begin
        a_burst_beats : assert (aw_lengths[0] == w_lengths[0]);
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
    end
  end

  // DONE ONLY AFTER A COVERING INVALIDATION
  // A bag or record is answered at its last response on the AXI port. It may be
  // counted done only after a request presented later than that response, and
  // holding every byte of its bursts, has completed.
  longint unsigned cycle;
  longint unsigned req_start;
  logic            winv_was_valid;
  logic            winv_was_done;
  longint unsigned bag_sent_addr    [$];
  longint unsigned bag_sent_end     [$];
  int unsigned     bag_sent_bursts  [$];
  int unsigned     bag_sent_tag     [$];
  int unsigned     bag_seen;
  longint unsigned bag_answer_addr  [$];
  longint unsigned bag_answer_end   [$];
  longint unsigned bag_answer_cycle [$];
  int unsigned     bag_answer_tag   [$];
  bit              bag_answer_cover [$];
  longint unsigned rec_sent_addr    [$];
  longint unsigned rec_answer_addr  [$];
  longint unsigned rec_answer_cycle [$];
  bit              rec_answer_cover [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      req_start = 0;
      winv_was_valid = 1'b0;
      winv_was_done = 1'b0;
      bag_seen = 0;
      bag_sent_addr.delete();
      bag_sent_end.delete();
      bag_sent_bursts.delete();
      bag_sent_tag.delete();
      bag_answer_addr.delete();
      bag_answer_end.delete();
      bag_answer_cycle.delete();
      bag_answer_tag.delete();
      bag_answer_cover.delete();
      rec_sent_addr.delete();
      rec_answer_addr.delete();
      rec_answer_cycle.delete();
      rec_answer_cover.delete();
    end else begin
      cycle = cycle + 1;

      // request presented, then completed
      if (winv_valid && (!winv_was_valid || winv_was_done)) req_start = cycle;
      if (winv_valid && winv_done) begin
        for (int i = 0; i < bag_answer_addr.size(); i++) begin
          if (bag_answer_cycle[i] < req_start && bag_answer_addr[i] >= 64'(winv_addr)
              && bag_answer_end[i] <= 64'(winv_addr) + 64'(winv_bytes)) begin
            bag_answer_cover[i] = 1'b1;
          end
        end
        for (int i = 0; i < rec_answer_addr.size(); i++) begin
          if (rec_answer_cycle[i] < req_start && rec_answer_addr[i] >= 64'(winv_addr)
              && rec_answer_addr[i] + 64'(BEAT_BYTES) <= 64'(winv_addr) + 64'(winv_bytes)) begin
            rec_answer_cover[i] = 1'b1;
          end
        end
      end
      winv_was_valid = winv_valid;
      winv_was_done = winv_done;

      // releases
      if (bag_done) begin
        a_bag_done_answered : assert (bag_answer_addr.size() != 0);
        if (bag_answer_addr.size() != 0) begin
          a_bag_done_covered : assert (bag_answer_cover[0]);
          a_bag_done_tag : assert (bag_answer_tag[0] == 32'(bag_done_tag));
          void'(bag_answer_addr.pop_front());
          void'(bag_answer_end.pop_front());
          void'(bag_answer_cycle.pop_front());
          void'(bag_answer_tag.pop_front());
          void'(bag_answer_cover.pop_front());
        end
      end
      if (cpl_done) begin
        a_cpl_done_answered : assert (rec_answer_addr.size() != 0);
        if (rec_answer_addr.size() != 0) begin
          a_cpl_done_covered : assert (rec_answer_cover[0]);
          void'(rec_answer_addr.pop_front());
          void'(rec_answer_cycle.pop_front());
          void'(rec_answer_cover.pop_front());
        end
      end

      // responses
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 8'd0 && bag_sent_addr.size() != 0) begin
        bag_seen = bag_seen + 1;
        if (bag_seen == bag_sent_bursts[0]) begin
          bag_answer_addr.push_back(bag_sent_addr.pop_front());
          bag_answer_end.push_back(bag_sent_end.pop_front());
          bag_answer_tag.push_back(bag_sent_tag.pop_front());
          bag_answer_cycle.push_back(cycle);
          bag_answer_cover.push_back(1'b0);
          void'(bag_sent_bursts.pop_front());
          bag_seen = 0;
        end
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 8'd1 && rec_sent_addr.size() != 0) begin
        rec_answer_addr.push_back(rec_sent_addr.pop_front());
        rec_answer_cycle.push_back(cycle);
        rec_answer_cover.push_back(1'b0);
      end

      // pushes
      if (bag_push) begin
        bag_sent_addr.push_back(64'(bag_addr));
        bag_sent_end.push_back(64'(bag_addr) + (64'(bag_beats_a) + 64'(bag_beats_b)) * BEAT_BYTES);
        bag_sent_bursts.push_back(bag_beats_b != 8'd0 ? 2 : 1);
        bag_sent_tag.push_back(32'(bag_tag));
      end
      if (rec_push) rec_sent_addr.push_back(64'(rec_addr));
    end
  end

endmodule

bind emb_out emb_out_sva #(
    .PORTS (NUM_PORTS),
    .PORT_W(PORT_W)
) u_out_sva (.*);
bind emb_out_wr emb_out_wr_sva #(
    .HAS_RECORDS(HAS_RECORDS),
    .BEAT_BYTES (BEAT_BYTES)
) u_wr_sva (.*);
