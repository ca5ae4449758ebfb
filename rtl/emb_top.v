// Euclase-EMB embedding gather, reduction and update engine.
module emb_top (
    clk,
    rst_n,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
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
    s_apb_paddr,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tid,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    irq
);

`include "emb_defs.vh"

  input  wire                                  clk;
  input  wire                                  rst_n;

  // AXI4 MANAGER PORTS, PORT 0 IN THE LOW BITS
  output wire [NUM_PORTS*AXI_ID_W-1:0]         m_axi_awid;
  output wire [NUM_PORTS*ADDR_W-1:0]           m_axi_awaddr;
  output wire [NUM_PORTS*AXI_LEN_W-1:0]        m_axi_awlen;
  output wire [NUM_PORTS*3-1:0]                m_axi_awsize;
  output wire [NUM_PORTS*2-1:0]                m_axi_awburst;
  output wire [NUM_PORTS-1:0]                  m_axi_awlock;
  output wire [NUM_PORTS*4-1:0]                m_axi_awcache;
  output wire [NUM_PORTS*3-1:0]                m_axi_awprot;
  output wire [NUM_PORTS*4-1:0]                m_axi_awqos;
  output wire [NUM_PORTS-1:0]                  m_axi_awvalid;
  input  wire [NUM_PORTS-1:0]                  m_axi_awready;
  output wire [NUM_PORTS*DATA_W-1:0]           m_axi_wdata;
  output wire [NUM_PORTS*STRB_W-1:0]           m_axi_wstrb;
  output wire [NUM_PORTS-1:0]                  m_axi_wlast;
  output wire [NUM_PORTS-1:0]                  m_axi_wvalid;
  input  wire [NUM_PORTS-1:0]                  m_axi_wready;
  input  wire [NUM_PORTS*AXI_ID_W-1:0]         m_axi_bid;
  input  wire [NUM_PORTS*2-1:0]                m_axi_bresp;
  input  wire [NUM_PORTS-1:0]                  m_axi_bvalid;
  output wire [NUM_PORTS-1:0]                  m_axi_bready;
  output wire [NUM_PORTS*AXI_ID_W-1:0]         m_axi_arid;
  output wire [NUM_PORTS*ADDR_W-1:0]           m_axi_araddr;
  output wire [NUM_PORTS*AXI_LEN_W-1:0]        m_axi_arlen;
  output wire [NUM_PORTS*3-1:0]                m_axi_arsize;
  output wire [NUM_PORTS*2-1:0]                m_axi_arburst;
  output wire [NUM_PORTS-1:0]                  m_axi_arlock;
  output wire [NUM_PORTS*4-1:0]                m_axi_arcache;
  output wire [NUM_PORTS*3-1:0]                m_axi_arprot;
  output wire [NUM_PORTS*4-1:0]                m_axi_arqos;
  output wire [NUM_PORTS-1:0]                  m_axi_arvalid;
  input  wire [NUM_PORTS-1:0]                  m_axi_arready;
  input  wire [NUM_PORTS*AXI_ID_W-1:0]         m_axi_rid;
  input  wire [NUM_PORTS*DATA_W-1:0]           m_axi_rdata;
  input  wire [NUM_PORTS*2-1:0]                m_axi_rresp;
  input  wire [NUM_PORTS-1:0]                  m_axi_rlast;
  input  wire [NUM_PORTS-1:0]                  m_axi_rvalid;
  output wire [NUM_PORTS-1:0]                  m_axi_rready;

  // APB4 REGISTER PORT
  input  wire [APB_ADDR_W-1:0]                 s_apb_paddr;
  input  wire                                  s_apb_psel;
  input  wire                                  s_apb_penable;
  input  wire                                  s_apb_pwrite;
  input  wire [APB_DATA_W-1:0]                 s_apb_pwdata;
  input  wire [3:0]                            s_apb_pstrb;
  input  wire [2:0]                            s_apb_pprot;
  output wire [APB_DATA_W-1:0]                 s_apb_prdata;
  output wire                                  s_apb_pready;
  output wire                                  s_apb_pslverr;

  // STREAM OUTPUT
  output wire [STREAM_W-1:0]                   m_axis_tdata;
  output wire [STREAM_KEEP_W-1:0]              m_axis_tkeep;
  output wire                                  m_axis_tlast;
  output wire [TID_W-1:0]                      m_axis_tid;
  output wire [TUSER_W-1:0]                    m_axis_tuser;
  output wire                                  m_axis_tvalid;
  input  wire                                  m_axis_tready;

  output wire                                  irq;


  localparam NUM_EXT_EV = NUM_PORTS + 5;  // emb_idx, emb_out, the slices, then the backward units
  localparam FREE_W = ROB_ADDR_W + 1;
  localparam EV_BXP = NUM_PORTS + 2;
  localparam EV_BWD = NUM_PORTS + 3;
  localparam EV_OPT = NUM_PORTS + 4;

  // RESET
  wire                              rst_sync_n;
  wire                              init_done;

  emb_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // DISPATCH AND JOB STATUS
  wire                              dsp_valid;
  wire                              dsp_ready;
  wire [TAG_W-1:0]                  dsp_tag;
  wire [RING_W-1:0]                 dsp_ring;
  wire [CMD_W-1:0]                  dsp_cmd;
  wire [ADDR_W-1:0]                 dsp_base;
  wire [ROWS_W-1:0]                 dsp_rows;
  wire [DIM_W-1:0]                  dsp_dim;
  wire [STRIDE_W-1:0]               dsp_stride;
  wire [FMT_W-1:0]                  dsp_fmt;
  wire                              dsp_scale;
  wire                              dsp_policy;
  wire [CLASS_W-1:0]                dsp_class;
  wire [VER_W-1:0]                  dsp_version;
  wire [EPOCH_W-1:0]                dsp_epoch;

  wire                              idx_done_valid;
  wire [TAG_W-1:0]                  idx_done_tag;
  wire [BAG_W-1:0]                  idx_done_bags;
  wire [NUM_TAGS-1:0]               idx_tag_busy;
  wire [NUM_TAGS-1:0]               cq_cancel;
  wire [NUM_TAGS-1:0]               cq_cancel_abort;
  wire [NUM_PORTS*NUM_TAGS-1:0]     rd_tag_busy;
  wire [NUM_TAGS-1:0]               out_tag_busy;
  wire [NUM_TAGS*32-1:0]            out_first_seq;
  wire [31:0]                       out_stream_seq;

  // CONTROL READS
  wire                              cq_crd_req_valid;
  wire                              cq_crd_req_ready;
  wire [ADDR_W-1:0]                 cq_crd_req_addr;
  wire [AXI_LEN_W-1:0]              cq_crd_req_len;
  wire [CTRL_ID_W-1:0]              cq_crd_req_id;
  wire                              cq_crd_ret_valid;
  wire                              idx_crd_req_valid;
  wire                              idx_crd_req_ready;
  wire [ADDR_W-1:0]                 idx_crd_req_addr;
  wire [AXI_LEN_W-1:0]              idx_crd_req_len;
  wire [CTRL_ID_W-1:0]              idx_crd_req_id;
  wire                              idx_crd_ret_valid;
  wire                              bxp_crd_req_valid;
  wire                              bxp_crd_req_ready;
  wire [ADDR_W-1:0]                 bxp_crd_req_addr;
  wire [AXI_LEN_W-1:0]              bxp_crd_req_len;
  wire [CTRL_ID_W-1:0]              bxp_crd_req_id;
  wire                              bxp_crd_ret_valid;
  wire                              bwd_crd_req_valid;
  wire                              bwd_crd_req_ready;
  wire [ADDR_W-1:0]                 bwd_crd_req_addr;
  wire [AXI_LEN_W-1:0]              bwd_crd_req_len;
  wire [CTRL_ID_W-1:0]              bwd_crd_req_id;
  wire                              bwd_crd_ret_valid;
  wire                              crd_req_valid;
  wire                              crd_req_ready;
  wire [ADDR_W-1:0]                 crd_req_addr;
  wire [AXI_LEN_W-1:0]              crd_req_len;
  wire [CTRL_ID_W-1:0]              crd_req_id;
  wire                              crd_ret_valid;
  wire [CTRL_ID_W-1:0]              crd_ret_id;
  wire [DATA_W-1:0]                 crd_ret_data;
  wire [1:0]                        crd_ret_resp;
  wire                              crd_ret_last;
  // Only port 0 carries control reads, so the other slices' outputs here stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PORTS-1:0]              slice_crd_req_ready;
  wire [NUM_PORTS-1:0]              slice_crd_ret_valid;
  wire [NUM_PORTS*CTRL_ID_W-1:0]    slice_crd_ret_id;
  wire [NUM_PORTS*DATA_W-1:0]       slice_crd_ret_data;
  wire [NUM_PORTS*2-1:0]            slice_crd_ret_resp;
  wire [NUM_PORTS-1:0]              slice_crd_ret_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // SLICE REQUESTS
  wire [NUM_PORTS-1:0]              sreq_valid;
  wire [NUM_PORTS-1:0]              sreq_ready;
  wire [NUM_PORTS*KIND_W-1:0]       sreq_kind;
  wire [NUM_PORTS*ADDR_W-1:0]       sreq_addr;
  wire [NUM_PORTS*PIECE_BEATS_W-1:0] sreq_beats;
  wire [NUM_PORTS-1:0]              sreq_row_last;
  wire [NUM_PORTS*ROW_BEATS_W-1:0]  sreq_row_beats;
  wire [NUM_PORTS*TAG_W-1:0]        sreq_tag;
  wire [NUM_PORTS*BAG_SLOT_W-1:0]   sreq_slot;
  wire [NUM_PORTS-1:0]              sreq_bag_first;
  wire [NUM_PORTS-1:0]              sreq_bag_last;
  wire [NUM_PORTS*32-1:0]           sreq_weight;
  wire [NUM_PORTS*POS_W-1:0]        sreq_pos;
  wire [NUM_PORTS*BFLAG_W-1:0]      sreq_flags;
  wire [NUM_PORTS*BAG_W-1:0]        sreq_bag;
  wire [NUM_PORTS*BAG_W-1:0]        sreq_bag_len;
  wire [NUM_PORTS*OUT_ADDR_W-1:0]   sreq_out_addr;
  wire [NUM_PORTS*FMT_W-1:0]        sreq_fmt;
  wire [NUM_PORTS-1:0]              sreq_scale;
  wire [NUM_PORTS*DIM_W-1:0]        sreq_dim;
  wire [NUM_PORTS-1:0]              sreq_policy;
  wire [NUM_PORTS*POOL_W-1:0]       sreq_pool;
  wire [NUM_PORTS*OFMT_W-1:0]       sreq_ofmt;
  wire [NUM_PORTS*TABLE_W-1:0]      sreq_table;
  wire [NUM_PORTS*VER_W-1:0]        sreq_version;
  wire [NUM_PORTS*CLASS_W-1:0]      sreq_class;
  wire [NUM_PORTS*FREE_W-1:0]       slc_free_beats;
  wire [BWD_LIMIT_W-1:0]            bwd_read_limit;
  wire [NUM_PORTS-1:0]              red_slot_free;
  wire [NUM_PORTS*BAG_SLOT_W-1:0]   red_slot_id;

  // BAG RESERVATIONS AND OUTPUT WORDS
  wire                              res_valid;
  wire                              res_ready;
  wire [BAG_WORDS_W-1:0]            res_words;
  wire [BAG_BYTES_W-1:0]            res_bytes;
  wire [TAG_W-1:0]                  res_tag;
  wire [TID_W-1:0]                  res_ring;
  wire [PORT_W-1:0]                 res_port;
  wire                              res_mem;
  wire [ADDR_W-1:0]                 res_mem_addr;
  wire                              res_first;
  wire [OUT_ADDR_W-1:0]             res_addr;
  wire [NUM_PORTS-1:0]              ow_valid;
  wire [NUM_PORTS-1:0]              ow_ready;
  wire [NUM_PORTS*OUT_ADDR_W-1:0]   ow_addr;
  wire [NUM_PORTS*STREAM_W-1:0]     ow_data;
  wire [NUM_PORTS-1:0]              ow_last;
  wire [NUM_PORTS*BFLAG_W-1:0]      ow_flags;

  // COMPLETION RECORDS
  wire                              cpl_valid;
  wire                              cpl_ready;
  wire [ADDR_W-1:0]                 cpl_addr;
  wire [CPL_W-1:0]                  cpl_data;
  wire                              cpl_done;
  wire                              cpl_done_err;

  // ERROR EVENTS FROM OUTSIDE THE CONTROL PLANE
  wire [NUM_EXT_EV-1:0]             ext_ev_valid;
  wire [NUM_EXT_EV-1:0]             ext_ev_ready;
  wire [NUM_EXT_EV*ERR_CODE_W-1:0]  ext_ev_code;
  wire [NUM_EXT_EV*TAG_W-1:0]       ext_ev_tag;
  wire [NUM_EXT_EV*TID_W-1:0]       ext_ev_ring;
  wire [NUM_EXT_EV*BAG_W-1:0]       ext_ev_bag;
  wire [NUM_EXT_EV*POS_W-1:0]       ext_ev_pos;
  wire [NUM_EXT_EV-1:0]             ext_ev_fault;
  wire [NUM_EXT_EV-1:0]             ext_ev_zero;

  // CACHE CONTROL
  wire [NUM_CLASSES*CACHE_WAYS-1:0] class_mask;
  wire [NUM_TABLES*VERSIONS-1:0]    bwd_busy;
  wire                              bwd_start_valid;
  wire [TABLE_W-1:0]                bwd_start_table;
  wire [VER_W-1:0]                  bwd_start_version;
  wire [NUM_TABLES*VERSIONS-1:0]    ver_dead;
  wire [NUM_PORTS-1:0]              sweep_wrap;
  wire [NUM_PORTS*32-1:0]           rc_hits;
  wire [NUM_PORTS*32-1:0]           rc_misses;
  wire [NUM_PORTS*32-1:0]           rc_merges;
  wire [NUM_PORTS*32-1:0]           rc_bypass;

  // BACKWARD DISPATCH AND JOB STATUS
  wire                              bdsp_valid;
  wire                              bdsp_ready;
  wire [TAG_W-1:0]                  bdsp_tag;
  wire [RING_W-1:0]                 bdsp_ring;
  wire [CMD_W-1:0]                  bdsp_cmd;
  wire [ADDR_W-1:0]                 bdsp_base;
  wire [ROWS_W-1:0]                 bdsp_rows;
  wire [DIM_W-1:0]                  bdsp_dim;
  wire [STRIDE_W-1:0]               bdsp_stride;
  wire [FMT_W-1:0]                  bdsp_fmt;
  wire                              bdsp_scale;
  wire                              bdsp_policy;
  wire [CLASS_W-1:0]                bdsp_class;
  wire [VER_W-1:0]                  bdsp_version;
  wire [EPOCH_W-1:0]                bdsp_epoch;
  wire                              bxp_done_valid;
  wire [TAG_W-1:0]                  bxp_done_tag;
  wire [BAG_W-1:0]                  bxp_done_bags;
  wire [NUM_TAGS-1:0]               bxp_tag_busy;
  wire [NUM_TAGS-1:0]               bwd_tag_busy;
  wire [NUM_TAGS-1:0]               opt_tag_busy;

  // BACKWARD EXPANDER TO GRADIENT SCATTER
  wire                              bbg_valid;
  wire                              bbg_ready;
  wire [TAG_W-1:0]                  bbg_tag;
  wire [TID_W-1:0]                  bbg_ring;
  wire [ADDR_W-1:0]                 bbg_addr;
  wire [DIM_W-1:0]                  bbg_dim;
  wire                              btk_valid;
  wire                              btk_ready;
  wire [TAG_W-1:0]                  btk_tag;
  wire [BAG_W-1:0]                  btk_bag;
  wire [POS_W-1:0]                  btk_pos;
  wire [31:0]                       btk_row;
  wire [31:0]                       btk_scale;
  wire                              btk_skip;
  wire                              btk_bag_last;
  wire                              btk_end;
  wire                              btk_cut;

  // COMBINED ROWS
  wire                              bop_valid;
  wire                              bop_ready;
  wire                              bop_head;
  wire [TAG_W-1:0]                  bop_tag;
  wire [31:0]                       bop_row;
  wire [BAG_W-1:0]                  bop_bag;
  wire [POS_W-1:0]                  bop_pos;
  wire [31:0]                       bop_sumsq;
  wire [DATA_W-1:0]                 bop_data;
  wire                              bop_last;
  wire                              bop_end;

  // OPTIMIZER READS THROUGH THE SLICES
  wire [NUM_PORTS-1:0]              orq_valid;
  wire [NUM_PORTS-1:0]              orq_ready;
  wire [NUM_PORTS*ADDR_W-1:0]       orq_addr;
  wire [NUM_PORTS*PIECE_BEATS_W-1:0] orq_beats;
  wire [NUM_PORTS-1:0]              orq_row_first;
  wire [NUM_PORTS-1:0]              orq_row_last;
  wire [NUM_PORTS*TAG_W-1:0]        orq_tag;
  wire [NUM_PORTS*ORQ_ENTRY_W-1:0]  orq_entry;
  wire [NUM_PORTS-1:0]              orq_state;
  wire                              wfn_set_valid;
  wire [ORQ_ENTRY_W-1:0]            wfn_set_entry;
  wire [ADDR_W-1:0]                 wfn_set_addr;
  wire [ADDR_W-1:0]                 wfn_set_last;
  wire                              wfn_set_state_valid;
  wire [ADDR_W-1:0]                 wfn_set_state;
  wire                              wfn_clr_valid;
  wire [ORQ_ENTRY_W-1:0]            wfn_clr_entry;
  wire [NUM_PORTS-1:0]              odl_valid;
  wire [NUM_PORTS*DATA_W-1:0]       odl_data;
  wire [NUM_PORTS*ORQ_ENTRY_W-1:0]  odl_entry;
  wire [NUM_PORTS-1:0]              odl_state;
  wire [NUM_PORTS-1:0]              odl_first;
  wire [NUM_PORTS-1:0]              odl_last;
  wire [NUM_PORTS*6-1:0]            odl_offset;
  wire [NUM_PORTS*2-1:0]            odl_resp;
  wire [NUM_PORTS-1:0]              odl_cut;
  wire [NUM_PORTS*TAG_W-1:0]        odl_tag;

  // ROW CACHE INVALIDATION AND ROW FENCE
  wire                              opt_inv_valid;
  wire [TABLE_W-1:0]                opt_inv_table;
  wire [VER_W-1:0]                  opt_inv_version;
  wire [ADDR_W-1:0]                 opt_inv_addr;
  wire [BAG_BYTES_W-1:0]            opt_inv_bytes;
  wire                              opt_inv_state_valid;
  wire [ADDR_W-1:0]                 opt_inv_state_addr;
  wire [NUM_PORTS-1:0]              opt_inv_ready;
  wire [NUM_PORTS-1:0]              winv_valid;
  wire [NUM_PORTS*ADDR_W-1:0]       winv_addr;
  wire [NUM_PORTS*BAG_BYTES_W-1:0]  winv_bytes;
  wire [NUM_PORTS-1:0]              winv_done;
  wire                              inv_valid;
  wire                              inv_any;
  wire [TABLE_W-1:0]                inv_table;
  wire [VER_W-1:0]                  inv_version;
  wire [ADDR_W-1:0]                 inv_addr;
  wire [BAG_BYTES_W-1:0]            inv_bytes;
  wire                              inv_state_valid;
  wire [ADDR_W-1:0]                 inv_state_addr;
  wire [NUM_PORTS-1:0]              inv_ready;
  wire [NUM_PORTS*FNC_CNT_W-1:0]    fnc_passed;
  wire [NUM_PORTS*FNC_CNT_W-1:0]    fnc_delivered;

  // OPTIMIZER WRITES
  wire [NUM_PORTS-1:0]              opt_aw_push;
  wire [NUM_PORTS-1:0]              opt_aw_room;
  wire [NUM_PORTS*ADDR_W-1:0]       opt_aw_addr;
  wire [NUM_PORTS*AXI_LEN_W-1:0]    opt_aw_beats_a;
  wire [NUM_PORTS*AXI_LEN_W-1:0]    opt_aw_beats_b;
  wire [NUM_PORTS*ORQ_ENTRY_W-1:0]  opt_aw_entry;
  wire [NUM_PORTS-1:0]              opt_aw_final;
  wire [NUM_PORTS-1:0]              opt_w_push;
  wire [NUM_PORTS-1:0]              opt_w_room;
  wire [NUM_PORTS*DATA_W-1:0]       opt_w_data;
  wire [NUM_PORTS*STRB_W-1:0]       opt_w_strb;
  wire [NUM_PORTS-1:0]              opt_w_last;
  wire [NUM_PORTS-1:0]              opt_b_valid;
  wire [NUM_PORTS*ORQ_ENTRY_W-1:0]  opt_b_entry;
  wire [NUM_PORTS-1:0]              opt_b_final;
  wire [NUM_PORTS-1:0]              opt_b_err;

  // CONTROL PLANE
  emb_ctl u_ctl (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .init_done        (init_done),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .dsp_valid        (dsp_valid),
      .dsp_ready        (dsp_ready),
      .dsp_tag          (dsp_tag),
      .dsp_ring         (dsp_ring),
      .dsp_cmd          (dsp_cmd),
      .dsp_base         (dsp_base),
      .dsp_rows         (dsp_rows),
      .dsp_dim          (dsp_dim),
      .dsp_stride       (dsp_stride),
      .dsp_fmt          (dsp_fmt),
      .dsp_scale        (dsp_scale),
      .dsp_policy       (dsp_policy),
      .dsp_class        (dsp_class),
      .dsp_version      (dsp_version),
      .dsp_epoch        (dsp_epoch),
      .bdsp_valid       (bdsp_valid),
      .bdsp_ready       (bdsp_ready),
      .bdsp_tag         (bdsp_tag),
      .bdsp_ring        (bdsp_ring),
      .bdsp_cmd         (bdsp_cmd),
      .bdsp_base        (bdsp_base),
      .bdsp_rows        (bdsp_rows),
      .bdsp_dim         (bdsp_dim),
      .bdsp_stride      (bdsp_stride),
      .bdsp_fmt         (bdsp_fmt),
      .bdsp_scale       (bdsp_scale),
      .bdsp_policy      (bdsp_policy),
      .bdsp_class       (bdsp_class),
      .bdsp_version     (bdsp_version),
      .bdsp_epoch       (bdsp_epoch),
      .idx_done_valid   (idx_done_valid),
      .idx_done_tag     (idx_done_tag),
      .idx_done_bags    (idx_done_bags),
      .idx_tag_busy     (idx_tag_busy),
      .bxp_done_valid   (bxp_done_valid),
      .bxp_done_tag     (bxp_done_tag),
      .bxp_done_bags    (bxp_done_bags),
      .bxp_tag_busy     (bxp_tag_busy),
      .bwd_tag_busy     (bwd_tag_busy),
      .opt_tag_busy     (opt_tag_busy),
      .cq_cancel        (cq_cancel),
      .cq_cancel_abort  (cq_cancel_abort),
      .rd_tag_busy      (rd_tag_busy),
      .out_tag_busy     (out_tag_busy),
      .out_first_seq    (out_first_seq),
      .out_stream_seq   (out_stream_seq),
      .crd_req_valid    (cq_crd_req_valid),
      .crd_req_ready    (cq_crd_req_ready),
      .crd_req_addr     (cq_crd_req_addr),
      .crd_req_len      (cq_crd_req_len),
      .crd_req_id       (cq_crd_req_id),
      .crd_ret_valid    (cq_crd_ret_valid),
      .crd_ret_id       (crd_ret_id),
      .crd_ret_data     (crd_ret_data),
      .crd_ret_resp     (crd_ret_resp),
      .crd_ret_last     (crd_ret_last),
      .cpl_valid        (cpl_valid),
      .cpl_ready        (cpl_ready),
      .cpl_addr         (cpl_addr),
      .cpl_data         (cpl_data),
      .cpl_done         (cpl_done),
      .cpl_done_err     (cpl_done_err),
      .ext_ev_valid     (ext_ev_valid),
      .ext_ev_ready     (ext_ev_ready),
      .ext_ev_code      (ext_ev_code),
      .ext_ev_tag       (ext_ev_tag),
      .ext_ev_ring      (ext_ev_ring),
      .ext_ev_bag       (ext_ev_bag),
      .ext_ev_pos       (ext_ev_pos),
      .ext_ev_fault     (ext_ev_fault),
      .ext_ev_zero      (ext_ev_zero),
      .class_mask       (class_mask),
      .bwd_busy         (bwd_busy),
      .bwd_start_valid  (bwd_start_valid),
      .bwd_start_table  (bwd_start_table),
      .bwd_start_version(bwd_start_version),
      .ver_dead         (ver_dead),
      .sweep_wrap       (sweep_wrap),
      .rc_hits          (rc_hits),
      .rc_misses        (rc_misses),
      .rc_merges        (rc_merges),
      .rc_bypass        (rc_bypass),
      .bwd_read_limit   (bwd_read_limit)
  );

  // CONTROL READ ARBITER
  emb_crd_arb u_crd_arb (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .cq_req_valid     (cq_crd_req_valid),
      .cq_req_ready     (cq_crd_req_ready),
      .cq_req_addr      (cq_crd_req_addr),
      .cq_req_len       (cq_crd_req_len),
      .cq_req_id        (cq_crd_req_id),
      .cq_ret_valid     (cq_crd_ret_valid),
      .idx_req_valid    (idx_crd_req_valid),
      .idx_req_ready    (idx_crd_req_ready),
      .idx_req_addr     (idx_crd_req_addr),
      .idx_req_len      (idx_crd_req_len),
      .idx_req_id       (idx_crd_req_id),
      .idx_ret_valid    (idx_crd_ret_valid),
      .bxp_req_valid    (bxp_crd_req_valid),
      .bxp_req_ready    (bxp_crd_req_ready),
      .bxp_req_addr     (bxp_crd_req_addr),
      .bxp_req_len      (bxp_crd_req_len),
      .bxp_req_id       (bxp_crd_req_id),
      .bxp_ret_valid    (bxp_crd_ret_valid),
      .bwd_req_valid    (bwd_crd_req_valid),
      .bwd_req_ready    (bwd_crd_req_ready),
      .bwd_req_addr     (bwd_crd_req_addr),
      .bwd_req_len      (bwd_crd_req_len),
      .bwd_req_id       (bwd_crd_req_id),
      .bwd_ret_valid    (bwd_crd_ret_valid),
      .fwd_rows         (sreq_valid[0]),
      .bwd_read_limit   (bwd_read_limit),
      .req_valid        (crd_req_valid),
      .req_ready        (crd_req_ready),
      .req_addr         (crd_req_addr),
      .req_len          (crd_req_len),
      .req_id           (crd_req_id),
      .ret_valid        (crd_ret_valid),
      .ret_id           (crd_ret_id)
  );

  // FORWARD EXPANDER
  emb_idx u_idx (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .init_done        (init_done),
      .dsp_valid        (dsp_valid),
      .dsp_ready        (dsp_ready),
      .dsp_tag          (dsp_tag),
      .dsp_ring         (dsp_ring),
      .dsp_cmd          (dsp_cmd),
      .dsp_base         (dsp_base),
      .dsp_rows         (dsp_rows),
      .dsp_dim          (dsp_dim),
      .dsp_stride       (dsp_stride),
      .dsp_fmt          (dsp_fmt),
      .dsp_scale        (dsp_scale),
      .dsp_policy       (dsp_policy),
      .dsp_class        (dsp_class),
      .dsp_version      (dsp_version),
      .dsp_epoch        (dsp_epoch),
      .idx_done_valid   (idx_done_valid),
      .idx_done_tag     (idx_done_tag),
      .idx_done_bags    (idx_done_bags),
      .idx_tag_busy     (idx_tag_busy),
      .cq_cancel        (cq_cancel),
      .cq_cancel_abort  (cq_cancel_abort),
      .crd_req_valid    (idx_crd_req_valid),
      .crd_req_ready    (idx_crd_req_ready),
      .crd_req_addr     (idx_crd_req_addr),
      .crd_req_len      (idx_crd_req_len),
      .crd_req_id       (idx_crd_req_id),
      .crd_ret_valid    (idx_crd_ret_valid),
      .crd_ret_id       (crd_ret_id),
      .crd_ret_data     (crd_ret_data),
      .crd_ret_resp     (crd_ret_resp),
      .crd_ret_last     (crd_ret_last),
      .sreq_valid       (sreq_valid),
      .sreq_ready       (sreq_ready),
      .sreq_kind        (sreq_kind),
      .sreq_addr        (sreq_addr),
      .sreq_beats       (sreq_beats),
      .sreq_row_last    (sreq_row_last),
      .sreq_row_beats   (sreq_row_beats),
      .sreq_tag         (sreq_tag),
      .sreq_slot        (sreq_slot),
      .sreq_bag_first   (sreq_bag_first),
      .sreq_bag_last    (sreq_bag_last),
      .sreq_weight      (sreq_weight),
      .sreq_pos         (sreq_pos),
      .sreq_flags       (sreq_flags),
      .sreq_bag         (sreq_bag),
      .sreq_bag_len     (sreq_bag_len),
      .sreq_out_addr    (sreq_out_addr),
      .sreq_fmt         (sreq_fmt),
      .sreq_scale       (sreq_scale),
      .sreq_dim         (sreq_dim),
      .sreq_policy      (sreq_policy),
      .sreq_pool        (sreq_pool),
      .sreq_ofmt        (sreq_ofmt),
      .sreq_table       (sreq_table),
      .sreq_version     (sreq_version),
      .sreq_class       (sreq_class),
      .slc_free_beats   (slc_free_beats),
      .red_slot_free    (red_slot_free),
      .red_slot_id      (red_slot_id),
      .res_valid        (res_valid),
      .res_ready        (res_ready),
      .res_words        (res_words),
      .res_bytes        (res_bytes),
      .res_tag          (res_tag),
      .res_ring         (res_ring),
      .res_port         (res_port),
      .res_mem          (res_mem),
      .res_mem_addr     (res_mem_addr),
      .res_first        (res_first),
      .res_addr         (res_addr),
      .ev_valid         (ext_ev_valid[0]),
      .ev_ready         (ext_ev_ready[0]),
      .ev_code          (ext_ev_code[0+:ERR_CODE_W]),
      .ev_tag           (ext_ev_tag[0+:TAG_W]),
      .ev_ring          (ext_ev_ring[0+:TID_W]),
      .ev_bag           (ext_ev_bag[0+:BAG_W]),
      .ev_pos           (ext_ev_pos[0+:POS_W]),
      .ev_fault         (ext_ev_fault[0]),
      .ev_zero          (ext_ev_zero[0])
  );

  // BACKWARD EXPANDER
  emb_bxp u_bxp (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .init_done        (init_done),
      .bdsp_valid       (bdsp_valid),
      .bdsp_ready       (bdsp_ready),
      .bdsp_tag         (bdsp_tag),
      .bdsp_ring        (bdsp_ring),
      .bdsp_cmd         (bdsp_cmd),
      .bdsp_base        (bdsp_base),
      .bdsp_rows        (bdsp_rows),
      .bdsp_dim         (bdsp_dim),
      .bdsp_stride      (bdsp_stride),
      .bdsp_fmt         (bdsp_fmt),
      .bdsp_scale       (bdsp_scale),
      .bdsp_policy      (bdsp_policy),
      .bdsp_class       (bdsp_class),
      .bdsp_version     (bdsp_version),
      .bdsp_epoch       (bdsp_epoch),
      .bxp_done_valid   (bxp_done_valid),
      .bxp_done_tag     (bxp_done_tag),
      .bxp_done_bags    (bxp_done_bags),
      .bxp_tag_busy     (bxp_tag_busy),
      .cq_cancel        (cq_cancel),
      .crd_req_valid    (bxp_crd_req_valid),
      .crd_req_ready    (bxp_crd_req_ready),
      .crd_req_addr     (bxp_crd_req_addr),
      .crd_req_len      (bxp_crd_req_len),
      .crd_req_id       (bxp_crd_req_id),
      .crd_ret_valid    (bxp_crd_ret_valid),
      .crd_ret_id       (crd_ret_id),
      .crd_ret_data     (crd_ret_data),
      .crd_ret_resp     (crd_ret_resp),
      .crd_ret_last     (crd_ret_last),
      .bbg_valid        (bbg_valid),
      .bbg_ready        (bbg_ready),
      .bbg_tag          (bbg_tag),
      .bbg_ring         (bbg_ring),
      .bbg_addr         (bbg_addr),
      .bbg_dim          (bbg_dim),
      .btk_valid        (btk_valid),
      .btk_ready        (btk_ready),
      .btk_tag          (btk_tag),
      .btk_bag          (btk_bag),
      .btk_pos          (btk_pos),
      .btk_row          (btk_row),
      .btk_scale        (btk_scale),
      .btk_skip         (btk_skip),
      .btk_bag_last     (btk_bag_last),
      .btk_end          (btk_end),
      .btk_cut          (btk_cut),
      .ev_valid         (ext_ev_valid[EV_BXP]),
      .ev_ready         (ext_ev_ready[EV_BXP]),
      .ev_code          (ext_ev_code[EV_BXP*ERR_CODE_W+:ERR_CODE_W]),
      .ev_tag           (ext_ev_tag[EV_BXP*TAG_W+:TAG_W]),
      .ev_ring          (ext_ev_ring[EV_BXP*TID_W+:TID_W]),
      .ev_bag           (ext_ev_bag[EV_BXP*BAG_W+:BAG_W]),
      .ev_pos           (ext_ev_pos[EV_BXP*POS_W+:POS_W]),
      .ev_fault         (ext_ev_fault[EV_BXP]),
      .ev_zero          (ext_ev_zero[EV_BXP])
  );

  // GRADIENT SCATTER
  emb_bwd u_bwd (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .bbg_valid        (bbg_valid),
      .bbg_ready        (bbg_ready),
      .bbg_tag          (bbg_tag),
      .bbg_ring         (bbg_ring),
      .bbg_addr         (bbg_addr),
      .bbg_dim          (bbg_dim),
      .btk_valid        (btk_valid),
      .btk_ready        (btk_ready),
      .btk_tag          (btk_tag),
      .btk_bag          (btk_bag),
      .btk_pos          (btk_pos),
      .btk_row          (btk_row),
      .btk_scale        (btk_scale),
      .btk_skip         (btk_skip),
      .btk_bag_last     (btk_bag_last),
      .btk_end          (btk_end),
      .btk_cut          (btk_cut),
      .cq_cancel        (cq_cancel),
      .bwd_tag_busy     (bwd_tag_busy),
      .crd_req_valid    (bwd_crd_req_valid),
      .crd_req_ready    (bwd_crd_req_ready),
      .crd_req_addr     (bwd_crd_req_addr),
      .crd_req_len      (bwd_crd_req_len),
      .crd_req_id       (bwd_crd_req_id),
      .crd_ret_valid    (bwd_crd_ret_valid),
      .crd_ret_id       (crd_ret_id),
      .crd_ret_data     (crd_ret_data),
      .crd_ret_resp     (crd_ret_resp),
      .crd_ret_last     (crd_ret_last),
      .bop_valid        (bop_valid),
      .bop_ready        (bop_ready),
      .bop_head         (bop_head),
      .bop_tag          (bop_tag),
      .bop_row          (bop_row),
      .bop_bag          (bop_bag),
      .bop_pos          (bop_pos),
      .bop_sumsq        (bop_sumsq),
      .bop_data         (bop_data),
      .bop_last         (bop_last),
      .bop_end          (bop_end),
      .ev_valid         (ext_ev_valid[EV_BWD]),
      .ev_ready         (ext_ev_ready[EV_BWD]),
      .ev_code          (ext_ev_code[EV_BWD*ERR_CODE_W+:ERR_CODE_W]),
      .ev_tag           (ext_ev_tag[EV_BWD*TAG_W+:TAG_W]),
      .ev_ring          (ext_ev_ring[EV_BWD*TID_W+:TID_W]),
      .ev_bag           (ext_ev_bag[EV_BWD*BAG_W+:BAG_W]),
      .ev_pos           (ext_ev_pos[EV_BWD*POS_W+:POS_W]),
      .ev_fault         (ext_ev_fault[EV_BWD]),
      .ev_zero          (ext_ev_zero[EV_BWD])
  );

  // OPTIMIZER
  emb_opt u_opt (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .bdsp_valid       (bdsp_valid),
      .bdsp_ready       (bdsp_ready),
      .bdsp_tag         (bdsp_tag),
      .bdsp_ring        (bdsp_ring),
      .bdsp_cmd         (bdsp_cmd),
      .bdsp_base        (bdsp_base),
      .bdsp_dim         (bdsp_dim),
      .bdsp_stride      (bdsp_stride),
      .bdsp_fmt         (bdsp_fmt),
      .bdsp_policy      (bdsp_policy),
      .bdsp_version     (bdsp_version),
      .cq_cancel        (cq_cancel),
      .bop_valid        (bop_valid),
      .bop_ready        (bop_ready),
      .bop_head         (bop_head),
      .bop_tag          (bop_tag),
      .bop_row          (bop_row),
      .bop_bag          (bop_bag),
      .bop_pos          (bop_pos),
      .bop_sumsq        (bop_sumsq),
      .bop_data         (bop_data),
      .bop_last         (bop_last),
      .bop_end          (bop_end),
      .orq_valid        (orq_valid),
      .orq_ready        (orq_ready),
      .orq_addr         (orq_addr),
      .orq_beats        (orq_beats),
      .orq_row_first    (orq_row_first),
      .orq_row_last     (orq_row_last),
      .orq_tag          (orq_tag),
      .orq_entry        (orq_entry),
      .orq_state        (orq_state),
      .odl_valid        (odl_valid),
      .odl_data         (odl_data),
      .odl_entry        (odl_entry),
      .odl_state        (odl_state),
      .odl_first        (odl_first),
      .odl_last         (odl_last),
      .odl_offset       (odl_offset),
      .odl_resp         (odl_resp),
      .odl_cut          (odl_cut),
      .odl_tag          (odl_tag),
      .inv_valid        (opt_inv_valid),
      .inv_table        (opt_inv_table),
      .inv_version      (opt_inv_version),
      .inv_addr         (opt_inv_addr),
      .inv_bytes        (opt_inv_bytes),
      .inv_state_valid  (opt_inv_state_valid),
      .inv_state_addr   (opt_inv_state_addr),
      .inv_ready        (opt_inv_ready),
      .wfn_set_valid    (wfn_set_valid),
      .wfn_set_entry    (wfn_set_entry),
      .wfn_set_addr     (wfn_set_addr),
      .wfn_set_last     (wfn_set_last),
      .wfn_set_state_valid(wfn_set_state_valid),
      .wfn_set_state    (wfn_set_state),
      .wfn_clr_valid    (wfn_clr_valid),
      .wfn_clr_entry    (wfn_clr_entry),
      .fnc_passed       (fnc_passed),
      .fnc_delivered    (fnc_delivered),
      .opt_aw_push      (opt_aw_push),
      .opt_aw_room      (opt_aw_room),
      .opt_aw_addr      (opt_aw_addr),
      .opt_aw_beats_a   (opt_aw_beats_a),
      .opt_aw_beats_b   (opt_aw_beats_b),
      .opt_aw_entry     (opt_aw_entry),
      .opt_aw_final     (opt_aw_final),
      .opt_w_push       (opt_w_push),
      .opt_w_room       (opt_w_room),
      .opt_w_data       (opt_w_data),
      .opt_w_strb       (opt_w_strb),
      .opt_w_last       (opt_w_last),
      .opt_b_valid      (opt_b_valid),
      .opt_b_entry      (opt_b_entry),
      .opt_b_final      (opt_b_final),
      .opt_b_err        (opt_b_err),
      .opt_tag_busy     (opt_tag_busy),
      .ev_valid         (ext_ev_valid[EV_OPT]),
      .ev_ready         (ext_ev_ready[EV_OPT]),
      .ev_code          (ext_ev_code[EV_OPT*ERR_CODE_W+:ERR_CODE_W]),
      .ev_tag           (ext_ev_tag[EV_OPT*TAG_W+:TAG_W]),
      .ev_ring          (ext_ev_ring[EV_OPT*TID_W+:TID_W]),
      .ev_bag           (ext_ev_bag[EV_OPT*BAG_W+:BAG_W]),
      .ev_pos           (ext_ev_pos[EV_OPT*POS_W+:POS_W]),
      .ev_fault         (ext_ev_fault[EV_OPT]),
      .ev_zero          (ext_ev_zero[EV_OPT])
  );

  // ROW CACHE INVALIDATION
  emb_inv u_inv (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .opt_inv_valid    (opt_inv_valid),
      .opt_inv_table    (opt_inv_table),
      .opt_inv_version  (opt_inv_version),
      .opt_inv_addr     (opt_inv_addr),
      .opt_inv_bytes    (opt_inv_bytes),
      .opt_inv_state_valid(opt_inv_state_valid),
      .opt_inv_state_addr(opt_inv_state_addr),
      .opt_inv_ready    (opt_inv_ready),
      .winv_valid       (winv_valid),
      .winv_addr        (winv_addr),
      .winv_bytes       (winv_bytes),
      .winv_done        (winv_done),
      .inv_valid        (inv_valid),
      .inv_any          (inv_any),
      .inv_table        (inv_table),
      .inv_version      (inv_version),
      .inv_addr         (inv_addr),
      .inv_bytes        (inv_bytes),
      .inv_state_valid  (inv_state_valid),
      .inv_state_addr   (inv_state_addr),
      .inv_ready        (inv_ready)
  );

  // PORT SLICES
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_slice
      emb_slice #(
          .PORT_INDEX(port)
      ) u_slice (
          .clk              (clk),
          .rst_n            (rst_sync_n),
          .init_done        (init_done),
          .sreq_valid       (sreq_valid[port]),
          .sreq_ready       (sreq_ready[port]),
          .sreq_kind        (sreq_kind[port*KIND_W+:KIND_W]),
          .sreq_addr        (sreq_addr[port*ADDR_W+:ADDR_W]),
          .sreq_beats       (sreq_beats[port*PIECE_BEATS_W+:PIECE_BEATS_W]),
          .sreq_row_last    (sreq_row_last[port]),
          .sreq_row_beats   (sreq_row_beats[port*ROW_BEATS_W+:ROW_BEATS_W]),
          .sreq_tag         (sreq_tag[port*TAG_W+:TAG_W]),
          .sreq_slot        (sreq_slot[port*BAG_SLOT_W+:BAG_SLOT_W]),
          .sreq_bag_first   (sreq_bag_first[port]),
          .sreq_bag_last    (sreq_bag_last[port]),
          .sreq_weight      (sreq_weight[port*32+:32]),
          .sreq_pos         (sreq_pos[port*POS_W+:POS_W]),
          .sreq_flags       (sreq_flags[port*BFLAG_W+:BFLAG_W]),
          .sreq_bag         (sreq_bag[port*BAG_W+:BAG_W]),
          .sreq_bag_len     (sreq_bag_len[port*BAG_W+:BAG_W]),
          .sreq_out_addr    (sreq_out_addr[port*OUT_ADDR_W+:OUT_ADDR_W]),
          .sreq_fmt         (sreq_fmt[port*FMT_W+:FMT_W]),
          .sreq_scale       (sreq_scale[port]),
          .sreq_dim         (sreq_dim[port*DIM_W+:DIM_W]),
          .sreq_policy      (sreq_policy[port]),
          .sreq_pool        (sreq_pool[port*POOL_W+:POOL_W]),
          .sreq_ofmt        (sreq_ofmt[port*OFMT_W+:OFMT_W]),
          .sreq_table       (sreq_table[port*TABLE_W+:TABLE_W]),
          .sreq_version     (sreq_version[port*VER_W+:VER_W]),
          .sreq_class       (sreq_class[port*CLASS_W+:CLASS_W]),
          .slc_free_beats   (slc_free_beats[port*FREE_W+:FREE_W]),
          .red_slot_free    (red_slot_free[port]),
          .red_slot_id      (red_slot_id[port*BAG_SLOT_W+:BAG_SLOT_W]),
          .cq_cancel        (cq_cancel),
          .cq_cancel_abort  (cq_cancel_abort),
          .rd_tag_busy      (rd_tag_busy[port*NUM_TAGS+:NUM_TAGS]),
          .m_axi_arid       (m_axi_arid[port*AXI_ID_W+:AXI_ID_W]),
          .m_axi_araddr     (m_axi_araddr[port*ADDR_W+:ADDR_W]),
          .m_axi_arlen      (m_axi_arlen[port*AXI_LEN_W+:AXI_LEN_W]),
          .m_axi_arsize     (m_axi_arsize[port*3+:3]),
          .m_axi_arburst    (m_axi_arburst[port*2+:2]),
          .m_axi_arlock     (m_axi_arlock[port]),
          .m_axi_arcache    (m_axi_arcache[port*4+:4]),
          .m_axi_arprot     (m_axi_arprot[port*3+:3]),
          .m_axi_arqos      (m_axi_arqos[port*4+:4]),
          .m_axi_arvalid    (m_axi_arvalid[port]),
          .m_axi_arready    (m_axi_arready[port]),
          .m_axi_rid        (m_axi_rid[port*AXI_ID_W+:AXI_ID_W]),
          .m_axi_rdata      (m_axi_rdata[port*DATA_W+:DATA_W]),
          .m_axi_rresp      (m_axi_rresp[port*2+:2]),
          .m_axi_rlast      (m_axi_rlast[port]),
          .m_axi_rvalid     (m_axi_rvalid[port]),
          .m_axi_rready     (m_axi_rready[port]),
          .crd_req_valid    (port == 0 ? crd_req_valid : 1'b0),
          .crd_req_ready    (slice_crd_req_ready[port]),
          .crd_req_addr     (crd_req_addr),
          .crd_req_len      (crd_req_len),
          .crd_req_id       (crd_req_id),
          .crd_ret_valid    (slice_crd_ret_valid[port]),
          .crd_ret_id       (slice_crd_ret_id[port*CTRL_ID_W+:CTRL_ID_W]),
          .crd_ret_data     (slice_crd_ret_data[port*DATA_W+:DATA_W]),
          .crd_ret_resp     (slice_crd_ret_resp[port*2+:2]),
          .crd_ret_last     (slice_crd_ret_last[port]),
          .ow_valid         (ow_valid[port]),
          .ow_ready         (ow_ready[port]),
          .ow_addr          (ow_addr[port*OUT_ADDR_W+:OUT_ADDR_W]),
          .ow_data          (ow_data[port*STREAM_W+:STREAM_W]),
          .ow_last          (ow_last[port]),
          .ow_flags         (ow_flags[port*BFLAG_W+:BFLAG_W]),
          .ev_valid         (ext_ev_valid[2+port]),
          .ev_ready         (ext_ev_ready[2+port]),
          .ev_code          (ext_ev_code[(2+port)*ERR_CODE_W+:ERR_CODE_W]),
          .ev_tag           (ext_ev_tag[(2+port)*TAG_W+:TAG_W]),
          .ev_ring          (ext_ev_ring[(2+port)*TID_W+:TID_W]),
          .ev_bag           (ext_ev_bag[(2+port)*BAG_W+:BAG_W]),
          .ev_pos           (ext_ev_pos[(2+port)*POS_W+:POS_W]),
          .ev_fault         (ext_ev_fault[2+port]),
          .ev_zero          (ext_ev_zero[2+port]),
          .class_mask       (class_mask),
          .bwd_busy         (bwd_busy),
          .bwd_start_valid  (bwd_start_valid),
          .bwd_start_table  (bwd_start_table),
          .bwd_start_version(bwd_start_version),
          .ver_dead         (ver_dead),
          .sweep_wrap       (sweep_wrap[port]),
          .inv_valid        (inv_valid),
          .inv_any          (inv_any),
          .inv_table        (inv_table),
          .inv_version      (inv_version),
          .inv_addr         (inv_addr),
          .inv_bytes        (inv_bytes),
          .inv_state_valid  (inv_state_valid),
          .inv_state_addr   (inv_state_addr),
          .inv_ready        (inv_ready[port]),
          .rc_hits          (rc_hits[port*32+:32]),
          .rc_misses        (rc_misses[port*32+:32]),
          .rc_merges        (rc_merges[port*32+:32]),
          .rc_bypass        (rc_bypass[port*32+:32]),
          .orq_valid        (orq_valid[port]),
          .orq_ready        (orq_ready[port]),
          .orq_addr         (orq_addr[port*ADDR_W+:ADDR_W]),
          .orq_beats        (orq_beats[port*PIECE_BEATS_W+:PIECE_BEATS_W]),
          .orq_row_first    (orq_row_first[port]),
          .orq_row_last     (orq_row_last[port]),
          .orq_tag          (orq_tag[port*TAG_W+:TAG_W]),
          .orq_entry        (orq_entry[port*ORQ_ENTRY_W+:ORQ_ENTRY_W]),
          .orq_state        (orq_state[port]),
          .bwd_read_limit   (bwd_read_limit),
          .odl_valid        (odl_valid[port]),
          .odl_data         (odl_data[port*DATA_W+:DATA_W]),
          .odl_entry        (odl_entry[port*ORQ_ENTRY_W+:ORQ_ENTRY_W]),
          .odl_state        (odl_state[port]),
          .odl_first        (odl_first[port]),
          .odl_last         (odl_last[port]),
          .odl_offset       (odl_offset[port*6+:6]),
          .odl_resp         (odl_resp[port*2+:2]),
          .odl_cut          (odl_cut[port]),
          .odl_tag          (odl_tag[port*TAG_W+:TAG_W]),
          .wfn_set_valid    (wfn_set_valid),
          .wfn_set_entry    (wfn_set_entry),
          .wfn_set_addr     (wfn_set_addr),
          .wfn_set_last     (wfn_set_last),
          .wfn_set_state_valid(wfn_set_state_valid),
          .wfn_set_state    (wfn_set_state),
          .wfn_clr_valid    (wfn_clr_valid),
          .wfn_clr_entry    (wfn_clr_entry),
          .fnc_passed       (fnc_passed[port*FNC_CNT_W+:FNC_CNT_W]),
          .fnc_delivered    (fnc_delivered[port*FNC_CNT_W+:FNC_CNT_W])
      );
    end
  endgenerate

  // CONTROL READ PORT OF SLICE 0
  assign crd_req_ready = slice_crd_req_ready[0];
  assign crd_ret_valid = slice_crd_ret_valid[0];
  assign crd_ret_id    = slice_crd_ret_id[0+:CTRL_ID_W];
  assign crd_ret_data  = slice_crd_ret_data[0+:DATA_W];
  assign crd_ret_resp  = slice_crd_ret_resp[0+:2];
  assign crd_ret_last  = slice_crd_ret_last[0];

  // OUTPUT UNIT
  emb_out u_out (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .init_done        (init_done),
      .res_valid        (res_valid),
      .res_ready        (res_ready),
      .res_words        (res_words),
      .res_bytes        (res_bytes),
      .res_tag          (res_tag),
      .res_ring         (res_ring),
      .res_port         (res_port),
      .res_mem          (res_mem),
      .res_mem_addr     (res_mem_addr),
      .res_first        (res_first),
      .res_addr         (res_addr),
      .ow_valid         (ow_valid),
      .ow_ready         (ow_ready),
      .ow_addr          (ow_addr),
      .ow_data          (ow_data),
      .ow_last          (ow_last),
      .ow_flags         (ow_flags),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tid       (m_axis_tid),
      .m_axis_tuser     (m_axis_tuser),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .opt_aw_push      (opt_aw_push),
      .opt_aw_room      (opt_aw_room),
      .opt_aw_addr      (opt_aw_addr),
      .opt_aw_beats_a   (opt_aw_beats_a),
      .opt_aw_beats_b   (opt_aw_beats_b),
      .opt_aw_entry     (opt_aw_entry),
      .opt_aw_final     (opt_aw_final),
      .opt_w_push       (opt_w_push),
      .opt_w_room       (opt_w_room),
      .opt_w_data       (opt_w_data),
      .opt_w_strb       (opt_w_strb),
      .opt_w_last       (opt_w_last),
      .opt_b_valid      (opt_b_valid),
      .opt_b_entry      (opt_b_entry),
      .opt_b_final      (opt_b_final),
      .opt_b_err        (opt_b_err),
      .winv_valid       (winv_valid),
      .winv_addr        (winv_addr),
      .winv_bytes       (winv_bytes),
      .winv_done        (winv_done),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .cpl_valid        (cpl_valid),
      .cpl_ready        (cpl_ready),
      .cpl_addr         (cpl_addr),
      .cpl_data         (cpl_data),
      .cpl_done         (cpl_done),
      .cpl_done_err     (cpl_done_err),
      .out_tag_busy     (out_tag_busy),
      .out_first_seq    (out_first_seq),
      .out_stream_seq   (out_stream_seq),
      .ev_valid         (ext_ev_valid[1]),
      .ev_ready         (ext_ev_ready[1]),
      .ev_code          (ext_ev_code[ERR_CODE_W+:ERR_CODE_W]),
      .ev_tag           (ext_ev_tag[TAG_W+:TAG_W]),
      .ev_ring          (ext_ev_ring[TID_W+:TID_W]),
      .ev_bag           (ext_ev_bag[BAG_W+:BAG_W]),
      .ev_pos           (ext_ev_pos[POS_W+:POS_W]),
      .ev_fault         (ext_ev_fault[1]),
      .ev_zero          (ext_ev_zero[1])
  );

endmodule
