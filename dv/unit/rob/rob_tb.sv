// Class members are read through handles, which -Wall does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package rob_tb_pkg;

  typedef class rob_row;

  // TEST SETTINGS
  class rob_cfg;
    string name;
    int rows;  // row tokens to send
    int fmts[$];
    int dims[$];
    int random_dim_pct;
    int empty_pct;
    int bag_min;
    int bag_max;
    int zero_pct;
    int error_pct;  // percent of bursts with an error beat
    int fault_pct;  // percent of bags under the fault policy
    int cancels;  // tags cancelled during the test
    int lat_min;
    int lat_max;
    int sreq_gap_pct;
    int ar_stall_pct;
    int r_gap_pct;
    int dlv_stall_pct;
    int ev_stall_pct;
    int measure;  // report and check the sustained rate
    int opt_rows;  // optimizer row reads to send
    int opt_state_pct;  // percent of optimizer rows with a state read first
    int opt_dims[$];
    int opt_gap_pct;
    int fence_pct;  // percent of forward rows fenced while they wait
    int fence_hold_max;  // cycles a fence is held when no optimizer read clears it
    int need_opt_cut;  // the test must see a cut optimizer read
    int read_limit;  // BWD_READ_LIMIT, -1 for its reset value
    int fence_preload;  // fences set while the reset is held, on the 16 row addresses of the test
    int fence_ranges;  // fences over rows that meet or miss the fenced row's sectors, not the row itself

    function new(string test_name);
      name = test_name;
      rows = 400;
      fmts = '{0, 1, 2, 3, 4};
      dims = '{4, 17, 64, 128, 1024};
      random_dim_pct = 20;
      empty_pct = 3;
      bag_min = 1;
      bag_max = 12;
      zero_pct = 5;
      error_pct = 0;
      fault_pct = 0;
      cancels = 0;
      lat_min = 5;
      lat_max = 400;
      sreq_gap_pct = 20;
      ar_stall_pct = 20;
      r_gap_pct = 20;
      dlv_stall_pct = 20;
      ev_stall_pct = 30;
      measure = 0;
      opt_rows = 0;
      opt_state_pct = 50;
      opt_dims = '{4, 17, 100, 128, 1024};
      opt_gap_pct = 20;
      fence_pct = 0;
      fence_hold_max = 300;
      need_opt_cut = 0;
      read_limit = -1;
      fence_preload = 0;
      fence_ranges = 0;
    endfunction

    function void no_stalls();
      sreq_gap_pct = 0;
      ar_stall_pct = 0;
      r_gap_pct = 0;
      dlv_stall_pct = 0;
      ev_stall_pct = 0;
    endfunction

    // The throughput stream: FP16 rows of dimension 128, 32 rows a bag, nothing stalled
    function void rate_stream(int latency_min, int latency_max);
      fmts = '{1};
      dims = '{128};
      random_dim_pct = 0;
      empty_pct = 0;
      bag_min = 32;
      bag_max = 32;
      zero_pct = 0;
      lat_min = latency_min;
      lat_max = latency_max;
      no_stalls();
      measure = 1;
    endfunction
  endclass

  // ONE SLICE TOKEN WITH ITS EXPECTED DELIVERY
  class rob_token;
    int kind;
    longint addr;
    int beats;
    bit row_first;
    bit row_last;
    int flags;
    int row;  // row number in token order
    int issued;
    int burst_id;
    rob_row group;  // optimizer reads only
  endclass

  class rob_row;
    int number;
    int kind;
    int flags;
    int tag;
    int slot;
    bit bag_first;
    bit bag_last;
    int weight;
    int pos;
    int bag;
    int bag_len;
    int out_addr;
    int fmt;
    int scale;
    int dim;
    int policy;
    int pool;
    int ofmt;
    longint addr;  // byte address of the row
    int bytes;
    int pieces;
    int pieces_issued;
    int beats_issued;
    int error_resp;  // first errored beat's response, 0 when none
    int beats_seen;
    bit event_seen;
    bit opt;
    int entry;
    bit state;
    bit delivered;
    longint delivered_at;
  endclass

  class rob_burst;
    int id;
    longint addr;
    int beats;
    int next;
    longint due;
    int error_beat;
    int error_resp;
    rob_row row;
  endclass

  // A ROW FENCE ENTRY HELD BY THE TESTBENCH
  class rob_fence;
    int entry;
    int form;  // how the entry lies against the forward row it was made for
    rob_row row;
    longint addr;  // first byte of the updated row
    longint last;  // last byte of the updated row
    bit state_valid;
    longint state;  // Adagrad state word
    longint set_at;  // loop cycle in which the set was driven
    longint clr_at;  // loop cycle in which the clear was driven, -1 before
    int hold;  // cycles held when no optimizer read clears it
    int delay;  // cycles from the optimizer read's delivery to the clear
    rob_row group;  // optimizer row read whose delivery lets it clear
    bit stalled;  // the fenced row was seen held
    bit own_held;  // the row it was made for was held while it was set
    bit own_passed;  // that row passed the check while it was set
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */

module rob_tb;

  import rob_tb_pkg::*;

  `include "emb_defs.vh"

  localparam int PORT = EMB_BUILD_SMALL ? 0 : 1;
  localparam int ROW_ENTRIES_W = 8;
  localparam int FREE_BITS = ROB_ADDR_W + 1;
  localparam int STALL_LIMIT = 4000;
  localparam int DETAIL_LIMIT = 6;
  localparam int ROW = 32'(KIND_ROW);
  localparam int ZERO = 32'(KIND_ZERO);
  localparam int END = 32'(KIND_END);

  // CLOCK AND RESET
  bit   clk;
  logic rst_n;
  logic init_done;

  always #5 clk = !clk;

  // SLICE REQUEST
  logic sreq_valid;
  wire sreq_ready;
  logic [KIND_W-1:0] sreq_kind;
  logic [ADDR_W-1:0] sreq_addr;
  logic [PIECE_BEATS_W-1:0] sreq_beats;
  logic sreq_row_last;
  logic [ROW_BEATS_W-1:0] sreq_row_beats;
  logic [TAG_W-1:0] sreq_tag;
  logic [BAG_SLOT_W-1:0] sreq_slot;
  logic sreq_bag_first;
  logic sreq_bag_last;
  logic [31:0] sreq_weight;
  logic [POS_W-1:0] sreq_pos;
  logic [BFLAG_W-1:0] sreq_flags;
  logic [BAG_W-1:0] sreq_bag;
  logic [BAG_W-1:0] sreq_bag_len;
  logic [OUT_ADDR_W-1:0] sreq_out_addr;
  logic [FMT_W-1:0] sreq_fmt;
  logic sreq_scale;
  logic [DIM_W-1:0] sreq_dim;
  logic sreq_policy;
  logic [POOL_W-1:0] sreq_pool;
  logic [OFMT_W-1:0] sreq_ofmt;
  wire [FREE_BITS-1:0] slc_free_beats;
  logic [NUM_TAGS-1:0] cq_cancel;
  logic [NUM_TAGS-1:0] cq_cancel_abort;
  wire [NUM_TAGS-1:0] rd_tag_busy;

  // OPTIMIZER READS AND ROW FENCE
  logic orq_valid;
  wire orq_ready;
  logic [ADDR_W-1:0] orq_addr;
  logic [PIECE_BEATS_W-1:0] orq_beats;
  logic orq_row_first;
  logic orq_row_last;
  logic [TAG_W-1:0] orq_tag;
  logic [ORQ_ENTRY_W-1:0] orq_entry;
  logic orq_state;
  wire odl_valid;
  wire [DATA_W-1:0] odl_data;
  wire [ORQ_ENTRY_W-1:0] odl_entry;
  wire odl_state;
  wire odl_first;
  wire odl_last;
  wire [5:0] odl_offset;
  wire [1:0] odl_resp;
  wire odl_cut;
  wire [TAG_W-1:0] odl_tag;
  logic wfn_set_valid;
  logic [ORQ_ENTRY_W-1:0] wfn_set_entry;
  logic [ADDR_W-1:0] wfn_set_addr;
  logic [ADDR_W-1:0] wfn_set_last;
  logic wfn_set_state_valid;
  logic [ADDR_W-1:0] wfn_set_state;
  logic wfn_clr_valid;
  logic [ORQ_ENTRY_W-1:0] wfn_clr_entry;
  wire fnc_stall;

  // AXI READ
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [ADDR_W-1:0] m_axi_araddr;
  wire [AXI_LEN_W-1:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  wire m_axi_rready;

  // CONTROL READS, UNUSED HERE
  wire crd_req_ready;
  wire crd_ret_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTRL_ID_W-1:0] crd_ret_id;  // no control reads are made here
  wire [DATA_W-1:0] crd_ret_data;
  wire [1:0] crd_ret_resp;
  wire crd_ret_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // BETWEEN EMB_RD AND EMB_ROB
  wire slt_write;
  wire alc_valid;
  wire [KIND_W-1:0] alc_kind;
  wire alc_first;
  wire alc_last;
  wire [PIECE_BEATS_W-1:0] alc_beats;
  wire [5:0] alc_offset;
  wire [TAG_W-1:0] alc_tag;
  wire [BAG_SLOT_W-1:0] alc_slot;
  wire alc_bag_first;
  wire alc_bag_last;
  wire [31:0] alc_weight;
  wire [POS_W-1:0] alc_pos;
  wire [BFLAG_W-1:0] alc_flags;
  wire alc_opt;
  wire [ORQ_ENTRY_W-1:0] alc_entry;
  wire alc_state;
  wire [ROB_ADDR_W-1:0] alc_start;
  wire [ROW_ENTRIES_W-1:0] alc_row;
  wire [FREE_BITS-1:0] rob_free_beats;
  wire [ROW_ENTRIES_W:0] rob_free_rows;
  wire cnl_valid;
  wire [ROW_ENTRIES_W-1:0] cnl_row;
  wire [PIECE_BEATS_W-1:0] cnl_beats;
  wire cnl_abort;
  wire rwr_valid;
  wire [ROB_ADDR_W-1:0] rwr_addr;
  wire [ROW_ENTRIES_W-1:0] rwr_row;
  wire [DATA_W-1:0] rwr_data;
  wire [1:0] rwr_resp;
  wire rel_valid;
  wire [TAG_W-1:0] rel_tag;

  // DELIVERY AND EVENTS
  wire dlv_valid;
  logic dlv_ready;
  wire [DATA_W-1:0] dlv_data;
  wire [KIND_W-1:0] dlv_kind;
  wire dlv_meta;
  wire dlv_row_first;
  wire dlv_row_last;
  wire [5:0] dlv_offset;
  wire dlv_cut;
  wire [BFLAG_W-1:0] dlv_flags;
  wire [TAG_W-1:0] dlv_tag;
  wire [BAG_SLOT_W-1:0] dlv_slot;
  wire dlv_bag_first;
  wire dlv_bag_last;
  wire [31:0] dlv_weight;
  wire [BAG_W-1:0] dlv_bag_len;
  wire [OUT_ADDR_W-1:0] dlv_out_addr;
  wire [FMT_W-1:0] dlv_fmt;
  wire dlv_scale;
  wire [DIM_W-1:0] dlv_dim;
  wire [POOL_W-1:0] dlv_pool;
  wire [OFMT_W-1:0] dlv_ofmt;
  wire ev_valid;
  logic ev_ready;
  wire [ERR_CODE_W-1:0] ev_code;
  wire [TAG_W-1:0] ev_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TID_W-1:0] ev_ring;  // the ring is added by emb_csr
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BAG_W-1:0] ev_bag;
  wire [POS_W-1:0] ev_pos;
  wire ev_fault;
  wire ev_zero;

  // ROW CACHE
  wire rel_row;
  wire rel_opt;
  wire [ROW_BEATS_W-1:0] rel_beats;
  logic [BWD_LIMIT_W-1:0] bwd_read_limit;
  int limit_override;
  wire lkp_valid;
  wire lkp_ready;
  wire [ADDR_W-1:0] lkp_addr;
  wire [PIECE_BEATS_W-1:0] lkp_beats;
  wire [TAG_W-1:0] lkp_tag;
  wire [TABLE_W-1:0] lkp_table;
  wire [VER_W-1:0] lkp_version;
  wire [CLASS_W-1:0] lkp_class;
  wire lkp_nocache;
  wire iss_valid;
  wire iss_credit;
  wire [ADDR_W-1:0] iss_addr;
  wire [PIECE_BEATS_W-1:0] iss_beats;
  wire [ROB_ADDR_W-1:0] iss_start;
  wire [ROW_ENTRIES_W-1:0] iss_row;
  wire [TAG_W-1:0] iss_tag;
  wire iss_mshr_valid;
  wire [RC_MSHR_W-1:0] iss_mshr;
  wire [RC_LBEAT_W-1:0] iss_lbeat;
  wire [MSHRS-1:0] mshr_merged;
  wire drp_valid;
  wire [RC_MSHR_W-1:0] drp_mshr;
  wire fil_valid;
  wire [RC_MSHR_W-1:0] fil_mshr;
  wire [RC_LBEAT_W-1:0] fil_lbeat;
  wire fil_last;
  wire rwr_next;
  wire cwr_valid;
  wire [ROB_ADDR_W-1:0] cwr_addr;
  wire [ROW_ENTRIES_W-1:0] cwr_row;
  wire [DATA_W-1:0] cwr_data;
  wire [1:0] cwr_resp;
  wire [ADDR_W-1:0] fnc_next_addr;
  wire [ADDR_W-1:0] fnc_next_last;
  wire [FNC_CNT_W-1:0] fnc_passed;
  wire [FNC_CNT_W-1:0] fnc_delivered;
  wire sweep_wrap;
  wire inv_ready;
  wire [31:0] rc_hits;
  wire [31:0] rc_misses;
  wire [31:0] rc_merges;
  wire [31:0] rc_bypass;

  emb_rd #(
      .PORT_INDEX(PORT),
      .ROW_W(ROW_ENTRIES_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .sreq_valid(sreq_valid),
      .sreq_ready(sreq_ready),
      .sreq_kind(sreq_kind),
      .sreq_addr(sreq_addr),
      .sreq_beats(sreq_beats),
      .sreq_row_last(sreq_row_last),
      .sreq_row_beats(sreq_row_beats),
      .sreq_tag(sreq_tag),
      .sreq_slot(sreq_slot),
      .sreq_bag_first(sreq_bag_first),
      .sreq_bag_last(sreq_bag_last),
      .sreq_weight(sreq_weight),
      .sreq_pos(sreq_pos),
      .sreq_flags(sreq_flags),
      .sreq_table('0),
      .sreq_version('0),
      .sreq_class('0),
      .slc_free_beats(slc_free_beats),
      .orq_valid(orq_valid),
      .orq_ready(orq_ready),
      .orq_addr(orq_addr),
      .orq_beats(orq_beats),
      .orq_row_first(orq_row_first),
      .orq_row_last(orq_row_last),
      .bwd_read_limit(bwd_read_limit),
      .orq_tag(orq_tag),
      .orq_entry(orq_entry),
      .orq_state(orq_state),
      .cq_cancel(cq_cancel),
      .cq_cancel_abort(cq_cancel_abort),
      .rd_tag_busy(rd_tag_busy),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .crd_req_valid(1'b0),
      .crd_req_ready(crd_req_ready),
      .crd_req_addr('0),
      .crd_req_len('0),
      .crd_req_id('0),
      .crd_ret_valid(crd_ret_valid),
      .crd_ret_id(crd_ret_id),
      .crd_ret_data(crd_ret_data),
      .crd_ret_resp(crd_ret_resp),
      .crd_ret_last(crd_ret_last),
      .slt_write(slt_write),
      .alc_valid(alc_valid),
      .alc_kind(alc_kind),
      .alc_first(alc_first),
      .alc_last(alc_last),
      .alc_beats(alc_beats),
      .alc_offset(alc_offset),
      .alc_tag(alc_tag),
      .alc_slot(alc_slot),
      .alc_bag_first(alc_bag_first),
      .alc_bag_last(alc_bag_last),
      .alc_weight(alc_weight),
      .alc_pos(alc_pos),
      .alc_flags(alc_flags),
      .alc_opt(alc_opt),
      .alc_entry(alc_entry),
      .alc_state(alc_state),
      .rob_free_beats(rob_free_beats),
      .rob_free_rows(rob_free_rows),
      .cnl_valid(cnl_valid),
      .cnl_row(cnl_row),
      .cnl_beats(cnl_beats),
      .cnl_abort(cnl_abort),
      .rwr_valid(rwr_valid),
      .rwr_addr(rwr_addr),
      .rwr_row(rwr_row),
      .rwr_data(rwr_data),
      .rwr_resp(rwr_resp),
      .rel_valid(rel_valid),
      .rel_tag(rel_tag),
      .rel_row(rel_row),
      .rel_opt(rel_opt),
      .rel_beats(rel_beats),
      .lkp_valid(lkp_valid),
      .lkp_ready(lkp_ready),
      .lkp_addr(lkp_addr),
      .lkp_beats(lkp_beats),
      .lkp_tag(lkp_tag),
      .lkp_table(lkp_table),
      .lkp_version(lkp_version),
      .lkp_class(lkp_class),
      .lkp_nocache(lkp_nocache),
      .iss_valid(iss_valid),
      .iss_addr(iss_addr),
      .iss_beats(iss_beats),
      .iss_start(iss_start),
      .iss_row(iss_row),
      .iss_tag(iss_tag),
      .iss_mshr_valid(iss_mshr_valid),
      .iss_mshr(iss_mshr),
      .iss_lbeat(iss_lbeat),
      .iss_credit(iss_credit),
      .mshr_merged(mshr_merged),
      .drp_valid(drp_valid),
      .drp_mshr(drp_mshr),
      .fil_valid(fil_valid),
      .fil_mshr(fil_mshr),
      .fil_lbeat(fil_lbeat),
      .fil_last(fil_last),
      .rwr_next(rwr_next),
      .fnc_next_addr(fnc_next_addr),
      .fnc_next_last(fnc_next_last),
      .fnc_stall(fnc_stall),
      .fnc_passed(fnc_passed),
      .fnc_delivered(fnc_delivered)
  );

  // The fence is wired as in emb_slice.
  emb_fence u_fence (
      .clk(clk),
      .rst_n(rst_n),
      .wfn_set_valid(wfn_set_valid),
      .wfn_set_entry(wfn_set_entry),
      .wfn_set_addr(wfn_set_addr),
      .wfn_set_last(wfn_set_last),
      .wfn_set_state_valid(wfn_set_state_valid),
      .wfn_set_state(wfn_set_state),
      .wfn_clr_valid(wfn_clr_valid),
      .wfn_clr_entry(wfn_clr_entry),
      .fnc_next_addr(fnc_next_addr),
      .fnc_next_last(fnc_next_last),
      .fnc_stall(fnc_stall)
  );

  // The row cache never allocates here (empty way masks) but in the idle timing
  // test, so every other piece is read from memory as before.
  logic [NUM_CLASSES*CACHE_WAYS-1:0] class_mask;

  emb_rc #(
      .ROW_W(ROW_ENTRIES_W)
  ) u_rc (
      .clk(clk),
      .rst_n(rst_n),
      .lkp_valid(lkp_valid),
      .lkp_ready(lkp_ready),
      .lkp_addr(lkp_addr),
      .lkp_beats(lkp_beats),
      .lkp_start(alc_start),
      .lkp_row(alc_row),
      .lkp_tag(lkp_tag),
      .lkp_table(lkp_table),
      .lkp_version(lkp_version),
      .lkp_class(lkp_class),
      .lkp_nocache(lkp_nocache),
      .iss_valid(iss_valid),
      .iss_addr(iss_addr),
      .iss_beats(iss_beats),
      .iss_start(iss_start),
      .iss_row(iss_row),
      .iss_tag(iss_tag),
      .iss_mshr_valid(iss_mshr_valid),
      .iss_mshr(iss_mshr),
      .iss_lbeat(iss_lbeat),
      .iss_credit(iss_credit),
      .mshr_merged(mshr_merged),
      .drp_valid(drp_valid),
      .drp_mshr(drp_mshr),
      .cq_cancel(cq_cancel),
      .fil_valid(fil_valid),
      .fil_mshr(fil_mshr),
      .fil_lbeat(fil_lbeat),
      .fil_last(fil_last),
      .fil_data(rwr_data),
      .fil_resp(rwr_resp),
      .rwr_next(rwr_next),
      .cwr_valid(cwr_valid),
      .cwr_addr(cwr_addr),
      .cwr_row(cwr_row),
      .cwr_data(cwr_data),
      .cwr_resp(cwr_resp),
      .class_mask(class_mask),
      .bwd_busy('0),
      .bwd_start_valid(1'b0),
      .bwd_start_table('0),
      .bwd_start_version('0),
      .ver_dead('0),
      .sweep_wrap(sweep_wrap),
      .inv_valid(1'b0),
      .inv_table('0),
      .inv_version('0),
      .inv_addr('0),
      .inv_bytes('0),
      .inv_ready(inv_ready),
      .rc_hits(rc_hits),
      .rc_misses(rc_misses),
      .rc_merges(rc_merges),
      .rc_bypass(rc_bypass)
  );

  emb_rob #(
      .ROW_W(ROW_ENTRIES_W)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .slt_write(slt_write),
      .slt_slot(sreq_slot),
      .slt_bag(sreq_bag),
      .slt_bag_len(sreq_bag_len),
      .slt_out_addr(sreq_out_addr),
      .slt_fmt(sreq_fmt),
      .slt_scale(sreq_scale),
      .slt_dim(sreq_dim),
      .slt_policy(sreq_policy),
      .slt_pool(sreq_pool),
      .slt_ofmt(sreq_ofmt),
      .alc_valid(alc_valid),
      .alc_kind(alc_kind),
      .alc_first(alc_first),
      .alc_last(alc_last),
      .alc_beats(alc_beats),
      .alc_offset(alc_offset),
      .alc_tag(alc_tag),
      .alc_slot(alc_slot),
      .alc_bag_first(alc_bag_first),
      .alc_bag_last(alc_bag_last),
      .alc_weight(alc_weight),
      .alc_pos(alc_pos),
      .alc_flags(alc_flags),
      .alc_opt(alc_opt),
      .alc_entry(alc_entry),
      .alc_state(alc_state),
      .alc_start(alc_start),
      .alc_row(alc_row),
      .rob_free_beats(rob_free_beats),
      .rob_free_rows(rob_free_rows),
      .cnl_valid(cnl_valid),
      .cnl_row(cnl_row),
      .cnl_beats(cnl_beats),
      .cnl_abort(cnl_abort),
      .rwr_valid(rwr_valid),
      .rwr_addr(rwr_addr),
      .rwr_row(rwr_row),
      .rwr_data(rwr_data),
      .rwr_resp(rwr_resp),
      .cwr_valid(cwr_valid),
      .cwr_addr(cwr_addr),
      .cwr_row(cwr_row),
      .cwr_data(cwr_data),
      .cwr_resp(cwr_resp),
      .rel_valid(rel_valid),
      .rel_tag(rel_tag),
      .rel_row(rel_row),
      .rel_opt(rel_opt),
      .rel_beats(rel_beats),
      .dlv_valid(dlv_valid),
      .dlv_ready(dlv_ready),
      .dlv_data(dlv_data),
      .dlv_kind(dlv_kind),
      .dlv_meta(dlv_meta),
      .dlv_row_first(dlv_row_first),
      .dlv_row_last(dlv_row_last),
      .dlv_offset(dlv_offset),
      .dlv_cut(dlv_cut),
      .dlv_flags(dlv_flags),
      .dlv_tag(dlv_tag),
      .dlv_slot(dlv_slot),
      .dlv_bag_first(dlv_bag_first),
      .dlv_bag_last(dlv_bag_last),
      .dlv_weight(dlv_weight),
      .dlv_bag_len(dlv_bag_len),
      .dlv_out_addr(dlv_out_addr),
      .dlv_fmt(dlv_fmt),
      .dlv_scale(dlv_scale),
      .dlv_dim(dlv_dim),
      .dlv_pool(dlv_pool),
      .dlv_ofmt(dlv_ofmt),
      .odl_valid(odl_valid),
      .odl_data(odl_data),
      .odl_entry(odl_entry),
      .odl_state(odl_state),
      .odl_first(odl_first),
      .odl_last(odl_last),
      .odl_offset(odl_offset),
      .odl_resp(odl_resp),
      .odl_cut(odl_cut),
      .odl_tag(odl_tag),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_code(ev_code),
      .ev_tag(ev_tag),
      .ev_ring(ev_ring),
      .ev_bag(ev_bag),
      .ev_pos(ev_pos),
      .ev_fault(ev_fault),
      .ev_zero(ev_zero)
  );

  // RUN STATE
  int seed;
  string build_name;
  int errors;
  int details;
  longint cycle;

  rob_token pieces[$];  // accepted pieces not yet issued, in token order
  rob_row expected[$];  // accepted rows not yet delivered, in token order
  rob_row events[$];  // error events expected, in delivery order
  rob_burst bursts[$];  // bursts in flight at the memory
  rob_burst id_owner[NUM_IDS];
  longint cancel_cycle[NUM_TAGS];
  int tag_rows[NUM_TAGS];  // rows accepted and not yet delivered

  // OPTIMIZER READS
  localparam longint OPT_BASE = 64'h4_0000_0000;
  localparam longint STATE_BASE = 64'h6_0000_0000;
  rob_token opt_tokens[$];  // pieces waiting to be sent
  rob_token opt_pieces[$];  // accepted pieces not yet issued
  rob_row opt_expected[$];  // accepted reads not yet delivered, in order
  int opt_made;
  int opt_item;
  int opt_groups_seen;
  int opt_cut_seen;
  int opt_errored_seen;
  int opt_beats_window;

  // ROW FENCE
  rob_fence fences[$];  // set or waiting to be set, until shortly after the clear
  rob_fence fence_sets[$];  // waiting for their set
  bit entry_busy[64];
  rob_row fwd_alloc_order[$];  // forward rows in token order, until their first piece is allocated
  int fwd_allocs;  // forward rows allocated, seen on the allocation port
  int fwd_pops;  // forward rows released by the reorder buffer
  int fwd_delivered;  // forward rows whose last item was delivered
  int fwd_rows;  // forward rows accepted
  int fences_made;
  int fences_unstalled;  // fences cleared before their row reached the check
  int fence_stall_cycles;
  localparam int FENCE_FORMS = 8;
  int form_held[FENCE_FORMS];  // fences whose own row was held
  int form_passed[FENCE_FORMS];  // fences whose own row passed while they were set

  `include "dv/unit/unit_verdict.svh"

  // HELPERS
  function automatic int pick(int values[$]);
    return values[$urandom_range(values.size()-1)];
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void error(string text);
    errors++;
    if (details < DETAIL_LIMIT) $display("  ERROR cycle %0d: %s", cycle, text);
    details++;
  endfunction

  // Memory contents are a hash of the address, so every beat is known.
  function automatic logic [DATA_W-1:0] memory_beat(longint addr);
    logic [DATA_W-1:0] beat;
    longint aligned = addr & ~longint'(BEAT_BYTES - 1);
    for (int word = 0; word < DATA_W / 32; word++) begin
      longint x = aligned + 4 * word;
      x = x ^ (x >> 29);
      x = x * 64'h9E37_79B9_7F4A_7C15;
      x = x ^ (x >> 32);
      beat[32*word+:32] = x[31:0];
    end
    return beat;
  endfunction

  function automatic int row_bytes(int fmt, int scale, int dim);
    int meta = scale != 0 ? 8 : 4;
    case (fmt)
      0: return 4 * dim;
      1, 2: return 2 * dim;
      3: return dim + meta;
      default: return (dim + 1) / 2 + meta;
    endcase
  endfunction

  function automatic string row_text(rob_row row);
    return $sformatf(
        "row %0d kind=%0d tag=%0d slot=%0d bag=%0d pos=%0d fmt=%0d scale=%0d dim=%0d policy=%0d addr=%h bytes=%0d pieces=%0d/%0d err=%0d",
        row.number,
        row.kind,
        row.tag,
        row.slot,
        row.bag,
        row.pos,
        row.fmt,
        row.scale,
        row.dim,
        row.policy,
        row.addr,
        row.bytes,
        row.pieces_issued,
        row.pieces,
        row.error_resp
    );
  endfunction

  function automatic int first_beat_offset(rob_row row);
    return int'(row.addr & longint'(BEAT_BYTES - 1));
  endfunction

  function automatic int row_beat_count(rob_row row);
    return (first_beat_offset(row) + row.bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // TOKEN GENERATION
  typedef struct {
    int tag;
    int bag;
    int n;
    int sent;
    int out_addr;
    int fmt;
    int scale;
    int dim;
    int policy;
    int pool;
    int ofmt;
    longint base;
    int stride;
    bit open;
    bit closing;
    bit delivered_last;
  } bag_state_t;

  bag_state_t slots[BAG_SLOTS];
  rob_token tokens[$];  // tokens of the current row waiting to be sent
  rob_row token_rows[$];
  int rows_made;
  int bag_counter;
  bit cancelled[NUM_TAGS];

  function automatic int free_tag();
    int tags[$];
    for (int t = 0; t < NUM_TAGS; t++) if (!cancelled[t]) tags.push_back(t);
    return tags.size() > 0 ? pick(tags) : 0;
  endfunction

  // The slot number is a full int for indexing, so its upper bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void open_bag(rob_cfg cfg, int s);
    int bytes;
    slots[s].tag = free_tag();
    slots[s].bag = bag_counter++;
    slots[s].n = chance(cfg.empty_pct) ? 0 : $urandom_range(cfg.bag_max, cfg.bag_min);
    slots[s].sent = 0;
    slots[s].out_addr = $urandom_range(OUT_WORDS - 1);
    slots[s].fmt = pick(cfg.fmts);
    slots[s].scale = $urandom_range(1);
    slots[s].dim = chance(cfg.random_dim_pct) ? $urandom_range(DIM_MAX, DIM_MIN) : pick(cfg.dims);
    slots[s].policy = chance(cfg.fault_pct) ? 1 : 0;
    slots[s].pool = $urandom_range(3);
    slots[s].ofmt = $urandom_range(2);
    bytes = row_bytes(slots[s].fmt, slots[s].scale, slots[s].dim);
    if (bytes <= 8 && chance(60)) slots[s].stride = 8;
    else if (bytes <= 16 && chance(60)) slots[s].stride = 16;
    else if (bytes <= 32 && chance(60)) slots[s].stride = 32;
    else slots[s].stride = 64 * ((bytes + 63) / 64 + (chance(20) ? 1 : 0));
    slots[s].base = (longint'($urandom_range(32'hFFFF)) << 12) + 64'h1_0000_0000;
    if (cfg.fence_preload != 0) begin
      slots[s].stride = 64;
      slots[s].base = (longint'($urandom_range(1)) << 12) + 64'h1_0000_0000;
    end
    slots[s].open = 1;
    slots[s].closing = 0;
    slots[s].delivered_last = 0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Builds the tokens of the next row of the bag in slot s.
  function automatic void make_row(rob_cfg cfg, int s);
    rob_row row = new();
    int kind;
    longint start;
    longint row_end;
    bit last_row;

    if (slots[s].n == 0 || slots[s].closing) kind = END;
    else kind = chance(cfg.zero_pct) ? ZERO : ROW;
    last_row = kind == END || slots[s].sent == slots[s].n - 1;

    row.number = rows_made++;
    row.kind = kind;
    row.tag = slots[s].tag;
    row.slot = s;
    row.bag_first = slots[s].sent == 0;
    row.bag_last = last_row;
    row.weight = $urandom;
    row.pos = $urandom;
    row.bag = slots[s].bag;
    row.bag_len = slots[s].n;
    row.out_addr = slots[s].out_addr;
    row.fmt = slots[s].fmt;
    row.scale = slots[s].scale;
    row.dim = slots[s].dim;
    row.policy = slots[s].policy;
    row.pool = slots[s].pool;
    row.ofmt = slots[s].ofmt;
    row.bytes = row_bytes(row.fmt, row.scale, row.dim);
    row.addr = slots[s].base + longint'(cfg.fence_preload != 0 ? $urandom_range(7) : $urandom_range(100000)) *
        slots[s].stride;
    row.flags = kind == ZERO ? (1 << BFLAG_ERROR) :
        kind == END ? (slots[s].closing ? (cq_cancel_abort[row.tag] ? (1 << BFLAG_ABORTED) :
        (1 << BFLAG_ERROR)) : (1 << BFLAG_EMPTY)) : 0;

    if (kind == ROW) begin
      start   = row.addr;
      row_end = row.addr + longint'(row.bytes);
      while (start < row_end) begin
        rob_token piece = new();
        longint   line_end = (start / LINE_BYTES + 1) * LINE_BYTES;
        longint   piece_end = row_end < line_end ? row_end : line_end;
        longint   aligned = start & ~longint'(BEAT_BYTES - 1);
        piece.kind = ROW;
        piece.addr = start;
        piece.beats = int'((piece_end - aligned + BEAT_BYTES - 1) / BEAT_BYTES);
        piece.row_first = start == row.addr;
        piece.row_last = piece_end == row_end;
        piece.flags = 0;
        piece.row = row.number;
        tokens.push_back(piece);
        row.pieces++;
        start = piece_end;
      end
    end else begin
      rob_token token = new();
      token.kind = kind;
      token.addr = 0;
      token.beats = 0;
      token.row_first = 1;
      token.row_last = 1;
      token.flags = row.flags;
      token.row = row.number;
      tokens.push_back(token);
    end

    token_rows.push_back(row);
    slots[s].sent++;
    if (last_row) slots[s].open = 0;
  endfunction

  task automatic drive_token(rob_token token, rob_row row);
    sreq_valid <= 1'b1;
    sreq_kind <= KIND_W'(token.kind);
    sreq_addr <= ADDR_W'(token.addr);
    sreq_beats <= PIECE_BEATS_W'(token.beats);
    sreq_row_last <= token.row_last;
    sreq_row_beats <= token.kind == ROW ? ROW_BEATS_W'(row_beat_count(row)) : '0;
    sreq_tag <= TAG_W'(row.tag);
    sreq_slot <= BAG_SLOT_W'(row.slot);
    sreq_bag_first <= row.bag_first;
    sreq_bag_last <= row.bag_last;
    sreq_weight <= row.weight;
    sreq_pos <= row.pos;
    sreq_flags <= BFLAG_W'(token.flags);
    sreq_bag <= row.bag;
    sreq_bag_len <= row.bag_len;
    sreq_out_addr <= OUT_ADDR_W'(row.out_addr);
    sreq_fmt <= FMT_W'(row.fmt);
    sreq_scale <= row.scale != 0;
    sreq_dim <= DIM_W'(row.dim);
    sreq_policy <= row.policy != 0;
    sreq_pool <= POOL_W'(row.pool);
    sreq_ofmt <= OFMT_W'(row.ofmt);
  endtask

  // AR CHECK
  // The memory answers an accepted AR after a random latency, with an error beat by chance.
  function automatic void start_burst(rob_cfg cfg, int id, int beats, rob_row row);
    rob_burst burst = new();
    burst.id = id;
    burst.addr = longint'(m_axi_araddr) & ~longint'(BEAT_BYTES - 1);
    burst.beats = beats;
    burst.next = 0;
    burst.due = cycle + longint'($urandom_range(cfg.lat_max, cfg.lat_min));
    burst.row = row;
    burst.error_beat = chance(cfg.error_pct) ? $urandom_range(beats - 1) : -1;
    burst.error_resp = chance(50) ? int'(RESP_SLVERR) : int'(RESP_DECERR);
    bursts.push_back(burst);
    id_owner[id] = burst;
  endfunction

  task automatic check_ar(rob_cfg cfg, longint ar_rise);
    rob_token piece;
    rob_row row;
    int id = int'(m_axi_arid);

    if (!init_done) error("AR before init_done");
    if (PORT == 0 && id >= ROW_ID_LIMIT_P0) error($sformatf("row read with control ID %h", id));
    if (id_owner[id] != null) error($sformatf("AR ID %h reused while its burst is in flight", id));
    if (m_axi_arsize != 3'(AXI_SIZE) || m_axi_arburst != 2'b01 || m_axi_arcache != 4'b0011 ||
        m_axi_arprot != 3'b000 || m_axi_arlock != 1'b0 || m_axi_arqos != 4'b0000)
      error($sformatf(
            "AR attributes size=%0d burst=%0d cache=%b prot=%b lock=%b qos=%0d",
            m_axi_arsize,
            m_axi_arburst,
            m_axi_arcache,
            m_axi_arprot,
            m_axi_arlock,
            m_axi_arqos
            ));

    if (longint'(m_axi_araddr) >= OPT_BASE) begin
      check_opt_ar(cfg, ar_rise, id);
      return;
    end

    // pieces of cancelled tags ahead of this one were dropped
    while (pieces.size() > 0 && (pieces[0].addr != longint'(m_axi_araddr) ||
           pieces[0].beats != int'(m_axi_arlen) + 1) && cancelled[find_row(
        pieces[0].row
    ).tag])
      void'(pieces.pop_front());
    if (pieces.size() == 0 || pieces[0].addr != longint'(m_axi_araddr) ||
        pieces[0].beats != int'(m_axi_arlen) + 1) begin
      error($sformatf(
            "AR addr=%h len=%0d does not match the next piece%s",
            m_axi_araddr,
            m_axi_arlen,
            pieces.size() > 0 ? $sformatf(
                " (addr=%h beats=%0d)", pieces[0].addr, pieces[0].beats
            ) : ""
            ));
      return;
    end
    piece = pieces.pop_front();
    row   = find_row(piece.row);
    row.pieces_issued++;
    row.beats_issued += piece.beats;
    if (cancelled[row.tag] && ar_rise > cancel_cycle[row.tag] + 4)
      error($sformatf(
            "AR of cancelled tag %0d raised %0d cycles after the cancel",
            row.tag,
            ar_rise - cancel_cycle[row.tag]
            ));

    start_burst(cfg, id, piece.beats, row);
  endtask

  function automatic rob_row find_row(int number);
    foreach (expected[k]) if (expected[k].number == number) return expected[k];
    return null;
  endfunction

  // OPTIMIZER READ GENERATION
  // Pieces split at line boundaries as emb_opt sends them, the state word first.
  function automatic rob_row opt_group(int entry, int tag, bit state, longint addr, int bytes);
    rob_row group = new();
    longint start = addr;
    longint group_end = addr + longint'(bytes);
    group.number = -1;
    group.kind = ROW;
    group.tag = tag;
    group.addr = addr;
    group.bytes = bytes;
    group.opt = 1;
    group.entry = entry;
    group.state = state;
    while (start < group_end) begin
      rob_token piece = new();
      longint   line_end = (start / LINE_BYTES + 1) * LINE_BYTES;
      longint   piece_end = group_end < line_end ? group_end : line_end;
      longint   aligned = start & ~longint'(BEAT_BYTES - 1);
      piece.kind = ROW;
      piece.addr = start;
      piece.beats = int'((piece_end - aligned + BEAT_BYTES - 1) / BEAT_BYTES);
      piece.row_first = start == addr;
      piece.row_last = piece_end == group_end;
      piece.group = group;
      opt_tokens.push_back(piece);
      group.pieces++;
      start = piece_end;
    end
    return group;
  endfunction

  function automatic rob_row make_opt(rob_cfg cfg, int entry, int tag);
    int bytes = 4 * pick(cfg.opt_dims);
    int stride = 64 * ((bytes + 63) / 64);
    if (chance(cfg.opt_state_pct))
      void'(opt_group(entry, tag, 1, STATE_BASE + 4 * longint'($urandom_range(1 << 20)), 4));
    return opt_group(entry, tag, 0, OPT_BASE + longint'($urandom_range(200000)) * stride, bytes);
  endfunction

  task automatic drive_opt(rob_token token);
    orq_valid <= 1'b1;
    orq_addr <= ADDR_W'(token.addr);
    orq_beats <= PIECE_BEATS_W'(token.beats);
    orq_row_first <= token.row_first;
    orq_row_last <= token.row_last;
    orq_tag <= TAG_W'(token.group.tag);
    orq_entry <= ORQ_ENTRY_W'(token.group.entry);
    orq_state <= token.group.state;
  endtask

  // FENCE FORMS
  // An entry lies against the row it is made for in one of these ways. The row
  // is held when one of its 64-byte sectors is a sector of the entry's row or
  // holds the entry's state word, whatever table either belongs to.
  localparam int FORM_ROW = 0;  // the entry is the row itself
  localparam int FORM_BELOW_INTO = 1;  // the row starts below the entry's first sector and ends inside
  localparam int FORM_INSIDE_ABOVE = 2;  // the row starts inside the entry and ends above it
  localparam int FORM_WITHIN = 3;  // the row lies wholly inside the entry
  localparam int FORM_JUST_BELOW = 4;  // the entry ends in the sector below the row
  localparam int FORM_JUST_ABOVE = 5;  // the entry starts in the sector above the row
  localparam int FORM_STATE_IN = 6;  // the entry's state word lies in the row
  localparam int FORM_STATE_UNFLAGGED = 7;  // the same word, on an entry without a state word
  localparam longint SECTOR = longint'(SECTOR_BYTES);
  localparam longint FENCE_FAR = 64'h5_0000_0000;  // entry rows that meet no forward row
  localparam longint FENCE_STATE_FAR = 64'h5_8000_0000;

  function automatic bit form_holds(int form);
    return form <= FORM_WITHIN || form == FORM_STATE_IN;
  endfunction

  function automatic longint row_last_byte(rob_row row);
    return row.addr + longint'(row.bytes) - 1;
  endfunction

  function automatic bit fence_holds(rob_fence fence, rob_row row);
    longint first = row.addr / SECTOR;
    longint last = row_last_byte(row) / SECTOR;
    bit rows_meet = fence.addr / SECTOR <= last && first <= fence.last / SECTOR;
    bit state_in = fence.state_valid && first <= fence.state / SECTOR && fence.state / SECTOR <= last;
    return rows_meet || state_in;
  endfunction

  // A fence in force at a loop cycle, as the loop samples the fence's answer
  function automatic bit fence_live(rob_fence fence, longint at);
    return fence.set_at >= 0 && at >= fence.set_at + 2 && (fence.clr_at < 0 || at <= fence.clr_at + 1);
  endfunction

  // Bytes of an entry from its first to its last sector, word aligned
  function automatic void place_entry(rob_fence fence, longint first_sector, longint last_sector);
    int low = $urandom_range(SECTOR_BYTES / 4 - 1);
    int high = first_sector == last_sector ? $urandom_range(SECTOR_BYTES / 4 - 1, low) :
        $urandom_range(SECTOR_BYTES / 4 - 1);
    fence.addr = first_sector * SECTOR + 4 * longint'(low);
    fence.last = last_sector * SECTOR + 4 * longint'(high) + 3;
  endfunction

  function automatic void shape_fence(rob_cfg cfg, rob_fence fence, rob_row row);
    longint first = row.addr / SECTOR;
    longint last = row_last_byte(row) / SECTOR;
    int forms[$];
    fence.addr = row.addr;
    fence.last = row_last_byte(row);
    fence.state_valid = 0;
    fence.state = 0;
    fence.form = FORM_ROW;
    if (cfg.fence_ranges == 0) return;

    for (int form = 0; form < FENCE_FORMS; form++)
      if ((form != FORM_BELOW_INTO && form != FORM_INSIDE_ABOVE) || last > first) forms.push_back(form);
    fence.form = pick(forms);
    case (fence.form)
      FORM_BELOW_INTO: place_entry(fence, longint'($urandom_range(int'(last - first), 1)) + first,
                                   last + longint'($urandom_range(3)));
      FORM_INSIDE_ABOVE: place_entry(fence, first - longint'($urandom_range(3)),
                                     first + longint'($urandom_range(int'(last - first) - 1)));
      FORM_WITHIN: place_entry(fence, first - longint'($urandom_range(3, 1)), last + longint'($urandom_range(3, 1)));
      FORM_JUST_BELOW: place_entry(fence, first - 1 - longint'($urandom_range(3)), first - 1);
      FORM_JUST_ABOVE: place_entry(fence, last + 1, last + 1 + longint'($urandom_range(3)));
      FORM_STATE_IN, FORM_STATE_UNFLAGGED: begin
        longint far = FENCE_FAR / SECTOR + longint'($urandom_range(1 << 20));
        place_entry(fence, far, far + longint'($urandom_range(3)));
        fence.state_valid = fence.form == FORM_STATE_IN;
        fence.state = first * SECTOR + 4 * longint'($urandom_range(int'((last - first + 1) * SECTOR / 4) - 1));
      end
      default: ;
    endcase
    if (fence.form < FORM_STATE_IN && chance(50)) begin
      fence.state_valid = 1;
      fence.state = FENCE_STATE_FAR + 4 * longint'($urandom_range(1 << 20));
    end
  endfunction

  // A forward row may be fenced right after it is made. With optimizer traffic
  // the fence waits for an optimizer read queued behind it, which only passes if
  // the held row does not block optimizer reads.
  function automatic void maybe_fence(rob_cfg cfg, rob_row row);
    rob_fence fence;
    int free[$];
    if (!chance(cfg.fence_pct)) return;
    for (int e = 0; e < 64; e++) if (!entry_busy[e]) free.push_back(e);
    if (free.size() == 0) return;
    fence = new();
    fence.entry = pick(free);
    fence.row = row;
    shape_fence(cfg, fence, row);
    fence.set_at = -1;
    fence.clr_at = -1;
    fence.hold = $urandom_range(cfg.fence_hold_max, 20);
    fence.delay = $urandom_range(30);
    fence.group = cfg.opt_rows > 0 ? make_opt(cfg, fence.entry, free_tag()) : null;
    fence.stalled = 0;
    fence.own_held = 0;
    fence.own_passed = 0;
    entry_busy[fence.entry] = 1;
    fences.push_back(fence);
    fence_sets.push_back(fence);
    fences_made++;
  endfunction

  task automatic check_opt_ar(rob_cfg cfg, longint ar_rise, int id);
    rob_token piece;
    rob_row group;
    while (opt_pieces.size() > 0 && (opt_pieces[0].addr != longint'(m_axi_araddr) ||
           opt_pieces[0].beats != int'(m_axi_arlen) + 1) && cancelled[opt_pieces[0].group.tag])
      void'(opt_pieces.pop_front());
    if (opt_pieces.size() == 0 || opt_pieces[0].addr != longint'(m_axi_araddr) ||
        opt_pieces[0].beats != int'(m_axi_arlen) + 1) begin
      error($sformatf(
            "optimizer AR addr=%h len=%0d does not match the next optimizer piece%s",
            m_axi_araddr,
            m_axi_arlen,
            opt_pieces.size() > 0 ? $sformatf(
                " (addr=%h beats=%0d)", opt_pieces[0].addr, opt_pieces[0].beats
            ) : ""
            ));
      return;
    end
    piece = opt_pieces.pop_front();
    group = piece.group;
    group.pieces_issued++;
    group.beats_issued += piece.beats;
    if (cancelled[group.tag] && ar_rise > cancel_cycle[group.tag] + 4)
      error($sformatf(
            "optimizer AR of cancelled tag %0d raised %0d cycles after the cancel",
            group.tag,
            ar_rise - cancel_cycle[group.tag]
            ));
    start_burst(cfg, id, piece.beats, group);
  endtask

  // OPTIMIZER DELIVERY CHECK
  // A read is delivered whole, in the order of its pieces, or as one failed item.
  task automatic check_opt_item();
    rob_row group;
    int beats;
    int form;  // 0 data, 1 error, 2 cut
    bit expect_first;
    bit expect_last;
    int expect_resp;
    bit done;

    if (opt_expected.size() == 0) begin
      error("optimizer delivery with no read outstanding");
      return;
    end
    group = opt_expected[0];
    if (group.pieces_issued < group.pieces) form = 2;
    else if (group.error_resp != 0) form = 1;
    else form = 0;
    beats = row_beat_count(group);

    if (opt_item == 0 && group.beats_seen != group.beats_issued)
      error($sformatf(
            "optimizer delivery began with %0d of %0d beats returned for %s",
            group.beats_seen,
            group.beats_issued,
            row_text(
                group
            )
            ));
    if (int'(odl_entry) != group.entry || odl_state != group.state || odl_tag != TAG_W'(group.tag))
      error($sformatf(
            "optimizer item entry=%0d state=%0d tag=%0d, expected entry=%0d state=%0d for %s",
            odl_entry,
            odl_state,
            odl_tag,
            group.entry,
            group.state,
            row_text(
                group
            )
            ));

    if (form == 0) begin
      expect_first = opt_item == 0;
      expect_last = opt_item == beats - 1;
      expect_resp = int'(RESP_OKAY);
      done = expect_last;
      if (odl_data != memory_beat(group.addr + longint'(opt_item * BEAT_BYTES)))
        error($sformatf(
              "seed=%0d build=%s optimizer data of beat %0d wrong for %s",
              seed,
              build_name,
              opt_item,
              row_text(
                  group
              )
              ));
      if (expect_first && int'(odl_offset) != first_beat_offset(group))
        error($sformatf(
              "odl_offset=%0d expected %0d for %s", odl_offset, first_beat_offset(group), row_text(group)
              ));
    end else begin
      expect_first = 1;
      expect_last = 1;
      expect_resp = form == 2 ? int'(RESP_SLVERR) : group.error_resp;
      done = 1;
      if (odl_data != '0) error("failed optimizer item carries data");
      if (form == 1) opt_errored_seen++;
      else opt_cut_seen++;
    end
    if (odl_first != expect_first || odl_last != expect_last || int'(odl_resp) != expect_resp ||
        odl_cut != (form == 2))
      error($sformatf(
            "seed=%0d build=%s optimizer item %0d: first=%0d last=%0d resp=%0d cut=%0d, expected first=%0d last=%0d resp=%0d cut=%0d for %s (form %0d)",
            seed,
            build_name,
            opt_item,
            odl_first,
            odl_last,
            odl_resp,
            odl_cut,
            expect_first,
            expect_last,
            expect_resp,
            form == 2,
            row_text(
                group
            ),
            form
            ));

    if (done) begin
      void'(opt_expected.pop_front());
      tag_rows[group.tag]--;
      group.delivered = 1;
      group.delivered_at = cycle;
      opt_groups_seen++;
      opt_item = 0;
      if (form == 2)
        for (int k = opt_pieces.size() - 1; k >= 0; k--)
        if (opt_pieces[k].group == group) opt_pieces.delete(k);
    end else opt_item++;
  endtask

  // FENCE AND COUNTERS
  // Forward rows are allocated in token order, so the allocation port names the
  // row. A fenced row must not be allocated from two cycles after its set to
  // one cycle after its clear, as the loop samples them, and a row is held only
  // in those cycles of a fence that holds it.
  task automatic check_fence();
    if (int'(fnc_passed) != (fwd_allocs & 16'hFFFF))
      error($sformatf("fnc_passed=%0d after %0d forward rows allocated", fnc_passed, fwd_allocs));
    if (int'(fnc_delivered) != (fwd_pops & 16'hFFFF))
      error($sformatf("fnc_delivered=%0d after %0d forward rows released", fnc_delivered, fwd_pops));
    if (fwd_pops < fwd_delivered || fwd_pops > fwd_delivered + 5)
      error($sformatf("%0d forward rows released and %0d delivered", fwd_pops, fwd_delivered));

    if (u_rd.fnc_check_valid && fnc_stall) begin
      rob_row row = fwd_alloc_order.size() > 0 ? fwd_alloc_order[0] : null;
      bit held = 0;
      fence_stall_cycles++;
      if (row == null || longint'(u_rd.tok_addr) != row.addr)
        error($sformatf("row at %h held at the fence out of token order", u_rd.tok_addr));
      else begin
        foreach (fences[k])
          if (fence_live(fences[k], cycle) && fence_holds(fences[k], row)) begin
            held = 1;
            fences[k].stalled = 1;
            if (fences[k].row == row) fences[k].own_held = 1;
          end
        if (!held)
          error($sformatf(
                "row %0d at %h (%0d bytes) held with no fence over its sectors or a state word in them",
                row.number,
                row.addr,
                row.bytes
                ));
      end
    end

    if (u_rd.alc_valid && u_rd.alc_first && !u_rd.alc_opt && u_rd.alc_kind == KIND_ROW) begin
      rob_row row = fwd_alloc_order.size() > 0 ? fwd_alloc_order.pop_front() : null;
      if (row == null || longint'(u_rd.lkp_addr) != row.addr)
        error($sformatf("forward row allocated at %h out of token order", u_rd.lkp_addr));
      else
        foreach (fences[k]) begin
          if (fence_live(fences[k], cycle) && fence_holds(fences[k], row))
            error($sformatf(
                  "row %0d at %h (%0d bytes) allocated while fence entry %0d (form %0d, %h to %h, state %0d at %h) held it (set %0d, clear %0d)",
                  row.number,
                  row.addr,
                  row.bytes,
                  fences[k].entry,
                  fences[k].form,
                  fences[k].addr,
                  fences[k].last,
                  fences[k].state_valid,
                  fences[k].state,
                  fences[k].set_at,
                  fences[k].clr_at
                  ));
          if (fence_live(fences[k], cycle) && fences[k].row == row) fences[k].own_passed = 1;
        end
      fwd_allocs++;
    end
    if (u_rob.rel_valid && u_rob.rel_row) fwd_pops++;

    // sets, then one clear a cycle
    wfn_set_valid <= 1'b0;
    wfn_clr_valid <= 1'b0;
    if (fence_sets.size() > 0) begin
      rob_fence fence = fence_sets.pop_front();
      fence.set_at = cycle;
      wfn_set_valid <= 1'b1;
      wfn_set_entry <= ORQ_ENTRY_W'(fence.entry);
      wfn_set_addr <= ADDR_W'(fence.addr);
      wfn_set_last <= ADDR_W'(fence.last);
      wfn_set_state_valid <= fence.state_valid;
      wfn_set_state <= ADDR_W'(fence.state);
    end
    foreach (fences[k]) begin
      rob_fence fence = fences[k];
      if (fence.set_at >= 0 && fence.set_at < cycle && fence.clr_at < 0 &&
          (fence.group != null ? (fence.group.delivered && cycle >= fence.group.delivered_at + fence.delay) :
           cycle >= fence.set_at + fence.hold)) begin
        fence.clr_at = cycle;
        entry_busy[fence.entry] = 0;
        wfn_clr_valid <= 1'b1;
        wfn_clr_entry <= ORQ_ENTRY_W'(fence.entry);
        break;
      end
    end
    while (fences.size() > 0 && fences[0].clr_at >= 0 && cycle > fences[0].clr_at + 2) begin
      if (!fences[0].stalled) fences_unstalled++;
      if (fences[0].own_held) form_held[fences[0].form]++;
      if (fences[0].own_passed) form_passed[fences[0].form]++;
      void'(fences.pop_front());
    end
  endtask

  // DELIVERY CHECK
  int item;  // item number within the head row
  int rows_cut;
  int rows_errored;
  int events_seen;
  int meta_items;

  task automatic check_item();
    rob_row row;
    int metas;
    int meta_first;
    int beats;
    int offset;
    int form;  // 0 data, 1 error, 2 cut, 3 token
    bit expect_meta;
    bit expect_first;
    bit expect_last;
    int expect_kind;
    int expect_flags;
    bit expect_cut;
    int beat;
    bit row_done;

    if (expected.size() == 0) begin
      error("delivery with no row outstanding");
      return;
    end
    row = expected[0];

    if (row.kind != ROW) form = 3;
    else if (row.pieces_issued < row.pieces) form = 2;
    else if (row.error_resp != 0) form = 1;
    else form = 0;

    // common bag fields on every item
    if (dlv_tag != TAG_W'(row.tag) || dlv_slot != BAG_SLOT_W'(row.slot) ||
        dlv_bag_first != row.bag_first || dlv_bag_last != row.bag_last ||
        dlv_weight != row.weight || dlv_bag_len != row.bag_len ||
        dlv_out_addr != OUT_ADDR_W'(row.out_addr) || dlv_fmt != FMT_W'(row.fmt) ||
        dlv_scale != (row.scale != 0) || dlv_dim != DIM_W'(row.dim) ||
        dlv_pool != POOL_W'(row.pool) || dlv_ofmt != OFMT_W'(row.ofmt))
      error($sformatf(
            "seed=%0d build=%s bag fields: tag=%0d slot=%0d first=%0d last=%0d weight=%h len=%0d out=%0d fmt=%0d scale=%0d dim=%0d pool=%0d ofmt=%0d for %s",
            seed,
            build_name,
            dlv_tag,
            dlv_slot,
            dlv_bag_first,
            dlv_bag_last,
            dlv_weight,
            dlv_bag_len,
            dlv_out_addr,
            dlv_fmt,
            dlv_scale,
            dlv_dim,
            dlv_pool,
            dlv_ofmt,
            row_text(
                row
            )
            ));

    offset = first_beat_offset(row);
    beats = row_beat_count(row);
    metas = 0;
    meta_first = 0;
    if (row.fmt == 3 || row.fmt == 4) begin
      int codes = row.fmt == 3 ? row.dim : (row.dim + 1) / 2;
      int meta_bytes = row.scale != 0 ? 8 : 4;
      meta_first = (offset + codes) / BEAT_BYTES;
      metas = (offset + codes + meta_bytes - 1) / BEAT_BYTES == meta_first ? 1 : 2;
    end

    // whole rows only: every beat read for the row has returned
    if (item == 0 && row.kind == ROW && row.beats_seen != row.beats_issued)
      error($sformatf(
            "delivery began with %0d of %0d beats returned for %s",
            row.beats_seen,
            row.beats_issued,
            row_text(
                row
            )
            ));

    if (form == 0) begin
      expect_meta = item < metas;
      if (expect_meta) meta_items++;
      beat = expect_meta ? meta_first + item : item - metas;
      expect_first = !expect_meta && beat == 0;
      expect_last = !expect_meta && beat == beats - 1;
      expect_kind = ROW;
      expect_flags = 0;
      expect_cut = 0;
      row_done = item == metas + beats - 1;
      if (dlv_data != memory_beat(row.addr + longint'(beat * BEAT_BYTES)))
        error($sformatf(
              "seed=%0d build=%s data of beat %0d (item %0d) wrong for %s",
              seed,
              build_name,
              beat,
              item,
              row_text(
                  row
              )
              ));
      if ((expect_meta || expect_first) && dlv_offset != 6'(offset))
        error(
            $sformatf(
            "dlv_offset=%0d expected %0d on item %0d of %s", dlv_offset, offset, item, row_text(row)
            ));
    end else begin
      expect_meta = 0;
      expect_first = 1;
      expect_last = 1;
      row_done = 1;
      expect_kind = form == 3 ? row.kind : ZERO;
      expect_flags = form == 3 ? row.flags : form == 1 ? (1 << BFLAG_ERROR) :
          cq_cancel_abort[row.tag] ? (1 << BFLAG_ABORTED) : (1 << BFLAG_ERROR);
      expect_cut = form == 2 || (form == 1 && row.policy != 0);
      if (form == 1 && !row.event_seen) events.push_back(row);
      if (form == 1) rows_errored++;
      if (form == 2) rows_cut++;
    end

    if (int'(dlv_kind) != expect_kind || dlv_meta != expect_meta ||
        dlv_row_first != expect_first || dlv_row_last != expect_last ||
        int'(dlv_flags) != expect_flags || dlv_cut != expect_cut)
      error($sformatf(
            "seed=%0d build=%s item %0d: kind=%0d meta=%0d first=%0d last=%0d flags=%03b cut=%0d, expected kind=%0d meta=%0d first=%0d last=%0d flags=%03b cut=%0d for %s (form %0d)",
            seed,
            build_name,
            item,
            dlv_kind,
            dlv_meta,
            dlv_row_first,
            dlv_row_last,
            dlv_flags,
            dlv_cut,
            expect_kind,
            expect_meta,
            expect_first,
            expect_last,
            expect_flags,
            expect_cut,
            row_text(
                row
            ),
            form
            ));

    if (row_done) begin
      void'(expected.pop_front());
      tag_rows[row.tag]--;
      if (row.kind == ROW) fwd_delivered++;
      if (row.bag_last) slots[row.slot].delivered_last = 1;
      item = 0;
      // a row's unissued pieces are gone for good
      if (form == 2)
        for (int k = pieces.size() - 1; k >= 0; k--)
        if (pieces[k].row == row.number) pieces.delete(k);
    end else item++;
  endtask

  task automatic check_event();
    rob_row row;
    int code;
    row = events.size() > 0 ? events.pop_front() : null;
    if (row == null)
      foreach (expected[k])
        if (expected[k].kind == ROW && expected[k].error_resp != 0 && !expected[k].event_seen &&
          expected[k].pieces_issued == expected[k].pieces) begin
          row = expected[k];
          break;
        end
    if (row == null) begin
      error($sformatf(
            "error event code=%0d tag=%0d pos=%h with no errored row", ev_code, ev_tag, ev_pos));
      return;
    end
    row.event_seen = 1;
    events_seen++;
    code = row.error_resp == int'(RESP_SLVERR) ? int'(ERR_ROW_SLVERR) : int'(ERR_ROW_DECERR);
    if (int'(ev_code) != code || ev_tag != TAG_W'(row.tag) || ev_bag != row.bag ||
        ev_pos != row.pos || ev_fault != (row.policy != 0) || ev_zero != (row.policy == 0))
      error($sformatf(
            "seed=%0d build=%s event code=%0d tag=%0d bag=%0d pos=%h fault=%0d zero=%0d, expected code=%0d for %s",
            seed,
            build_name,
            ev_code,
            ev_tag,
            ev_bag,
            ev_pos,
            ev_fault,
            ev_zero,
            code,
            row_text(
                row
            )
            ));
  endtask

  // ONE TEST
  task automatic run_test(rob_cfg cfg);
    int quiet;
    longint start;
    rob_burst r_burst;
    longint ar_rise;
    bit ar_was_valid;
    bit token_out;
    int cancels_done;
    longint window_start;
    longint window_end;
    int r_beats_window;
    int sreq_stalls_window;
    int sreq_starved_window;
    int rob_full_window;
    int dlv_beats_window;
    int total_r_beats;
    bit dlv_hold;
    logic [DATA_W+12+BAG_SLOT_W:0] dlv_payload;
    bit opt_out;

    errors  = 0;
    details = 0;
    if (limit_override >= 0) bwd_read_limit = BWD_LIMIT_W'(limit_override);
    else if (cfg.read_limit >= 0) bwd_read_limit = BWD_LIMIT_W'(cfg.read_limit);
    else bwd_read_limit = BWD_LIMIT_RESET[BWD_LIMIT_W-1:0];
    pieces.delete();
    expected.delete();
    events.delete();
    bursts.delete();
    tokens.delete();
    token_rows.delete();
    foreach (id_owner[k]) id_owner[k] = null;
    foreach (cancelled[t]) begin
      cancelled[t] = 0;
      cancel_cycle[t] = 0;
      tag_rows[t] = 0;
    end
    foreach (slots[s]) begin
      slots[s].open = 0;
      slots[s].delivered_last = 1;
    end
    rows_made = 0;
    bag_counter = 0;
    item = 0;
    rows_cut = 0;
    rows_errored = 0;
    events_seen = 0;
    meta_items = 0;
    token_out = 0;
    cancels_done = 0;
    r_burst = null;
    ar_was_valid = 0;
    ar_rise = 0;
    r_beats_window = 0;
    sreq_stalls_window = 0;
    sreq_starved_window = 0;
    rob_full_window = 0;
    dlv_beats_window = 0;
    total_r_beats = 0;
    dlv_hold = 0;
    dlv_payload = '0;
    window_start = 0;
    window_end = 0;
    opt_tokens.delete();
    opt_pieces.delete();
    opt_expected.delete();
    opt_made = 0;
    opt_item = 0;
    opt_groups_seen = 0;
    opt_cut_seen = 0;
    opt_errored_seen = 0;
    opt_beats_window = 0;
    opt_out = 0;
    fences.delete();
    fence_sets.delete();
    foreach (entry_busy[e]) entry_busy[e] = 0;
    fwd_alloc_order.delete();
    fwd_allocs = 0;
    fwd_pops = 0;
    fwd_delivered = 0;
    fwd_rows = 0;
    fences_made = 0;
    fences_unstalled = 0;
    fence_stall_cycles = 0;
    foreach (form_held[f]) begin
      form_held[f]   = 0;
      form_passed[f] = 0;
    end

    // reset and initialization sweep
    class_mask <= '0;
    hold_reset();

    // Fence entries set while the reset is held must be clear after it. Their
    // address flops have no reset, so they keep the addresses set here.
    if (cfg.fence_preload != 0) begin
      for (int k = 0; k < 16; k++) begin
        wfn_set_valid <= 1'b1;
        wfn_set_entry <= ORQ_ENTRY_W'(k);
        wfn_set_addr  <= ADDR_W'(64'h1_0000_0000 + longint'(k / 8) * 4096 + longint'(k % 8) * 64);
        wfn_set_last  <= ADDR_W'(64'h1_0000_0000 + longint'(k / 8) * 4096 + longint'(k % 8) * 64 + 15);
        wfn_set_state_valid <= 1'b0;
        wfn_set_state <= '0;
        @(posedge clk);
      end
      wfn_set_valid <= 1'b0;
      @(posedge clk);
    end

    rst_n <= 1'b1;
    m_axi_arready <= 1'b1;
    repeat (INIT_CYCLES) begin
      @(posedge clk);
      cycle++;
      if (sreq_ready || orq_ready || m_axi_arvalid || dlv_valid || odl_valid)
        error("sreq_ready, orq_ready, arvalid, dlv_valid or odl_valid before init_done");
    end
    init_done <= 1'b1;
    start = cycle;
    quiet = 0;

    while (1) begin
      bit progress = 0;

      @(posedge clk);
      cycle++;

      // R BEATS
      if (m_axi_rvalid && m_axi_rready) begin
        if (r_burst.next == r_burst.error_beat && r_burst.row.error_resp == 0)
          r_burst.row.error_resp = r_burst.error_resp;
        r_burst.row.beats_seen++;
        r_burst.next++;
        total_r_beats++;
        if (cycle >= window_start && cycle < window_end) r_beats_window++;
        if (r_burst.next == r_burst.beats) begin
          id_owner[r_burst.id] = null;
          foreach (bursts[k])
          if (bursts[k] == r_burst) begin
            bursts.delete(k);
            break;
          end
        end
        r_burst  = null;
        progress = 1;
      end
      if (r_burst == null || !m_axi_rvalid) begin
        rob_burst due[$];
        foreach (bursts[k]) if (bursts[k].due <= cycle) due.push_back(bursts[k]);
        if (due.size() > 0 && !chance(cfg.r_gap_pct)) begin
          r_burst = due[$urandom_range(due.size()-1)];
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= AXI_ID_W'(r_burst.id);
          m_axi_rdata <= memory_beat(r_burst.addr + longint'(r_burst.next * BEAT_BYTES));
          m_axi_rresp <= r_burst.next == r_burst.error_beat ? 2'(r_burst.error_resp) : (chance(
              10
          ) ? RESP_EXOKAY : RESP_OKAY);
          m_axi_rlast <= r_burst.next == r_burst.beats - 1;
        end else begin
          r_burst = null;
          m_axi_rvalid <= 1'b0;
        end
      end
      // RREADY, AR
      // rready may follow init_done by one register
      if (!m_axi_rready && cycle > start + 1) error("rready low after init_done");
      if (crd_ret_valid || (PORT != 0 && crd_req_ready))
        error("control read outputs active with no control read");
      if (m_axi_arvalid && !ar_was_valid) ar_rise = cycle;
      ar_was_valid = m_axi_arvalid && !m_axi_arready;
      if (m_axi_arvalid && m_axi_arready) begin
        check_ar(cfg, ar_rise);
        progress = 1;
      end

      m_axi_arready <= !chance(cfg.ar_stall_pct);

      // DELIVERY AND EVENTS
      if (dlv_hold && !(dlv_valid && {dlv_data, dlv_kind, dlv_meta, dlv_row_first, dlv_row_last,
                                      dlv_cut, dlv_flags, dlv_tag, dlv_slot} ==
                        dlv_payload))
        error("delivery payload changed or dlv_valid fell while dlv_ready was low");
      dlv_hold = dlv_valid && !dlv_ready;
      dlv_payload = {
        dlv_data,
        dlv_kind,
        dlv_meta,
        dlv_row_first,
        dlv_row_last,
        dlv_cut,
        dlv_flags,
        dlv_tag,
        dlv_slot
      };
      if (dlv_valid && dlv_ready) begin
        if (dlv_kind == KIND_ROW && !dlv_meta && cycle >= window_start && cycle < window_end)
          dlv_beats_window++;
        check_item();
        progress = 1;
      end
      if (ev_valid && ev_ready) begin
        check_event();
        progress = 1;
      end
      if (odl_valid) begin
        if (cycle >= window_start && cycle < window_end && odl_resp == RESP_OKAY && !odl_cut)
          opt_beats_window++;
        check_opt_item();
        progress = 1;
      end
      dlv_ready <= !chance(cfg.dlv_stall_pct);
      ev_ready  <= !chance(cfg.ev_stall_pct);

      // BUSY FLAGS
      for (int t = 0; t < NUM_TAGS; t++)
      if (tag_rows[t] > 0 && !rd_tag_busy[t])
        foreach (bursts[k])
        if (bursts[k].row.tag == t) begin
          error($sformatf("rd_tag_busy[%0d] low with a read of the tag outstanding", t));
          break;
        end

      // SLICE REQUESTS
      if (cycle >= window_start && cycle < window_end) begin
        if (sreq_valid && !sreq_ready) sreq_stalls_window++;
        if (!sreq_valid) sreq_starved_window++;
        if (int'(slc_free_beats) < 8) rob_full_window++;
      end
      if (sreq_valid && sreq_ready) begin
        rob_token token = tokens.pop_front();
        rob_row   row = token_rows[0];
        if (token.kind == ROW) pieces.push_back(token);
        if (token.row_first) begin
          expected.push_back(row);
          tag_rows[row.tag]++;
          if (row.kind == ROW) begin
            fwd_alloc_order.push_back(row);
            fwd_rows++;
          end
        end
        if (token.row_last) void'(token_rows.pop_front());
        token_out = 0;
        progress  = 1;
      end
      if (!token_out) begin
        if (tokens.size() == 0 && rows_made < cfg.rows) begin
          int choices[$];
          for (int s = 0; s < BAG_SLOTS; s++) begin
            if (!slots[s].open && slots[s].delivered_last) open_bag(cfg, s);
            if (slots[s].open) choices.push_back(s);
          end
          if (choices.size() > 0) begin
            make_row(cfg, pick(choices));
            if (token_rows[token_rows.size()-1].kind == ROW)
              maybe_fence(cfg, token_rows[token_rows.size()-1]);
          end
        end
        if (tokens.size() > 0 && !chance(cfg.sreq_gap_pct)) begin
          drive_token(tokens[0], token_rows[0]);
          token_out = 1;
        end else sreq_valid <= 1'b0;
      end

      // OPTIMIZER READS
      if (orq_valid && orq_ready) begin
        rob_token token = opt_tokens.pop_front();
        opt_pieces.push_back(token);
        if (token.row_first) begin
          opt_expected.push_back(token.group);
          tag_rows[token.group.tag]++;
        end
        opt_out  = 0;
        progress = 1;
      end
      if (!opt_out) begin
        if (opt_tokens.size() == 0 && opt_made < cfg.opt_rows) begin
          void'(make_opt(cfg, $urandom_range(63), free_tag()));
          opt_made++;
        end
        if (opt_tokens.size() > 0 && !chance(cfg.opt_gap_pct)) begin
          drive_opt(opt_tokens[0]);
          opt_out = 1;
        end else orq_valid <= 1'b0;
      end

      // ROW FENCE
      check_fence();

      // CANCELS
      if (cancels_done < cfg.cancels && rows_made > (cancels_done + 1) * cfg.rows /
          (cfg.cancels + 1) && expected.size() > 0) begin
        // half the cancels hit a tag with optimizer pieces still to issue, and
        // every second one does when the test must see an optimizer read cut
        int t = expected[expected.size()-1].tag;
        if (opt_pieces.size() > 0 && ((cfg.need_opt_cut != 0 && cancels_done % 2 == 1) || chance(50)))
          t = opt_pieces[opt_pieces.size()-1].group.tag;
        if (!cancelled[t]) begin
          bit abort = chance(50);
          cancelled[t] = 1;
          cancel_cycle[t] = cycle;
          cq_cancel[t] <= 1'b1;
          cq_cancel_abort[t] <= abort;
          foreach (slots[s]) if (slots[s].open && slots[s].tag == t) slots[s].closing = 1;
          cancels_done++;
        end
      end

      // RATE WINDOW
      if (cfg.measure != 0 && window_end == 0 && total_r_beats > 1000) begin
        window_start = cycle;
        window_end   = cycle + 4000;
      end

      // END AND WATCHDOG
      if (rows_made >= cfg.rows && tokens.size() == 0 && expected.size() == 0 &&
          events.size() == 0 && bursts.size() == 0 && !token_out && opt_made >= cfg.opt_rows &&
          opt_tokens.size() == 0 && opt_expected.size() == 0 && !opt_out && fences.size() == 0)
        break;
      quiet = progress ? 0 : quiet + 1;
      if (quiet > STALL_LIMIT) begin
        error($sformatf(
              "watchdog: no progress for %0d cycles, %0d rows and %0d optimizer reads outstanding, %0d bursts, %0d pieces unissued, %0d fences, slc_free_beats=%0d",
              quiet,
              expected.size(),
              opt_expected.size(),
              bursts.size(),
              pieces.size(),
              fences.size(),
              slc_free_beats
              ));
        if (expected.size() > 0) $display("    head %s", row_text(expected[0]));
        if (opt_expected.size() > 0) $display("    optimizer head %s", row_text(opt_expected[0]));
        break;
      end
    end

    // TRAILING CYCLES
    sreq_valid <= 1'b0;
    orq_valid  <= 1'b0;
    dlv_ready  <= 1'b1;
    ev_ready   <= 1'b1;
    repeat (20) begin
      @(posedge clk);
      cycle++;
      if (errors == 0 && (dlv_valid || odl_valid || ev_valid || m_axi_arvalid))
        error("delivery, event or AR after the test ended");
    end
    if (errors == 0 && (int'(fnc_passed) != (fwd_rows & 16'hFFFF) || fnc_delivered != fnc_passed))
      error($sformatf(
            "fence counters passed=%0d delivered=%0d after %0d forward rows",
            fnc_passed,
            fnc_delivered,
            fwd_rows
            ));
    if (errors == 0 && cfg.need_opt_cut != 0 && opt_cut_seen == 0)
      error("no optimizer read was cut by a cancel");
    if (errors == 0 && cfg.fence_pct > 0 && (fences_made == 0 || fence_stall_cycles == 0))
      error($sformatf(
            "%0d fences made, held rows for %0d cycles", fences_made, fence_stall_cycles));
    // every form must have met its own row at the check, held or passed as the rule says
    if (errors == 0 && cfg.fence_ranges != 0)
      for (int form = 0; form < FENCE_FORMS; form++)
        if (form_holds(form) ? form_held[form] == 0 : form_passed[form] == 0)
          error($sformatf(
                "no fence of form %0d had its row %s while set (held %0d, passed %0d)",
                form,
                form_holds(form) ? "held" : "pass",
                form_held[form],
                form_passed[form]
                ));
    if (errors == 0 && rd_tag_busy != '0)
      error($sformatf("rd_tag_busy=%h with nothing outstanding", rd_tag_busy));
    if (errors == 0 && int'(slc_free_beats) != ROB_BEATS)
      error($sformatf("slc_free_beats=%0d with the buffer empty", slc_free_beats));
    if (cfg.measure != 0) begin
      real r_rate = real'(r_beats_window) / 4000.0;
      real o_rate = real'(opt_beats_window) / 4000.0;
      real d_rate = real'(dlv_beats_window + opt_beats_window) / 4000.0;
      $display(
          "METRIC %s build=%s r_beats_per_cycle=%.3f dlv_beats_per_cycle=%.3f odl_beats_per_cycle=%.3f sreq_stall_cycles=%0d sreq_idle_cycles=%0d rob_nearly_full_cycles=%0d of 4000",
          cfg.name, build_name, r_rate, d_rate - o_rate, o_rate, sreq_stalls_window,
          sreq_starved_window, rob_full_window);
      if (window_end == 0 || cycle < window_end) error("rate window did not complete");
      else if (r_rate < 0.85 || d_rate < 0.85)
        error($sformatf(
              "sustained rate below 0.85 beats per cycle (R %.3f, delivery %.3f)", r_rate, d_rate));
    end

    test_verdict(
        cfg.name, build_name, seed, errors,
        $sformatf(
            "rows=%0d r_beats=%0d meta=%0d errored=%0d events=%0d cut=%0d opt=%0d opt_errored=%0d opt_cut=%0d fences=%0d fence_stall_cycles=%0d%s cycles=%0d",
            rows_made, total_r_beats, meta_items, rows_errored, events_seen, rows_cut,
            opt_groups_seen, opt_errored_seen, opt_cut_seen, fences_made, fence_stall_cycles,
            form_text(cfg), cycle - start));
  endtask

  function automatic string form_text(rob_cfg cfg);
    string text = "";
    if (cfg.fence_ranges == 0) return text;
    text = " forms held/passed=";
    for (int form = 0; form < FENCE_FORMS; form++)
      text = {text, $sformatf("%s%0d/%0d", form == 0 ? "" : ",", form_held[form], form_passed[form])};
    return text;
  endfunction

  // IDLE TIMING
  // Single tokens on an idle buffer, each in a bag of its own and sent once the one before has
  // been delivered. A whole-line row fills the line first, so the one-beat and two-beat rows at
  // its start hit. Delays run from the allocation of the token to its first dlv_valid.
  localparam longint IDLE_LINE = 64'h2_0000_4000;

  task automatic idle_token(int kind, int beats, int bag, int flags, int dim, output int delay);
    longint allocated = -1;
    longint burst_at = -1;
    int burst_id = 0;
    int burst_beats = 0;
    int sent = 0;
    int hits_before = int'(rc_hits);
    bit taken = 0;
    bit delivered = 0;

    sreq_valid <= 1'b1;
    sreq_kind <= KIND_W'(kind);
    sreq_addr <= kind == ROW ? ADDR_W'(IDLE_LINE) : '0;
    sreq_beats <= PIECE_BEATS_W'(beats);
    sreq_row_last <= 1'b1;
    sreq_row_beats <= kind == ROW ? ROW_BEATS_W'(beats) : '0;
    sreq_tag <= TAG_W'(1);
    sreq_slot <= BAG_SLOT_W'(bag % BAG_SLOTS);
    sreq_bag_first <= 1'b1;
    sreq_bag_last <= 1'b1;
    sreq_weight <= 32'h3F80_0000;
    sreq_pos <= POS_W'(bag);
    sreq_flags <= BFLAG_W'(flags);
    sreq_bag <= BAG_W'(bag);
    sreq_bag_len <= BAG_W'(kind == END ? 0 : 1);
    sreq_out_addr <= '0;
    sreq_fmt <= '0;
    sreq_scale <= 1'b0;
    sreq_dim <= DIM_W'(dim);
    sreq_policy <= 1'b0;
    sreq_pool <= '0;
    sreq_ofmt <= '0;
    delay = -1;

    for (int wait_cycles = 0; wait_cycles < 400 && !delivered; wait_cycles++) begin
      @(posedge clk);
      cycle++;
      if (sreq_valid && sreq_ready) begin
        sreq_valid <= 1'b0;
        taken = 1;
      end
      if (taken && allocated < 0 && alc_valid) allocated = cycle;

      // the whole-line row is read from memory
      if (m_axi_arvalid && m_axi_arready) begin
        burst_id = int'(m_axi_arid);
        burst_beats = int'(m_axi_arlen) + 1;
        burst_at = cycle + 8;
        if (longint'(m_axi_araddr) != IDLE_LINE || burst_beats != beats)
          error($sformatf("AR addr=%h len=%0d, the whole line was expected", m_axi_araddr, m_axi_arlen));
      end
      if (m_axi_rvalid && m_axi_rready) sent++;
      if (burst_at >= 0 && cycle >= burst_at && sent < burst_beats) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= AXI_ID_W'(burst_id);
        m_axi_rdata <= memory_beat(IDLE_LINE + longint'(sent * BEAT_BYTES));
        m_axi_rresp <= RESP_OKAY;
        m_axi_rlast <= sent == burst_beats - 1;
      end else m_axi_rvalid <= 1'b0;

      if (dlv_valid) begin
        delivered = 1;
        delay = allocated < 0 ? -1 : int'(cycle - allocated);
        if (int'(dlv_kind) != kind || !dlv_row_first)
          error($sformatf("bag %0d delivered kind %0d first %0b, kind %0d sent", bag, dlv_kind, dlv_row_first, kind));
        if (kind == ROW && dlv_data != memory_beat(IDLE_LINE))
          error($sformatf("bag %0d delivered other data than the first beat of the line", bag));
      end
    end

    // the rest of the row leaves, and the buffer goes idle
    m_axi_rvalid <= 1'b0;
    repeat (64) begin
      @(posedge clk);
      cycle++;
    end
    if (!delivered) error($sformatf("bag %0d (kind %0d) was not delivered within 400 cycles", bag, kind));
    if (kind == ROW && beats < PIECE_BEATS && int'(rc_hits) != hits_before + 1)
      error($sformatf("bag %0d: the row did not hit (%0d hits counted)", bag, int'(rc_hits) - hits_before));
    if (dlv_valid || ev_valid || m_axi_arvalid) error($sformatf("bag %0d: delivery, event or AR left over", bag));
  endtask

  // Inputs idle and reset held for four cycles
  task automatic hold_reset();
    rst_n <= 1'b0;
    init_done <= 1'b0;
    sreq_valid <= 1'b0;
    orq_valid <= 1'b0;
    wfn_set_valid <= 1'b0;
    wfn_set_last <= '0;
    wfn_set_state_valid <= 1'b0;
    wfn_set_state <= '0;
    wfn_clr_valid <= 1'b0;
    cq_cancel <= '0;
    cq_cancel_abort <= '0;
    m_axi_arready <= 1'b0;
    m_axi_rvalid <= 1'b0;
    dlv_ready <= 1'b0;
    ev_ready <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic run_idle_timing();
    string name = "idle_timing";
    int fill, one_beat, zero, two_beat, empty;
    errors  = 0;
    details = 0;
    bwd_read_limit = BWD_LIMIT_RESET[BWD_LIMIT_W-1:0];
    class_mask <= '0;
    class_mask[CACHE_WAYS-1:0] <= '1;
    hold_reset();
    rst_n <= 1'b1;
    m_axi_arready <= 1'b1;
    repeat (INIT_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    init_done <= 1'b1;
    dlv_ready <= 1'b1;
    ev_ready <= 1'b1;
    repeat (8) begin
      @(posedge clk);
      cycle++;
    end

    idle_token(ROW, PIECE_BEATS, 0, 0, LINE_BYTES / 4, fill);
    idle_token(ROW, 1, 1, 0, BEAT_BYTES / 4, one_beat);
    idle_token(ZERO, 0, 2, 1 << BFLAG_ERROR, 16, zero);
    idle_token(ROW, 2, 3, 0, BEAT_BYTES / 2, two_beat);
    idle_token(END, 0, 4, 1 << BFLAG_EMPTY, 16, empty);

    if (one_beat != 6) error($sformatf("one-beat hit row on dlv_valid %0d cycles after allocation, 6 expected", one_beat));
    if (zero != 6) error($sformatf("ZERO token on dlv_valid %0d cycles after allocation, 6 expected", zero));
    if (empty != 6) error($sformatf("END token on dlv_valid %0d cycles after allocation, 6 expected", empty));
    $display("METRIC %s build=%s fill_row=%0d one_beat_hit=%0d zero=%0d two_beat_hit=%0d end=%0d cycles from allocation to dlv_valid",
             name, build_name, fill, one_beat, zero, two_beat, empty);
    test_verdict(name, build_name, seed, errors,
                 $sformatf("one_beat_hit=%0d zero=%0d end=%0d two_beat_hit=%0d", one_beat, zero, empty, two_beat));
  endtask

  // TEST LIST
  task automatic run_selected(rob_cfg cfg);
    if (test_selected(cfg.name)) run_test(cfg);
  endtask

  initial begin
    rob_cfg cfg;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    read_test_args();
    if (!$value$plusargs("bwd_read_limit=%d", limit_override)) limit_override = -1;
    bwd_read_limit = BWD_LIMIT_RESET[BWD_LIMIT_W-1:0];
    build_name = EMB_BUILD_SMALL ? "small" : "large";
    void'($urandom(seed));
    cycle = 0;
    rst_n = 1'b0;
    init_done = 1'b0;
    sreq_valid = 1'b0;
    orq_valid = 1'b0;
    wfn_set_valid = 1'b0;
    wfn_clr_valid = 1'b0;
    cq_cancel = '0;
    cq_cancel_abort = '0;
    class_mask = '0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    dlv_ready = 1'b0;
    ev_ready = 1'b0;

    cfg = new("plain_rows");
    cfg.fmts = '{0, 1, 2};
    cfg.zero_pct = 0;
    run_selected(cfg);

    cfg = new("quantized_rows");
    cfg.fmts = '{3, 4};
    cfg.dims = '{4, 5, 17, 55, 56, 57, 60, 61, 64, 118, 120, 121, 1024};
    run_selected(cfg);

    cfg = new("read_errors");
    cfg.error_pct = 15;
    cfg.fault_pct = 40;
    cfg.dims = '{4, 17, 64, 128};
    run_selected(cfg);

    cfg = new("cancel");
    cfg.cancels = 4;
    cfg.rows = 600;
    cfg.dims = '{4, 17, 64, 128};
    cfg.error_pct = 5;
    run_selected(cfg);

    cfg = new("no_stalls");
    cfg.no_stalls();
    cfg.error_pct = 5;
    run_selected(cfg);

    cfg = new("sustained_rate");
    cfg.rate_stream(150, 400);
    cfg.rows = 2500;
    run_selected(cfg);

    // The same stream at short latency separates the pipeline rate from the
    // bag-slot turnover that long latency adds.
    cfg = new("short_latency_rate");
    cfg.rate_stream(5, 20);
    cfg.rows = 2500;
    run_selected(cfg);

    cfg = new("random_mix");
    cfg.rows = 800;
    cfg.error_pct = 8;
    cfg.fault_pct = 30;
    cfg.cancels = 3;
    cfg.zero_pct = 8;
    run_selected(cfg);

    cfg = new("opt_reads");
    cfg.opt_rows = 300;
    cfg.rows = 600;
    run_selected(cfg);

    cfg = new("opt_read_errors");
    cfg.opt_rows = 300;
    cfg.error_pct = 15;
    cfg.fault_pct = 40;
    cfg.dims = '{4, 17, 64, 128};
    run_selected(cfg);

    cfg = new("opt_cancel");
    cfg.opt_rows = 400;
    cfg.cancels = 4;
    cfg.rows = 600;
    cfg.dims = '{4, 17, 64, 128};
    cfg.error_pct = 5;
    cfg.ar_stall_pct = 50;
    cfg.need_opt_cut = 1;
    // The share is opened so that optimizer reads are in flight when their tags are cut.
    cfg.read_limit = 1023;
    run_selected(cfg);

    // At the least share each slice holds one optimizer group at a time beside forward rows.
    cfg = new("opt_least_share");
    cfg.opt_rows = 300;
    cfg.rows = 600;
    cfg.error_pct = 5;
    cfg.read_limit = 0;
    run_selected(cfg);

    // Fenced rows wait for an optimizer read queued behind them.
    cfg = new("fence_opt");
    cfg.opt_rows = 200;
    cfg.rows = 600;
    cfg.fence_pct = 8;
    cfg.error_pct = 3;
    run_selected(cfg);

    cfg = new("fence_counters");
    cfg.rows = 800;
    cfg.fence_pct = 10;
    cfg.fence_hold_max = 200;
    cfg.error_pct = 5;
    cfg.cancels = 2;
    cfg.sreq_gap_pct = 0;
    run_selected(cfg);

    // Entries over other rows than the fenced one: rows that meet an entry's
    // sectors or hold its state word wait, rows just outside pass, and a state
    // word counts only on an entry that has one.
    cfg = new("fence_ranges");
    cfg.rows = 1200;
    cfg.fence_pct = 25;
    cfg.fence_ranges = 1;
    cfg.fence_hold_max = 200;
    cfg.error_pct = 3;
    cfg.sreq_gap_pct = 0;
    run_selected(cfg);

    // The same with optimizer reads that the held rows must let pass.
    cfg = new("fence_ranges_opt");
    cfg.opt_rows = 300;
    cfg.rows = 900;
    cfg.fence_pct = 25;
    cfg.fence_ranges = 1;
    cfg.error_pct = 3;
    run_selected(cfg);

    // Optimizer reads alone must stream, as the backward rate needs many in flight.
    cfg = new("opt_stream_rate");
    cfg.rows = 0;
    cfg.opt_rows = 1500;
    cfg.opt_state_pct = 0;
    cfg.opt_dims = '{128};
    cfg.opt_gap_pct = 0;
    cfg.lat_min = 150;
    cfg.lat_max = 400;
    cfg.ar_stall_pct = 0;
    cfg.r_gap_pct = 0;
    cfg.measure = 1;
    run_selected(cfg);

    // The forward rate stream with Adagrad-like optimizer reads beside it.
    cfg = new("mixed_rate");
    cfg.rate_stream(150, 400);
    cfg.rows = 2000;
    cfg.opt_rows = 600;
    cfg.opt_state_pct = 100;
    cfg.opt_dims = '{128};
    cfg.opt_gap_pct = 50;
    run_selected(cfg);

    // Rows at the addresses of fences set during reset pass, because reset clears every entry.
    cfg = new("fence_reset");
    cfg.rows = 200;
    cfg.fmts = '{0};
    cfg.dims = '{4};
    cfg.random_dim_pct = 0;
    cfg.fence_preload = 1;
    run_selected(cfg);

    if (test_selected("idle_timing")) run_idle_timing();

    if (tests_known > 0) $display("known issues failing:%s", known_text);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed > 0 || tests_passed + tests_known == 0)
      $fatal(1, "emb_rd and emb_rob unit test failed");
    $finish;
  end

endmodule
