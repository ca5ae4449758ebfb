// Shadow and active table descriptors, version slots and the atomic commit.
module emb_tdt (
    clk,
    rst_n,
    init_done,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_strb,
    rb_hit,
    rb_err,
    rb_rdata,
    commit_pending,
    commit_apply,
    ring_enable,
    ring_weight,
    epoch,
    epoch_slot,
    desc_rd_en,
    desc_rd_table,
    desc_rd_grant,
    desc_rd_data,
    desc_rd_valid,
    desc_rd_version,
    cnt_inc_valid,
    cnt_inc_fwd,
    cnt_inc_bwd,
    cnt_inc_table,
    cnt_inc_version,
    cnt_dec_valid,
    cnt_dec_fwd,
    cnt_dec_bwd,
    cnt_dec_table,
    cnt_dec_version,
    cnt_dec_slot,
    commit_tables,
    class_mask,
    bwd_busy,
    bwd_start_valid,
    bwd_start_table,
    bwd_start_version,
    ver_dead,
    sweep_wrap
);

  `include "emb_defs.vh"

  localparam DESC_W = 119;
  localparam EPOCH_SLOT_W = 5;
  localparam WEIGHT_W = 8;
  localparam COUNT_W = 5;
  localparam DADDR_W = TABLE_W + 1;
  localparam VCOUNT_N = NUM_TABLES * VERSIONS;

  // DESCRIPTOR FIELDS
  localparam D_BASE = 0;
  localparam D_ROWS = 48;
  localparam D_DIM = 80;
  localparam D_STRIDE = 91;
  localparam D_FMT = 111;
  localparam D_SCALE = 114;
  localparam D_POLICY = 115;
  localparam D_CLASS = 116;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire rb_valid;
  input wire rb_write;
  input wire [APB_ADDR_W-1:0] rb_addr;
  input wire [APB_DATA_W-1:0] rb_wdata;
  input wire [3:0] rb_strb;
  output wire rb_hit;
  output wire rb_err;
  output wire [APB_DATA_W-1:0] rb_rdata;
  output wire commit_pending;
  output wire commit_apply;
  output wire [NUM_RINGS-1:0] ring_enable;
  output wire [NUM_RINGS*WEIGHT_W-1:0] ring_weight;
  output wire [EPOCH_W-1:0] epoch;
  output wire [EPOCH_SLOT_W-1:0] epoch_slot;
  input wire desc_rd_en;
  input wire [TABLE_W-1:0] desc_rd_table;
  output wire desc_rd_grant;
  output wire [DESC_W-1:0] desc_rd_data;
  output wire desc_rd_valid;
  output wire [VER_W-1:0] desc_rd_version;
  input wire cnt_inc_valid;
  input wire cnt_inc_fwd;
  input wire cnt_inc_bwd;
  input wire [TABLE_W-1:0] cnt_inc_table;
  input wire [VER_W-1:0] cnt_inc_version;
  input wire cnt_dec_valid;
  input wire cnt_dec_fwd;
  input wire cnt_dec_bwd;
  input wire [TABLE_W-1:0] cnt_dec_table;
  input wire [VER_W-1:0] cnt_dec_version;
  input wire [EPOCH_SLOT_W-1:0] cnt_dec_slot;
  output wire [NUM_TABLES-1:0] commit_tables;
  output wire [NUM_CLASSES*CACHE_WAYS-1:0] class_mask;
  output wire [VCOUNT_N-1:0] bwd_busy;
  output wire bwd_start_valid;
  output wire [TABLE_W-1:0] bwd_start_table;
  output wire [VER_W-1:0] bwd_start_version;
  output wire [VCOUNT_N-1:0] ver_dead;
  input wire [NUM_PORTS-1:0] sweep_wrap;

  integer i;

  // BYTE MERGE AND DESCRIPTOR WORDS
  function automatic [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strb;
    integer b;
    begin
      merge_bytes = old_value;
      for (b = 0; b < 4; b = b + 1) begin
        merge_bytes[b*8+:8] = strb[b] ? new_value[b*8+:8] : old_value[b*8+:8];
      end
    end
  endfunction

  function automatic [31:0] desc_word;
    input [DESC_W-1:0] desc;
    input [2:0] word;
    begin
      case (word)
        3'd0: desc_word = desc[D_BASE+:32];
        3'd1: desc_word = {16'd0, desc[D_BASE+32+:16]};
        3'd2: desc_word = desc[D_ROWS+:32];
        3'd3: desc_word = {21'd0, desc[D_DIM+:DIM_W]};
        3'd4: desc_word = {12'd0, desc[D_STRIDE+:STRIDE_W]};
        3'd5:
        desc_word = {
          13'd0,
          desc[D_CLASS+:CLASS_W],
          7'd0,
          desc[D_POLICY],
          3'd0,
          desc[D_SCALE],
          1'b0,
          desc[D_FMT+:FMT_W]
        };
        default: desc_word = 32'd0;
      endcase
    end
  endfunction

  function automatic [DESC_W-1:0] desc_put;
    input [DESC_W-1:0] desc;
    input [2:0] word;
    input [31:0] value;
    begin
      desc_put = desc;
      case (word)
        3'd0:    desc_put[D_BASE+:32] = value;
        3'd1:    desc_put[D_BASE+32+:16] = value[15:0];
        3'd2:    desc_put[D_ROWS+:32] = value;
        3'd3:    desc_put[D_DIM+:DIM_W] = value[DIM_W-1:0];
        3'd4:    desc_put[D_STRIDE+:STRIDE_W] = value[STRIDE_W-1:0];
        3'd5: begin
          desc_put[D_FMT+:FMT_W]     = value[CFG_FMT_LSB+:FMT_W];
          desc_put[D_SCALE]          = value[CFG_SCALE_BIT];
          desc_put[D_POLICY]         = value[CFG_POLICY_BIT];
          desc_put[D_CLASS+:CLASS_W] = value[CFG_CLASS_LSB+:CLASS_W];
        end
        default: ;
      endcase
    end
  endfunction

  function automatic desc_ok;
    input [DESC_W-1:0] desc;
    reg [DIM_W-1:0] dim;
    reg [STRIDE_W-1:0] stride;
    reg [FMT_W-1:0] fmt;
    reg [12:0] row_bytes;
    reg [3:0] scale_bytes;
    reg stride_ok;
    begin
      dim = desc[D_DIM+:DIM_W];
      stride = desc[D_STRIDE+:STRIDE_W];
      fmt = desc[D_FMT+:FMT_W];
      scale_bytes = desc[D_SCALE] ? 4'd8 : 4'd4;
      case (fmt)
        FMT_FP32: row_bytes = {dim, 2'b00};
        FMT_FP16, FMT_BF16: row_bytes = {1'b0, dim, 1'b0};
        FMT_INT8: row_bytes = {2'b00, dim} + {9'd0, scale_bytes};
        default: row_bytes = {3'b000, dim[DIM_W-1:1]} + {12'd0, dim[0]} + {9'd0, scale_bytes};
      endcase
      stride_ok = (stride == 20'd8) || (stride == 20'd16) || (stride == 20'd32) ||
          ((stride != {STRIDE_W{1'b0}}) && (stride[5:0] == 6'd0));
      desc_ok = (desc[D_BASE+:12] == 12'd0) && (dim >= DIM_MIN[DIM_W-1:0]) &&
          (dim <= DIM_MAX[DIM_W-1:0]) && (fmt <= FMT_INT4) && stride_ok &&
          (stride >= {7'd0, row_bytes});
    end
  endfunction

  // PER-TABLE STATE
  // Each table has two descriptor entries. The active one is named by cur_ptr and
  // the other holds the shadow from its first write after a commit, so a commit
  // only flips the pointer.
  reg [NUM_TABLES-1:0] tdt_cur_ptr_q;
  reg [NUM_TABLES*VER_W-1:0] tdt_cur_slot_q;
  reg [NUM_TABLES-1:0] tdt_act_valid_q;
  reg [NUM_TABLES-1:0] tdt_stage_valid_q;
  reg [NUM_TABLES-1:0] tdt_dirty_q;
  reg [NUM_TABLES-1:0] tdt_capt_q;
  reg [NUM_TABLES-1:0] tdt_has_free_q;
  reg [NUM_TABLES*VER_W-1:0] tdt_next_slot_q;
  reg [VCOUNT_N*COUNT_W-1:0] tdt_vcount_q;
  reg tdt_pending_q;

  // CLASS MASKS AND RING CONTROL
  reg [NUM_CLASSES*CACHE_WAYS-1:0] cls_shadow_q;
  reg [NUM_CLASSES*CACHE_WAYS-1:0] cls_active_q;
  reg [NUM_CLASSES-1:0] cls_dirty_q;
  reg [NUM_CLASSES-1:0] cls_capt_q;
  reg [NUM_RINGS-1:0] rctl_en_shadow_q;
  reg [NUM_RINGS*WEIGHT_W-1:0] rctl_wt_shadow_q;
  reg [NUM_RINGS-1:0] rctl_en_active_q;
  reg [NUM_RINGS*WEIGHT_W-1:0] rctl_wt_active_q;
  reg [NUM_RINGS-1:0] rctl_dirty_q;
  reg [NUM_RINGS-1:0] rctl_capt_q;

  // REGISTER DECODE
  wire rb_aligned = (rb_addr[1:0] == 2'b00);
  wire dec_commit = (rb_addr == REG_COMMIT);
  wire dec_epoch = (rb_addr == REG_EPOCH);
  wire dec_oldest = (rb_addr == REG_OLDEST);
  wire dec_cls_shadow = (rb_addr[15:5] == REG_CLASS_SHADOW[15:5]) && rb_aligned;
  wire dec_cls_active = (rb_addr[15:5] == REG_CLASS_ACTIVE[15:5]) && rb_aligned;
  wire [2:0] dec_cls = rb_addr[4:2];
  wire [9:0] dec_ring_full = rb_addr[15:6] - REG_RING_BASE[15:6];
  wire dec_ring_in = (rb_addr[15:6] >= REG_RING_BASE[15:6]) && ({22'd0, dec_ring_full} < NUM_RINGS);
  wire [RING_W-1:0] dec_ring = dec_ring_full[RING_W-1:0];
  wire dec_rctl_shadow = dec_ring_in && (rb_addr[5:0] == RREG_CTRL);
  wire dec_rctl_active = dec_ring_in && (rb_addr[5:0] == RREG_CTRL_ACT);
  wire [6:0] dec_table_full = rb_addr[11:5];
  wire dec_table_in = ({25'd0, dec_table_full} < NUM_TABLES) && rb_aligned;
  wire [TABLE_W-1:0] dec_table = rb_addr[5+:TABLE_W];
  wire [2:0] dec_word = rb_addr[4:2];
  wire dec_tbl_shadow = (rb_addr[15:12] == 4'h1) && dec_table_in && (dec_word <= 3'd5);
  wire dec_tbl_active = (rb_addr[15:12] == 4'h2) && dec_table_in && (dec_word <= 3'd6);

  wire dec_refusable = dec_commit || dec_cls_shadow || dec_rctl_shadow || dec_tbl_shadow;
  wire                     dec_read_only = dec_epoch || dec_oldest || dec_cls_active || dec_rctl_active ||
      dec_tbl_active;

  assign rb_hit = dec_commit || dec_epoch || dec_oldest || dec_cls_shadow || dec_cls_active ||
      dec_rctl_shadow || dec_rctl_active || dec_tbl_shadow || dec_tbl_active;
  assign rb_err = rb_write && (dec_read_only || (dec_refusable && tdt_pending_q));

  wire wr_ok = rb_valid && rb_write && rb_hit && !rb_err;
  wire commit_write = wr_ok && dec_commit;

  // DESCRIPTOR RAM
  wire                     ram_apb_rd = rb_valid && (dec_tbl_shadow || dec_tbl_active) &&
      !(dec_tbl_active && (dec_word == 3'd6));
  wire ram_apb_shadow_side = dec_tbl_shadow && (tdt_dirty_q[dec_table] || tdt_capt_q[dec_table]);
  wire [      DADDR_W-1:0] ram_rd_addr = ram_apb_rd ?
      {dec_table, tdt_cur_ptr_q[dec_table] ^ ram_apb_shadow_side} :
      {desc_rd_table, tdt_cur_ptr_q[desc_rd_table]};
  wire ram_rd_en = ram_apb_rd || desc_rd_en;
  wire [DESC_W-1:0] ram_rd_data;

  reg [DADDR_W-1:0] init_addr_q;
  reg wr_pend_q;
  reg [TABLE_W-1:0] wr_table_q;
  reg [2:0] wr_word_q;
  reg [31:0] wr_data_q;
  reg [3:0] wr_strb_q;

  wire [31:0] wr_merged = merge_bytes(desc_word(ram_rd_data, wr_word_q), wr_data_q, wr_strb_q);
  wire [DESC_W-1:0] wr_desc = desc_put(ram_rd_data, wr_word_q, wr_merged);
  wire ram_wr_en = !init_done || wr_pend_q;
  wire [      DADDR_W-1:0] ram_wr_addr = !init_done ? init_addr_q : {wr_table_q, !tdt_cur_ptr_q[wr_table_q]};
  wire [DESC_W-1:0] ram_wr_data = !init_done ? {DESC_W{1'b0}} : wr_desc;

  emb_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (2 * NUM_TABLES),
      .ADDR_W(DADDR_W)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  assign desc_rd_grant = !ram_apb_rd;

  // DISPATCH READ STAMPS
  reg drd_valid_q;
  reg [VER_W-1:0] drd_version_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drd_valid_q   <= 1'b0;
      drd_version_q <= {VER_W{1'b0}};
    end else if (desc_rd_en && !ram_apb_rd) begin
      drd_valid_q   <= tdt_act_valid_q[desc_rd_table];
      drd_version_q <= tdt_cur_slot_q[desc_rd_table*VER_W+:VER_W];
    end
  end

  assign desc_rd_data    = ram_rd_data;
  assign desc_rd_valid   = drd_valid_q;
  assign desc_rd_version = drd_version_q;

  // SHADOW WRITE, SECOND CYCLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr_q <= {DADDR_W{1'b0}};
      wr_pend_q   <= 1'b0;
      wr_table_q  <= {TABLE_W{1'b0}};
      wr_word_q   <= 3'd0;
      wr_data_q   <= 32'd0;
      wr_strb_q   <= 4'd0;
    end else begin
      if (!init_done) begin
        init_addr_q <= init_addr_q + 1'b1;
      end
      wr_pend_q <= wr_ok && dec_tbl_shadow;
      if (wr_ok && dec_tbl_shadow) begin
        wr_table_q <= dec_table;
        wr_word_q  <= dec_word;
        wr_data_q  <= rb_wdata;
        wr_strb_q  <= rb_strb;
      end
    end
  end

  // COMMIT
  // A backward job on a captured table holds the commit until it retires.
  wire [NUM_TABLES-1:0] tdt_bwd_live;
  wire [NUM_TABLES-1:0] tdt_blocked = tdt_capt_q & (~tdt_has_free_q | tdt_bwd_live);
  assign commit_apply   = tdt_pending_q && !(|tdt_blocked);
  assign commit_pending = tdt_pending_q;
  assign commit_tables  = tdt_pending_q ? tdt_capt_q : {NUM_TABLES{1'b0}};

  // Captured fields, widened to the width of each field
  wire [NUM_TABLES*VER_W-1:0] capt_slot_mask;
  wire [NUM_CLASSES*CACHE_WAYS-1:0] capt_cls_mask;
  wire [NUM_RINGS*WEIGHT_W-1:0] capt_wt_mask;
  genvar field;

  generate
    for (field = 0; field < NUM_TABLES; field = field + 1) begin : g_capt_table
      assign capt_slot_mask[field*VER_W+:VER_W] = {VER_W{tdt_capt_q[field]}};
    end
    for (field = 0; field < NUM_CLASSES; field = field + 1) begin : g_capt_class
      assign capt_cls_mask[field*CACHE_WAYS+:CACHE_WAYS] = {CACHE_WAYS{cls_capt_q[field]}};
    end
    for (field = 0; field < NUM_RINGS; field = field + 1) begin : g_capt_ring
      assign capt_wt_mask[field*WEIGHT_W+:WEIGHT_W] = {WEIGHT_W{rctl_capt_q[field]}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdt_pending_q     <= 1'b0;
      tdt_cur_ptr_q     <= {NUM_TABLES{1'b0}};
      tdt_cur_slot_q    <= {NUM_TABLES * VER_W{1'b0}};
      tdt_act_valid_q   <= {NUM_TABLES{1'b0}};
      tdt_stage_valid_q <= {NUM_TABLES{1'b0}};
      tdt_dirty_q       <= {NUM_TABLES{1'b0}};
      tdt_capt_q        <= {NUM_TABLES{1'b0}};
      cls_shadow_q      <= {NUM_CLASSES * CACHE_WAYS{1'b1}};
      cls_active_q      <= {NUM_CLASSES * CACHE_WAYS{1'b1}};
      cls_dirty_q       <= {NUM_CLASSES{1'b0}};
      cls_capt_q        <= {NUM_CLASSES{1'b0}};
      rctl_en_shadow_q  <= {NUM_RINGS{1'b0}};
      rctl_wt_shadow_q  <= {NUM_RINGS * WEIGHT_W{1'b0}};
      rctl_en_active_q  <= {NUM_RINGS{1'b0}};
      rctl_wt_active_q  <= {NUM_RINGS * WEIGHT_W{1'b0}};
      rctl_dirty_q      <= {NUM_RINGS{1'b0}};
      rctl_capt_q       <= {NUM_RINGS{1'b0}};
    end else begin
      // shadow writes
      if (wr_pend_q) begin
        tdt_dirty_q[wr_table_q]       <= 1'b1;
        tdt_stage_valid_q[wr_table_q] <= desc_ok(wr_desc);
      end
      if (wr_ok && dec_cls_shadow) begin
        cls_shadow_q[dec_cls*CACHE_WAYS+:CACHE_WAYS] <= merge_bytes(
            {24'd0, cls_shadow_q[dec_cls*CACHE_WAYS+:CACHE_WAYS]}, rb_wdata, rb_strb
        ) [CACHE_WAYS-1:0];
        cls_dirty_q[dec_cls] <= 1'b1;
      end
      if (wr_ok && dec_rctl_shadow) begin
        if (rb_strb[0]) begin
          rctl_en_shadow_q[dec_ring] <= rb_wdata[0];
        end
        if (rb_strb[1]) begin
          rctl_wt_shadow_q[dec_ring*WEIGHT_W+:WEIGHT_W] <= rb_wdata[15:8];
        end
        rctl_dirty_q[dec_ring] <= 1'b1;
      end

      // capture at the COMMIT write
      if (commit_write) begin
        tdt_pending_q <= 1'b1;
        tdt_capt_q    <= tdt_dirty_q;
        tdt_dirty_q   <= {NUM_TABLES{1'b0}};
        cls_capt_q    <= cls_dirty_q;
        cls_dirty_q   <= {NUM_CLASSES{1'b0}};
        rctl_capt_q   <= rctl_dirty_q;
        rctl_dirty_q  <= {NUM_RINGS{1'b0}};
      end

      // apply in one cycle
      if (commit_apply) begin
        tdt_pending_q    <= 1'b0;
        tdt_capt_q       <= {NUM_TABLES{1'b0}};
        cls_capt_q       <= {NUM_CLASSES{1'b0}};
        rctl_capt_q      <= {NUM_RINGS{1'b0}};
        tdt_cur_ptr_q    <= tdt_cur_ptr_q ^ tdt_capt_q;
        tdt_cur_slot_q   <= (tdt_cur_slot_q & ~capt_slot_mask) | (tdt_next_slot_q & capt_slot_mask);
        tdt_act_valid_q  <= (tdt_act_valid_q & ~tdt_capt_q) | (tdt_stage_valid_q & tdt_capt_q);
        cls_active_q     <= (cls_active_q & ~capt_cls_mask) | (cls_shadow_q & capt_cls_mask);
        rctl_en_active_q <= (rctl_en_active_q & ~rctl_capt_q) | (rctl_en_shadow_q & rctl_capt_q);
        rctl_wt_active_q <= (rctl_wt_active_q & ~capt_wt_mask) | (rctl_wt_shadow_q & capt_wt_mask);
      end
    end
  end

  assign ring_enable = rctl_en_active_q;
  assign ring_weight = rctl_wt_active_q;
  assign class_mask  = cls_active_q;

  // VERSION JOB COUNTS
  // Forward and backward jobs both hold their version slot. Only the current
  // slot is ever counted up, except in a commit cycle, when a job offered in that
  // cycle still takes the old slot. The replaced flag is set at the commit edge,
  // so the count seen from the next cycle on already includes that job.
  wire cnt_inc_job = cnt_inc_valid && (cnt_inc_fwd || cnt_inc_bwd);
  wire cnt_dec_job = cnt_dec_valid && (cnt_dec_fwd || cnt_dec_bwd);
  wire [VCOUNT_N-1:0] inc_onehot = {{(VCOUNT_N - 1) {1'b0}}, 1'b1} << {cnt_inc_table, cnt_inc_version};
  wire [VCOUNT_N-1:0] dec_onehot = {{(VCOUNT_N - 1) {1'b0}}, 1'b1} << {cnt_dec_table, cnt_dec_version};
  wire [VCOUNT_N-1:0] vcount_inc = cnt_inc_job ? inc_onehot : {VCOUNT_N{1'b0}};
  wire [VCOUNT_N-1:0] vcount_dec = cnt_dec_job ? dec_onehot : {VCOUNT_N{1'b0}};
  wire [VCOUNT_N-1:0] bcount_inc = (cnt_inc_valid && cnt_inc_bwd) ? inc_onehot : {VCOUNT_N{1'b0}};
  wire [VCOUNT_N-1:0] bcount_dec = (cnt_dec_valid && cnt_dec_bwd) ? dec_onehot : {VCOUNT_N{1'b0}};
  reg [VCOUNT_N*COUNT_W-1:0] tdt_bcount_q;
  reg [VCOUNT_N-1:0] ver_current;
  reg [VCOUNT_N-1:0] ver_idle;
  reg [VCOUNT_N-1:0] ver_bwd_live;
  reg [NUM_TABLES*VERSIONS-1:0] free_slots;
  integer s;

  // VERSION SLOT LIFE
  // A replaced slot serves its jobs until the last one retires, then it is dead
  // and the slices' sweeps remove its lines. It is free after three sweep rounds,
  // a round ending when every slice has wrapped since the last one. The first
  // round may have started before the death, so two full rounds follow it and
  // every slice has wrapped at least twice after the death.
  reg [VCOUNT_N-1:0] ver_old_q;  // replaced, jobs in flight
  reg [VCOUNT_N-1:0] ver_dead_q;  // replaced, no jobs, lines being swept
  reg [VCOUNT_N*2-1:0] ver_rounds_q;
  reg [NUM_PORTS-1:0] swp_seen_q;
  wire swp_round_end = &(swp_seen_q | sweep_wrap);

  always @* begin
    for (i = 0; i < NUM_TABLES; i = i + 1) begin
      for (s = 0; s < VERSIONS; s = s + 1) begin
        ver_current[i*VERSIONS+s] = (tdt_cur_slot_q[i*VER_W+:VER_W] == s[VER_W-1:0]);
        ver_idle[i*VERSIONS+s] = (tdt_vcount_q[(i*VERSIONS+s)*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}});
        ver_bwd_live[i*VERSIONS+s] = (tdt_bcount_q[(i*VERSIONS+s)*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
        free_slots[i*VERSIONS+s] = ver_idle[i*VERSIONS+s] && !ver_current[i*VERSIONS+s] &&
            !ver_old_q[i*VERSIONS+s] && !ver_dead_q[i*VERSIONS+s];
      end
    end
  end

  genvar table_index;
  generate
    for (
        table_index = 0; table_index < NUM_TABLES; table_index = table_index + 1
    ) begin : g_bwd_live
      assign tdt_bwd_live[table_index] = |ver_bwd_live[table_index*VERSIONS+:VERSIONS];
    end
  endgenerate

  // Job counts and slot life of each table version. The replaced flag is set
  // last, so a commit wins over a retire in the same cycle.
  genvar version;

  generate
    for (version = 0; version < VCOUNT_N; version = version + 1) begin : g_version
      localparam TABLE = version / VERSIONS;
      wire [COUNT_W-1:0] jobs = tdt_vcount_q[version*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] bwd_jobs = tdt_bcount_q[version*COUNT_W+:COUNT_W];
      wire replaced = commit_apply && tdt_capt_q[TABLE]
          && (tdt_cur_slot_q[TABLE*VER_W+:VER_W] == version[VER_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tdt_vcount_q[version*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          tdt_bcount_q[version*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          ver_old_q[version]                     <= 1'b0;
          ver_dead_q[version]                    <= 1'b0;
          ver_rounds_q[version*2+:2]             <= 2'd0;
        end else begin
          case ({
            vcount_inc[version], vcount_dec[version]
          })
            2'b10:   tdt_vcount_q[version*COUNT_W+:COUNT_W] <= jobs + 1'b1;
            2'b01:   tdt_vcount_q[version*COUNT_W+:COUNT_W] <= jobs - 1'b1;
            default: ;
          endcase
          case ({
            bcount_inc[version], bcount_dec[version]
          })
            2'b10:   tdt_bcount_q[version*COUNT_W+:COUNT_W] <= bwd_jobs + 1'b1;
            2'b01:   tdt_bcount_q[version*COUNT_W+:COUNT_W] <= bwd_jobs - 1'b1;
            default: ;
          endcase

          if (ver_old_q[version] && ver_idle[version]) begin
            ver_old_q[version]         <= 1'b0;
            ver_dead_q[version]        <= 1'b1;
            ver_rounds_q[version*2+:2] <= 2'd0;
          end
          if (ver_dead_q[version] && swp_round_end) begin
            ver_rounds_q[version*2+:2] <= ver_rounds_q[version*2+:2] + 1'b1;
            if (ver_rounds_q[version*2+:2] == 2'd2) begin
              ver_dead_q[version] <= 1'b0;
            end
          end
          if (replaced) begin
            ver_old_q[version] <= 1'b1;
          end
        end
      end
    end

    for (table_index = 0; table_index < NUM_TABLES; table_index = table_index + 1) begin : g_free
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tdt_has_free_q[table_index]               <= 1'b0;
          tdt_next_slot_q[table_index*VER_W+:VER_W] <= {VER_W{1'b0}};
        end else begin
          tdt_has_free_q[table_index] <= |free_slots[table_index*VERSIONS+:VERSIONS];
          tdt_next_slot_q[table_index*VER_W+:VER_W] <= free_slots[table_index*VERSIONS] ? 2'd0 :
              free_slots[table_index*VERSIONS+1] ? 2'd1 : free_slots[table_index*VERSIONS+2] ? 2'd2 : 2'd3;
        end
      end
    end
  endgenerate

  // sweep rounds
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swp_seen_q <= {NUM_PORTS{1'b0}};
    end else begin
      swp_seen_q <= swp_round_end ? {NUM_PORTS{1'b0}} : (swp_seen_q | sweep_wrap);
    end
  end

  assign ver_dead          = ver_dead_q;
  assign bwd_busy          = (ver_bwd_live | bcount_inc);
  assign bwd_start_valid   = cnt_inc_valid && cnt_inc_bwd;
  assign bwd_start_table   = cnt_inc_table;
  assign bwd_start_version = cnt_inc_version;

  // EPOCHS
  wire [EPOCH_W-1:0] epoch_oldest;

  emb_tdt_epoch u_epoch (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit_apply(commit_apply),
      .inc_valid   (cnt_inc_valid),
      .dec_valid   (cnt_dec_valid),
      .dec_slot    (cnt_dec_slot),
      .epoch       (epoch),
      .epoch_slot  (epoch_slot),
      .oldest      (epoch_oldest)
  );

  // READ DATA
  // Table windows are read from the RAM in the access cycle and muxed into the
  // completion cycle. Everything else is registered in the access cycle.
  reg rd_ram_q;
  reg [2:0] rd_word_q;
  reg [31:0] rd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ram_q  <= 1'b0;
      rd_word_q <= 3'd0;
      rd_data_q <= 32'd0;
    end else begin
      rd_ram_q  <= rb_valid && !rb_write && ram_apb_rd;
      rd_word_q <= dec_word;
      rd_data_q <= 32'd0;
      if (rb_valid && !rb_write) begin
        if (dec_epoch) begin
          rd_data_q <= epoch;
        end
        if (dec_oldest) begin
          rd_data_q <= epoch_oldest;
        end
        if (dec_cls_shadow) begin
          rd_data_q <= {24'd0, cls_shadow_q[dec_cls*CACHE_WAYS+:CACHE_WAYS]};
        end
        if (dec_cls_active) begin
          rd_data_q <= {24'd0, cls_active_q[dec_cls*CACHE_WAYS+:CACHE_WAYS]};
        end
        if (dec_rctl_shadow) begin
          rd_data_q <= {
            16'd0, rctl_wt_shadow_q[dec_ring*WEIGHT_W+:WEIGHT_W], 7'd0, rctl_en_shadow_q[dec_ring]
          };
        end
        if (dec_rctl_active) begin
          rd_data_q <= {
            16'd0, rctl_wt_active_q[dec_ring*WEIGHT_W+:WEIGHT_W], 7'd0, rctl_en_active_q[dec_ring]
          };
        end
        if (dec_tbl_active && (dec_word == 3'd6)) begin
          rd_data_q <= {
            23'd0, tdt_act_valid_q[dec_table], 6'd0, tdt_cur_slot_q[dec_table*VER_W+:VER_W]
          };
        end
      end
    end
  end

  assign rb_rdata = rd_ram_q ? desc_word(ram_rd_data, rd_word_q) : rd_data_q;

endmodule
