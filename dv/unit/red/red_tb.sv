// Class members are read through handles, which -Wall does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package red_tb_pkg;

  // TEST SETTINGS
  class red_cfg;
    string name;
    int sweep;  // bags from the cross of dims and lens, once each
    int nbags;
    int pools[$];
    int ofmts[$];
    int dims[$];
    int lens[$];
    int random_dim;  // percent of bags with a dimension drawn from 4 to 1024
    int special;  // per mille of elements
    int weight_special;  // per mille of weights
    int zero_pct;
    int cancel;  // per mille of elements that negate the row before
    int cut_pct;
    int gap_pct;
    int stall_pct;
    int slots;

    function new(string test_name);
      name = test_name;
      sweep = 0;
      nbags = 40;
      pools = '{0, 1, 2, 3};
      ofmts = '{0, 1, 2};
      dims = '{4, 17, 64, 128, 1024};
      lens = '{0, 1, 2, 8, 33};
      random_dim = 0;
      special = 3;
      weight_special = 20;
      zero_pct = 10;
      cancel = 20;
      cut_pct = 0;
      gap_pct = 20;
      stall_pct = 20;
      slots = 8;
    endfunction
  endclass

  // ONE BAG AND ITS TOKENS
  class red_bag;
    int id;
    int dim;
    int n;
    int pool;
    int ofmt;
    int tag;
    int slot;
    int out_addr;
    int words;
    int flags;
    int cut;
    int kinds[$];
    int rows[$];  // data row of each token, -1 for END
    int cuts[$];
    int token_flags[$];
    int next_token;
    int next_word;
    bit all_sent;
    bit freed;
    bit done;
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */

module red_tb;

  import red_tb_pkg::*;

  `include "emb_defs.vh"

  // REFERENCE MODEL
  import "DPI-C" function void red_init(input int seed);
  import "DPI-C" function int red_bag_new(
    input int dim,
    input int n,
    input int pool,
    input int ofmt,
    input int special,
    input int weight_special,
    input int zero_pct,
    input int cancel
  );
  import "DPI-C" function int red_elem(
    input int id,
    input int row,
    input int element
  );
  import "DPI-C" function int red_weight(
    input int id,
    input int row
  );
  import "DPI-C" function int red_zero(
    input int id,
    input int row
  );
  import "DPI-C" function void red_bag_cut(input int id);
  import "DPI-C" function int red_out_word32(
    input int id,
    input int k
  );
  import "DPI-C" function void red_describe(
    input int id,
    input int element
  );
  import "DPI-C" function void red_bag_free(input int id);

  localparam int SLOTS = BAG_SLOTS;
  localparam int ROW = 32'(KIND_ROW);
  localparam int ZERO = 32'(KIND_ZERO);
  localparam int END = 32'(KIND_END);
  localparam int FP32 = 32'(OFMT_FP32);
  localparam int WORD_LANES = STREAM_W / 32;
  localparam int STALL_LIMIT = 5000;
  localparam int TEST_CYCLE_LIMIT = 3000000;
  localparam int DETAIL_LIMIT = 4;

  // CLOCK AND RESET
  bit   clk;
  logic rst_n;

  always #5 clk = !clk;

  // DUT PORTS
  logic chk_valid;
  wire chk_ready;
  logic [LANES*32-1:0] chk_data;
  logic [LANES-1:0] chk_mask;
  logic [5:0] chk_index;
  logic chk_row_first;
  logic chk_row_last;
  logic [KIND_W-1:0] chk_kind;
  logic chk_cut;
  logic [BFLAG_W-1:0] chk_flags;
  logic [TAG_W-1:0] chk_tag;
  logic [BAG_SLOT_W-1:0] chk_slot;
  logic chk_bag_first;
  logic chk_bag_last;
  logic [31:0] chk_weight;
  logic [BAG_W-1:0] chk_bag_len;
  logic [OUT_ADDR_W-1:0] chk_out_addr;
  logic [DIM_W-1:0] chk_dim;
  logic [POOL_W-1:0] chk_pool;
  logic [OFMT_W-1:0] chk_ofmt;
  wire ow_valid;
  logic ow_ready;
  wire [OUT_ADDR_W-1:0] ow_addr;
  wire [STREAM_W-1:0] ow_data;
  wire ow_last;
  wire [BFLAG_W-1:0] ow_flags;
  wire red_slot_free;
  wire [BAG_SLOT_W-1:0] red_slot_id;

  emb_red dut (
      .clk(clk),
      .rst_n(rst_n),
      .chk_valid(chk_valid),
      .chk_ready(chk_ready),
      .chk_data(chk_data),
      .chk_mask(chk_mask),
      .chk_index(chk_index),
      .chk_row_first(chk_row_first),
      .chk_row_last(chk_row_last),
      .chk_kind(chk_kind),
      .chk_cut(chk_cut),
      .chk_flags(chk_flags),
      .chk_tag(chk_tag),
      .chk_slot(chk_slot),
      .chk_bag_first(chk_bag_first),
      .chk_bag_last(chk_bag_last),
      .chk_weight(chk_weight),
      .chk_bag_len(chk_bag_len),
      .chk_out_addr(chk_out_addr),
      .chk_dim(chk_dim),
      .chk_pool(chk_pool),
      .chk_ofmt(chk_ofmt),
      .ow_valid(ow_valid),
      .ow_ready(ow_ready),
      .ow_addr(ow_addr),
      .ow_data(ow_data),
      .ow_last(ow_last),
      .ow_flags(ow_flags),
      .red_slot_free(red_slot_free),
      .red_slot_id(red_slot_id)
  );

  // RUN STATE
  int seed;
  string build_name;
  int errors;
  int details;
  longint cycle;

  red_bag plan[$];
  red_bag live[$];
  red_bag slot_bag[SLOTS];
  int reserved[OUT_WORDS];
  int out_next;
  int current_slot;
  int current_chunk;
  int chunks_accepted;
  int words_seen;

  `include "dv/unit/unit_verdict.svh"

  // HELPERS
  function automatic int pick(int values[$]);
    return values[$urandom_range(values.size()-1)];
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int out_words(int dim, int ofmt);
    int bytes = dim * (ofmt == FP32 ? 4 : 2);
    return (bytes + STREAM_W / 8 - 1) / (STREAM_W / 8);
  endfunction

  function automatic int chunks_of(int dim);
    return (dim + LANES - 1) / LANES;
  endfunction

  function automatic string pool_name(int pool);
    case (pool)
      0: return "sum";
      1: return "wsum";
      2: return "mean";
      default: return "max";
    endcase
  endfunction

  function automatic string ofmt_name(int ofmt);
    case (ofmt)
      0: return "fp32";
      1: return "fp16";
      default: return "bf16";
    endcase
  endfunction

  function automatic string bag_text(red_bag bag);
    string text;
    string kinds;
    kinds = "";
    foreach (bag.kinds[t]) begin
      case (bag.kinds[t])
        ROW: kinds = {kinds, "R"};
        ZERO: kinds = {kinds, bag.cuts[t] != 0 ? "c" : "Z"};
        default: kinds = {kinds, bag.cuts[t] != 0 ? "e" : "E"};
      endcase
    end
    text = $sformatf(
        "bag %0d dim=%0d n=%0d %s->%s slot=%0d out_addr=%0d flags=%03b tokens=%s",
        bag.id,
        bag.dim,
        bag.n,
        pool_name(
            bag.pool
        ),
        ofmt_name(
            bag.ofmt
        ),
        bag.slot,
        bag.out_addr,
        bag.flags,
        kinds
    );
    return text;
  endfunction

  function automatic void error(string text);
    errors++;
    if (details < DETAIL_LIMIT) $display("  ERROR cycle %0d: %s", cycle, text);
    details++;
  endfunction

  // BAG PLANNING
  function automatic red_bag make_bag(int dim, int n, int pool, int ofmt);
    red_bag bag = new();
    bag.dim = dim;
    bag.n = n;
    bag.pool = pool;
    bag.ofmt = ofmt;
    bag.words = out_words(dim, ofmt);
    return bag;
  endfunction

  // Rows and tokens are drawn when the bag opens, to keep the model's table small.
  function automatic void open_bag(red_cfg cfg, red_bag bag);
    int n = bag.n;
    int cut_row;
    int cut_flag;
    bag.tag = $urandom_range(NUM_TAGS - 1);
    bag.id = red_bag_new(bag.dim, n, bag.pool, bag.ofmt, cfg.special, cfg.weight_special,
                         cfg.zero_pct, cfg.cancel);
    bag.cut = (n > 0 && chance(cfg.cut_pct)) ? 1 : 0;
    cut_flag = chance(50) ? (1 << BFLAG_ERROR) : (1 << BFLAG_ABORTED);

    if (n == 0) begin
      bag.kinds.push_back(END);
      bag.rows.push_back(-1);
      bag.cuts.push_back(0);
      bag.token_flags.push_back(1 << BFLAG_EMPTY);
    end else if (bag.cut == 0) begin
      for (int row = 0; row < n; row++) begin
        bit zero = red_zero(bag.id, row) != 0;
        bag.kinds.push_back(zero ? ZERO : ROW);
        bag.rows.push_back(row);
        bag.cuts.push_back(0);
        bag.token_flags.push_back(zero ? (1 << BFLAG_ERROR) : 0);
      end
    end else begin
      // A cut bag ends early with an END token, or carries a cut ZERO row
      // followed by rows that were already in flight or cut as well.
      red_bag_cut(bag.id);
      cut_row = $urandom_range(n - 1);
      for (int row = 0; row < cut_row; row++) begin
        bit zero = red_zero(bag.id, row) != 0;
        bag.kinds.push_back(zero ? ZERO : ROW);
        bag.rows.push_back(row);
        bag.cuts.push_back(0);
        bag.token_flags.push_back(zero ? (1 << BFLAG_ERROR) : 0);
      end
      if (chance(50)) begin
        bag.kinds.push_back(END);
        bag.rows.push_back(-1);
        bag.cuts.push_back(1);
        bag.token_flags.push_back(cut_flag);
      end else begin
        for (int row = cut_row; row < n; row++) begin
          bit cut_this = row == cut_row || chance(50);
          bag.kinds.push_back(cut_this ? ZERO : ROW);
          bag.rows.push_back(row);
          bag.cuts.push_back(cut_this ? 1 : 0);
          bag.token_flags.push_back(cut_this ? cut_flag : 0);
        end
      end
    end

    bag.flags = 0;
    foreach (bag.token_flags[t]) bag.flags |= bag.token_flags[t];
  endfunction

  function automatic void make_plan(red_cfg cfg);
    plan.delete();
    if (cfg.sweep != 0) begin
      foreach (cfg.pools[p])
      foreach (cfg.ofmts[o])
      foreach (cfg.dims[d])
      foreach (cfg.lens[l])
      plan.push_back(make_bag(cfg.dims[d], cfg.lens[l], cfg.pools[p], cfg.ofmts[o]));
    end else begin
      for (int b = 0; b < cfg.nbags; b++) begin
        int dim = chance(cfg.random_dim) ? $urandom_range(DIM_MAX, DIM_MIN) : pick(cfg.dims);
        plan.push_back(make_bag(dim, pick(cfg.lens), pick(cfg.pools), pick(cfg.ofmts)));
      end
    end
  endfunction

  // OUTPUT BUFFER WORDS
  function automatic bit reserve(red_bag bag);
    for (int w = 0; w < bag.words; w++) if (reserved[(out_next+w)%OUT_WORDS] >= 0) return 0;
    bag.out_addr = out_next;
    return 1;
  endfunction

  function automatic void hold_words(red_bag bag);
    for (int w = 0; w < bag.words; w++) reserved[(bag.out_addr+w)%OUT_WORDS] = bag.id;
    out_next = (out_next + bag.words + $urandom_range(3)) % OUT_WORDS;
  endfunction

  function automatic red_bag find_live(int id);
    foreach (live[k]) if (live[k].id == id) return live[k];
    return null;
  endfunction

  // CHUNK DRIVE
  task automatic drive_idle();
    chk_valid <= 1'b0;
    chk_data <= '0;
    chk_mask <= '0;
    chk_index <= '0;
    chk_row_first <= 1'b0;
    chk_row_last <= 1'b0;
    chk_kind <= KIND_ROW;
    chk_cut <= 1'b0;
    chk_flags <= '0;
    chk_tag <= '0;
    chk_slot <= '0;
    chk_bag_first <= 1'b0;
    chk_bag_last <= 1'b0;
    chk_weight <= '0;
    chk_bag_len <= '0;
    chk_out_addr <= '0;
    chk_dim <= '0;
    chk_pool <= '0;
    chk_ofmt <= '0;
  endtask

  task automatic drive_chunk(red_bag bag, int chunk);
    int token = bag.next_token;
    int kind = bag.kinds[token];
    int row = bag.rows[token];
    int last_chunk = kind == END ? 0 : chunks_of(bag.dim) - 1;
    logic [LANES*32-1:0] data;
    logic [LANES-1:0] mask;

    data = '0;
    mask = '0;
    if (kind != END) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int element = chunk * LANES + lane;
        if (element < bag.dim) begin
          mask[lane] = 1'b1;
          if (kind == ROW) data[32*lane+:32] = red_elem(bag.id, row, element);
        end
      end
    end

    chk_valid <= 1'b1;
    chk_data <= data;
    chk_mask <= mask;
    chk_index <= 6'(chunk);
    chk_row_first <= chunk == 0;
    chk_row_last <= chunk == last_chunk;
    chk_kind <= KIND_W'(kind);
    chk_cut <= bag.cuts[token] != 0;
    chk_flags <= BFLAG_W'(bag.token_flags[token]);
    chk_tag <= TAG_W'(bag.tag);
    chk_slot <= BAG_SLOT_W'(bag.slot);
    chk_bag_first <= token == 0;
    chk_bag_last <= token == bag.kinds.size() - 1;
    chk_weight <= row >= 0 ? red_weight(bag.id, row) : 32'h3F80_0000;
    chk_bag_len <= BAG_W'(bag.n);
    chk_out_addr <= OUT_ADDR_W'(bag.out_addr);
    chk_dim <= DIM_W'(bag.dim);
    chk_pool <= POOL_W'(bag.pool);
    chk_ofmt <= OFMT_W'(bag.ofmt);
  endtask

  // OUTPUT WORD CHECK
  task automatic check_word();
    int id = reserved[ow_addr];
    red_bag bag;
    int word;
    bit bad_data;

    if (id < 0) begin
      error($sformatf("output word at unreserved address %0d", ow_addr));
      return;
    end
    bag  = find_live(id);
    word = (int'(ow_addr) - bag.out_addr + OUT_WORDS) % OUT_WORDS;
    if (!bag.all_sent)
      error($sformatf("word %0d before the last chunk of %s", word, bag_text(bag)));
    if (word != bag.next_word)
      error($sformatf(
            "word %0d out of order, expected word %0d of %s", word, bag.next_word, bag_text(bag)));
    if (ow_last != (word == bag.words - 1))
      error($sformatf("ow_last=%0d on word %0d of %0d, %s", ow_last, word, bag.words, bag_text(bag)
            ));
    if (int'(ow_flags) != bag.flags)
      error($sformatf(
            "ow_flags=%03b expected %03b on word %0d, %s", ow_flags, bag.flags, word, bag_text(bag)
            ));

    bad_data = 0;
    for (int k = 0; k < WORD_LANES; k++) begin
      int expected = red_out_word32(id, word * WORD_LANES + k);
      int seen = ow_data[32*k+:32];
      if (seen != expected && !bad_data) begin
        int element = bag.ofmt == FP32 ? word * WORD_LANES + k : 2 * (word * WORD_LANES + k);
        if (bag.ofmt != FP32 && seen[15:0] == expected[15:0]) element++;
        bad_data = 1;
        if (element >= bag.dim)
          error($sformatf(
                "seed=%0d build=%s %s word %0d byte %0d past the bag end: expected %08x seen %08x",
                seed,
                build_name,
                bag_text(
                    bag
                ),
                word,
                4 * k,
                expected,
                seen
                ));
        else begin
          error($sformatf(
                "seed=%0d build=%s %s word %0d element %0d: expected %08x seen %08x",
                seed,
                build_name,
                bag_text(
                    bag
                ),
                word,
                element,
                expected,
                seen
                ));
          if (details <= DETAIL_LIMIT && bag.cut == 0) red_describe(id, element);
        end
      end
    end

    reserved[ow_addr] = -1;
    bag.next_word = word + 1;
    words_seen++;
    if (word == bag.words - 1) begin
      bag.done = 1;
      bag.next_word = bag.words;
    end
  endtask

  // ONE TEST
  task automatic reset_dut();
    rst_n <= 1'b0;
    drive_idle();
    ow_ready <= 1'b0;
    // Flops that start low in reset see no edge, so they clear at the first clock.
    for (int k = 0; k < 4; k++) begin
      @(posedge clk);
      cycle++;
      if (k > 0 && (ow_valid || red_slot_free)) error("ow_valid or red_slot_free during reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);
    cycle++;
  endtask

  task automatic run_test(red_cfg cfg);
    int quiet;
    longint start;
    bit ow_hold;
    logic [OUT_ADDR_W+STREAM_W+1+BFLAG_W-1:0] ow_payload;
    bit chunk_out;
    int total;

    errors  = 0;
    details = 0;
    live.delete();
    foreach (slot_bag[s]) slot_bag[s] = null;
    foreach (reserved[w]) reserved[w] = -1;
    out_next = $urandom_range(OUT_WORDS - 1);
    current_slot = -1;
    current_chunk = 0;
    chunks_accepted = 0;
    words_seen = 0;
    ow_hold = 0;
    chunk_out = 0;
    ow_payload = '0;

    make_plan(cfg);
    total = plan.size();
    reset_dut();
    start = cycle;
    quiet = 0;

    while (1) begin
      bit progress = 0;
      bit work_left;

      @(posedge clk);
      cycle++;

      // OUTPUT SIDE
      if (ow_hold && !(ow_valid && {ow_addr, ow_data, ow_last, ow_flags} == ow_payload))
        error("ow payload changed or ow_valid fell while ow_ready was low");
      ow_hold = ow_valid && !ow_ready;
      ow_payload = {ow_addr, ow_data, ow_last, ow_flags};
      if (ow_valid && ow_ready) begin
        check_word();
        progress = 1;
      end

      if (red_slot_free) begin
        red_bag bag = slot_bag[red_slot_id];
        if (bag == null || !bag.all_sent || bag.freed)
          error($sformatf("red_slot_free for slot %0d that holds no finished bag", red_slot_id));
        else begin
          bag.freed = 1;
          slot_bag[red_slot_id] = null;
          if (red_slot_id + 1 < SLOTS && slot_bag[red_slot_id+1] == bag) slot_bag[red_slot_id+1] = null;
        end
        progress = 1;
      end

      // CHUNK ACCEPTED
      if (chk_valid && chk_ready) begin
        red_bag bag = slot_bag[current_slot];
        chunks_accepted++;
        progress  = 1;
        chunk_out = 0;
        if (chk_row_last) begin
          bag.next_token++;
          current_slot  = -1;
          current_chunk = 0;
          if (bag.next_token == bag.kinds.size()) bag.all_sent = 1;
        end else current_chunk++;
      end

      // RETIRE FINISHED BAGS
      for (int k = live.size() - 1; k >= 0; k--)
      if (live[k].done && live[k].freed) begin
        red_bag_free(live[k].id);
        live.delete(k);
      end

      // OPEN BAGS IN FREE SLOTS
      for (int s = 0; s < cfg.slots; s++)
      if (slot_bag[s] == null && plan.size() > 0 && chance(70)) begin
        bit pair = plan[0].dim > ACC_SLOT_CHUNKS * LANES;
        if (pair && (s % 2 != 0 || slot_bag[s+1] != null)) continue;
        if (reserve(plan[0])) begin
          red_bag bag = plan.pop_front();
          open_bag(cfg, bag);
          hold_words(bag);
          bag.slot = s;
          slot_bag[s] = bag;
          if (pair) slot_bag[s+1] = bag;
          live.push_back(bag);
        end
      end

      // NEXT CHUNK
      if (!chunk_out) begin
        if (current_slot < 0) begin
          int ready_slots[$];
          for (int s = 0; s < cfg.slots; s++)
          if (slot_bag[s] != null && slot_bag[s].slot == s && !slot_bag[s].all_sent) ready_slots.push_back(s);
          if (ready_slots.size() > 0) current_slot = pick(ready_slots);
        end
        if (current_slot >= 0 && !chance(cfg.gap_pct)) begin
          drive_chunk(slot_bag[current_slot], current_chunk);
          chunk_out = 1;
        end else chk_valid <= 1'b0;
      end
      ow_ready <= !chance(cfg.stall_pct);

      // END AND WATCHDOG
      work_left = plan.size() > 0 || live.size() > 0;
      if (!work_left) break;
      quiet = progress ? 0 : quiet + 1;
      if (quiet > STALL_LIMIT || cycle - start > longint'(TEST_CYCLE_LIMIT)) begin
        error($sformatf(
              "watchdog: no progress for %0d cycles, %0d bags not started, %0d live",
              quiet,
              plan.size(),
              live.size()
              ));
        foreach (live[k])
        $display(
            "    live %s sent=%0d words=%0d/%0d freed=%0d",
            bag_text(
                live[k]
            ),
            live[k].all_sent,
            live[k].next_word,
            live[k].words,
            live[k].freed
        );
        break;
      end
    end

    // TRAILING CYCLES
    chk_valid <= 1'b0;
    ow_ready  <= 1'b1;
    repeat (50) begin
      @(posedge clk);
      cycle++;
      if (errors == 0 && (ow_valid || red_slot_free))
        error("ow_valid or red_slot_free after every bag finished");
    end

    test_verdict(cfg.name, build_name, seed, errors,
                 $sformatf("bags=%0d chunks=%0d words=%0d cycles=%0d", total, chunks_accepted,
                           words_seen, cycle - start));

    foreach (live[k]) red_bag_free(live[k].id);
    live.delete();
    plan.delete();
  endtask

  // LEAF CHECKS
  // The reducer only ever sees the canonical NaN, which the NaN tests of emb_fp32_max and
  // emb_fp32_to_bf16 cannot tell from other NaNs, so the leaves are also driven on their own.
  import "DPI-C" function int unsigned emb_f32_max(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function shortint unsigned emb_f32_to_bf16(input int unsigned f);
  import "DPI-C" function shortint unsigned emb_f32_to_f16(input int unsigned f);

  logic [31:0] leaf_a;
  logic [31:0] leaf_b;
  wire [31:0] leaf_max;
  wire [15:0] leaf_bf16;
  wire [15:0] leaf_fp16;

  emb_fp32_max u_leaf_max (
      .a  (leaf_a),
      .b  (leaf_b),
      .max(leaf_max)
  );

  emb_fp32_to_bf16 u_leaf_bf16 (
      .in (leaf_a),
      .out(leaf_bf16)
  );

  emb_fp32_to_fp16 u_leaf_fp16 (
      .in (leaf_a),
      .out(leaf_fp16)
  );

  // NaNs of both signs, quiet and signaling, with low, high and single fraction bits
  function automatic void leaf_values(ref int unsigned values[$]);
    int unsigned fixed[] = '{
        32'h7F80_0001, 32'h7F80_0100, 32'h7FBF_FFFF, 32'h7FC0_0000, 32'h7FC0_0001, 32'h7FFF_FFFF,
        32'h7FA0_0000, 32'hFF80_0001, 32'hFFBF_FFFF, 32'hFFC0_0000, 32'hFFFF_FFFF, 32'hFFE0_8000,
        32'h7F80_0000, 32'hFF80_0000, 32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h8000_0001,
        32'h007F_FFFF, 32'h807F_FFFF, 32'h0080_0000, 32'h7F7F_FFFF, 32'hFF7F_FFFF, 32'h3F80_0000,
        32'hBF80_0000, 32'h3F80_8000, 32'h3F81_8000, 32'h477F_F000, 32'h3880_0000, 32'h3380_0000
    };
    values.delete();
    foreach (fixed[k]) values.push_back(fixed[k]);
    for (int k = 0; k < 200; k++) begin
      int unsigned fraction = $urandom() & 32'h007F_FFFF;
      values.push_back({1'($urandom_range(1)), 8'hFF, 23'(fraction == 0 ? 1 : fraction)});
      values.push_back($urandom());
    end
  endfunction

  task automatic run_leaf_special(string name);
    int unsigned values[$];
    int checked = 0;

    errors  = 0;
    details = 0;
    leaf_values(values);

    foreach (values[i]) begin
      shortint unsigned bf16_expected = emb_f32_to_bf16(values[i]);
      shortint unsigned fp16_expected = emb_f32_to_f16(values[i]);
      foreach (values[j]) begin
        int unsigned max_expected = emb_f32_max(values[i], values[j]);
        leaf_a = values[i];
        leaf_b = values[j];
        #1;
        if (leaf_max !== max_expected)
          error($sformatf("max(%08x, %08x) = %08x, expected %08x", values[i], values[j], leaf_max,
                          max_expected));
        checked++;
      end
      if (leaf_bf16 !== bf16_expected)
        error($sformatf("BF16 of %08x = %04x, expected %04x", values[i], leaf_bf16, bf16_expected));
      if (leaf_fp16 !== fp16_expected)
        error($sformatf("FP16 of %08x = %04x, expected %04x", values[i], leaf_fp16, fp16_expected));
    end

    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s build=%s seed=%0d values=%0d pairs=%0d", name, build_name, seed,
               values.size(), checked);
    end else if (is_known(name)) begin
      tests_known++;
      known_text = {known_text, " ", name};
      $display("KNOWN %s build=%s seed=%0d errors=%0d (listed known issue)", name, build_name, seed,
               errors);
    end else begin
      tests_failed++;
      $display("FAIL %s build=%s seed=%0d errors=%0d", name, build_name, seed, errors);
    end
  endtask

  // TEST LIST
  initial begin
    red_cfg cfg;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    read_test_args();
    build_name = LANES == 32 ? "large" : "small";
    void'($urandom(seed));
    red_init(seed);
    cycle = 0;
    rst_n = 1'b0;
    ow_ready = 1'b0;

    // every pooling mode and output format over the dimensions and lengths
    for (int pool = 0; pool < 4; pool++)
    for (int ofmt = 0; ofmt < 3; ofmt++) begin
      cfg = new($sformatf("sweep_%s_%s", pool_name(pool), ofmt_name(ofmt)));
      cfg.sweep = 1;
      cfg.pools = '{pool};
      cfg.ofmts = '{ofmt};
      if (test_selected(cfg.name)) run_test(cfg);
    end

    cfg = new("zero_rows");
    cfg.dims = '{4, 17, 64, 128};
    cfg.lens = '{1, 2, 8, 33};
    cfg.zero_pct = 40;
    cfg.weight_special = 400;
    cfg.nbags = 80;
    if (test_selected(cfg.name)) run_test(cfg);

    cfg = new("cut_bags");
    cfg.dims = '{4, 17, 64, 128};
    cfg.lens = '{1, 2, 8, 33};
    cfg.cut_pct = 100;
    cfg.nbags = 60;
    if (test_selected(cfg.name)) run_test(cfg);

    cfg = new("cut_mixed");
    cfg.lens = '{0, 1, 2, 8, 33};
    cfg.cut_pct = 35;
    cfg.nbags = 80;
    cfg.dims = '{4, 17, 64, 128};
    if (test_selected(cfg.name)) run_test(cfg);

    cfg = new("interleave_full_rate");
    cfg.dims = '{4, 17, 64};
    cfg.lens = '{1, 2, 8, 33};
    cfg.gap_pct = 0;
    cfg.stall_pct = 0;
    cfg.nbags = 200;
    if (test_selected(cfg.name)) run_test(cfg);

    cfg = new("special_values");
    cfg.dims = '{4, 17, 64};
    cfg.lens = '{1, 2, 8};
    cfg.special = 250;
    cfg.weight_special = 250;
    cfg.cancel = 150;
    cfg.nbags = 150;
    if (test_selected(cfg.name)) run_test(cfg);

    cfg = new("backpressure");
    cfg.dims = '{4, 17, 64, 128};
    cfg.gap_pct = 50;
    cfg.stall_pct = 75;
    cfg.nbags = 60;
    if (test_selected(cfg.name)) run_test(cfg);

    cfg = new("one_slot");
    cfg.slots = 1;
    cfg.nbags = 40;
    if (test_selected(cfg.name)) run_test(cfg);

    cfg = new("random_mix");
    cfg.random_dim = 40;
    cfg.lens = '{0, 1, 2, 3, 5, 8, 13, 33, 40};
    cfg.cut_pct = 10;
    cfg.special = 20;
    cfg.nbags = 150;
    if (test_selected(cfg.name)) run_test(cfg);

    if (test_selected("leaf_special")) run_leaf_special("leaf_special");

    if (tests_known > 0) $display("known issues failing:%s", known_text);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed > 0 || tests_passed + tests_known == 0) $fatal(1, "emb_red unit test failed");
    $finish;
  end

endmodule
