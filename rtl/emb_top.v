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


  localparam NUM_EXT_EV = NUM_PORTS + 2;  // emb_idx, emb_out, then the slices
  localparam FREE_W = ROB_ADDR_W + 1;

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
  wire [KIND_W-1:0]                 sreq_kind;
  wire [ADDR_W-1:0]                 sreq_addr;
  wire [PIECE_BEATS_W-1:0]          sreq_beats;
  wire                              sreq_row_last;
  wire [ROW_BEATS_W-1:0]            sreq_row_beats;
  wire [TAG_W-1:0]                  sreq_tag;
  wire [BAG_SLOT_W-1:0]             sreq_slot;
  wire                              sreq_bag_first;
  wire                              sreq_bag_last;
  wire [31:0]                       sreq_weight;
  wire [POS_W-1:0]                  sreq_pos;
  wire [BFLAG_W-1:0]                sreq_flags;
  wire [BAG_W-1:0]                  sreq_bag;
  wire [BAG_W-1:0]                  sreq_bag_len;
  wire [OUT_ADDR_W-1:0]             sreq_out_addr;
  wire [FMT_W-1:0]                  sreq_fmt;
  wire                              sreq_scale;
  wire [DIM_W-1:0]                  sreq_dim;
  wire                              sreq_policy;
  wire [POOL_W-1:0]                 sreq_pool;
  wire [OFMT_W-1:0]                 sreq_ofmt;
  wire [NUM_PORTS*FREE_W-1:0]       slc_free_beats;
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
      .idx_done_valid   (idx_done_valid),
      .idx_done_tag     (idx_done_tag),
      .idx_done_bags    (idx_done_bags),
      .idx_tag_busy     (idx_tag_busy),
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
      .ext_ev_zero      (ext_ev_zero)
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
          .ev_zero          (ext_ev_zero[2+port])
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

  // OPTIMIZER WRITES
  // Held idle until the optimizer is wired in.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PORTS-1:0] opt_aw_room;
  wire [NUM_PORTS-1:0] opt_w_room;
  wire [NUM_PORTS-1:0] opt_b_valid;
  wire [NUM_PORTS*6-1:0] opt_b_entry;
  wire [NUM_PORTS-1:0] opt_b_final;
  wire [NUM_PORTS-1:0] opt_b_err;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .opt_aw_push      ({NUM_PORTS{1'b0}}),
      .opt_aw_room      (opt_aw_room),
      .opt_aw_addr      ({(NUM_PORTS * ADDR_W) {1'b0}}),
      .opt_aw_beats_a   ({(NUM_PORTS * AXI_LEN_W) {1'b0}}),
      .opt_aw_beats_b   ({(NUM_PORTS * AXI_LEN_W) {1'b0}}),
      .opt_aw_entry     ({(NUM_PORTS * 6) {1'b0}}),
      .opt_aw_final     ({NUM_PORTS{1'b0}}),
      .opt_w_push       ({NUM_PORTS{1'b0}}),
      .opt_w_room       (opt_w_room),
      .opt_w_data       ({(NUM_PORTS * DATA_W) {1'b0}}),
      .opt_w_strb       ({(NUM_PORTS * STRB_W) {1'b0}}),
      .opt_w_last       ({NUM_PORTS{1'b0}}),
      .opt_b_valid      (opt_b_valid),
      .opt_b_entry      (opt_b_entry),
      .opt_b_final      (opt_b_final),
      .opt_b_err        (opt_b_err),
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
