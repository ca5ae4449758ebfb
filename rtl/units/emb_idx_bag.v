// Bag walker, slice steering, output reservation and index issue.
module emb_idx_bag (
    clk,
    rst_n,
    ex_start,
    ex_run,
    ex_finish,
    ex_nbags,
    ex_short,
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
    ex_p_end,
    ex_commit_k,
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
    s0_valid,
    s0_kind,
    s0_entry,
    s0_k,
    s0_first,
    s0_last,
    buf_rd_en,
    buf_rd_p,
    ent_slot,
    ent_slice,
    ent_bag,
    ent_len,
    ent_out_addr,
    ent_sent,
    tail_p,
    bag_idle,
    bags_reserved,
    bo_req,
    bo_bag,
    bo_grant
);

  `include "emb_defs.vh"

  localparam FREE_W = ROB_ADDR_W + 1;
  localparam EPOS_W = 11;
  localparam ENTRIES = 4;
  localparam ENTRY_W = 2;
  localparam PAIRS = BAG_SLOTS / 2;
  localparam S0_ELEM = 2'd0;
  localparam S0_EMPTY = 2'd1;
  localparam S0_CLOSE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire ex_start;
  input wire ex_run;
  input wire ex_finish;
  input wire [BAG_W-1:0] ex_nbags;
  input wire ex_short;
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
  input wire [EPOS_W-1:0] ex_p_end;
  input wire [31:0] ex_commit_k;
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
  input wire row_credit;
  input wire ld_valid;
  input wire [ENTRY_W-1:0] ld_entry;
  input wire ld_last;
  output wire s0_valid;
  output reg [1:0] s0_kind;
  output wire [ENTRY_W-1:0] s0_entry;
  output wire [31:0] s0_k;
  output wire s0_first;
  output wire s0_last;
  output wire buf_rd_en;
  output wire [9:0] buf_rd_p;
  output wire [ENTRIES*BAG_SLOT_W-1:0] ent_slot;
  output wire [ENTRIES*PORT_W-1:0] ent_slice;
  output wire [ENTRIES*BAG_W-1:0] ent_bag;
  output wire [ENTRIES*BAG_W-1:0] ent_len;
  output wire [ENTRIES*OUT_ADDR_W-1:0] ent_out_addr;
  output wire [ENTRIES-1:0] ent_sent;
  output reg [EPOS_W-1:0] tail_p;
  output wire bag_idle;
  output reg [BAG_W-1:0] bags_reserved;
  output wire bo_req;
  output wire [BAG_W-1:0] bo_bag;
  input wire bo_grant;

  integer i;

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

  // OPEN BAGS, ALLOCATED AND RETIRED IN BAG ORDER
  reg [ENTRIES-1:0] ent_valid;
  reg [ENTRIES-1:0] ent_issuing;
  reg [ENTRIES-1:0] ent_done;
  reg [ENTRIES-1:0] ent_started;
  reg [ENTRIES-1:0] ent_closing;
  reg [ENTRIES-1:0] ent_sent_q;
  reg [31:0] ent_k[0:ENTRIES-1];
  reg [EPOS_W-1:0] ent_p[0:ENTRIES-1];
  reg [BAG_W-1:0] ent_left[0:ENTRIES-1];
  reg [ENTRIES*BAG_SLOT_W-1:0] ent_slot_q;
  reg [ENTRIES*PORT_W-1:0] ent_slice_q;
  reg [ENTRIES*BAG_W-1:0] ent_bag_q;
  reg [ENTRIES*BAG_W-1:0] ent_len_q;
  reg [ENTRIES*OUT_ADDR_W-1:0] ent_out_q;
  reg [ENTRY_W-1:0] ent_head;
  reg [ENTRY_W-1:0] ent_tail;
  reg [ENTRY_W:0] ent_count;
  reg [ENTRY_W-1:0] rr_ptr;

  assign ent_slot     = ent_slot_q;
  assign ent_slice    = ent_slice_q;
  assign ent_bag      = ent_bag_q;
  assign ent_len      = ent_len_q;
  assign ent_out_addr = ent_out_q;
  assign ent_sent     = ent_sent_q;

  // SLOT STATE PER SLICE
  reg     [NUM_PORTS*BAG_SLOTS-1:0] slot_busy;
  reg     [    NUM_PORTS*PAIRS-1:0] slot_pair;  // both slots of the pair hold one bag

  // SLOTS THE BAG CAN TAKE
  // A bag of a job with ex_pair takes an aligned pair of free slots and is known by the even
  // one, whose accumulators run on into the odd one's.
  reg     [NUM_PORTS*BAG_SLOTS-1:0] slot_usable;
  reg                               pair_free;
  integer                           s;
  integer                           k;

  always @(*) begin
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      for (k = 0; k < PAIRS; k = k + 1) begin
        pair_free = !slot_busy[s*BAG_SLOTS+2*k] && !slot_busy[s*BAG_SLOTS+2*k+1];
        slot_usable[s*BAG_SLOTS+2*k] = ex_pair ? pair_free : !slot_busy[s*BAG_SLOTS+2*k];
        slot_usable[s*BAG_SLOTS+2*k+1] = !ex_pair && !slot_busy[s*BAG_SLOTS+2*k+1];
      end
    end
  end

  // STEERING, MOST FREE ROB BEATS AMONG SLICES THAT CAN TAKE THE BAG
  // The slice is chosen a cycle ahead to keep slc_free_beats off the walker, and only the
  // slot is taken from the current slot state. Steering is a heuristic, so an old choice
  // costs nothing but a retry when its slice has filled up meanwhile.
  reg                  best_ok;
  reg [    PORT_W-1:0] best_slice;
  reg [    FREE_W-1:0] best_free;
  reg [    PORT_W-1:0] steer_slice;
  reg                  steer_ok;
  reg [BAG_SLOT_W-1:0] steer_slot;
  reg [ BAG_SLOTS-1:0] steer_usable;

  always @(*) begin
    best_ok    = 1'b0;
    best_slice = {PORT_W{1'b0}};
    best_free  = {FREE_W{1'b0}};
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      if ((|slot_usable[s*BAG_SLOTS+:BAG_SLOTS]) &&
          (!best_ok || (slc_free_beats[s*FREE_W+:FREE_W] > best_free))) begin
        best_ok    = 1'b1;
        best_slice = s[PORT_W-1:0];
        best_free  = slc_free_beats[s*FREE_W+:FREE_W];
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

  // WALKER DECISIONS
  wire hd_term = bagq_data[34];
  wire hd_bad = bagq_data[33];
  wire hd_last = bagq_data[32];
  wire [31:0] hd_value = bagq_data[31:0];
  wire [BAG_W-1:0] hd_len = hd_value - walk_k;
  wire walk_live = ex_run && !walk_done && bagq_valid;
  wire [ENTRY_W:0] ent_limit = ex_short ? 3'd4 : 3'd2;
  wire w1_take = w1_valid && res_ready;
  wire                open_bag = walk_live && !ex_cut && !walk_first && !hd_bad && !hd_term &&
      !w1_valid && (ent_count < ent_limit) && steer_ok;

  assign bo_req = walk_live && !ex_cut && hd_bad;
  assign bo_bag = walk_bag;

  always @(*) begin
    bagq_pop = 1'b0;
    if (walk_live) begin
      if (ex_cut || hd_term) bagq_pop = 1'b1;
      else if (hd_bad) bagq_pop = bo_grant;
      else if (walk_first) bagq_pop = 1'b1;
      else bagq_pop = open_bag;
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

  // ISSUE SELECTION
  reg [ENTRIES-1:0] ready_e;
  reg [ENTRIES-1:0] close_e;
  reg               pick_ok;
  reg [ENTRY_W-1:0] pick;
  reg               long_found;
  reg [ENTRY_W-1:0] scan;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ready_e[i] = ent_valid[i] && ent_issuing[i] &&
          ((ent_left[i] == {BAG_W{1'b0}}) || (ent_k[i] < ex_commit_k));
      close_e[i] = ent_valid[i] && !ent_done[i] && !ent_closing[i];
    end
    pick_ok    = 1'b0;
    pick       = {ENTRY_W{1'b0}};
    long_found = 1'b0;
    if (ex_cut) begin
      for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
        scan = ent_head + i[ENTRY_W-1:0];
        if (close_e[scan]) begin
          pick_ok = 1'b1;
          pick    = scan;
        end
      end
    end else if (!ex_short) begin
      // one bag at a time, the oldest still issuing
      for (i = 0; i < ENTRIES; i = i + 1) begin
        scan = ent_head + i[ENTRY_W-1:0];
        if (!long_found && ent_valid[scan] && ent_issuing[scan]) begin
          long_found = 1'b1;
          pick_ok    = ready_e[scan];
          pick       = scan;
        end
      end
    end else begin
      for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
        scan = rr_ptr + i[ENTRY_W-1:0];
        if (ready_e[scan]) begin
          pick_ok = 1'b1;
          pick    = scan;
        end
      end
    end
  end

  wire s0_fire = ex_run && row_credit && pick_ok;

  always @(*) begin
    if (ex_cut) s0_kind = S0_CLOSE;
    else if (ent_left[pick] == {BAG_W{1'b0}}) s0_kind = S0_EMPTY;
    else s0_kind = S0_ELEM;
  end

  assign s0_valid  = s0_fire;
  assign s0_entry  = pick;
  assign s0_k      = ent_k[pick];
  assign s0_first  = !ent_started[pick];
  assign s0_last   = (ent_left[pick] <= {{(BAG_W - 1) {1'b0}}, 1'b1});
  assign buf_rd_en = s0_fire && (s0_kind == S0_ELEM);
  assign buf_rd_p  = ent_p[pick][9:0];

  // BUFFER TAIL, OLDEST ELEMENT STILL NEEDED
  wire [EPOS_W-1:0] tail_now = (ent_count != 0) ? ent_p[ent_head] : w1_valid ? w1_p : walk_p;
  wire              head_retire = (ent_count != 0) && ent_done[ent_head];

  assign bag_idle = walk_done && !w1_valid && (ent_count == 0);

  // SLOT RELEASE AND ALLOCATION
  // emb_red frees a pair with the id of its even slot.
  reg [NUM_PORTS*BAG_SLOTS-1:0] slot_release;
  reg [NUM_PORTS*BAG_SLOTS-1:0] slot_take;
  reg [    NUM_PORTS*PAIRS-1:0] pair_release;
  reg [    NUM_PORTS*PAIRS-1:0] pair_take;
  reg [         BAG_SLOT_W-1:0] release_id;
  reg                           release_hit;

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
      end

      // the tail holds while a job is cut, so unfetched positions are never released
      if (ex_finish) tail_p <= ex_p_end;
      else if (ex_run && !ex_cut) tail_p <= tail_now;
    end
  end

  // ENTRY TABLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid   <= {ENTRIES{1'b0}};
      ent_issuing <= {ENTRIES{1'b0}};
      ent_done    <= {ENTRIES{1'b0}};
      ent_started <= {ENTRIES{1'b0}};
      ent_closing <= {ENTRIES{1'b0}};
      ent_sent_q  <= {ENTRIES{1'b0}};
      ent_slot_q  <= {(ENTRIES * BAG_SLOT_W) {1'b0}};
      ent_slice_q <= {(ENTRIES * PORT_W) {1'b0}};
      ent_bag_q   <= {(ENTRIES * BAG_W) {1'b0}};
      ent_len_q   <= {(ENTRIES * BAG_W) {1'b0}};
      ent_out_q   <= {(ENTRIES * OUT_ADDR_W) {1'b0}};
      ent_head    <= {ENTRY_W{1'b0}};
      ent_tail    <= {ENTRY_W{1'b0}};
      ent_count   <= {(ENTRY_W + 1) {1'b0}};
      rr_ptr      <= {ENTRY_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ent_k[i]    <= 32'd0;
        ent_p[i]    <= {EPOS_W{1'b0}};
        ent_left[i] <= {BAG_W{1'b0}};
      end
    end else begin
      // issue
      if (s0_fire) begin
        if (s0_kind == S0_CLOSE) begin
          ent_closing[pick] <= 1'b1;
        end else begin
          ent_started[pick] <= 1'b1;
          rr_ptr            <= pick + 1'b1;
          if (s0_last) ent_issuing[pick] <= 1'b0;
        end
      end

      // Every entry has its own incrementers, so the pick selects a sum instead of feeding one.
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (s0_fire && (s0_kind == S0_ELEM) && (pick == i[ENTRY_W-1:0])) begin
          ent_k[i]    <= ent_k[i] + 32'd1;
          ent_p[i]    <= ent_p[i] + {{(EPOS_W - 1) {1'b0}}, 1'b1};
          ent_left[i] <= ent_left[i] - {{(BAG_W - 1) {1'b0}}, 1'b1};
        end
      end

      // tokens loaded for the slices
      if (ld_valid) begin
        ent_sent_q[ld_entry] <= 1'b1;
        if (ld_last) ent_done[ld_entry] <= 1'b1;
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
        ent_k[ent_tail]                             <= w1_k;
        ent_p[ent_tail]                             <= w1_p;
        ent_left[ent_tail]                          <= w1_len;
        ent_slot_q[ent_tail*BAG_SLOT_W+:BAG_SLOT_W] <= w1_slot;
        ent_slice_q[ent_tail*PORT_W+:PORT_W]        <= w1_slice;
        ent_bag_q[ent_tail*BAG_W+:BAG_W]            <= w1_bag;
        ent_len_q[ent_tail*BAG_W+:BAG_W]            <= w1_len;
        ent_out_q[ent_tail*OUT_ADDR_W+:OUT_ADDR_W]  <= res_addr;
        ent_tail                                    <= ent_tail + 1'b1;
      end

      ent_count <= ent_count + {{ENTRY_W{1'b0}}, w1_take} - {{ENTRY_W{1'b0}}, head_retire};
    end
  end

endmodule
