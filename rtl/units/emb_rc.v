// Row cache slice: tag lookup, miss handling, fills, sweep and invalidation.
module emb_rc (
    clk,
    rst_n,
    lkp_valid,
    lkp_ready,
    lkp_addr,
    lkp_beats,
    lkp_start,
    lkp_row,
    lkp_tag,
    lkp_table,
    lkp_version,
    lkp_class,
    lkp_nocache,
    iss_valid,
    iss_addr,
    iss_beats,
    iss_start,
    iss_row,
    iss_tag,
    iss_mshr_valid,
    iss_mshr,
    iss_lbeat,
    iss_credit,
    mshr_merged,
    drp_valid,
    drp_mshr,
    cq_cancel,
    fil_valid,
    fil_mshr,
    fil_lbeat,
    fil_last,
    fil_data,
    fil_resp,
    rwr_next,
    cwr_valid,
    cwr_addr,
    cwr_row,
    cwr_data,
    cwr_resp,
    class_mask,
    bwd_busy,
    bwd_start_valid,
    bwd_start_table,
    bwd_start_version,
    ver_dead,
    sweep_wrap,
    inv_valid,
    inv_any,
    inv_table,
    inv_version,
    inv_addr,
    inv_bytes,
    inv_state_valid,
    inv_state_addr,
    inv_ready,
    rc_hits,
    rc_misses,
    rc_merges,
    rc_bypass
);

  `include "emb_defs.vh"

  parameter ROW_W = 8;

  localparam HQ_W = 3;
  localparam CRED_W = 5;

  input wire clk;
  input wire rst_n;

  // LOOKUP, AT ROB ALLOCATION
  input wire lkp_valid;
  output reg lkp_ready;
  input wire [ADDR_W-1:0] lkp_addr;
  input wire [PIECE_BEATS_W-1:0] lkp_beats;
  input wire [ROB_ADDR_W-1:0] lkp_start;
  input wire [ROW_W-1:0] lkp_row;
  input wire [TAG_W-1:0] lkp_tag;
  input wire [TABLE_W-1:0] lkp_table;
  input wire [VER_W-1:0] lkp_version;
  input wire [CLASS_W-1:0] lkp_class;
  input wire lkp_nocache;  // optimizer read: no hit, merge, allocation or count

  // READS FOR EMB_RD'S ISSUE QUEUE
  output reg iss_valid;
  output reg [ADDR_W-1:0] iss_addr;
  output reg [PIECE_BEATS_W-1:0] iss_beats;
  output reg [ROB_ADDR_W-1:0] iss_start;
  output reg [ROW_W-1:0] iss_row;
  output reg [TAG_W-1:0] iss_tag;
  output reg iss_mshr_valid;
  output reg [RC_MSHR_W-1:0] iss_mshr;
  output reg [RC_LBEAT_W-1:0] iss_lbeat;
  input wire iss_credit;  // an entry left the queue
  output wire [MSHRS-1:0] mshr_merged;

  // FILL READS DROPPED BY A CANCEL
  input wire drp_valid;
  input wire [RC_MSHR_W-1:0] drp_mshr;
  input wire [NUM_TAGS-1:0] cq_cancel;

  // FILL BEATS, AT THE ROB WRITE STAGE
  input wire fil_valid;
  input wire [RC_MSHR_W-1:0] fil_mshr;
  input wire [RC_LBEAT_W-1:0] fil_lbeat;
  input wire fil_last;
  input wire [DATA_W-1:0] fil_data;
  input wire [1:0] fil_resp;
  input wire rwr_next;

  // ROB WRITES
  output wire cwr_valid;
  output wire [ROB_ADDR_W-1:0] cwr_addr;
  output wire [ROW_W-1:0] cwr_row;
  output wire [DATA_W-1:0] cwr_data;
  output wire [1:0] cwr_resp;

  // CONTROL PLANE
  input wire [NUM_CLASSES*CACHE_WAYS-1:0] class_mask;
  input wire [RC_VT-1:0] bwd_busy;
  input wire bwd_start_valid;
  input wire [TABLE_W-1:0] bwd_start_table;
  input wire [VER_W-1:0] bwd_start_version;
  input wire [RC_VT-1:0] ver_dead;
  output reg sweep_wrap;

  // INVALIDATION
  input wire inv_valid;
  input wire inv_any;  // address invalidation: line match only, any table and version
  input wire [TABLE_W-1:0] inv_table;
  input wire [VER_W-1:0] inv_version;
  input wire [ADDR_W-1:0] inv_addr;
  input wire [BAG_BYTES_W-1:0] inv_bytes;
  input wire inv_state_valid;  // an Adagrad state word's line follows the range
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the line of the state word is walked.
  input wire [ADDR_W-1:0] inv_state_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg inv_ready;

  // COUNTERS
  output reg [31:0] rc_hits;
  output reg [31:0] rc_misses;
  output reg [31:0] rc_merges;
  output reg [31:0] rc_bypass;

  genvar way;
  integer w;

  // LINE STATE
  reg [RC_LINES*RC_SECTORS-1:0] ls_valid_q;
  reg [RC_LINES-1:0] ls_pend_q;
  reg [RC_LINES*TABLE_W-1:0] ls_table_q;
  reg [RC_LINES*VER_W-1:0] ls_version_q;
  reg [RC_SETS*RC_WAY_W-1:0] rp_ptr_q;

  // INVALIDATION WALK
  reg inv_busy_q;
  reg inv_done_q;
  reg inv_any_q;
  reg [RC_LINE_ADDR_W-1:0] inv_line_q;
  reg [RC_LINE_ADDR_W-1:0] inv_end_q;
  reg inv_state_q;  // the state word's line is still to be walked
  reg [RC_LINE_ADDR_W-1:0] inv_state_line_q;
  reg [TABLE_W-1:0] inv_table_q;
  reg [VER_W-1:0] inv_version_q;
  wire inv_start = inv_valid && !inv_done_q && !inv_busy_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the line of the last byte is needed.
  wire [ADDR_W-1:0] inv_last_byte = inv_addr + {{(ADDR_W - BAG_BYTES_W) {1'b0}}, inv_bytes} - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire inv_range_end = inv_busy_q && (inv_line_q == inv_end_q);
  wire inv_last = inv_range_end && !inv_state_q;

  // INSTALL
  wire inst_valid;
  wire inst_urgent;
  wire inst_urgent_next;
  wire [RC_SET_W-1:0] inst_set;
  wire [RC_WAY_W-1:0] inst_way;
  wire [RC_LTAG_W-1:0] inst_ltag;
  wire [TABLE_W-1:0] inst_table;
  wire [VER_W-1:0] inst_version;
  wire [RC_SECTORS-1:0] inst_sectors;
  wire inst_take = inst_valid && !inv_busy_q && (inst_urgent || !lkp_valid || lkp_nocache);

  // RESERVATIONS
  reg c_look_q;
  wire [HQ_W-1:0] hitq_count;

  // T STAGE
  wire [RC_LINE_ADDR_W-1:0] lkp_line = lkp_addr[ADDR_W-1:8];
  wire [RC_LBEAT_W-1:0] lkp_lb0;
  wire [RC_LBEAT_W-1:0] lkp_lb1;
  wire [RC_SET_W-1:0] t_set = inst_take ? inst_set : (inv_busy_q ? inv_line_q[RC_SET_W-1:0] : lkp_line[RC_SET_W-1:0]);
  wire t_read = (lkp_valid && !lkp_nocache) || inv_busy_q;
  wire q_hit;
  wire [RC_MSHR_W-1:0] q_idx;

  generate
    if (BEAT_SHIFT == 6) begin : g_lbeat_large
      assign lkp_lb0 = {1'b0, lkp_addr[7:6]};
    end else begin : g_lbeat_small
      assign lkp_lb0 = lkp_addr[7:5];
    end
  endgenerate

  assign lkp_lb1 = lkp_lb0 + lkp_beats[RC_LBEAT_W-1:0] - 1'b1;

  // TAG RAMS
  wire [CACHE_WAYS*RC_LTAG_W-1:0] tag_rdata;

  generate
    for (way = 0; way < CACHE_WAYS; way = way + 1) begin : g_tag
      wire tag_we = inst_take && (inst_way == way);

      emb_ram_1p #(
          .WIDTH (RC_LTAG_W),
          .DEPTH (RC_SETS),
          .ADDR_W(RC_SET_W)
      ) u_ram (
          .clk  (clk),
          .en   (t_read || tag_we),
          .we   (tag_we),
          .addr (t_set),
          .wdata(inst_ltag),
          .rdata(tag_rdata[way*RC_LTAG_W+:RC_LTAG_W])
      );
    end
  endgenerate

  // C STAGE REGISTERS
  reg c_inv_q;
  reg c_nocache_q;
  reg [RC_LINE_ADDR_W-1:0] c_line_q;
  reg [TABLE_W-1:0] c_table_q;
  reg [VER_W-1:0] c_version_q;
  reg [CLASS_W-1:0] c_class_q;
  reg [ADDR_W-1:0] c_addr_q;
  reg [PIECE_BEATS_W-1:0] c_beats_q;
  reg [ROB_ADDR_W-1:0] c_start_q;
  reg [ROW_W-1:0] c_row_q;
  reg [TAG_W-1:0] c_tag_q;
  reg [RC_LBEAT_W-1:0] c_lb0_q;
  reg [RC_LBEAT_W-1:0] c_lb1_q;
  reg c_qhit_q;
  reg [RC_MSHR_W-1:0] c_qidx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_look_q     <= 1'b0;
      c_inv_q      <= 1'b0;
      c_nocache_q  <= 1'b0;
      c_line_q     <= {RC_LINE_ADDR_W{1'b0}};
      c_table_q    <= {TABLE_W{1'b0}};
      c_version_q  <= {VER_W{1'b0}};
      c_class_q    <= {CLASS_W{1'b0}};
      c_addr_q     <= {ADDR_W{1'b0}};
      c_beats_q    <= {PIECE_BEATS_W{1'b0}};
      c_start_q    <= {ROB_ADDR_W{1'b0}};
      c_row_q      <= {ROW_W{1'b0}};
      c_tag_q      <= {TAG_W{1'b0}};
      c_lb0_q      <= {RC_LBEAT_W{1'b0}};
      c_lb1_q      <= {RC_LBEAT_W{1'b0}};
      c_qhit_q     <= 1'b0;
      c_qidx_q     <= {RC_MSHR_W{1'b0}};
    end else begin
      c_look_q     <= lkp_valid;
      c_nocache_q  <= lkp_valid && lkp_nocache;
      c_inv_q      <= inv_busy_q;
      if (inv_busy_q) begin
        c_line_q <= inv_line_q;
      end else if (lkp_valid) begin
        c_line_q    <= lkp_line;
        c_table_q   <= lkp_table;
        c_version_q <= lkp_version;
        c_class_q   <= lkp_class;
        c_addr_q    <= lkp_addr;
        c_beats_q   <= lkp_beats;
        c_start_q   <= lkp_start;
        c_row_q     <= lkp_row;
        c_tag_q     <= lkp_tag;
        c_lb0_q     <= lkp_lb0;
        c_lb1_q     <= lkp_lb1;
        c_qhit_q    <= q_hit;
        c_qidx_q    <= q_idx;
      end
    end
  end

  // C STAGE: LINE STATE OF THE SET
  wire [  RC_SET_W-1:0] c_set = c_line_q[RC_SET_W-1:0];
  wire [ RC_LTAG_W-1:0] c_ltag = c_line_q[RC_LINE_ADDR_W-1:RC_SET_W];
  reg  [CACHE_WAYS-1:0] c_lmatch;
  reg  [CACHE_WAYS-1:0] c_tmatch;
  reg  [CACHE_WAYS-1:0] c_anyvalid;
  reg  [CACHE_WAYS-1:0] c_full;
  reg  [CACHE_WAYS-1:0] c_pend;
  reg  [RC_SECTORS-1:0] c_need;
  reg  [RC_SECTORS-1:0] c_whole;
  reg  [RC_SECTORS-1:0] c_way_valid;

  always @(*) begin
    for (w = 0; w < RC_SECTORS; w = w + 1) begin
      c_need[w] = ({1'b0, c_lb0_q} < (w[3:0] + 4'd1) * RC_SECTOR_BEATS[3:0])
                  && ({1'b0, c_lb1_q} >= w[3:0] * RC_SECTOR_BEATS[3:0]);
      c_whole[w] = ({1'b0, c_lb0_q} <= w[3:0] * RC_SECTOR_BEATS[3:0])
                   && ({1'b0, c_lb1_q} >= (w[3:0] + 4'd1) * RC_SECTOR_BEATS[3:0] - 4'd1);
    end
    for (w = 0; w < CACHE_WAYS; w = w + 1) begin
      c_way_valid = ls_valid_q[({c_set, w[RC_WAY_W-1:0]})*RC_SECTORS+:RC_SECTORS];
      c_lmatch[w] = (tag_rdata[w*RC_LTAG_W+:RC_LTAG_W] == c_ltag);
      c_tmatch[w]   = c_lmatch[w]
                      && (ls_table_q[({c_set, w[RC_WAY_W-1:0]})*TABLE_W+:TABLE_W] == c_table_q)
                      && (ls_version_q[({c_set, w[RC_WAY_W-1:0]})*VER_W+:VER_W] == c_version_q);
      c_anyvalid[w] = |c_way_valid;
      c_full[w] = c_tmatch[w] && ((c_way_valid & c_need) == c_need);
      c_pend[w] = ls_pend_q[{c_set, w[RC_WAY_W-1:0]}];
    end
  end

  wire [CACHE_WAYS-1:0] c_present = c_tmatch & c_anyvalid;
  reg  [  RC_WAY_W-1:0] c_hit_way;
  reg  [  RC_WAY_W-1:0] c_pres_way;

  always @(*) begin
    c_hit_way  = {RC_WAY_W{1'b0}};
    c_pres_way = {RC_WAY_W{1'b0}};
    for (w = CACHE_WAYS - 1; w >= 0; w = w - 1) begin
      if (c_full[w] && c_anyvalid[w]) begin
        c_hit_way = w[RC_WAY_W-1:0];
      end
      if (c_present[w]) begin
        c_pres_way = w[RC_WAY_W-1:0];
      end
    end
  end

  wire c_hit = |(c_full & c_anyvalid);
  wire c_pres_any = |c_present;

  // C STAGE: MSHR CANDIDATE
  reg la_valid_q;
  reg [RC_MSHR_W-1:0] la_idx_q;
  reg [RC_LINE_ADDR_W-1:0] la_line_q;
  reg [TABLE_W-1:0] la_table_q;
  reg [VER_W-1:0] la_version_q;
  wire la_same = la_valid_q && (la_line_q == c_line_q) && (la_table_q == c_table_q) && (la_version_q == c_version_q);
  wire cand_valid = la_same || c_qhit_q;
  wire [RC_MSHR_W-1:0] cand_idx = la_same ? la_idx_q : c_qidx_q;
  wire cand_live;
  wire [RC_LBEAT_W-1:0] cand_b0;
  wire [RC_LBEAT_W-1:0] cand_b1;
  wire live_match = cand_valid && cand_live;
  wire cand_cancelled;
  wire cand_covers = (cand_b0 <= c_lb0_q) && (c_lb1_q <= cand_b1);
  wire free_any;
  wire [RC_MSHR_W-1:0] free_idx;
  wire merge_free;
  wire [RC_VT_W-1:0] c_vt = {c_table_q, c_version_q};
  wire bwd_blocked = bwd_busy[c_vt] || (bwd_start_valid && ({bwd_start_table, bwd_start_version} == c_vt));

  // C STAGE: VICTIM
  wire [CACHE_WAYS-1:0] ref_ways;
  wire [CACHE_WAYS-1:0] c_mask = class_mask[c_class_q*CACHE_WAYS+:CACHE_WAYS];
  wire [CACHE_WAYS-1:0] c_elig = c_mask & ~c_pend & ~ref_ways;
  wire [CACHE_WAYS-1:0] c_empty = c_elig & ~c_anyvalid;
  wire [RC_WAY_W-1:0] c_ptr = rp_ptr_q[c_set*RC_WAY_W+:RC_WAY_W];
  wire [2*CACHE_WAYS-1:0] c_elig_rot = {c_elig, c_elig} >> c_ptr;
  wire [2*CACHE_WAYS-1:0] c_empty_rot = {c_empty, c_empty} >> c_ptr;
  reg [RC_WAY_W-1:0] c_elig_off;
  reg [RC_WAY_W-1:0] c_empty_off;

  always @(*) begin
    c_elig_off  = {RC_WAY_W{1'b0}};
    c_empty_off = {RC_WAY_W{1'b0}};
    for (w = CACHE_WAYS - 1; w >= 0; w = w - 1) begin
      if (c_elig_rot[w]) begin
        c_elig_off = w[RC_WAY_W-1:0];
      end
      if (c_empty_rot[w]) begin
        c_empty_off = w[RC_WAY_W-1:0];
      end
    end
  end

  // A present line is refilled in its own way, so the line never has two copies.
  wire pres_ok = c_mask[c_pres_way] && !c_pend[c_pres_way];
  wire victim_ok = c_pres_any ? pres_ok : (|c_elig);
  wire [RC_WAY_W-1:0] victim = c_pres_any ? c_pres_way : (c_ptr + ((|c_empty) ? c_empty_off : c_elig_off));

  // C STAGE: DECISION
  wire c_cached = c_look_q && !c_nocache_q;
  wire o_hit = c_cached && c_hit;
  wire cand_dropped = drp_valid && (drp_mshr == cand_idx);
  wire o_merge = c_cached && !c_hit && live_match && cand_covers && merge_free && !bwd_blocked
                 && !cand_cancelled && !cand_dropped;
  wire o_alloc = c_cached && !c_hit && !live_match && !bwd_blocked && (|c_whole) && free_any && victim_ok;
  wire o_bypass = c_look_q && !o_hit && !o_merge && !o_alloc;
  wire o_issue = o_alloc || o_bypass;
  // A walk clears every way of the line, whatever table and version filled it.
  wire [CACHE_WAYS-1:0] c_inv_ways = c_inv_q ? c_lmatch : {CACHE_WAYS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_valid_q   <= 1'b0;
      la_idx_q     <= {RC_MSHR_W{1'b0}};
      la_line_q    <= {RC_LINE_ADDR_W{1'b0}};
      la_table_q   <= {TABLE_W{1'b0}};
      la_version_q <= {VER_W{1'b0}};
    end else begin
      la_valid_q <= o_alloc;
      if (o_alloc) begin
        la_idx_q     <= free_idx;
        la_line_q    <= c_line_q;
        la_table_q   <= c_table_q;
        la_version_q <= c_version_q;
      end
    end
  end

  // SWEEP
  reg [  RC_SET_W-1:0] sw_set_q;
  reg [CACHE_WAYS-1:0] sw_kill;

  always @(*) begin
    for (w = 0; w < CACHE_WAYS; w = w + 1) begin
      sw_kill[w] = ver_dead[{
        ls_table_q[({sw_set_q, w[RC_WAY_W-1:0]})*TABLE_W+:TABLE_W],
        ls_version_q[({sw_set_q, w[RC_WAY_W-1:0]})*VER_W+:VER_W]
      }];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_set_q   <= {RC_SET_W{1'b0}};
      sweep_wrap <= 1'b0;
    end else begin
      sw_set_q   <= sw_set_q + 1'b1;
      sweep_wrap <= (sw_set_q == RC_SETS[RC_SET_W-1:0] - 1'b1);
    end
  end

  // LINE STATE UPDATE
  // Later statements win: the sweep and an invalidation clear, an allocation and
  // an install of a live version come last. An install keeps this cycle's clears.
  wire ret_valid;
  wire [RC_SET_W-1:0] ret_set;
  wire [RC_WAY_W-1:0] ret_way;
  reg [RC_LINES*RC_SECTORS-1:0] ls_clear;  // swept or invalidated

  always @(*) begin
    ls_clear = {(RC_LINES * RC_SECTORS) {1'b0}};
    for (w = 0; w < CACHE_WAYS; w = w + 1) begin
      if (sw_kill[w]) begin
        ls_clear[({sw_set_q, w[RC_WAY_W-1:0]})*RC_SECTORS+:RC_SECTORS] = {RC_SECTORS{1'b1}};
      end
      if (c_inv_ways[w]) begin
        ls_clear[({c_set, w[RC_WAY_W-1:0]})*RC_SECTORS+:RC_SECTORS] = {RC_SECTORS{1'b1}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_q   <= {(RC_LINES * RC_SECTORS) {1'b0}};
      ls_pend_q    <= {RC_LINES{1'b0}};
      ls_table_q   <= {(RC_LINES * TABLE_W) {1'b0}};
      ls_version_q <= {(RC_LINES * VER_W) {1'b0}};
      rp_ptr_q     <= {(RC_SETS * RC_WAY_W) {1'b0}};
    end else begin
      ls_valid_q <= ls_valid_q & ~ls_clear;
      if (ret_valid) begin
        ls_pend_q[{ret_set, ret_way}] <= 1'b0;
      end
      if (o_alloc) begin
        ls_pend_q[{c_set, victim}] <= 1'b1;
        rp_ptr_q[c_set*RC_WAY_W+:RC_WAY_W] <= victim + 1'b1;
        if (!c_pres_any) begin
          ls_valid_q[({c_set, victim})*RC_SECTORS+:RC_SECTORS] <= {RC_SECTORS{1'b0}};
        end
      end
      if (inst_take) begin
        ls_valid_q[({inst_set, inst_way})*RC_SECTORS+:RC_SECTORS] <=
            (ls_valid_q[({inst_set, inst_way})*RC_SECTORS+:RC_SECTORS] & ~ls_clear[({inst_set, inst_way})*RC_SECTORS+:RC_SECTORS]) | inst_sectors;
        ls_table_q[({inst_set, inst_way})*TABLE_W+:TABLE_W] <= inst_table;
        ls_version_q[({inst_set, inst_way})*VER_W+:VER_W] <= inst_version;
      end
    end
  end

  // INVALIDATION WALK
  // The answer comes in the cycle in which the C stage clears the last line's ways. The clears
  // take effect at the end of that cycle, before anything that the answer starts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_busy_q       <= 1'b0;
      inv_done_q       <= 1'b0;
      inv_any_q        <= 1'b0;
      inv_ready        <= 1'b0;
      inv_line_q       <= {RC_LINE_ADDR_W{1'b0}};
      inv_end_q        <= {RC_LINE_ADDR_W{1'b0}};
      inv_state_q      <= 1'b0;
      inv_state_line_q <= {RC_LINE_ADDR_W{1'b0}};
      inv_table_q      <= {TABLE_W{1'b0}};
      inv_version_q    <= {VER_W{1'b0}};
    end else begin
      inv_ready <= inv_last;
      if (inv_last) begin
        inv_done_q <= 1'b1;
      end else if (!inv_valid && !c_inv_q) begin
        inv_done_q <= 1'b0;
      end
      if (inv_start) begin
        inv_busy_q       <= 1'b1;
        inv_any_q        <= inv_any;
        inv_line_q       <= inv_addr[ADDR_W-1:8];
        inv_end_q        <= inv_last_byte[ADDR_W-1:8];
        inv_state_q      <= inv_state_valid;
        inv_state_line_q <= inv_state_addr[ADDR_W-1:8];
        inv_table_q      <= inv_table;
        inv_version_q    <= inv_version;
      end else if (inv_range_end && inv_state_q) begin
        inv_line_q  <= inv_state_line_q;
        inv_end_q   <= inv_state_line_q;
        inv_state_q <= 1'b0;
      end else if (inv_busy_q) begin
        inv_busy_q <= !inv_last;
        inv_line_q <= inv_line_q + 1'b1;
      end
    end
  end

  // MSHRS
  wire rj_valid;
  wire rj_ready;
  wire [RC_SET_W-1:0] rj_set;
  wire [RC_WAY_W-1:0] rj_way;
  wire [RC_LBEAT_W-1:0] rj_lbeat;
  wire [PIECE_BEATS_W-1:0] rj_beats;
  wire [ROB_ADDR_W-1:0] rj_start;
  wire [ROW_W-1:0] rj_row;
  wire rj_err;
  wire [1:0] rj_resp;
  wire [RC_SET_W-1:0] fil_set;
  wire [RC_WAY_W-1:0] fil_way;

  // A fill beat is not written over a sector that is already valid, so an
  // errored beat never replaces good data and a queued hit never races a fill.
  wire [1:0] fil_sector = fil_lbeat[RC_SECTOR_SHIFT+:2];
  wire fil_sector_valid = ls_valid_q[({fil_set, fil_way})*RC_SECTORS+{30'd0, fil_sector}];

  /* verilator lint_off UNUSEDSIGNAL */
  // Left to the bound checker.
  wire mshr_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  emb_rc_mshr #(
      .ROW_W(ROW_W)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .q_table          (lkp_table),
      .q_version        (lkp_version),
      .q_line           (lkp_line),
      .q_hit            (q_hit),
      .q_idx            (q_idx),
      .c_idx            (cand_idx),
      .c_live           (cand_live),
      .c_b0             (cand_b0),
      .c_b1             (cand_b1),
      .free_any         (free_any),
      .free_idx         (free_idx),
      .merge_free       (merge_free),
      .al_valid         (o_alloc),
      .al_table         (c_table_q),
      .al_version       (c_version_q),
      .al_line          (c_line_q),
      .al_way           (victim),
      .al_tag           (c_tag_q),
      .al_b0            (c_lb0_q),
      .al_b1            (c_lb1_q),
      .mg_valid         (o_merge),
      .mg_idx           (cand_idx),
      .mg_lbeat         (c_lb0_q),
      .mg_beats         (c_beats_q),
      .mg_start         (c_start_q),
      .mg_row           (c_row_q),
      .fil_valid        (fil_valid),
      .fil_mshr         (fil_mshr),
      .fil_last         (fil_last),
      .fil_resp         (fil_resp),
      .fil_set          (fil_set),
      .fil_way          (fil_way),
      .merged           (mshr_merged),
      .drp_valid        (drp_valid),
      .drp_mshr         (drp_mshr),
      .cq_cancel        (cq_cancel),
      .c_cancelled      (cand_cancelled),
      .bwd_busy         (bwd_busy),
      .bwd_start_valid  (bwd_start_valid),
      .bwd_start_table  (bwd_start_table),
      .bwd_start_version(bwd_start_version),
      .ver_dead         (ver_dead),
      .inv_stale_valid  ((inv_start && !inv_any) || (inv_busy_q && !inv_any_q)),
      .inv_table        (inv_start ? inv_table : inv_table_q),
      .inv_version      (inv_start ? inv_version : inv_version_q),
      .inv_line_valid   (inv_busy_q),
      .inv_line         (inv_line_q),
      .inst_block       (inv_start || inv_busy_q),
      .inst_valid       (inst_valid),
      .inst_urgent      (inst_urgent),
      .inst_urgent_next (inst_urgent_next),
      .inst_set         (inst_set),
      .inst_way         (inst_way),
      .inst_ltag        (inst_ltag),
      .inst_table       (inst_table),
      .inst_version     (inst_version),
      .inst_sectors     (inst_sectors),
      .inst_take        (inst_take),
      .rj_valid         (rj_valid),
      .rj_ready         (rj_ready),
      .rj_set           (rj_set),
      .rj_way           (rj_way),
      .rj_lbeat         (rj_lbeat),
      .rj_beats         (rj_beats),
      .rj_start         (rj_start),
      .rj_row           (rj_row),
      .rj_err           (rj_err),
      .rj_resp          (rj_resp),
      .ret_valid        (ret_valid),
      .ret_set          (ret_set),
      .ret_way          (ret_way),
      .mshr_busy        (mshr_busy)
  );

  // DATA
  emb_rc_data #(
      .ROW_W(ROW_W)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .hj_valid  (o_hit),
      .hj_set    (c_set),
      .hj_way    (c_hit_way),
      .hj_lbeat  (c_lb0_q),
      .hj_beats  (c_beats_q),
      .hj_start  (c_start_q),
      .hj_row    (c_row_q),
      .hitq_count(hitq_count),
      .rj_valid  (rj_valid),
      .rj_ready  (rj_ready),
      .rj_set    (rj_set),
      .rj_way    (rj_way),
      .rj_lbeat  (rj_lbeat),
      .rj_beats  (rj_beats),
      .rj_start  (rj_start),
      .rj_row    (rj_row),
      .rj_err    (rj_err),
      .rj_resp   (rj_resp),
      .fil_valid (fil_valid && !fil_sector_valid),
      .fil_set   (fil_set),
      .fil_way   (fil_way),
      .fil_lbeat (fil_lbeat),
      .fil_data  (fil_data),
      .rwr_next  (rwr_next),
      .ref_set   (c_set),
      .ref_ways  (ref_ways),
      .cwr_valid (cwr_valid),
      .cwr_addr  (cwr_addr),
      .cwr_row   (cwr_row),
      .cwr_data  (cwr_data),
      .cwr_resp  (cwr_resp)
  );

  // ISSUE REGISTER
  // A read decided in C leaves from this register for emb_rd's issue queue,
  // whose room is held as credits.
  wire [ADDR_W-1:0] c_issue_addr = o_alloc ? {c_addr_q[ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}} : c_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid      <= 1'b0;
      iss_addr       <= {ADDR_W{1'b0}};
      iss_beats      <= {PIECE_BEATS_W{1'b0}};
      iss_start      <= {ROB_ADDR_W{1'b0}};
      iss_row        <= {ROW_W{1'b0}};
      iss_tag        <= {TAG_W{1'b0}};
      iss_mshr_valid <= 1'b0;
      iss_mshr       <= {RC_MSHR_W{1'b0}};
      iss_lbeat      <= {RC_LBEAT_W{1'b0}};
    end else begin
      iss_valid <= o_issue;
      if (o_issue) begin
        iss_addr       <= c_issue_addr;
        iss_beats      <= c_beats_q;
        iss_start      <= c_start_q;
        iss_row        <= c_row_q;
        iss_tag        <= c_tag_q;
        iss_mshr_valid <= o_alloc;
        iss_mshr       <= free_idx;
        iss_lbeat      <= c_lb0_q;
      end
    end
  end

  // LOOKUP READY
  // Every lookup takes a credit in T. A piece that issues no read gives it back
  // a cycle after C, the others when emb_rd returns it. The ready flop looks a
  // cycle ahead, so the hit queue is reserved for the pieces in T and C as well.
  reg [CRED_W-1:0] cred_q;
  reg c_spare_q;  // the piece in C last cycle issued no read
  wire [CRED_W-1:0] cred_next = cred_q - {{(CRED_W - 1) {1'b0}}, lkp_valid} + {{(CRED_W - 1) {1'b0}}, c_spare_q}
                                + {{(CRED_W - 1) {1'b0}}, iss_credit};
  wire inv_busy_next = inv_start || (inv_busy_q && !inv_last);
  wire hitq_ok_next = ({1'b0, hitq_count} + {3'b000, c_look_q} + {3'b000, lkp_valid}) < RC_HITQ[3:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cred_q    <= RC_ISSQ[CRED_W-1:0];
      c_spare_q <= 1'b0;
      lkp_ready <= 1'b0;
    end else begin
      cred_q    <= cred_next;
      c_spare_q <= c_look_q && !o_issue;
      lkp_ready <= !inv_busy_next && !inst_urgent_next && hitq_ok_next && (cred_next != {CRED_W{1'b0}});
    end
  end

  // COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_hits   <= 32'd0;
      rc_misses <= 32'd0;
      rc_merges <= 32'd0;
      rc_bypass <= 32'd0;
    end else begin
      rc_hits   <= rc_hits + {31'd0, o_hit};
      rc_misses <= rc_misses + {31'd0, o_alloc};
      rc_merges <= rc_merges + {31'd0, o_merge};
      rc_bypass <= rc_bypass + {31'd0, o_bypass && !c_nocache_q};
    end
  end

endmodule
