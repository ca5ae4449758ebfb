// Error event arbiter and the 64-record error log.
module emb_csr_log (
    clk,
    rst_n,
    init_done,
    own_ev_valid,
    own_ev_ready,
    own_ev_code,
    own_ev_ring,
    own_ev_tag,
    own_ev_table,
    own_ev_cookie,
    own_ev_bag,
    own_drop,
    ext_ev_valid,
    ext_ev_ready,
    ext_ev_code,
    ext_ev_tag,
    ext_ev_ring,
    ext_ev_bag,
    ext_ev_pos,
    ext_ev_fault,
    ext_ev_zero,
    lk_tag,
    lk_ring,
    lk_table,
    lk_cookie,
    acc_valid,
    acc_tag,
    acc_code,
    acc_fault,
    acc_zero,
    log_pop,
    log_ovf_clear,
    log_level,
    log_overflow,
    log_head,
    log_added,
    log_dropped
);

  `include "emb_defs.vh"

  localparam NUM_EXT_EV = NUM_PORTS + 5;
  localparam NUM_EV = NUM_EXT_EV + 1;
  localparam LOG_ADDR_W = 6;
  localparam LEVEL_W = LOG_ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire own_ev_valid;
  output wire own_ev_ready;
  input wire [ERR_CODE_W-1:0] own_ev_code;
  input wire [RING_W-1:0] own_ev_ring;
  input wire [TAG_W-1:0] own_ev_tag;
  input wire [7:0] own_ev_table;
  input wire [31:0] own_ev_cookie;
  input wire [BAG_W-1:0] own_ev_bag;
  input wire own_drop;
  input wire [NUM_EXT_EV-1:0] ext_ev_valid;
  output wire [NUM_EXT_EV-1:0] ext_ev_ready;
  input wire [NUM_EXT_EV*ERR_CODE_W-1:0] ext_ev_code;
  input wire [NUM_EXT_EV*TAG_W-1:0] ext_ev_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // External events always carry a job tag, and the job gives the ring.
  input wire [NUM_EXT_EV*TID_W-1:0] ext_ev_ring;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_EXT_EV*BAG_W-1:0] ext_ev_bag;
  input wire [NUM_EXT_EV*POS_W-1:0] ext_ev_pos;
  input wire [NUM_EXT_EV-1:0] ext_ev_fault;
  input wire [NUM_EXT_EV-1:0] ext_ev_zero;
  output wire [TAG_W-1:0] lk_tag;
  input wire [RING_W-1:0] lk_ring;
  input wire [7:0] lk_table;
  input wire [31:0] lk_cookie;
  output wire acc_valid;
  output wire [TAG_W-1:0] acc_tag;
  output wire [ERR_CODE_W-1:0] acc_code;
  output wire acc_fault;
  output wire acc_zero;
  input wire log_pop;
  input wire log_ovf_clear;
  output wire [LEVEL_W-1:0] log_level;
  output wire [31:0] log_overflow;
  output wire [ERR_W-1:0] log_head;
  output wire log_added;
  output wire log_dropped;

  integer i;

  // ARBITRATION, ONE EVENT PER CYCLE
  wire [NUM_EV-1:0] ev_req = {ext_ev_valid, own_ev_valid} & {NUM_EV{init_done}};
  wire [NUM_EV-1:0] ev_grant;

  emb_rr_arb #(
      .N(NUM_EV)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ev_req),
      .take (|ev_req),
      .grant(ev_grant)
  );

  assign own_ev_ready = ev_grant[0] && init_done;
  assign ext_ev_ready = ev_grant[NUM_EV-1:1] & {NUM_EXT_EV{init_done}};

  reg [ERR_CODE_W-1:0] sel_code;
  reg [TAG_W-1:0] sel_tag;
  reg [BAG_W-1:0] sel_bag;
  reg [POS_W-1:0] sel_pos;
  reg sel_fault;
  reg sel_zero;

  always @* begin
    sel_code  = own_ev_code;
    sel_tag   = own_ev_tag;
    sel_bag   = own_ev_bag;
    sel_pos   = {POS_W{1'b0}};
    sel_fault = 1'b0;
    sel_zero  = 1'b0;
    for (i = 0; i < NUM_EXT_EV; i = i + 1) begin
      if (ev_grant[i+1]) begin
        sel_code  = ext_ev_code[i*ERR_CODE_W+:ERR_CODE_W];
        sel_tag   = ext_ev_tag[i*TAG_W+:TAG_W];
        sel_bag   = ext_ev_bag[i*BAG_W+:BAG_W];
        sel_pos   = ext_ev_pos[i*POS_W+:POS_W];
        sel_fault = ext_ev_fault[i];
        sel_zero  = ext_ev_zero[i];
      end
    end
  end

  // ACCEPTED EVENT
  reg ev_valid_s1;
  reg ev_own_s1;
  reg [ERR_CODE_W-1:0] ev_code_s1;
  reg [TAG_W-1:0] ev_tag_s1;
  reg [RING_W-1:0] ev_ring_s1;
  reg [7:0] ev_table_s1;
  reg [31:0] ev_cookie_s1;
  reg [BAG_W-1:0] ev_bag_s1;
  reg [POS_W-1:0] ev_pos_s1;
  reg ev_fault_s1;
  reg ev_zero_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_s1  <= 1'b0;
      ev_own_s1    <= 1'b0;
      ev_code_s1   <= {ERR_CODE_W{1'b0}};
      ev_tag_s1    <= {TAG_W{1'b0}};
      ev_ring_s1   <= {RING_W{1'b0}};
      ev_table_s1  <= 8'd0;
      ev_cookie_s1 <= 32'd0;
      ev_bag_s1    <= {BAG_W{1'b0}};
      ev_pos_s1    <= {POS_W{1'b0}};
      ev_fault_s1  <= 1'b0;
      ev_zero_s1   <= 1'b0;
    end else begin
      ev_valid_s1 <= |ev_req;
      if (|ev_req) begin
        ev_own_s1    <= ev_grant[0];
        ev_code_s1   <= sel_code;
        ev_tag_s1    <= sel_tag;
        ev_ring_s1   <= own_ev_ring;
        ev_table_s1  <= own_ev_table;
        ev_cookie_s1 <= own_ev_cookie;
        ev_bag_s1    <= sel_bag;
        ev_pos_s1    <= sel_pos;
        ev_fault_s1  <= sel_fault;
        ev_zero_s1   <= sel_zero;
      end
    end
  end

  assign lk_tag    = ev_tag_s1;
  assign acc_valid = ev_valid_s1 && !ev_own_s1;
  assign acc_tag   = ev_tag_s1;
  assign acc_code  = ev_code_s1;
  assign acc_fault = ev_fault_s1;
  assign acc_zero  = ev_zero_s1;

  wire [RING_W-1:0] rec_ring = ev_own_s1 ? ev_ring_s1 : lk_ring;
  wire [7:0] rec_table = ev_own_s1 ? ev_table_s1 : lk_table;
  wire [31:0] rec_cookie = ev_own_s1 ? ev_cookie_s1 : lk_cookie;
  wire [3:0] rec_ring4 = {{(4 - RING_W) {1'b0}}, rec_ring};
  wire [ERR_W-1:0] rec_data = {
    ev_pos_s1, ev_bag_s1, rec_cookie, 7'd0, ev_fault_s1, rec_table, rec_ring4, ev_tag_s1, ev_code_s1
  };

  // LOG STORAGE
  reg [LEVEL_W-1:0] log_count_q;
  reg [LOG_ADDR_W-1:0] log_wr_ptr_q;
  reg [LOG_ADDR_W-1:0] log_rd_ptr_q;
  reg [31:0] log_ovf_q;
  reg log_byp_sel_q;
  reg [ERR_W-1:0] log_byp_q;
  wire [ERR_W-1:0] log_ram_data;

  wire log_pop_eff = log_pop && (log_count_q != {LEVEL_W{1'b0}});
  wire log_full = (log_count_q == ERRLOG_DEPTH[LEVEL_W-1:0]) && !log_pop_eff;
  wire log_push = ev_valid_s1 && !log_full;
  wire log_drop_rec = ev_valid_s1 && log_full;
  wire [LOG_ADDR_W-1:0] log_rd_next = log_rd_ptr_q + {{(LOG_ADDR_W - 1) {1'b0}}, log_pop_eff};
  wire [1:0] log_drops = {1'b0, log_drop_rec} + {1'b0, own_drop};
  wire [32:0] log_ovf_sum = {1'b0, log_ovf_q} + {31'd0, log_drops};

  emb_ram_1r1w #(
      .WIDTH (ERR_W),
      .DEPTH (ERRLOG_DEPTH),
      .ADDR_W(LOG_ADDR_W)
  ) u_log_ram (
      .clk    (clk),
      .wr_en  (log_push),
      .wr_addr(log_wr_ptr_q),
      .wr_data(rec_data),
      .rd_en  (1'b1),
      .rd_addr(log_rd_next),
      .rd_data(log_ram_data)
  );

  // The RAM returns the old word when the head entry is written in the same
  // cycle, so that record is kept aside for one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_count_q   <= {LEVEL_W{1'b0}};
      log_wr_ptr_q  <= {LOG_ADDR_W{1'b0}};
      log_rd_ptr_q  <= {LOG_ADDR_W{1'b0}};
      log_ovf_q     <= 32'd0;
      log_byp_sel_q <= 1'b0;
      log_byp_q     <= {ERR_W{1'b0}};
    end else begin
      if (log_push) begin
        log_wr_ptr_q <= log_wr_ptr_q + 1'b1;
      end
      log_rd_ptr_q <= log_rd_next;
      case ({
        log_push, log_pop_eff
      })
        2'b10:   log_count_q <= log_count_q + 1'b1;
        2'b01:   log_count_q <= log_count_q - 1'b1;
        default: ;
      endcase
      log_byp_sel_q <= log_push && (log_wr_ptr_q == log_rd_next);
      if (log_push) begin
        log_byp_q <= rec_data;
      end
      if (log_ovf_clear) begin
        log_ovf_q <= 32'd0;
      end else if (log_drops != 2'd0) begin
        log_ovf_q <= log_ovf_sum[32] ? 32'hFFFF_FFFF : log_ovf_sum[31:0];
      end
    end
  end

  assign log_level = log_count_q;
  assign log_overflow = log_ovf_q;
  assign log_head     = (log_count_q == {LEVEL_W{1'b0}}) ? {ERR_W{1'b0}} :
      log_byp_sel_q ? log_byp_q : log_ram_data;
  assign log_added = log_push;
  assign log_dropped = log_drops != 2'd0;

endmodule
