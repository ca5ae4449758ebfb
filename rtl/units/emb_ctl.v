// Control plane: register port, descriptors and epochs, rings and jobs.
module emb_ctl (
    clk,
    rst_n,
    init_done,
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
    irq,
    dsp_valid,
    dsp_ready,
    dsp_tag,
    dsp_ring,
    dsp_cmd,
    dsp_base,
    dsp_rows,
    dsp_dim,
    dsp_stride,
    dsp_fmt,
    dsp_scale,
    dsp_policy,
    dsp_class,
    dsp_version,
    dsp_epoch,
    bdsp_valid,
    bdsp_ready,
    bdsp_tag,
    bdsp_ring,
    bdsp_cmd,
    bdsp_base,
    bdsp_rows,
    bdsp_dim,
    bdsp_stride,
    bdsp_fmt,
    bdsp_scale,
    bdsp_policy,
    bdsp_class,
    bdsp_version,
    bdsp_epoch,
    idx_done_valid,
    idx_done_tag,
    idx_done_bags,
    idx_tag_busy,
    bxp_done_valid,
    bxp_done_tag,
    bxp_done_bags,
    bxp_tag_busy,
    bwd_tag_busy,
    opt_tag_busy,
    cq_cancel,
    cq_cancel_abort,
    rd_tag_busy,
    out_tag_busy,
    out_first_seq,
    out_stream_seq,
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
    cpl_valid,
    cpl_ready,
    cpl_addr,
    cpl_data,
    cpl_done,
    cpl_done_err,
    ext_ev_valid,
    ext_ev_ready,
    ext_ev_code,
    ext_ev_tag,
    ext_ev_ring,
    ext_ev_bag,
    ext_ev_pos,
    ext_ev_fault,
    ext_ev_zero,
    class_mask,
    bwd_busy,
    bwd_start_valid,
    bwd_start_table,
    bwd_start_version,
    ver_dead,
    sweep_wrap,
    rc_hits,
    rc_misses,
    rc_merges,
    rc_bypass,
    bwd_read_limit
);

  `include "emb_defs.vh"

  localparam NUM_EXT_EV = NUM_PORTS + 5;  // emb_idx, emb_out, the slices, then the backward units
  localparam DESC_W = 119;
  localparam EPOCH_SLOT_W = 5;
  localparam WEIGHT_W = 8;

  input wire clk;
  input wire rst_n;
  output wire init_done;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes are ignored.
  input wire [2:0] s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq;
  output wire dsp_valid;
  input wire dsp_ready;
  output wire [TAG_W-1:0] dsp_tag;
  output wire [RING_W-1:0] dsp_ring;
  output wire [CMD_W-1:0] dsp_cmd;
  output wire [ADDR_W-1:0] dsp_base;
  output wire [ROWS_W-1:0] dsp_rows;
  output wire [DIM_W-1:0] dsp_dim;
  output wire [STRIDE_W-1:0] dsp_stride;
  output wire [FMT_W-1:0] dsp_fmt;
  output wire dsp_scale;
  output wire dsp_policy;
  output wire [CLASS_W-1:0] dsp_class;
  output wire [VER_W-1:0] dsp_version;
  output wire [EPOCH_W-1:0] dsp_epoch;
  output wire bdsp_valid;
  input wire bdsp_ready;
  output wire [TAG_W-1:0] bdsp_tag;
  output wire [RING_W-1:0] bdsp_ring;
  output wire [CMD_W-1:0] bdsp_cmd;
  output wire [ADDR_W-1:0] bdsp_base;
  output wire [ROWS_W-1:0] bdsp_rows;
  output wire [DIM_W-1:0] bdsp_dim;
  output wire [STRIDE_W-1:0] bdsp_stride;
  output wire [FMT_W-1:0] bdsp_fmt;
  output wire bdsp_scale;
  output wire bdsp_policy;
  output wire [CLASS_W-1:0] bdsp_class;
  output wire [VER_W-1:0] bdsp_version;
  output wire [EPOCH_W-1:0] bdsp_epoch;
  input wire idx_done_valid;
  input wire [TAG_W-1:0] idx_done_tag;
  input wire [BAG_W-1:0] idx_done_bags;
  input wire [NUM_TAGS-1:0] idx_tag_busy;
  input wire bxp_done_valid;
  input wire [TAG_W-1:0] bxp_done_tag;
  input wire [BAG_W-1:0] bxp_done_bags;
  input wire [NUM_TAGS-1:0] bxp_tag_busy;
  input wire [NUM_TAGS-1:0] bwd_tag_busy;
  input wire [NUM_TAGS-1:0] opt_tag_busy;
  output wire [NUM_TAGS-1:0] cq_cancel;
  output wire [NUM_TAGS-1:0] cq_cancel_abort;
  input wire [NUM_PORTS*NUM_TAGS-1:0] rd_tag_busy;
  input wire [NUM_TAGS-1:0] out_tag_busy;
  input wire [NUM_TAGS*32-1:0] out_first_seq;
  input wire [31:0] out_stream_seq;
  output wire crd_req_valid;
  input wire crd_req_ready;
  output wire [ADDR_W-1:0] crd_req_addr;
  output wire [AXI_LEN_W-1:0] crd_req_len;
  output wire [CTRL_ID_W-1:0] crd_req_id;
  input wire crd_ret_valid;
  input wire [CTRL_ID_W-1:0] crd_ret_id;
  input wire [DATA_W-1:0] crd_ret_data;
  input wire [1:0] crd_ret_resp;
  input wire crd_ret_last;
  output wire cpl_valid;
  input wire cpl_ready;
  output wire [ADDR_W-1:0] cpl_addr;
  output wire [CPL_W-1:0] cpl_data;
  input wire cpl_done;
  input wire cpl_done_err;
  input wire [NUM_EXT_EV-1:0] ext_ev_valid;
  output wire [NUM_EXT_EV-1:0] ext_ev_ready;
  input wire [NUM_EXT_EV*ERR_CODE_W-1:0] ext_ev_code;
  input wire [NUM_EXT_EV*TAG_W-1:0] ext_ev_tag;
  input wire [NUM_EXT_EV*TID_W-1:0] ext_ev_ring;
  input wire [NUM_EXT_EV*BAG_W-1:0] ext_ev_bag;
  input wire [NUM_EXT_EV*POS_W-1:0] ext_ev_pos;
  input wire [NUM_EXT_EV-1:0] ext_ev_fault;
  input wire [NUM_EXT_EV-1:0] ext_ev_zero;
  output wire [NUM_CLASSES*CACHE_WAYS-1:0] class_mask;
  output wire [NUM_TABLES*VERSIONS-1:0] bwd_busy;
  output wire bwd_start_valid;
  output wire [TABLE_W-1:0] bwd_start_table;
  output wire [VER_W-1:0] bwd_start_version;
  output wire [NUM_TABLES*VERSIONS-1:0] ver_dead;
  input wire [NUM_PORTS-1:0] sweep_wrap;
  input wire [NUM_PORTS*32-1:0] rc_hits;
  input wire [NUM_PORTS*32-1:0] rc_misses;
  input wire [NUM_PORTS*32-1:0] rc_merges;
  input wire [NUM_PORTS*32-1:0] rc_bypass;
  output wire [BWD_LIMIT_W-1:0] bwd_read_limit;

  // REGISTER BUS
  wire rb_valid;
  wire rb_write;
  wire [APB_ADDR_W-1:0] rb_addr;
  wire [APB_DATA_W-1:0] rb_wdata;
  wire [3:0] rb_strb;
  wire tdt_hit;
  wire tdt_err;
  wire [APB_DATA_W-1:0] tdt_rdata;
  wire cq_hit;
  wire cq_err;
  wire [APB_DATA_W-1:0] cq_rdata;

  // BETWEEN THE UNITS
  wire commit_pending;
  wire commit_apply;
  wire [NUM_RINGS-1:0] ring_enable;
  wire [NUM_RINGS*WEIGHT_W-1:0] ring_weight;
  wire [EPOCH_W-1:0] epoch;
  wire [EPOCH_SLOT_W-1:0] epoch_slot;
  wire desc_rd_en;
  wire [TABLE_W-1:0] desc_rd_table;
  wire desc_rd_grant;
  wire [DESC_W-1:0] desc_rd_data;
  wire desc_rd_valid;
  wire [VER_W-1:0] desc_rd_version;
  wire cnt_inc_valid;
  wire cnt_inc_fwd;
  wire cnt_inc_bwd;
  wire [TABLE_W-1:0] cnt_inc_table;
  wire [VER_W-1:0] cnt_inc_version;
  wire cnt_dec_valid;
  wire cnt_dec_fwd;
  wire cnt_dec_bwd;
  wire [TABLE_W-1:0] cnt_dec_table;
  wire [VER_W-1:0] cnt_dec_version;
  wire [EPOCH_SLOT_W-1:0] cnt_dec_slot;
  wire [NUM_TABLES-1:0] commit_tables;
  wire status_idle;
  wire [NUM_RINGS-1:0] int_cpl;
  wire [NUM_RINGS-1:0] int_fetch;
  wire [NUM_RINGS-1:0] int_stop;
  wire own_ev_valid;
  wire own_ev_ready;
  wire [ERR_CODE_W-1:0] own_ev_code;
  wire [RING_W-1:0] own_ev_ring;
  wire [TAG_W-1:0] own_ev_tag;
  wire [7:0] own_ev_table;
  wire [31:0] own_ev_cookie;
  wire [BAG_W-1:0] own_ev_bag;
  wire own_drop;
  wire [TAG_W-1:0] lk_tag;
  wire [RING_W-1:0] lk_ring;
  wire [7:0] lk_table;
  wire [31:0] lk_cookie;
  wire acc_valid;
  wire [TAG_W-1:0] acc_tag;
  wire [ERR_CODE_W-1:0] acc_code;
  wire acc_fault;
  wire acc_zero;

  // REGISTERS, INTERRUPTS AND ERROR LOG
  emb_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq),
      .rb_valid      (rb_valid),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_strb       (rb_strb),
      .tdt_hit       (tdt_hit),
      .tdt_err       (tdt_err),
      .tdt_rdata     (tdt_rdata),
      .cq_hit        (cq_hit),
      .cq_err        (cq_err),
      .cq_rdata      (cq_rdata),
      .commit_pending(commit_pending),
      .commit_apply  (commit_apply),
      .status_idle   (status_idle),
      .out_stream_seq(out_stream_seq),
      .int_cpl       (int_cpl),
      .int_fetch     (int_fetch),
      .int_stop      (int_stop),
      .own_ev_valid  (own_ev_valid),
      .own_ev_ready  (own_ev_ready),
      .own_ev_code   (own_ev_code),
      .own_ev_ring   (own_ev_ring),
      .own_ev_tag    (own_ev_tag),
      .own_ev_table  (own_ev_table),
      .own_ev_cookie (own_ev_cookie),
      .own_ev_bag    (own_ev_bag),
      .own_drop      (own_drop),
      .ext_ev_valid  (ext_ev_valid),
      .ext_ev_ready  (ext_ev_ready),
      .ext_ev_code   (ext_ev_code),
      .ext_ev_tag    (ext_ev_tag),
      .ext_ev_ring   (ext_ev_ring),
      .ext_ev_bag    (ext_ev_bag),
      .ext_ev_pos    (ext_ev_pos),
      .ext_ev_fault  (ext_ev_fault),
      .ext_ev_zero   (ext_ev_zero),
      .lk_tag        (lk_tag),
      .lk_ring       (lk_ring),
      .lk_table      (lk_table),
      .lk_cookie     (lk_cookie),
      .acc_valid     (acc_valid),
      .acc_tag       (acc_tag),
      .acc_code      (acc_code),
      .acc_fault     (acc_fault),
      .acc_zero      (acc_zero),
      .rc_hits       (rc_hits),
      .rc_misses     (rc_misses),
      .rc_merges     (rc_merges),
      .rc_bypass     (rc_bypass),
      .bwd_read_limit(bwd_read_limit)
  );

  // DESCRIPTORS AND EPOCHS
  emb_tdt u_tdt (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_strb          (rb_strb),
      .rb_hit           (tdt_hit),
      .rb_err           (tdt_err),
      .rb_rdata         (tdt_rdata),
      .commit_pending   (commit_pending),
      .commit_apply     (commit_apply),
      .ring_enable      (ring_enable),
      .ring_weight      (ring_weight),
      .epoch            (epoch),
      .epoch_slot       (epoch_slot),
      .desc_rd_en       (desc_rd_en),
      .desc_rd_table    (desc_rd_table),
      .desc_rd_grant    (desc_rd_grant),
      .desc_rd_data     (desc_rd_data),
      .desc_rd_valid    (desc_rd_valid),
      .desc_rd_version  (desc_rd_version),
      .cnt_inc_valid    (cnt_inc_valid),
      .cnt_inc_fwd      (cnt_inc_fwd),
      .cnt_inc_bwd      (cnt_inc_bwd),
      .cnt_inc_table    (cnt_inc_table),
      .cnt_inc_version  (cnt_inc_version),
      .cnt_dec_valid    (cnt_dec_valid),
      .cnt_dec_fwd      (cnt_dec_fwd),
      .cnt_dec_bwd      (cnt_dec_bwd),
      .cnt_dec_table    (cnt_dec_table),
      .cnt_dec_version  (cnt_dec_version),
      .cnt_dec_slot     (cnt_dec_slot),
      .commit_tables    (commit_tables),
      .class_mask       (class_mask),
      .bwd_busy         (bwd_busy),
      .bwd_start_valid  (bwd_start_valid),
      .bwd_start_table  (bwd_start_table),
      .bwd_start_version(bwd_start_version),
      .ver_dead         (ver_dead),
      .sweep_wrap       (sweep_wrap)
  );

  // RINGS AND JOBS
  emb_cq u_cq (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .rb_valid       (rb_valid),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_strb        (rb_strb),
      .rb_hit         (cq_hit),
      .rb_err         (cq_err),
      .rb_rdata       (cq_rdata),
      .ring_enable    (ring_enable),
      .ring_weight    (ring_weight),
      .epoch          (epoch),
      .epoch_slot     (epoch_slot),
      .commit_apply   (commit_apply),
      .desc_rd_en     (desc_rd_en),
      .desc_rd_table  (desc_rd_table),
      .desc_rd_grant  (desc_rd_grant),
      .desc_rd_data   (desc_rd_data),
      .desc_rd_valid  (desc_rd_valid),
      .desc_rd_version(desc_rd_version),
      .cnt_inc_valid  (cnt_inc_valid),
      .cnt_inc_fwd    (cnt_inc_fwd),
      .cnt_inc_bwd    (cnt_inc_bwd),
      .cnt_inc_table  (cnt_inc_table),
      .cnt_inc_version(cnt_inc_version),
      .cnt_dec_valid  (cnt_dec_valid),
      .cnt_dec_fwd    (cnt_dec_fwd),
      .cnt_dec_bwd    (cnt_dec_bwd),
      .cnt_dec_table  (cnt_dec_table),
      .cnt_dec_version(cnt_dec_version),
      .cnt_dec_slot   (cnt_dec_slot),
      .commit_tables  (commit_tables),
      .status_idle    (status_idle),
      .int_cpl        (int_cpl),
      .int_fetch      (int_fetch),
      .int_stop       (int_stop),
      .own_ev_valid   (own_ev_valid),
      .own_ev_ready   (own_ev_ready),
      .own_ev_code    (own_ev_code),
      .own_ev_ring    (own_ev_ring),
      .own_ev_tag     (own_ev_tag),
      .own_ev_table   (own_ev_table),
      .own_ev_cookie  (own_ev_cookie),
      .own_ev_bag     (own_ev_bag),
      .own_drop       (own_drop),
      .lk_tag         (lk_tag),
      .lk_ring        (lk_ring),
      .lk_table       (lk_table),
      .lk_cookie      (lk_cookie),
      .acc_valid      (acc_valid),
      .acc_tag        (acc_tag),
      .acc_code       (acc_code),
      .acc_fault      (acc_fault),
      .acc_zero       (acc_zero),
      .dsp_valid      (dsp_valid),
      .dsp_ready      (dsp_ready),
      .dsp_tag        (dsp_tag),
      .dsp_ring       (dsp_ring),
      .dsp_cmd        (dsp_cmd),
      .dsp_base       (dsp_base),
      .dsp_rows       (dsp_rows),
      .dsp_dim        (dsp_dim),
      .dsp_stride     (dsp_stride),
      .dsp_fmt        (dsp_fmt),
      .dsp_scale      (dsp_scale),
      .dsp_policy     (dsp_policy),
      .dsp_class      (dsp_class),
      .dsp_version    (dsp_version),
      .dsp_epoch      (dsp_epoch),
      .bdsp_valid     (bdsp_valid),
      .bdsp_ready     (bdsp_ready),
      .bdsp_tag       (bdsp_tag),
      .bdsp_ring      (bdsp_ring),
      .bdsp_cmd       (bdsp_cmd),
      .bdsp_base      (bdsp_base),
      .bdsp_rows      (bdsp_rows),
      .bdsp_dim       (bdsp_dim),
      .bdsp_stride    (bdsp_stride),
      .bdsp_fmt       (bdsp_fmt),
      .bdsp_scale     (bdsp_scale),
      .bdsp_policy    (bdsp_policy),
      .bdsp_class     (bdsp_class),
      .bdsp_version   (bdsp_version),
      .bdsp_epoch     (bdsp_epoch),
      .idx_done_valid (idx_done_valid),
      .idx_done_tag   (idx_done_tag),
      .idx_done_bags  (idx_done_bags),
      .idx_tag_busy   (idx_tag_busy),
      .bxp_done_valid (bxp_done_valid),
      .bxp_done_tag   (bxp_done_tag),
      .bxp_done_bags  (bxp_done_bags),
      .bxp_tag_busy   (bxp_tag_busy),
      .bwd_tag_busy   (bwd_tag_busy),
      .opt_tag_busy   (opt_tag_busy),
      .cq_cancel      (cq_cancel),
      .cq_cancel_abort(cq_cancel_abort),
      .rd_tag_busy    (rd_tag_busy),
      .out_tag_busy   (out_tag_busy),
      .out_first_seq  (out_first_seq),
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
      .cpl_valid      (cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl_addr       (cpl_addr),
      .cpl_data       (cpl_data),
      .cpl_done       (cpl_done),
      .cpl_done_err   (cpl_done_err)
  );

endmodule
