// Bag walker, slice steering, output reservation and index issue on up to two lanes.
module emb_idx_bag (
    clk,
    rst_n,
    ex_start,
    ex_run,
    ex_ctx,
    ex_nbags,
    ex_pair,
    ex_tag,
    ex_ring,
    ex_out_mem,
    ex_out_base,
    ex_ostride,
    ex_res_words,
    ex_res_bytes,
    ex_cut,
    ex_p_base,
    job_short,
    job_cut,
    commit_k,
    bagq_valid,
    bagq_data,
    bagq_pop,
    slc_free_beats,
    red_slot_free,
    red_slot_id,
    res_valid,
    res_ready,
    res_words,
    res_bytes,
    res_tag,
    res_ring,
    res_port,
    res_mem,
    res_mem_addr,
    res_first,
    res_addr,
    row_credit,
    ld_valid,
    ld_entry,
    ld_last,
    cl_valid,
    cl_entry,
    s0_valid,
    s0_kind,
    s0_entry,
    s0_k,
    s0_first,
    s0_last,
    s0_ctx,
    s0_slice,
    buf_rd_en,
    buf_rd_p,
    ent_slot,
    ent_bag,
    ent_len,
    ent_out_addr,
    ent_sent,
    ent_ended,
    ent_ctx_open,
    tail_hold,
    tail_jump,
    tail_jump_p,
    tail_p,
    walk_end,
    bags_reserved,
    bo_req,
    bo_bag,
    bo_grant
);

  `include "emb_defs.vh"

  localparam FREE_W = ROB_ADDR_W + 1;
  localparam EPOS_W = 11;
  localparam ENTRIES = IDX_BAGS;
  localparam ENTRY_W = IDX_BAG_W;
  localparam LANES_I = IDX_LANES;
  localparam JOB_W = IDX_JOB_W;
  localparam BANK_W = BEAT_SHIFT - 2;
  localparam PAIRS = BAG_SLOTS / 2;
  localparam S0_ELEM = 2'd0;
  localparam S0_EMPTY = 2'd1;
  localparam S0_CLOSE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire ex_start;
  input wire ex_run;
  input wire [JOB_W-1:0] ex_ctx;
  input wire [BAG_W-1:0] ex_nbags;
  input wire ex_pair;
  input wire [TAG_W-1:0] ex_tag;
  input wire [TID_W-1:0] ex_ring;
  input wire ex_out_mem;
  input wire [ADDR_W-1:0] ex_out_base;
  input wire [31:0] ex_ostride;
  input wire [BAG_WORDS_W-1:0] ex_res_words;
  input wire [BAG_BYTES_W-1:0] ex_res_bytes;
  input wire ex_cut;
  input wire [EPOS_W-1:0] ex_p_base;
  input wire [IDX_JOBS-1:0] job_short;
  input wire [IDX_JOBS-1:0] job_cut;
  input wire [IDX_JOBS*32-1:0] commit_k;
  input wire bagq_valid;
  input wire [34:0] bagq_data;
  output reg bagq_pop;
  input wire [NUM_PORTS*FREE_W-1:0] slc_free_beats;
  input wire [NUM_PORTS-1:0] red_slot_free;
  input wire [NUM_PORTS*BAG_SLOT_W-1:0] red_slot_id;
  output wire res_valid;
  input wire res_ready;
  output wire [BAG_WORDS_W-1:0] res_words;
  output wire [BAG_BYTES_W-1:0] res_bytes;
  output wire [TAG_W-1:0] res_tag;
  output wire [TID_W-1:0] res_ring;
  output wire [PORT_W-1:0] res_port;
  output wire res_mem;
  output wire [ADDR_W-1:0] res_mem_addr;
  output wire res_first;
  input wire [OUT_ADDR_W-1:0] res_addr;
  input wire [NUM_PORTS-1:0] row_credit;
  input wire [NUM_PORTS-1:0] ld_valid;
  input wire [NUM_PORTS*ENTRY_W-1:0] ld_entry;
  input wire [NUM_PORTS-1:0] ld_last;
  input wire [NUM_PORTS-1:0] cl_valid;
  input wire [NUM_PORTS*ENTRY_W-1:0] cl_entry;
  output reg [LANES_I-1:0] s0_valid;
  output reg [LANES_I*2-1:0] s0_kind;
  output reg [LANES_I*ENTRY_W-1:0] s0_entry;
  output reg [LANES_I*32-1:0] s0_k;
  output reg [LANES_I-1:0] s0_first;
  output reg [LANES_I-1:0] s0_last;
  output reg [LANES_I*JOB_W-1:0] s0_ctx;
  output reg [LANES_I*PORT_W-1:0] s0_slice;
  output reg [LANES_I-1:0] buf_rd_en;
  output reg [LANES_I*10-1:0] buf_rd_p;
  output wire [ENTRIES*BAG_SLOT_W-1:0] ent_slot;
  output wire [ENTRIES*BAG_W-1:0] ent_bag;
  output wire [ENTRIES*BAG_W-1:0] ent_len;
  output wire [ENTRIES*OUT_ADDR_W-1:0] ent_out_addr;
  output wire [ENTRIES-1:0] ent_sent;
  output wire [ENTRIES-1:0] ent_ended;
  output reg [IDX_JOBS-1:0] ent_ctx_open;
  input wire tail_hold;
  input wire tail_jump;
  input wire [EPOS_W-1:0] tail_jump_p;
  output reg [EPOS_W-1:0] tail_p;
  output wire walk_end;
  output reg [BAG_W-1:0] bags_reserved;
  output wire bo_req;
  output wire [BAG_W-1:0] bo_bag;
  input wire bo_grant;

  integer i;
  integer s;
  integer k;
  integer l;

  // WALKER STATE
  reg walk_first;  // next queue entry is the job's first offset
  reg walk_done;
  reg [31:0] walk_k;
  reg [EPOS_W-1:0] walk_p;
  reg [BAG_W-1:0] walk_bag;
  reg [ADDR_W-1:0] walk_mem;
  reg walk_res_first;

  // RESERVATION STAGE
  reg w1_valid;
  reg [PORT_W-1:0] w1_slice;
  reg [BAG_SLOT_W-1:0] w1_slot;
  reg [BAG_W-1:0] w1_bag;
  reg [31:0] w1_k;
  reg [BAG_W-1:0] w1_len;
  reg [EPOS_W-1:0] w1_p;
  reg [ADDR_W-1:0] w1_mem;
  reg w1_first;
  reg [JOB_W-1:0] w1_ctx;

  // OPEN BAGS, ALLOCATED AND RETIRED IN BAG ORDER
  reg [ENTRIES-1:0] ent_valid;
  reg [ENTRIES-1:0] ent_issuing;
  reg [ENTRIES-1:0] ent_done;
  reg [ENTRIES-1:0] ent_started;
  reg [ENTRIES-1:0] ent_closing;
  reg [ENTRIES-1:0] ent_sent_q;
  reg [ENTRIES-1:0] ent_ended_q;
  reg [31:0] ent_k[0:ENTRIES-1];
  reg [EPOS_W-1:0] ent_p[0:ENTRIES-1];
  reg [BAG_W-1:0] ent_left[0:ENTRIES-1];
  reg [JOB_W-1:0] ent_ctx[0:ENTRIES-1];
  reg [PORT_W-1:0] ent_slice[0:ENTRIES-1];
  reg [ENTRIES*BAG_SLOT_W-1:0] ent_slot_q;
  reg [ENTRIES*BAG_W-1:0] ent_bag_q;
  reg [ENTRIES*BAG_W-1:0] ent_len_q;
  reg [ENTRIES*OUT_ADDR_W-1:0] ent_out_q;
  reg [ENTRY_W-1:0] ent_head;
  reg [ENTRY_W-1:0] ent_tail;
  reg [ENTRY_W:0] ent_count;

  assign ent_slot     = ent_slot_q;
  assign ent_bag      = ent_bag_q;
  assign ent_len      = ent_len_q;
  assign ent_out_addr = ent_out_q;
  assign ent_sent     = ent_sent_q;
  assign ent_ended    = ent_ended_q;

  // SLOT STATE PER SLICE
  reg [NUM_PORTS*BAG_SLOTS-1:0] slot_busy;
  reg [NUM_PORTS*PAIRS-1:0] slot_pair;  // both slots of the pair hold one bag

  // SLOTS THE BAG CAN TAKE
  // A bag of a job with ex_pair takes an aligned pair of free slots and is known by the even
  // one, whose accumulators run on into the odd one's.
  reg [NUM_PORTS*BAG_SLOTS-1:0] slot_usable;
  reg pair_free;

  always @(*) begin
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      for (k = 0; k < PAIRS; k = k + 1) begin
        pair_free = !slot_busy[s*BAG_SLOTS+2*k] && !slot_busy[s*BAG_SLOTS+2*k+1];
        slot_usable[s*BAG_SLOTS+2*k] = ex_pair ? pair_free : !slot_busy[s*BAG_SLOTS+2*k];
        slot_usable[s*BAG_SLOTS+2*k+1] = !ex_pair && !slot_busy[s*BAG_SLOTS+2*k+1];
      end
    end
  end

  // WALKER DECISIONS
  wire hd_term = bagq_data[34];
  wire hd_bad = bagq_data[33];
  wire hd_last = bagq_data[32];
  wire [31:0] hd_value = bagq_data[31:0];
  wire [BAG_W-1:0] hd_len = hd_value - walk_k;
  wire walk_live = ex_run && !walk_done && bagq_valid;
  wire w1_take = w1_valid && res_ready;
  wire ent_room = ({1'b0, ent_count} + {{ENTRY_W{1'b0}}, w1_valid}) < ENTRIES;
  reg steer_ok;
  wire open_bag = walk_live && !ex_cut && !walk_first && !hd_bad && !hd_term &&
      (!w1_valid || w1_take) && ent_room && steer_ok;

  assign bo_req   = walk_live && !ex_cut && hd_bad;
  assign bo_bag   = walk_bag;
  assign walk_end = ex_run && walk_done && !w1_valid;

  always @(*) begin
    bagq_pop = 1'b0;
    if (walk_live) begin
      if (ex_cut || hd_term) bagq_pop = 1'b1;
      else if (hd_bad) bagq_pop = bo_grant;
      else if (walk_first) bagq_pop = 1'b1;
      else bagq_pop = open_bag;
    end
  end

  // STEERING, FEWEST OPEN BAGS, THEN MOST FREE ROB BEATS
  // The slice is chosen a cycle ahead to keep slc_free_beats off the walker. The bag count
  // includes the bag opened in this cycle, so bags opened back to back spread over the slices.
  reg [PORT_W-1:0] steer_slice;
  reg [BAG_SLOT_W-1:0] steer_slot;
  reg [BAG_SLOTS-1:0] steer_usable;
  reg best_ok;
  reg [PORT_W-1:0] best_slice;
  reg [FREE_W-1:0] best_free;
  reg [ENTRY_W+1:0] best_load;
  reg [ENTRY_W+1:0] load;

  always @(*) begin
    best_ok    = 1'b0;
    best_slice = {PORT_W{1'b0}};
    best_free  = {FREE_W{1'b0}};
    best_load  = {(ENTRY_W + 2) {1'b0}};
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      load = {(ENTRY_W + 2) {1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (ent_valid[i] && !ent_done[i] && (ent_slice[i] == s[PORT_W-1:0])) load = load + 1'b1;
      end
      if (w1_valid && (w1_slice == s[PORT_W-1:0])) load = load + 1'b1;
      if (open_bag && (steer_slice == s[PORT_W-1:0])) load = load + 1'b1;
      if ((|slot_usable[s*BAG_SLOTS+:BAG_SLOTS]) &&
          (!best_ok || (load < best_load) ||
           ((load == best_load) && (slc_free_beats[s*FREE_W+:FREE_W] > best_free)))) begin
        best_ok    = 1'b1;
        best_slice = s[PORT_W-1:0];
        best_free  = slc_free_beats[s*FREE_W+:FREE_W];
        best_load  = load;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steer_slice <= {PORT_W{1'b0}};
    end else begin
      steer_slice <= best_slice;
    end
  end

  always @(*) begin
    steer_usable = slot_usable[steer_slice*BAG_SLOTS+:BAG_SLOTS];
    steer_ok     = |steer_usable;
    steer_slot   = {BAG_SLOT_W{1'b0}};
    for (s = BAG_SLOTS - 1; s >= 0; s = s - 1) begin
      if (steer_usable[s]) steer_slot = s[BAG_SLOT_W-1:0];
    end
  end

  // RESERVATION OUTPUTS
  assign res_valid    = w1_valid;
  assign res_words    = ex_res_words;
  assign res_bytes    = ex_res_bytes;
  assign res_tag      = ex_tag;
  assign res_ring     = ex_ring;
  assign res_port     = w1_slice;
  assign res_mem      = ex_out_mem;
  assign res_mem_addr = w1_mem;
  assign res_first    = w1_first;

  // ENTRY STATE FOR ISSUE
  // An entry of a cut job needs one close token unless its bag has been finished. Entries
  // of jobs with rows that are not short issue one bag at a time per slice.
  reg [ENTRIES-1:0] ent_cut;
  reg [ENTRIES-1:0] ent_need;
  reg [ENTRIES-1:0] ent_ready;
  reg [ENTRIES-1:0] ent_short;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ent_cut[i] = job_cut[ent_ctx[i]];
      ent_short[i] = job_short[ent_ctx[i]];
      ent_need[i] = ent_valid[i] && !ent_done[i] && (ent_cut[i] ? !ent_closing[i] : ent_issuing[i]);
      ent_ready[i] = ent_need[i] && (ent_cut[i] || (ent_left[i] == {BAG_W{1'b0}}) ||
                                     (ent_k[i] < commit_k[ent_ctx[i]*32+:32]));
    end
  end

  // CANDIDATE PER SLICE
  reg [ENTRY_W-1:0] rr_ptr[0:NUM_PORTS-1];
  reg [NUM_PORTS-1:0] cand_ok;
  reg [NUM_PORTS*ENTRY_W-1:0] cand;
  reg [ENTRIES-1:0] rr_mask;
  reg oldest_found;
  reg blocked;
  reg [ENTRY_W-1:0] oldest;
  reg [ENTRY_W-1:0] scan;

  always @(*) begin
    cand_ok = {NUM_PORTS{1'b0}};
    cand    = {(NUM_PORTS * ENTRY_W) {1'b0}};
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      oldest_found = 1'b0;
      blocked      = 1'b0;
      oldest       = {ENTRY_W{1'b0}};
      rr_mask      = {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        scan = ent_head + i[ENTRY_W-1:0];
        if (ent_need[scan] && (ent_slice[scan] == s[PORT_W-1:0])) begin
          if (!oldest_found) begin
            oldest_found = 1'b1;
            oldest       = scan;
          end
          if (ent_cut[scan] || !ent_short[scan]) blocked = 1'b1;
          if (!blocked) rr_mask[scan] = ent_ready[scan];
        end
      end
      if (oldest_found && (ent_cut[oldest] || !ent_short[oldest])) begin
        cand_ok[s] = ent_ready[oldest];
        cand[s*ENTRY_W+:ENTRY_W] = oldest;
      end else begin
        for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
          scan = rr_ptr[s] + i[ENTRY_W-1:0];
          if (rr_mask[scan]) begin
            cand_ok[s] = 1'b1;
            cand[s*ENTRY_W+:ENTRY_W] = scan;
          end
        end
      end
    end
  end

  // LANE PICKS
  // Lanes take the candidates of different slices in rotating slice order. Two element reads
  // in one cycle must fall in different banks of the stream buffer.
  reg [PORT_W-1:0] slice_ptr;
  reg [NUM_PORTS-1:0] slice_ok;
  reg [NUM_PORTS-1:0] slice_elem;
  reg [LANES_I-1:0] lane_ok;
  reg [LANES_I*PORT_W-1:0] lane_slice;
  reg [LANES_I*ENTRY_W-1:0] lane_entry;
  reg [PORT_W-1:0] sl;
  reg [ENTRY_W-1:0] ce;
  reg [NUM_PORTS-1:0] slice_taken;
  reg [(1<<BANK_W)-1:0] bank_taken;
  reg [BANK_W-1:0] ce_bank;

  always @(*) begin
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      ce = cand[s*ENTRY_W+:ENTRY_W];
      slice_ok[s] = cand_ok[s] && row_credit[s];
      slice_elem[s] = !ent_cut[ce] && (ent_left[ce] != {BAG_W{1'b0}});
    end
    lane_ok     = {LANES_I{1'b0}};
    lane_slice  = {(LANES_I * PORT_W) {1'b0}};
    lane_entry  = {(LANES_I * ENTRY_W) {1'b0}};
    slice_taken = {NUM_PORTS{1'b0}};
    bank_taken  = {(1 << BANK_W) {1'b0}};
    for (l = 0; l < LANES_I; l = l + 1) begin
      for (s = NUM_PORTS - 1; s >= 0; s = s - 1) begin
        sl = (NUM_PORTS > 1) ? slice_ptr + s[PORT_W-1:0] : {PORT_W{1'b0}};
        ce = cand[sl*ENTRY_W+:ENTRY_W];
        ce_bank = ent_p[ce][BANK_W-1:0];
        if (slice_ok[sl] && !slice_taken[sl] && !(slice_elem[sl] && bank_taken[ce_bank])) begin
          lane_ok[l] = 1'b1;
          lane_slice[l*PORT_W+:PORT_W] = sl;
          lane_entry[l*ENTRY_W+:ENTRY_W] = ce;
        end
      end
      if (lane_ok[l]) begin
        slice_taken[lane_slice[l*PORT_W+:PORT_W]] = 1'b1;
        ce = lane_entry[l*ENTRY_W+:ENTRY_W];
        if (slice_elem[lane_slice[l*PORT_W+:PORT_W]]) bank_taken[ent_p[ce][BANK_W-1:0]] = 1'b1;
      end
    end
  end

  // ISSUE OUTPUTS
  reg [ENTRY_W-1:0] issue_ent;

  always @(*) begin
    for (l = 0; l < LANES_I; l = l + 1) begin
      issue_ent   = lane_entry[l*ENTRY_W+:ENTRY_W];
      s0_valid[l] = lane_ok[l];
      if (ent_cut[issue_ent]) s0_kind[l*2+:2] = S0_CLOSE;
      else if (ent_left[issue_ent] == {BAG_W{1'b0}}) s0_kind[l*2+:2] = S0_EMPTY;
      else s0_kind[l*2+:2] = S0_ELEM;
      s0_entry[l*ENTRY_W+:ENTRY_W] = issue_ent;
      s0_k[l*32+:32] = ent_k[issue_ent];
      s0_first[l] = !ent_started[issue_ent];
      s0_last[l] = (ent_left[issue_ent] <= {{(BAG_W - 1) {1'b0}}, 1'b1});
      s0_ctx[l*JOB_W+:JOB_W] = ent_ctx[issue_ent];
      s0_slice[l*PORT_W+:PORT_W] = lane_slice[l*PORT_W+:PORT_W];
      buf_rd_en[l] = lane_ok[l] && !ent_cut[issue_ent] && (ent_left[issue_ent] != {BAG_W{1'b0}});
      buf_rd_p[l*10+:10] = ent_p[issue_ent][9:0];
    end
  end

  // OPEN BAGS PER JOB
  always @(*) begin
    ent_ctx_open = {IDX_JOBS{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (ent_valid[i]) ent_ctx_open[ent_ctx[i]] = 1'b1;
    end
    if (w1_valid) ent_ctx_open[w1_ctx] = 1'b1;
  end

  // BUFFER TAIL, OLDEST ELEMENT STILL NEEDED
  wire head_retire = (ent_count != 0) && ent_done[ent_head];

  // SLOT RELEASE AND ALLOCATION
  // emb_red frees a pair with the id of its even slot.
  reg [NUM_PORTS*BAG_SLOTS-1:0] slot_release;
  reg [NUM_PORTS*BAG_SLOTS-1:0] slot_take;
  reg [NUM_PORTS*PAIRS-1:0] pair_release;
  reg [NUM_PORTS*PAIRS-1:0] pair_take;
  reg [BAG_SLOT_W-1:0] release_id;
  reg release_hit;

  always @(*) begin
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      release_id = red_slot_id[s*BAG_SLOT_W+:BAG_SLOT_W];
      for (k = 0; k < PAIRS; k = k + 1) begin
        release_hit = red_slot_free[s] && (release_id[BAG_SLOT_W-1:1] == k[BAG_SLOT_W-2:0]);
        slot_release[s*BAG_SLOTS+2*k] = release_hit && !release_id[0];
        slot_release[s*BAG_SLOTS+2*k+1] = release_hit && (release_id[0] || slot_pair[s*PAIRS+k]);
        pair_release[s*PAIRS+k] = release_hit && !release_id[0];
      end
    end
  end

  always @(*) begin
    slot_take = {(NUM_PORTS * BAG_SLOTS) {1'b0}};
    if (open_bag) begin
      slot_take[steer_slice*BAG_SLOTS+steer_slot] = 1'b1;
      if (ex_pair) slot_take[steer_slice*BAG_SLOTS+steer_slot+1] = 1'b1;
    end
    for (k = 0; k < NUM_PORTS * PAIRS; k = k + 1) begin
      pair_take[k] = ex_pair && slot_take[2*k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= {(NUM_PORTS * BAG_SLOTS) {1'b0}};
      slot_pair <= {(NUM_PORTS * PAIRS) {1'b0}};
    end else begin
      slot_busy <= (slot_busy & ~slot_release) | slot_take;
      slot_pair <= (slot_pair & ~pair_release) | pair_take;
    end
  end

  // WALKER AND RESERVATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_first     <= 1'b0;
      walk_done      <= 1'b1;
      walk_k         <= 32'd0;
      walk_p         <= {EPOS_W{1'b0}};
      walk_bag       <= {BAG_W{1'b0}};
      walk_mem       <= {ADDR_W{1'b0}};
      walk_res_first <= 1'b0;
      bags_reserved  <= {BAG_W{1'b0}};
      w1_valid       <= 1'b0;
      w1_slice       <= {PORT_W{1'b0}};
      w1_slot        <= {BAG_SLOT_W{1'b0}};
      w1_bag         <= {BAG_W{1'b0}};
      w1_k           <= 32'd0;
      w1_len         <= {BAG_W{1'b0}};
      w1_p           <= {EPOS_W{1'b0}};
      w1_mem         <= {ADDR_W{1'b0}};
      w1_first       <= 1'b0;
      w1_ctx         <= {JOB_W{1'b0}};
      tail_p         <= {EPOS_W{1'b0}};
    end else begin
      if (ex_start) begin
        walk_first     <= 1'b1;
        walk_done      <= (ex_nbags == {BAG_W{1'b0}});
        walk_k         <= 32'd0;
        walk_p         <= ex_p_base;
        walk_bag       <= {BAG_W{1'b0}};
        walk_mem       <= ex_out_base;
        walk_res_first <= 1'b1;
        bags_reserved  <= {BAG_W{1'b0}};
      end else if (bagq_pop) begin
        if (hd_last || hd_term || hd_bad) walk_done <= 1'b1;
        if (walk_first && !ex_cut) begin
          walk_first <= 1'b0;
          walk_k     <= hd_value;
        end
        if (open_bag) begin
          walk_k         <= hd_value;
          walk_p         <= walk_p + hd_len[EPOS_W-1:0];
          walk_bag       <= walk_bag + {{(BAG_W - 1) {1'b0}}, 1'b1};
          walk_mem       <= walk_mem + {{(ADDR_W - 32) {1'b0}}, ex_ostride};
          walk_res_first <= 1'b0;
          bags_reserved  <= bags_reserved + {{(BAG_W - 1) {1'b0}}, 1'b1};
        end
      end

      if (w1_take) w1_valid <= 1'b0;
      if (open_bag) begin
        w1_valid <= 1'b1;
        w1_slice <= steer_slice;
        w1_slot  <= steer_slot;
        w1_bag   <= walk_bag;
        w1_k     <= walk_k;
        w1_len   <= hd_len;
        w1_p     <= walk_p;
        w1_mem   <= walk_mem;
        w1_first <= walk_res_first;
        w1_ctx   <= ex_ctx;
      end

      // The tail holds while any job is cut, so positions that its late beats still write
      // are never given to a new chunk.
      if (tail_hold) tail_p <= tail_p;
      else if (ent_count != 0) tail_p <= ent_p[ent_head];
      else if (w1_valid) tail_p <= w1_p;
      else if (ex_run) tail_p <= walk_p;
      else if (tail_jump) tail_p <= tail_jump_p;
    end
  end

  // ENTRY TABLE
  reg [ENTRIES-1:0] issue_hit;
  reg [ENTRIES-1:0] issue_close;
  reg [ENTRIES-1:0] issue_elem;
  reg [ENTRIES-1:0] issue_last;
  reg [ENTRIES-1:0] load_hit;
  reg [ENTRIES-1:0] load_last;
  reg [ENTRIES-1:0] close_hit;
  reg [ENTRY_W-1:0] hit_ent;

  always @(*) begin
    issue_hit   = {ENTRIES{1'b0}};
    issue_close = {ENTRIES{1'b0}};
    issue_elem  = {ENTRIES{1'b0}};
    issue_last  = {ENTRIES{1'b0}};
    load_hit    = {ENTRIES{1'b0}};
    load_last   = {ENTRIES{1'b0}};
    close_hit   = {ENTRIES{1'b0}};
    hit_ent     = {ENTRY_W{1'b0}};
    for (l = 0; l < LANES_I; l = l + 1) begin
      if (s0_valid[l]) begin
        hit_ent = s0_entry[l*ENTRY_W+:ENTRY_W];
        issue_hit[hit_ent] = 1'b1;
        issue_close[hit_ent] = (s0_kind[l*2+:2] == S0_CLOSE);
        issue_elem[hit_ent] = (s0_kind[l*2+:2] == S0_ELEM);
        issue_last[hit_ent] = s0_last[l];
      end
    end
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      if (ld_valid[s]) begin
        load_hit[ld_entry[s*ENTRY_W+:ENTRY_W]] = 1'b1;
        if (ld_last[s]) load_last[ld_entry[s*ENTRY_W+:ENTRY_W]] = 1'b1;
      end
      if (cl_valid[s]) close_hit[cl_entry[s*ENTRY_W+:ENTRY_W]] = 1'b1;
    end
  end

  // Round-robin pointers after this cycle's lanes, the last lane of a slice winning
  reg [NUM_PORTS*ENTRY_W-1:0] rr_next;

  always @(*) begin
    for (s = 0; s < NUM_PORTS; s = s + 1) rr_next[s*ENTRY_W+:ENTRY_W] = rr_ptr[s];
    for (l = 0; l < LANES_I; l = l + 1) begin
      if (s0_valid[l] && (s0_kind[l*2+:2] != S0_CLOSE)) begin
        rr_next[s0_slice[l*PORT_W+:PORT_W]*ENTRY_W+:ENTRY_W] = s0_entry[l*ENTRY_W+:ENTRY_W] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid   <= {ENTRIES{1'b0}};
      ent_issuing <= {ENTRIES{1'b0}};
      ent_done    <= {ENTRIES{1'b0}};
      ent_started <= {ENTRIES{1'b0}};
      ent_closing <= {ENTRIES{1'b0}};
      ent_sent_q  <= {ENTRIES{1'b0}};
      ent_ended_q <= {ENTRIES{1'b0}};
      ent_slot_q  <= {(ENTRIES * BAG_SLOT_W) {1'b0}};
      ent_bag_q   <= {(ENTRIES * BAG_W) {1'b0}};
      ent_len_q   <= {(ENTRIES * BAG_W) {1'b0}};
      ent_out_q   <= {(ENTRIES * OUT_ADDR_W) {1'b0}};
      ent_head    <= {ENTRY_W{1'b0}};
      ent_tail    <= {ENTRY_W{1'b0}};
      ent_count   <= {(ENTRY_W + 1) {1'b0}};
      slice_ptr   <= {PORT_W{1'b0}};
      for (s = 0; s < NUM_PORTS; s = s + 1) rr_ptr[s] <= {ENTRY_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ent_k[i]     <= 32'd0;
        ent_p[i]     <= {EPOS_W{1'b0}};
        ent_left[i]  <= {BAG_W{1'b0}};
        ent_ctx[i]   <= {JOB_W{1'b0}};
        ent_slice[i] <= {PORT_W{1'b0}};
      end
    end else begin
      if (lane_ok[0] && (NUM_PORTS > 1)) slice_ptr <= lane_slice[PORT_W-1:0] + 1'b1;
      for (s = 0; s < NUM_PORTS; s = s + 1) rr_ptr[s] <= rr_next[s*ENTRY_W+:ENTRY_W];

      // A bag with a close token in flight is finished by that token only, so the entry is
      // never freed while one of its tokens is still on its way.
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (issue_hit[i]) begin
          if (issue_close[i]) begin
            ent_closing[i] <= 1'b1;
          end else begin
            ent_started[i] <= 1'b1;
            if (issue_last[i]) ent_issuing[i] <= 1'b0;
          end
        end
        if (issue_elem[i]) begin
          ent_k[i]    <= ent_k[i] + 32'd1;
          ent_p[i]    <= ent_p[i] + {{(EPOS_W - 1) {1'b0}}, 1'b1};
          ent_left[i] <= ent_left[i] - {{(BAG_W - 1) {1'b0}}, 1'b1};
        end
        if (load_hit[i]) ent_sent_q[i] <= 1'b1;
        if (load_last[i]) begin
          ent_ended_q[i] <= 1'b1;
          if (!ent_closing[i] && !issue_close[i]) ent_done[i] <= 1'b1;
        end
        if (close_hit[i]) ent_done[i] <= 1'b1;
      end

      // retire in bag order
      if (head_retire) begin
        ent_valid[ent_head] <= 1'b0;
        ent_head            <= ent_head + 1'b1;
      end

      // allocate on reservation
      if (w1_take) begin
        ent_valid[ent_tail]                         <= 1'b1;
        ent_issuing[ent_tail]                       <= 1'b1;
        ent_done[ent_tail]                          <= 1'b0;
        ent_started[ent_tail]                       <= 1'b0;
        ent_closing[ent_tail]                       <= 1'b0;
        ent_sent_q[ent_tail]                        <= 1'b0;
        ent_ended_q[ent_tail]                       <= 1'b0;
        ent_k[ent_tail]                             <= w1_k;
        ent_p[ent_tail]                             <= w1_p;
        ent_left[ent_tail]                          <= w1_len;
        ent_ctx[ent_tail]                           <= w1_ctx;
        ent_slice[ent_tail]                         <= w1_slice;
        ent_slot_q[ent_tail*BAG_SLOT_W+:BAG_SLOT_W] <= w1_slot;
        ent_bag_q[ent_tail*BAG_W+:BAG_W]            <= w1_bag;
        ent_len_q[ent_tail*BAG_W+:BAG_W]            <= w1_len;
        ent_out_q[ent_tail*OUT_ADDR_W+:OUT_ADDR_W]  <= res_addr;
        ent_tail                                    <= ent_tail + 1'b1;
      end

      ent_count <= ent_count + {{ENTRY_W{1'b0}}, w1_take} - {{ENTRY_W{1'b0}}, head_retire};
    end
  end

endmodule
