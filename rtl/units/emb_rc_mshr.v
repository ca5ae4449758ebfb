// Row cache miss status registers, merge lists, install and replay selection.
module emb_rc_mshr (
    clk,
    rst_n,
    q_table,
    q_version,
    q_line,
    q_hit,
    q_idx,
    c_idx,
    c_live,
    c_b0,
    c_b1,
    free_any,
    free_idx,
    merge_free,
    al_valid,
    al_table,
    al_version,
    al_line,
    al_way,
    al_tag,
    al_b0,
    al_b1,
    mg_valid,
    mg_idx,
    mg_lbeat,
    mg_beats,
    mg_start,
    mg_row,
    fil_valid,
    fil_mshr,
    fil_last,
    fil_resp,
    fil_set,
    fil_way,
    merged,
    drp_valid,
    drp_mshr,
    cq_cancel,
    c_cancelled,
    bwd_busy,
    bwd_start_valid,
    bwd_start_table,
    bwd_start_version,
    ver_dead,
    inv_stale_valid,
    inv_table,
    inv_version,
    inv_line_valid,
    inv_line,
    inst_block,
    inst_valid,
    inst_urgent,
    inst_urgent_next,
    inst_set,
    inst_way,
    inst_ltag,
    inst_table,
    inst_version,
    inst_sectors,
    inst_take,
    rj_valid,
    rj_ready,
    rj_set,
    rj_way,
    rj_lbeat,
    rj_beats,
    rj_start,
    rj_row,
    rj_err,
    rj_resp,
    ret_valid,
    ret_set,
    ret_way,
    mshr_busy
);

  `include "emb_defs.vh"

  parameter ROW_W = 8;

  localparam ST_FREE = 2'd0;
  localparam ST_FILL = 2'd1;
  localparam ST_DONE = 2'd2;
  localparam MERGE_W = RC_LBEAT_W + PIECE_BEATS_W + ROB_ADDR_W + ROW_W;

  input wire clk;
  input wire rst_n;

  // MATCH FOR THE TAG READ STAGE
  input wire [TABLE_W-1:0] q_table;
  input wire [VER_W-1:0] q_version;
  input wire [RC_LINE_ADDR_W-1:0] q_line;
  output wire q_hit;
  output wire [RC_MSHR_W-1:0] q_idx;

  // STATE FOR THE COMPARE STAGE
  input wire [RC_MSHR_W-1:0] c_idx;
  output wire c_live;
  output wire [RC_LBEAT_W-1:0] c_b0;
  output wire [RC_LBEAT_W-1:0] c_b1;
  output wire free_any;
  output wire [RC_MSHR_W-1:0] free_idx;
  output wire merge_free;

  // ALLOCATION
  input wire al_valid;
  input wire [TABLE_W-1:0] al_table;
  input wire [VER_W-1:0] al_version;
  input wire [RC_LINE_ADDR_W-1:0] al_line;
  input wire [RC_WAY_W-1:0] al_way;
  input wire [TAG_W-1:0] al_tag;
  input wire [RC_LBEAT_W-1:0] al_b0;
  input wire [RC_LBEAT_W-1:0] al_b1;

  // MERGE
  input wire mg_valid;
  input wire [RC_MSHR_W-1:0] mg_idx;
  input wire [RC_LBEAT_W-1:0] mg_lbeat;
  input wire [PIECE_BEATS_W-1:0] mg_beats;
  input wire [ROB_ADDR_W-1:0] mg_start;
  input wire [ROW_W-1:0] mg_row;

  // FILL BEATS
  input wire fil_valid;
  input wire [RC_MSHR_W-1:0] fil_mshr;
  input wire fil_last;
  input wire [1:0] fil_resp;
  output wire [RC_SET_W-1:0] fil_set;
  output wire [RC_WAY_W-1:0] fil_way;

  // CANCELLED FILL READS
  output wire [MSHRS-1:0] merged;
  input wire drp_valid;
  input wire [RC_MSHR_W-1:0] drp_mshr;
  input wire [NUM_TAGS-1:0] cq_cancel;
  output wire c_cancelled;

  // GENERATIONS
  input wire [RC_VT-1:0] bwd_busy;
  input wire bwd_start_valid;
  input wire [TABLE_W-1:0] bwd_start_table;
  input wire [VER_W-1:0] bwd_start_version;
  input wire [RC_VT-1:0] ver_dead;
  input wire inv_stale_valid;
  input wire [TABLE_W-1:0] inv_table;
  input wire [VER_W-1:0] inv_version;
  input wire inv_line_valid;
  input wire [RC_LINE_ADDR_W-1:0] inv_line;

  // INSTALL
  input wire inst_block;
  output wire inst_valid;
  output reg inst_urgent;
  output wire inst_urgent_next;
  output wire [RC_SET_W-1:0] inst_set;
  output wire [RC_WAY_W-1:0] inst_way;
  output wire [RC_LTAG_W-1:0] inst_ltag;
  output wire [TABLE_W-1:0] inst_table;
  output wire [VER_W-1:0] inst_version;
  output wire [RC_SECTORS-1:0] inst_sectors;
  input wire inst_take;

  // REPLAY JOBS
  output wire rj_valid;
  input wire rj_ready;
  output wire [RC_SET_W-1:0] rj_set;
  output wire [RC_WAY_W-1:0] rj_way;
  output wire [RC_LBEAT_W-1:0] rj_lbeat;
  output wire [PIECE_BEATS_W-1:0] rj_beats;
  output wire [ROB_ADDR_W-1:0] rj_start;
  output wire [ROW_W-1:0] rj_row;
  output wire rj_err;
  output wire [1:0] rj_resp;

  // RETIRE
  output wire ret_valid;
  output wire [RC_SET_W-1:0] ret_set;
  output wire [RC_WAY_W-1:0] ret_way;
  output wire mshr_busy;

  genvar mshr;
  integer i;

  // ENTRY FIELDS
  wire [MSHRS*2-1:0] ms_state;
  wire [MSHRS-1:0] ms_stale;
  wire [MSHRS-1:0] ms_err;
  wire [MSHRS*2-1:0] ms_resp;
  wire [MSHRS*TABLE_W-1:0] ms_table;
  wire [MSHRS*VER_W-1:0] ms_version;
  wire [MSHRS*RC_LINE_ADDR_W-1:0] ms_line;
  wire [MSHRS*RC_WAY_W-1:0] ms_way;
  wire [MSHRS*RC_LBEAT_W-1:0] ms_b0;
  wire [MSHRS*RC_LBEAT_W-1:0] ms_b1;
  wire [MSHRS*RC_MERGE_W-1:0] ms_head;
  wire [MSHRS*RC_MERGE_W-1:0] ms_tail;
  wire [MSHRS-1:0] ms_merges;
  wire [MSHRS-1:0] ms_inst;
  wire [MSHRS-1:0] ms_replay;
  wire [MSHRS-1:0] ms_qhit;
  wire [MSHRS*TAG_W-1:0] ms_tag;

  // SELECTIONS
  reg [RC_MSHR_W-1:0] free_idx_c;
  reg free_any_c;
  reg [RC_MSHR_W-1:0] q_idx_c;
  reg q_hit_c;
  reg [RC_MSHR_W-1:0] inst_idx_c;
  reg inst_any_c;
  reg [RC_MSHR_W-1:0] ret_idx_c;
  reg ret_any_c;
  reg [RC_MSHR_W-1:0] rp_next_c;
  reg rp_any_c;
  reg [6:0] inst_count_c;

  // REPLAY WALKER
  reg rp_active_q;
  reg [RC_MSHR_W-1:0] rp_mshr_q;
  reg [RC_MERGE_W-1:0] rp_ptr_q;
  wire rp_accept = rp_active_q && rj_ready;
  wire rp_end = rp_accept && (rp_ptr_q == ms_tail[rp_mshr_q*RC_MERGE_W+:RC_MERGE_W]);
  wire rp_start = !rp_active_q && rp_any_c;

  // MERGE POOL
  reg [RC_MERGES-1:0] mp_valid_q;
  reg [MERGE_W-1:0] mp_entry_q[0:RC_MERGES-1];
  reg [RC_MERGE_W-1:0] mp_next_q[0:RC_MERGES-1];
  reg [RC_MERGE_W-1:0] mp_free_c;
  reg mp_any_c;

  wire ret_take = ret_any_c;
  wire [RC_VT_W-1:0] start_vt = {bwd_start_table, bwd_start_version};
  wire [RC_VT_W-1:0] inv_vt = {inv_table, inv_version};

  generate
    for (mshr = 0; mshr < MSHRS; mshr = mshr + 1) begin : g_mshr
      reg [1:0] state_q;
      reg stale_q;
      reg err_q;
      reg [1:0] resp_q;
      reg [TABLE_W-1:0] table_q;
      reg [VER_W-1:0] version_q;
      reg [RC_LINE_ADDR_W-1:0] line_q;
      reg [RC_WAY_W-1:0] way_q;
      reg [RC_LBEAT_W-1:0] b0_q;
      reg [RC_LBEAT_W-1:0] b1_q;
      reg [RC_MERGE_W-1:0] head_q;
      reg [RC_MERGE_W-1:0] tail_q;
      reg merges_q;
      reg inst_q;
      reg replay_q;
      reg [TAG_W-1:0] tag_q;

      wire [RC_VT_W-1:0] vt = {table_q, version_q};
      wire alloc = al_valid && (free_idx_c == mshr);
      wire merge = mg_valid && (mg_idx == mshr);
      wire fill = fil_valid && (fil_mshr == mshr) && (state_q == ST_FILL);
      wire bad = fill && fil_resp[1];
      wire walked = inv_line_valid && (line_q == inv_line);
      wire stale_set = (state_q != ST_FREE) && (bwd_busy[vt] || ver_dead[vt]
                       || (bwd_start_valid && (start_vt == vt)) || (inv_stale_valid && (inv_vt == vt)) || walked);
      wire stale_next = stale_q || stale_set;
      wire err_next = err_q || bad;
      wire retire = ret_take && (ret_idx_c == mshr);
      wire drop = drp_valid && (drp_mshr == mshr) && (state_q == ST_FILL);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q   <= ST_FREE;
          stale_q   <= 1'b0;
          err_q     <= 1'b0;
          resp_q    <= RESP_OKAY;
          table_q   <= {TABLE_W{1'b0}};
          version_q <= {VER_W{1'b0}};
          line_q    <= {RC_LINE_ADDR_W{1'b0}};
          way_q     <= {RC_WAY_W{1'b0}};
          b0_q      <= {RC_LBEAT_W{1'b0}};
          b1_q      <= {RC_LBEAT_W{1'b0}};
          head_q    <= {RC_MERGE_W{1'b0}};
          tail_q    <= {RC_MERGE_W{1'b0}};
          merges_q  <= 1'b0;
          inst_q    <= 1'b0;
          replay_q  <= 1'b0;
          tag_q     <= {TAG_W{1'b0}};
        end else if (alloc) begin
          state_q   <= ST_FILL;
          stale_q   <= 1'b0;
          err_q     <= 1'b0;
          resp_q    <= RESP_OKAY;
          table_q   <= al_table;
          version_q <= al_version;
          line_q    <= al_line;
          way_q     <= al_way;
          b0_q      <= al_b0;
          b1_q      <= al_b1;
          merges_q  <= 1'b0;
          inst_q    <= 1'b0;
          replay_q  <= 1'b0;
          tag_q     <= al_tag;
        end else if (drop) begin
          // The read of a cancelled job was not sent, and nothing merged into it.
          state_q <= ST_DONE;
          stale_q <= 1'b1;
          inst_q  <= 1'b0;
        end else begin
          stale_q <= stale_next;
          err_q   <= err_next;
          if (bad && !err_q) begin
            resp_q <= fil_resp;
          end
          if (merge) begin
            tail_q   <= mp_free_c;
            merges_q <= 1'b1;
            if (!merges_q) begin
              head_q <= mp_free_c;
            end
          end
          if (fill && fil_last) begin
            state_q  <= ST_DONE;
            inst_q   <= !err_next && !stale_next;
            replay_q <= merges_q || merge;
          end else begin
            if (stale_next || (inst_take && (inst_idx_c == mshr))) begin
              inst_q <= 1'b0;
            end
            if (rp_end && (rp_mshr_q == mshr)) begin
              replay_q <= 1'b0;
            end
          end
          if (retire) begin
            state_q <= ST_FREE;
          end
        end
      end

      assign ms_state[mshr*2+:2] = state_q;
      assign ms_stale[mshr] = stale_q;
      assign ms_err[mshr] = err_q;
      assign ms_resp[mshr*2+:2] = resp_q;
      assign ms_table[mshr*TABLE_W+:TABLE_W] = table_q;
      assign ms_version[mshr*VER_W+:VER_W] = version_q;
      assign ms_line[mshr*RC_LINE_ADDR_W+:RC_LINE_ADDR_W] = line_q;
      assign ms_way[mshr*RC_WAY_W+:RC_WAY_W] = way_q;
      assign ms_b0[mshr*RC_LBEAT_W+:RC_LBEAT_W] = b0_q;
      assign ms_b1[mshr*RC_LBEAT_W+:RC_LBEAT_W] = b1_q;
      assign ms_head[mshr*RC_MERGE_W+:RC_MERGE_W] = head_q;
      assign ms_tail[mshr*RC_MERGE_W+:RC_MERGE_W] = tail_q;
      assign ms_merges[mshr] = merges_q;
      assign ms_inst[mshr] = inst_q && !stale_q;
      assign ms_replay[mshr] = replay_q;
      assign ms_tag[mshr*TAG_W+:TAG_W] = tag_q;
      assign ms_qhit[mshr] = (state_q == ST_FILL) && !stale_q && (table_q == q_table)
                             && (version_q == q_version) && (line_q == q_line);
    end
  endgenerate

  // PRIORITY SELECTIONS
  always @(*) begin
    free_any_c = 1'b0;
    free_idx_c = {RC_MSHR_W{1'b0}};
    q_hit_c = 1'b0;
    q_idx_c = {RC_MSHR_W{1'b0}};
    inst_any_c = 1'b0;
    inst_idx_c = {RC_MSHR_W{1'b0}};
    ret_any_c = 1'b0;
    ret_idx_c = {RC_MSHR_W{1'b0}};
    rp_any_c = 1'b0;
    rp_next_c = {RC_MSHR_W{1'b0}};
    inst_count_c = 7'd0;
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (ms_state[i*2+:2] == ST_FREE) begin
        free_any_c = 1'b1;
        free_idx_c = i[RC_MSHR_W-1:0];
      end
      if (ms_qhit[i]) begin
        q_hit_c = 1'b1;
        q_idx_c = i[RC_MSHR_W-1:0];
      end
      if ((ms_state[i*2+:2] == ST_DONE) && ms_inst[i]) begin
        inst_any_c   = 1'b1;
        inst_idx_c   = i[RC_MSHR_W-1:0];
        inst_count_c = inst_count_c + 7'd1;
      end
      if ((ms_state[i*2+:2] == ST_DONE) && !ms_inst[i] && !ms_replay[i]) begin
        ret_any_c = 1'b1;
        ret_idx_c = i[RC_MSHR_W-1:0];
      end
      if ((ms_state[i*2+:2] == ST_DONE) && ms_replay[i]) begin
        rp_any_c  = 1'b1;
        rp_next_c = i[RC_MSHR_W-1:0];
      end
    end
  end

  assign q_hit = q_hit_c;
  assign q_idx = q_idx_c;
  assign free_any = free_any_c;
  assign free_idx = free_idx_c;
  assign c_live = (ms_state[c_idx*2+:2] == ST_FILL) && !ms_stale[c_idx];
  assign c_b0 = ms_b0[c_idx*RC_LBEAT_W+:RC_LBEAT_W];
  assign c_b1 = ms_b1[c_idx*RC_LBEAT_W+:RC_LBEAT_W];
  assign c_cancelled = cq_cancel[ms_tag[c_idx*TAG_W+:TAG_W]];
  assign merged = ms_merges;
  assign fil_set = ms_line[fil_mshr*RC_LINE_ADDR_W+:RC_SET_W];
  assign fil_way = ms_way[fil_mshr*RC_WAY_W+:RC_WAY_W];
  assign mshr_busy = (ms_state != {(MSHRS * 2) {1'b0}});

  assign inst_urgent_next = (inst_count_c >= RC_INSTALL_URGENT[6:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inst_urgent <= 1'b0;
    end else begin
      inst_urgent <= inst_urgent_next;
    end
  end

  // INSTALL
  wire [RC_LBEAT_W-1:0] inst_b0 = ms_b0[inst_idx_c*RC_LBEAT_W+:RC_LBEAT_W];
  wire [RC_LBEAT_W-1:0] inst_b1 = ms_b1[inst_idx_c*RC_LBEAT_W+:RC_LBEAT_W];
  wire [RC_LINE_ADDR_W-1:0] inst_line = ms_line[inst_idx_c*RC_LINE_ADDR_W+:RC_LINE_ADDR_W];
  reg [RC_SECTORS-1:0] inst_sectors_c;

  // A sector becomes valid only when the fill covered all of its beats.
  always @(*) begin
    for (i = 0; i < RC_SECTORS; i = i + 1) begin
      inst_sectors_c[i] = ({1'b0, inst_b0} <= i[2:0] * RC_SECTOR_BEATS[3:0])
                          && ({1'b0, inst_b1} >= i[2:0] * RC_SECTOR_BEATS[3:0] + RC_SECTOR_BEATS[3:0] - 4'd1);
    end
  end

  assign inst_valid   = inst_any_c && !inst_block;
  assign inst_set     = inst_line[RC_SET_W-1:0];
  assign inst_way     = ms_way[inst_idx_c*RC_WAY_W+:RC_WAY_W];
  assign inst_ltag    = inst_line[RC_LINE_ADDR_W-1:RC_SET_W];
  assign inst_table   = ms_table[inst_idx_c*TABLE_W+:TABLE_W];
  assign inst_version = ms_version[inst_idx_c*VER_W+:VER_W];
  assign inst_sectors = inst_sectors_c;

  // RETIRE
  assign ret_valid    = ret_take;
  assign ret_set      = ms_line[ret_idx_c*RC_LINE_ADDR_W+:RC_SET_W];
  assign ret_way      = ms_way[ret_idx_c*RC_WAY_W+:RC_WAY_W];

  // MERGE POOL
  always @(*) begin
    mp_any_c  = 1'b0;
    mp_free_c = {RC_MERGE_W{1'b0}};
    for (i = RC_MERGES - 1; i >= 0; i = i - 1) begin
      if (!mp_valid_q[i]) begin
        mp_any_c  = 1'b1;
        mp_free_c = i[RC_MERGE_W-1:0];
      end
    end
  end

  assign merge_free = mp_any_c;

  wire [RC_MERGE_W-1:0] mg_tail = ms_tail[mg_idx*RC_MERGE_W+:RC_MERGE_W];
  wire mg_link = mg_valid && ms_merges[mg_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mp_valid_q <= {RC_MERGES{1'b0}};
    end else begin
      if (mg_valid) begin
        mp_valid_q[mp_free_c] <= 1'b1;
      end
      if (rp_accept) begin
        mp_valid_q[rp_ptr_q] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mg_valid) begin
      mp_entry_q[mp_free_c] <= {mg_lbeat, mg_beats, mg_start, mg_row};
    end
    if (mg_link) begin
      mp_next_q[mg_tail] <= mp_free_c;
    end
  end

  // REPLAY WALKER
  wire [MERGE_W-1:0] rp_entry = mp_entry_q[rp_ptr_q];
  wire [RC_MERGE_W-1:0] rp_link = mp_next_q[rp_ptr_q];

  assign {rj_lbeat, rj_beats, rj_start, rj_row} = rp_entry;
  assign rj_valid = rp_active_q;
  assign rj_set = ms_line[rp_mshr_q*RC_LINE_ADDR_W+:RC_SET_W];
  assign rj_way = ms_way[rp_mshr_q*RC_WAY_W+:RC_WAY_W];
  assign rj_err = ms_err[rp_mshr_q];
  assign rj_resp = ms_resp[rp_mshr_q*2+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_active_q <= 1'b0;
      rp_mshr_q   <= {RC_MSHR_W{1'b0}};
      rp_ptr_q    <= {RC_MERGE_W{1'b0}};
    end else if (rp_start) begin
      rp_active_q <= 1'b1;
      rp_mshr_q   <= rp_next_c;
      rp_ptr_q    <= ms_head[rp_next_c*RC_MERGE_W+:RC_MERGE_W];
    end else if (rp_accept) begin
      rp_active_q <= !rp_end;
      rp_ptr_q    <= rp_link;
    end
  end

endmodule
