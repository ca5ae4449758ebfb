module emb_axi_mem #(
    parameter int PORT   = 0,
    parameter int DATA_W = 512
) (
    input  logic                clk,
    input  logic                rst_n,
    input  longint              cycle,

    // KNOBS
    input  int                  lat_min,
    input  int                  lat_max,
    input  int                  r_stall_pct,
    input  int                  ar_bp_pct,
    input  int                  aw_bp_pct,
    input  int                  w_bp_pct,
    input  int                  interleave_pct,
    input  int                  err_burst,          // row burst N after arming, 0 off
    input  int                  err_beat,
    input  int                  err_resp,
    input  int                  wr_apply_gap,       // 0: beats land at W, else one beat per N cycles
    input  int                  ar_hold_len,        // 0 off, else ARREADY low for len/2 to len cycles
    input  int                  ar_hold_gap,        // open cycles between holds, gap/2 to gap

    // READ
    input  logic [7:0]          arid,
    input  logic [47:0]         araddr,
    input  logic [7:0]          arlen,
    input  logic [2:0]          arsize,
    input  logic [1:0]          arburst,
    input  logic                arvalid,
    output logic                arready,
    output logic [7:0]          rid,
    output logic [DATA_W-1:0]   rdata,
    output logic [1:0]          rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready,

    // WRITE
    input  logic [7:0]          awid,
    input  logic [47:0]         awaddr,
    input  logic [7:0]          awlen,
    input  logic                awvalid,
    output logic                awready,
    input  logic [DATA_W-1:0]   wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [7:0]          bid,
    output logic [1:0]          bresp,
    output logic                bvalid,
    input  logic                bready,

    // COUNTERS
    output longint              row_beats,
    output longint              ctrl_beats,
    output int                  outstanding,
    input  longint              range_lo,           // row bursts counted in [range_lo, range_hi)
    input  longint              range_hi,
    output longint              range_ars,
    input  longint              watch_addr,         // R handshake of the beat holding this byte
    output longint              watch_cycle,
    output longint              ar_held,            // cycles with ARVALID waiting in a hold
    output longint              ar_holds_met        // holds in which ARVALID was high
);
  import emb_dpi_pkg::*;

  localparam int SLOTS = 1024;
  localparam int BEAT_BYTES = DATA_W / 8;

  // READ BURSTS
  logic           slot_busy   [SLOTS];
  logic [7:0]     slot_id     [SLOTS];
  logic [47:0]    slot_addr   [SLOTS];
  logic [7:0]     slot_len    [SLOTS];
  logic [7:0]     slot_beat   [SLOTS];
  longint         slot_due    [SLOTS];
  int unsigned    slot_seq    [SLOTS];
  int             slot_err_beat [SLOTS];
  int unsigned    id_issued   [256];
  int unsigned    id_served   [256];
  int             busy_count;
  int             current;
  int             burst_number;
  longint         ar_valid_since;

  // AR HOLDS
  int             hold_left;
  int             open_left;
  bit             hold_met;

  // WRITE BURSTS
  logic [7:0]     aw_id_q     [$];
  logic [47:0]    aw_addr_q   [$];
  logic [7:0]     aw_len_q    [$];
  int             aw_lat_q    [$];
  int             w_beat;
  int             w_resp;
  logic [7:0]     b_id_q      [$];
  logic [1:0]     b_resp_q    [$];
  longint         b_due_q     [$];
  int             b_pick;

  // DEFERRED WRITE BEATS
  // Accepted beats wait here and land one at a time, so that a row write stays half applied for
  // many cycles and a read that is not fenced against it sees the mix.
  longint         b_seq_q     [$];
  longint         pend_seq_q  [$];
  logic [47:0]    pend_addr_q [$];
  bit [511:0]     pend_data_q [$];
  bit [63:0]      pend_strb_q [$];
  bit             pend_last_q [$];
  int             pend_lat_q  [$];
  longint         w_burst_seq;
  longint         apply_due;
  int             pend_resp;

  assign outstanding = busy_count;

  function automatic logic [47:0] beat_addr(input logic [47:0] base, input int beat);
    logic [47:0] aligned;
    aligned = base & ~48'(BEAT_BYTES - 1);
    return aligned + 48'(beat * BEAT_BYTES);
  endfunction

  // busy slots are kept in a compact list, free ones on a stack
  int             busy_list   [SLOTS];
  int             busy_pos    [SLOTS];
  int             free_stack  [SLOTS];
  int             free_top;

  function automatic int pick_slot();
    int start, s, i;
    if (current >= 0 && slot_busy[current] && slot_due[current] <= cycle &&
        slot_seq[current] == id_served[slot_id[current]] &&
        (interleave_pct == 0 || emb_tb_rand(100) >= interleave_pct))
      return current;
    if (busy_count == 0) return -1;
    start = emb_tb_rand(busy_count);
    for (i = 0; i < busy_count; i++) begin
      s = busy_list[(start + i) % busy_count];
      if (slot_due[s] <= cycle && slot_seq[s] == id_served[slot_id[s]]) return s;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_busy[s] = 1'b0;
        free_stack[s] = s;
      end
      free_top = SLOTS;
      for (int i = 0; i < 256; i++) begin
        id_issued[i] = 0;
        id_served[i] = 0;
      end
      busy_count = 0;
      current = -1;
      burst_number = 0;
      ar_valid_since = -1;
      hold_left = 0;
      open_left = 0;
      hold_met = 1'b0;
      ar_held <= 0;
      ar_holds_met <= 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      row_beats <= 0;
      ctrl_beats <= 0;
      range_ars <= 0;
      watch_cycle <= -1;
    end else begin
      int s, lat, resp, b;
      bit [511:0] beat;

      // R handshake
      if (rvalid && rready) begin
        if (watch_addr >= 0 &&
            beat_addr(slot_addr[current], int'(slot_beat[current])) == beat_addr(48'(watch_addr), 0))
          watch_cycle <= cycle;
        if (PORT == 0 && rid >= 8'hC0) ctrl_beats <= ctrl_beats + 1;
        else row_beats <= row_beats + 1;
        slot_beat[current] = slot_beat[current] + 8'd1;
        if (rlast) begin
          int at;
          slot_busy[current] = 1'b0;
          id_served[rid] = id_served[rid] + 1;
          at = busy_pos[current];
          busy_list[at] = busy_list[busy_count - 1];
          busy_pos[busy_list[at]] = at;
          busy_count = busy_count - 1;
          free_stack[free_top] = current;
          free_top = free_top + 1;
          emb_mem_rdone(PORT, int'(rid), longint'(slot_addr[current]));
          current = -1;
        end
      end

      if (err_burst == 0) burst_number = 0;

      // AR handshake
      if (arvalid && !arready && ar_valid_since < 0) ar_valid_since = cycle;
      if (arvalid && arready) begin
        int free_slot;
        free_top = free_top - 1;
        free_slot = free_stack[free_top];
        busy_list[busy_count] = free_slot;
        busy_pos[free_slot] = busy_count;
        lat = emb_mem_latency(PORT, longint'(araddr), lat_min, lat_max);
        // count-based errors count row bursts from the moment err_burst is set
        if (err_burst != 0 && !(PORT == 0 && arid >= 8'hC0)) burst_number = burst_number + 1;
        slot_busy[free_slot] = 1'b1;
        slot_id[free_slot] = arid;
        slot_addr[free_slot] = araddr;
        slot_len[free_slot] = arlen;
        slot_beat[free_slot] = 8'd0;
        slot_due[free_slot] = cycle + longint'(lat);
        slot_seq[free_slot] = id_issued[arid];
        slot_err_beat[free_slot] = (err_burst != 0 && burst_number == err_burst &&
                                    !(PORT == 0 && arid >= 8'hC0)) ? err_beat : -1;
        if (!(PORT == 0 && arid >= 8'hC0) && longint'(araddr) >= range_lo &&
            longint'(araddr) < range_hi)
          range_ars <= range_ars + 1;
        id_issued[arid] = id_issued[arid] + 1;
        busy_count = busy_count + 1;
        emb_mem_ar(PORT, int'(arid), longint'(araddr), int'(arlen),
                   ar_valid_since >= 0 ? ar_valid_since : cycle);
        ar_valid_since = -1;
      end

      // AR holds
      // The draws are made only while holds are enabled, so that other tests keep their traffic.
      if (arvalid && !arready && hold_left > 0) begin
        ar_held <= ar_held + 1;
        if (!hold_met) ar_holds_met <= ar_holds_met + 1;
        hold_met = 1'b1;
      end
      if (ar_hold_len <= 0) begin
        hold_left = 0;
        open_left = 0;
      end else if (hold_left > 0) begin
        hold_left = hold_left - 1;
        if (hold_left == 0) open_left = ar_hold_gap / 2 + emb_tb_rand(ar_hold_gap - ar_hold_gap / 2 + 1);
      end else if (open_left > 0) begin
        open_left = open_left - 1;
      end else begin
        hold_left = ar_hold_len / 2 + emb_tb_rand(ar_hold_len - ar_hold_len / 2 + 1);
        hold_met = 1'b0;
      end
      arready <= (busy_count < SLOTS - 4) && (emb_tb_rand(100) >= ar_bp_pct) && hold_left == 0;

      // next R beat, held while the engine does not take it
      if (!(rvalid && !rready)) begin
        rvalid <= 1'b0;
        if (r_stall_pct == 0 || emb_tb_rand(100) >= r_stall_pct) begin
          s = pick_slot();
          if (s >= 0) begin
            longint a;
            b = int'(slot_beat[s]);
            a = longint'(beat_addr(slot_addr[s], b));
            resp = emb_mem_rd_beat(PORT, a, beat);
            if (slot_err_beat[s] == b) begin
              resp = err_resp;
              emb_mem_err_rule(a, a + BEAT_BYTES, err_resp, 0);
            end
            current = s;
            rvalid <= 1'b1;
            rid <= slot_id[s];
            rdata <= beat[DATA_W-1:0];
            rresp <= resp[1:0];
            rlast <= (b == int'(slot_len[s]));
          end
        end
      end
    end
  end

  // WRITE CHANNELS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_id_q.delete();
      aw_addr_q.delete();
      aw_len_q.delete();
      aw_lat_q.delete();
      b_id_q.delete();
      b_resp_q.delete();
      b_due_q.delete();
      b_seq_q.delete();
      pend_seq_q.delete();
      pend_addr_q.delete();
      pend_data_q.delete();
      pend_strb_q.delete();
      pend_last_q.delete();
      pend_lat_q.delete();
      w_burst_seq = 0;
      apply_due = 0;
      pend_resp = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      w_beat = 0;
      w_resp = 0;
    end else begin
      int r;
      if (awvalid && awready) begin
        aw_id_q.push_back(awid);
        aw_addr_q.push_back(awaddr);
        aw_len_q.push_back(awlen);
        aw_lat_q.push_back(emb_mem_wr_latency(PORT, longint'(awaddr)));
      end
      if (wvalid && wready) begin
        bit [511:0] d;
        bit [63:0] st;
        d = '0;
        st = '0;
        d[DATA_W-1:0] = wdata;
        st[DATA_W/8-1:0] = wstrb;
        if (aw_addr_q.size() == 0) begin
          emb_fail($sformatf("port %0d: W beat accepted without a write address", PORT));
        end else begin
          if (wr_apply_gap > 0) begin
            pend_seq_q.push_back(w_burst_seq);
            pend_addr_q.push_back(beat_addr(aw_addr_q[0], w_beat));
            pend_data_q.push_back(d);
            pend_strb_q.push_back(st);
            pend_last_q.push_back(wlast || w_beat == int'(aw_len_q[0]));
            pend_lat_q.push_back(aw_lat_q[0]);
            r = 0;
          end else begin
            r = emb_mem_wr_beat(PORT, longint'(beat_addr(aw_addr_q[0], w_beat)), d, st);
          end
          if (r > w_resp) w_resp = r;
          if (wlast != (w_beat == int'(aw_len_q[0])))
            emb_fail($sformatf("port %0d: WLAST %0d on beat %0d of a %0d-beat burst", PORT, wlast,
                               w_beat, int'(aw_len_q[0]) + 1));
          if (wlast || w_beat == int'(aw_len_q[0])) begin
            b_id_q.push_back(aw_id_q[0]);
            b_resp_q.push_back(w_resp[1:0]);
            b_due_q.push_back(wr_apply_gap > 0 ? longint'(64'h7FFF_FFFF_FFFF_FFFF) :
                              cycle + (aw_lat_q[0] >= 0 ? longint'(aw_lat_q[0]) :
                                                          2 + longint'(emb_tb_rand(20))));
            b_seq_q.push_back(w_burst_seq);
            w_burst_seq = w_burst_seq + 1;
            aw_id_q.pop_front();
            aw_addr_q.pop_front();
            aw_len_q.pop_front();
            aw_lat_q.pop_front();
            w_beat = 0;
            w_resp = 0;
          end else begin
            w_beat = w_beat + 1;
          end
        end
      end
      // deferred beats, the response of a burst is due once its last beat has landed
      if (pend_seq_q.size() != 0 && cycle >= apply_due) begin
        r = emb_mem_wr_beat(PORT, longint'(pend_addr_q[0]), pend_data_q[0], pend_strb_q[0]);
        if (r > pend_resp) pend_resp = r;
        if (pend_last_q[0]) begin
          for (int i = 0; i < b_seq_q.size(); i++) begin
            if (b_seq_q[i] == pend_seq_q[0]) begin
              b_resp_q[i] = pend_resp[1:0];
              b_due_q[i] = cycle + (pend_lat_q[0] >= 0 ? longint'(pend_lat_q[0]) :
                                                        2 + longint'(emb_tb_rand(20)));
            end
          end
          pend_resp = 0;
        end
        pend_seq_q.pop_front();
        pend_addr_q.pop_front();
        pend_data_q.pop_front();
        pend_strb_q.pop_front();
        pend_last_q.pop_front();
        pend_lat_q.pop_front();
        apply_due = cycle + longint'(wr_apply_gap);
      end

      // responses of one ID leave in order, different IDs pass each other
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        b_id_q.delete(b_pick);
        b_resp_q.delete(b_pick);
        b_due_q.delete(b_pick);
        b_seq_q.delete(b_pick);
      end else if (!bvalid) begin
        bit [255:0] blocked;
        blocked = '0;
        for (int i = 0; i < b_id_q.size(); i++) begin
          if (!blocked[b_id_q[i]] && b_due_q[i] <= cycle) begin
            b_pick = i;
            bvalid <= 1'b1;
            bid <= b_id_q[i];
            bresp <= b_resp_q[i];
            break;
          end
          blocked[b_id_q[i]] = 1'b1;
        end
      end
      awready <= (aw_id_q.size() < 16) && (emb_tb_rand(100) >= aw_bp_pct);
      wready <= (aw_id_q.size() != 0 || (awvalid && awready)) && (emb_tb_rand(100) >= w_bp_pct);
    end
  end

endmodule
