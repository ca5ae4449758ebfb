// Port slice: read engine, reorder buffer, conversion and reduction.
module emb_slice (
    clk,
    rst_n,
    init_done,
    sreq_valid,
    sreq_ready,
    sreq_kind,
    sreq_addr,
    sreq_beats,
    sreq_row_last,
    sreq_row_beats,
    sreq_tag,
    sreq_slot,
    sreq_bag_first,
    sreq_bag_last,
    sreq_weight,
    sreq_pos,
    sreq_flags,
    sreq_bag,
    sreq_bag_len,
    sreq_out_addr,
    sreq_fmt,
    sreq_scale,
    sreq_dim,
    sreq_policy,
    sreq_pool,
    sreq_ofmt,
    sreq_table,
    sreq_version,
    sreq_class,
    slc_free_beats,
    red_slot_free,
    red_slot_id,
    cq_cancel,
    cq_cancel_abort,
    rd_tag_busy,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    crd_req_valid,
    crd_req_ready,
    crd_req_addr,
    crd_req_len,
    crd_req_id,
    crd_ret_valid,
    crd_ret_id,
    crd_ret_data,
    crd_ret_resp,
    crd_ret_last,
    ow_valid,
    ow_ready,
    ow_addr,
    ow_data,
    ow_last,
    ow_flags,
    ev_valid,
    ev_ready,
    ev_code,
    ev_tag,
    ev_ring,
    ev_bag,
    ev_pos,
    ev_fault,
    ev_zero,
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
    rc_bypass,
    orq_valid,
    orq_ready,
    orq_addr,
    orq_beats,
    orq_row_first,
    orq_row_last,
    orq_tag,
    orq_entry,
    orq_state,
    bwd_read_limit,
    odl_valid,
    odl_data,
    odl_entry,
    odl_state,
    odl_first,
    odl_last,
    odl_offset,
    odl_resp,
    odl_cut,
    odl_tag,
    wfn_set_valid,
    wfn_set_entry,
    wfn_set_addr,
    wfn_set_last,
    wfn_set_state_valid,
    wfn_set_state,
    wfn_clr_valid,
    wfn_clr_entry,
    fnc_passed,
    fnc_delivered
);

  `include "emb_defs.vh"

  parameter PORT_INDEX = 0;

  localparam FREE_W = ROB_ADDR_W + 1;
  localparam ROW_W = 8;  // 256 rows in the reorder buffer row queue

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // SLICE REQUESTS
  input wire sreq_valid;
  output wire sreq_ready;
  input wire [KIND_W-1:0] sreq_kind;
  input wire [ADDR_W-1:0] sreq_addr;
  input wire [PIECE_BEATS_W-1:0] sreq_beats;
  input wire sreq_row_last;
  input wire [ROW_BEATS_W-1:0] sreq_row_beats;
  input wire [TAG_W-1:0] sreq_tag;
  input wire [BAG_SLOT_W-1:0] sreq_slot;
  input wire sreq_bag_first;
  input wire sreq_bag_last;
  input wire [31:0] sreq_weight;
  input wire [POS_W-1:0] sreq_pos;
  input wire [BFLAG_W-1:0] sreq_flags;
  input wire [BAG_W-1:0] sreq_bag;
  input wire [BAG_W-1:0] sreq_bag_len;
  input wire [OUT_ADDR_W-1:0] sreq_out_addr;
  input wire [FMT_W-1:0] sreq_fmt;
  input wire sreq_scale;
  input wire [DIM_W-1:0] sreq_dim;
  input wire sreq_policy;
  input wire [POOL_W-1:0] sreq_pool;
  input wire [OFMT_W-1:0] sreq_ofmt;
  input wire [TABLE_W-1:0] sreq_table;
  input wire [VER_W-1:0] sreq_version;
  input wire [CLASS_W-1:0] sreq_class;
  output wire [FREE_W-1:0] slc_free_beats;
  output wire red_slot_free;
  output wire [BAG_SLOT_W-1:0] red_slot_id;

  // JOB STATUS
  input wire [NUM_TAGS-1:0] cq_cancel;
  input wire [NUM_TAGS-1:0] cq_cancel_abort;
  output wire [NUM_TAGS-1:0] rd_tag_busy;

  // AXI READ CHANNELS
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [ADDR_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire [3:0] m_axi_arqos;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // CONTROL READS
  input wire crd_req_valid;
  output wire crd_req_ready;
  input wire [ADDR_W-1:0] crd_req_addr;
  input wire [AXI_LEN_W-1:0] crd_req_len;
  input wire [CTRL_ID_W-1:0] crd_req_id;
  output wire crd_ret_valid;
  output wire [CTRL_ID_W-1:0] crd_ret_id;
  output wire [DATA_W-1:0] crd_ret_data;
  output wire [1:0] crd_ret_resp;
  output wire crd_ret_last;

  // OUTPUT WORDS
  output wire ow_valid;
  input wire ow_ready;
  output wire [OUT_ADDR_W-1:0] ow_addr;
  output wire [STREAM_W-1:0] ow_data;
  output wire ow_last;
  output wire [BFLAG_W-1:0] ow_flags;

  // ERROR EVENTS
  output wire ev_valid;
  input wire ev_ready;
  output wire [ERR_CODE_W-1:0] ev_code;
  output wire [TAG_W-1:0] ev_tag;
  output wire [TID_W-1:0] ev_ring;
  output wire [BAG_W-1:0] ev_bag;
  output wire [POS_W-1:0] ev_pos;
  output wire ev_fault;
  output wire ev_zero;

  // CACHE CONTROL
  input wire [NUM_CLASSES*CACHE_WAYS-1:0] class_mask;
  input wire [RC_VT-1:0] bwd_busy;
  input wire bwd_start_valid;
  input wire [TABLE_W-1:0] bwd_start_table;
  input wire [VER_W-1:0] bwd_start_version;
  input wire [RC_VT-1:0] ver_dead;
  output wire sweep_wrap;
  input wire inv_valid;
  input wire inv_any;
  input wire [TABLE_W-1:0] inv_table;
  input wire [VER_W-1:0] inv_version;
  input wire [ADDR_W-1:0] inv_addr;
  input wire [BAG_BYTES_W-1:0] inv_bytes;
  input wire inv_state_valid;
  input wire [ADDR_W-1:0] inv_state_addr;
  output wire inv_ready;
  output wire [31:0] rc_hits;
  output wire [31:0] rc_misses;
  output wire [31:0] rc_merges;
  output wire [31:0] rc_bypass;

  // OPTIMIZER READS
  input wire orq_valid;
  output wire orq_ready;
  input wire [ADDR_W-1:0] orq_addr;
  input wire [PIECE_BEATS_W-1:0] orq_beats;
  input wire orq_row_first;
  input wire orq_row_last;
  input wire [TAG_W-1:0] orq_tag;
  input wire [ORQ_ENTRY_W-1:0] orq_entry;
  input wire orq_state;
  input wire [BWD_LIMIT_W-1:0] bwd_read_limit;
  output wire odl_valid;
  output wire [DATA_W-1:0] odl_data;
  output wire [ORQ_ENTRY_W-1:0] odl_entry;
  output wire odl_state;
  output wire odl_first;
  output wire odl_last;
  output wire [5:0] odl_offset;
  output wire [1:0] odl_resp;
  output wire odl_cut;
  output wire [TAG_W-1:0] odl_tag;

  // ROW FENCE
  input wire wfn_set_valid;
  input wire [ORQ_ENTRY_W-1:0] wfn_set_entry;
  input wire [ADDR_W-1:0] wfn_set_addr;
  input wire [ADDR_W-1:0] wfn_set_last;
  input wire wfn_set_state_valid;
  input wire [ADDR_W-1:0] wfn_set_state;
  input wire wfn_clr_valid;
  input wire [ORQ_ENTRY_W-1:0] wfn_clr_entry;
  output wire [FNC_CNT_W-1:0] fnc_passed;
  output wire [FNC_CNT_W-1:0] fnc_delivered;

  // READ ENGINE TO REORDER BUFFER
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
  wire [ROW_W-1:0] alc_row;
  wire [FREE_W-1:0] rob_free_beats;
  wire [ROW_W:0] rob_free_rows;
  wire cnl_valid;
  wire [ROW_W-1:0] cnl_row;
  wire [PIECE_BEATS_W-1:0] cnl_beats;
  wire cnl_abort;
  wire rwr_valid;
  wire [ROB_ADDR_W-1:0] rwr_addr;
  wire [ROW_W-1:0] rwr_row;
  wire [DATA_W-1:0] rwr_data;
  wire [1:0] rwr_resp;
  wire rel_valid;
  wire [TAG_W-1:0] rel_tag;
  wire rel_row;
  wire rel_opt;
  wire [ROW_BEATS_W-1:0] rel_beats;

  // READ ENGINE TO ROW CACHE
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
  wire [ADDR_W-1:0] iss_addr;
  wire [PIECE_BEATS_W-1:0] iss_beats;
  wire [ROB_ADDR_W-1:0] iss_start;
  wire [ROW_W-1:0] iss_row;
  wire [TAG_W-1:0] iss_tag;
  wire iss_mshr_valid;
  wire [RC_MSHR_W-1:0] iss_mshr;
  wire [RC_LBEAT_W-1:0] iss_lbeat;
  wire iss_credit;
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
  wire [ROW_W-1:0] cwr_row;
  wire [DATA_W-1:0] cwr_data;
  wire [1:0] cwr_resp;

  // ROW FENCE CHECK
  wire [ADDR_W-1:0] fnc_next_addr;
  wire [ADDR_W-1:0] fnc_next_last;
  wire fnc_stall;


  // DELIVERY
  wire dlv_valid;
  wire dlv_ready;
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

  // CHUNKS
  wire chk_valid;
  wire chk_ready;
  wire [LANES*32-1:0] chk_data;
  wire [LANES-1:0] chk_mask;
  wire [5:0] chk_index;
  wire chk_row_first;
  wire chk_row_last;
  wire [KIND_W-1:0] chk_kind;
  wire chk_cut;
  wire [BFLAG_W-1:0] chk_flags;
  wire [TAG_W-1:0] chk_tag;
  wire [BAG_SLOT_W-1:0] chk_slot;
  wire chk_bag_first;
  wire chk_bag_last;
  wire [31:0] chk_weight;
  wire [BAG_W-1:0] chk_bag_len;
  wire [OUT_ADDR_W-1:0] chk_out_addr;
  wire [DIM_W-1:0] chk_dim;
  wire [POOL_W-1:0] chk_pool;
  wire [OFMT_W-1:0] chk_ofmt;

  // READ ENGINE
  emb_rd #(
      .PORT_INDEX(PORT_INDEX),
      .ROW_W     (ROW_W)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .sreq_valid     (sreq_valid),
      .sreq_ready     (sreq_ready),
      .sreq_kind      (sreq_kind),
      .sreq_addr      (sreq_addr),
      .sreq_beats     (sreq_beats),
      .sreq_row_last  (sreq_row_last),
      .sreq_row_beats (sreq_row_beats),
      .sreq_tag       (sreq_tag),
      .sreq_slot      (sreq_slot),
      .sreq_bag_first (sreq_bag_first),
      .sreq_bag_last  (sreq_bag_last),
      .sreq_weight    (sreq_weight),
      .sreq_pos       (sreq_pos),
      .sreq_flags     (sreq_flags),
      .sreq_table     (sreq_table),
      .sreq_version   (sreq_version),
      .sreq_class     (sreq_class),
      .slc_free_beats (slc_free_beats),
      .orq_valid      (orq_valid),
      .orq_ready      (orq_ready),
      .orq_addr       (orq_addr),
      .orq_beats      (orq_beats),
      .orq_row_first  (orq_row_first),
      .orq_row_last   (orq_row_last),
      .orq_tag        (orq_tag),
      .orq_entry      (orq_entry),
      .orq_state      (orq_state),
      .bwd_read_limit (bwd_read_limit),
      .cq_cancel      (cq_cancel),
      .cq_cancel_abort(cq_cancel_abort),
      .rd_tag_busy    (rd_tag_busy),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arqos    (m_axi_arqos),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .crd_req_valid  (crd_req_valid),
      .crd_req_ready  (crd_req_ready),
      .crd_req_addr   (crd_req_addr),
      .crd_req_len    (crd_req_len),
      .crd_req_id     (crd_req_id),
      .crd_ret_valid  (crd_ret_valid),
      .crd_ret_id     (crd_ret_id),
      .crd_ret_data   (crd_ret_data),
      .crd_ret_resp   (crd_ret_resp),
      .crd_ret_last   (crd_ret_last),
      .slt_write      (slt_write),
      .alc_valid      (alc_valid),
      .alc_kind       (alc_kind),
      .alc_first      (alc_first),
      .alc_last       (alc_last),
      .alc_beats      (alc_beats),
      .alc_offset     (alc_offset),
      .alc_tag        (alc_tag),
      .alc_slot       (alc_slot),
      .alc_bag_first  (alc_bag_first),
      .alc_bag_last   (alc_bag_last),
      .alc_weight     (alc_weight),
      .alc_pos        (alc_pos),
      .alc_flags      (alc_flags),
      .alc_opt        (alc_opt),
      .alc_entry      (alc_entry),
      .alc_state      (alc_state),
      .rob_free_beats (rob_free_beats),
      .rob_free_rows  (rob_free_rows),
      .cnl_valid      (cnl_valid),
      .cnl_row        (cnl_row),
      .cnl_beats      (cnl_beats),
      .cnl_abort      (cnl_abort),
      .rwr_valid      (rwr_valid),
      .rwr_addr       (rwr_addr),
      .rwr_row        (rwr_row),
      .rwr_data       (rwr_data),
      .rwr_resp       (rwr_resp),
      .rel_valid      (rel_valid),
      .rel_tag        (rel_tag),
      .rel_row        (rel_row),
      .rel_opt        (rel_opt),
      .rel_beats      (rel_beats),
      .lkp_valid      (lkp_valid),
      .lkp_ready      (lkp_ready),
      .lkp_addr       (lkp_addr),
      .lkp_beats      (lkp_beats),
      .lkp_tag        (lkp_tag),
      .lkp_table      (lkp_table),
      .lkp_version    (lkp_version),
      .lkp_class      (lkp_class),
      .lkp_nocache    (lkp_nocache),
      .iss_valid      (iss_valid),
      .iss_addr       (iss_addr),
      .iss_beats      (iss_beats),
      .iss_start      (iss_start),
      .iss_row        (iss_row),
      .iss_tag        (iss_tag),
      .iss_mshr_valid (iss_mshr_valid),
      .iss_mshr       (iss_mshr),
      .iss_lbeat      (iss_lbeat),
      .iss_credit     (iss_credit),
      .mshr_merged    (mshr_merged),
      .drp_valid      (drp_valid),
      .drp_mshr       (drp_mshr),
      .fil_valid      (fil_valid),
      .fil_mshr       (fil_mshr),
      .fil_lbeat      (fil_lbeat),
      .fil_last       (fil_last),
      .rwr_next       (rwr_next),
      .fnc_next_addr  (fnc_next_addr),
      .fnc_next_last  (fnc_next_last),
      .fnc_stall      (fnc_stall),
      .fnc_passed     (fnc_passed),
      .fnc_delivered  (fnc_delivered)
  );

  // ROW FENCE
  emb_fence u_fence (
      .clk          (clk),
      .rst_n        (rst_n),
      .wfn_set_valid      (wfn_set_valid),
      .wfn_set_entry      (wfn_set_entry),
      .wfn_set_addr       (wfn_set_addr),
      .wfn_set_last       (wfn_set_last),
      .wfn_set_state_valid(wfn_set_state_valid),
      .wfn_set_state      (wfn_set_state),
      .wfn_clr_valid      (wfn_clr_valid),
      .wfn_clr_entry      (wfn_clr_entry),
      .fnc_next_addr      (fnc_next_addr),
      .fnc_next_last      (fnc_next_last),
      .fnc_stall          (fnc_stall)
  );

  // ROW CACHE
  emb_rc #(
      .ROW_W(ROW_W)
  ) u_rc (
      .clk              (clk),
      .rst_n            (rst_n),
      .lkp_valid        (lkp_valid),
      .lkp_ready        (lkp_ready),
      .lkp_addr         (lkp_addr),
      .lkp_beats        (lkp_beats),
      .lkp_start        (alc_start),
      .lkp_row          (alc_row),
      .lkp_tag          (lkp_tag),
      .lkp_table        (lkp_table),
      .lkp_version      (lkp_version),
      .lkp_class        (lkp_class),
      .lkp_nocache      (lkp_nocache),
      .iss_valid        (iss_valid),
      .iss_addr         (iss_addr),
      .iss_beats        (iss_beats),
      .iss_start        (iss_start),
      .iss_row          (iss_row),
      .iss_tag          (iss_tag),
      .iss_mshr_valid   (iss_mshr_valid),
      .iss_mshr         (iss_mshr),
      .iss_lbeat        (iss_lbeat),
      .iss_credit       (iss_credit),
      .mshr_merged      (mshr_merged),
      .drp_valid        (drp_valid),
      .drp_mshr         (drp_mshr),
      .cq_cancel        (cq_cancel),
      .fil_valid        (fil_valid),
      .fil_mshr         (fil_mshr),
      .fil_lbeat        (fil_lbeat),
      .fil_last         (fil_last),
      .fil_data         (rwr_data),
      .fil_resp         (rwr_resp),
      .rwr_next         (rwr_next),
      .cwr_valid        (cwr_valid),
      .cwr_addr         (cwr_addr),
      .cwr_row          (cwr_row),
      .cwr_data         (cwr_data),
      .cwr_resp         (cwr_resp),
      .class_mask       (class_mask),
      .bwd_busy         (bwd_busy),
      .bwd_start_valid  (bwd_start_valid),
      .bwd_start_table  (bwd_start_table),
      .bwd_start_version(bwd_start_version),
      .ver_dead         (ver_dead),
      .sweep_wrap       (sweep_wrap),
      .inv_valid        (inv_valid),
      .inv_any          (inv_any),
      .inv_table        (inv_table),
      .inv_version      (inv_version),
      .inv_addr         (inv_addr),
      .inv_bytes        (inv_bytes),
      .inv_state_valid  (inv_state_valid),
      .inv_state_addr   (inv_state_addr),
      .inv_ready        (inv_ready),
      .rc_hits          (rc_hits),
      .rc_misses        (rc_misses),
      .rc_merges        (rc_merges),
      .rc_bypass        (rc_bypass)
  );

  // REORDER BUFFER
  emb_rob #(
      .ROW_W(ROW_W)
  ) u_rob (
      .clk           (clk),
      .rst_n         (rst_n),
      .slt_write     (slt_write),
      .slt_slot      (sreq_slot),
      .slt_bag       (sreq_bag),
      .slt_bag_len   (sreq_bag_len),
      .slt_out_addr  (sreq_out_addr),
      .slt_fmt       (sreq_fmt),
      .slt_scale     (sreq_scale),
      .slt_dim       (sreq_dim),
      .slt_policy    (sreq_policy),
      .slt_pool      (sreq_pool),
      .slt_ofmt      (sreq_ofmt),
      .alc_valid     (alc_valid),
      .alc_kind      (alc_kind),
      .alc_first     (alc_first),
      .alc_last      (alc_last),
      .alc_beats     (alc_beats),
      .alc_offset    (alc_offset),
      .alc_tag       (alc_tag),
      .alc_slot      (alc_slot),
      .alc_bag_first (alc_bag_first),
      .alc_bag_last  (alc_bag_last),
      .alc_weight    (alc_weight),
      .alc_pos       (alc_pos),
      .alc_flags     (alc_flags),
      .alc_opt       (alc_opt),
      .alc_entry     (alc_entry),
      .alc_state     (alc_state),
      .alc_start     (alc_start),
      .alc_row       (alc_row),
      .rob_free_beats(rob_free_beats),
      .rob_free_rows (rob_free_rows),
      .cnl_valid     (cnl_valid),
      .cnl_row       (cnl_row),
      .cnl_beats     (cnl_beats),
      .cnl_abort     (cnl_abort),
      .rwr_valid     (rwr_valid),
      .rwr_addr      (rwr_addr),
      .rwr_row       (rwr_row),
      .rwr_data      (rwr_data),
      .rwr_resp      (rwr_resp),
      .cwr_valid     (cwr_valid),
      .cwr_addr      (cwr_addr),
      .cwr_row       (cwr_row),
      .cwr_data      (cwr_data),
      .cwr_resp      (cwr_resp),
      .rel_valid     (rel_valid),
      .rel_tag       (rel_tag),
      .rel_row       (rel_row),
      .rel_opt       (rel_opt),
      .rel_beats     (rel_beats),
      .dlv_valid     (dlv_valid),
      .dlv_ready     (dlv_ready),
      .dlv_data      (dlv_data),
      .dlv_kind      (dlv_kind),
      .dlv_meta      (dlv_meta),
      .dlv_row_first (dlv_row_first),
      .dlv_row_last  (dlv_row_last),
      .dlv_offset    (dlv_offset),
      .dlv_cut       (dlv_cut),
      .dlv_flags     (dlv_flags),
      .dlv_tag       (dlv_tag),
      .dlv_slot      (dlv_slot),
      .dlv_bag_first (dlv_bag_first),
      .dlv_bag_last  (dlv_bag_last),
      .dlv_weight    (dlv_weight),
      .dlv_bag_len   (dlv_bag_len),
      .dlv_out_addr  (dlv_out_addr),
      .dlv_fmt       (dlv_fmt),
      .dlv_scale     (dlv_scale),
      .dlv_dim       (dlv_dim),
      .dlv_pool      (dlv_pool),
      .dlv_ofmt      (dlv_ofmt),
      .odl_valid     (odl_valid),
      .odl_data      (odl_data),
      .odl_entry     (odl_entry),
      .odl_state     (odl_state),
      .odl_first     (odl_first),
      .odl_last      (odl_last),
      .odl_offset    (odl_offset),
      .odl_resp      (odl_resp),
      .odl_cut       (odl_cut),
      .odl_tag       (odl_tag),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev_code       (ev_code),
      .ev_tag        (ev_tag),
      .ev_ring       (ev_ring),
      .ev_bag        (ev_bag),
      .ev_pos        (ev_pos),
      .ev_fault      (ev_fault),
      .ev_zero       (ev_zero)
  );

  // CONVERSION
  emb_deq u_deq (
      .clk          (clk),
      .rst_n        (rst_n),
      .dlv_valid    (dlv_valid),
      .dlv_ready    (dlv_ready),
      .dlv_data     (dlv_data),
      .dlv_kind     (dlv_kind),
      .dlv_meta     (dlv_meta),
      .dlv_row_first(dlv_row_first),
      .dlv_row_last (dlv_row_last),
      .dlv_offset   (dlv_offset),
      .dlv_cut      (dlv_cut),
      .dlv_flags    (dlv_flags),
      .dlv_tag      (dlv_tag),
      .dlv_slot     (dlv_slot),
      .dlv_bag_first(dlv_bag_first),
      .dlv_bag_last (dlv_bag_last),
      .dlv_weight   (dlv_weight),
      .dlv_bag_len  (dlv_bag_len),
      .dlv_out_addr (dlv_out_addr),
      .dlv_fmt      (dlv_fmt),
      .dlv_scale    (dlv_scale),
      .dlv_dim      (dlv_dim),
      .dlv_pool     (dlv_pool),
      .dlv_ofmt     (dlv_ofmt),
      .chk_valid    (chk_valid),
      .chk_ready    (chk_ready),
      .chk_data     (chk_data),
      .chk_mask     (chk_mask),
      .chk_index    (chk_index),
      .chk_row_first(chk_row_first),
      .chk_row_last (chk_row_last),
      .chk_kind     (chk_kind),
      .chk_cut      (chk_cut),
      .chk_flags    (chk_flags),
      .chk_tag      (chk_tag),
      .chk_slot     (chk_slot),
      .chk_bag_first(chk_bag_first),
      .chk_bag_last (chk_bag_last),
      .chk_weight   (chk_weight),
      .chk_bag_len  (chk_bag_len),
      .chk_out_addr (chk_out_addr),
      .chk_dim      (chk_dim),
      .chk_pool     (chk_pool),
      .chk_ofmt     (chk_ofmt)
  );

  // REDUCTION
  emb_red u_red (
      .clk          (clk),
      .rst_n        (rst_n),
      .chk_valid    (chk_valid),
      .chk_ready    (chk_ready),
      .chk_data     (chk_data),
      .chk_mask     (chk_mask),
      .chk_index    (chk_index),
      .chk_row_first(chk_row_first),
      .chk_row_last (chk_row_last),
      .chk_kind     (chk_kind),
      .chk_cut      (chk_cut),
      .chk_flags    (chk_flags),
      .chk_tag      (chk_tag),
      .chk_slot     (chk_slot),
      .chk_bag_first(chk_bag_first),
      .chk_bag_last (chk_bag_last),
      .chk_weight   (chk_weight),
      .chk_bag_len  (chk_bag_len),
      .chk_out_addr (chk_out_addr),
      .chk_dim      (chk_dim),
      .chk_pool     (chk_pool),
      .chk_ofmt     (chk_ofmt),
      .ow_valid     (ow_valid),
      .ow_ready     (ow_ready),
      .ow_addr      (ow_addr),
      .ow_data      (ow_data),
      .ow_last      (ow_last),
      .ow_flags     (ow_flags),
      .red_slot_free(red_slot_free),
      .red_slot_id  (red_slot_id)
  );

endmodule
