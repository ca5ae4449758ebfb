// Formal wrapper of emb_tdt with a tag-level model of the live jobs.
module emb_tdt_formal (
    clk,
    rst_n,
    init_done,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_strb,
    desc_rd_en,
    desc_rd_table,
    inc_valid,
    inc_tag,
    inc_fwd,
    inc_bwd,
    inc_table,
    dec_valid,
    dec_tag,
    sweep_wrap
);

  `include "emb_defs.vh"

  localparam EPOCH_SLOT_W = 5;
  localparam COUNT_W = 5;
  localparam VCOUNT_N = NUM_TABLES * VERSIONS;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire rb_valid;
  input wire rb_write;
  input wire [APB_ADDR_W-1:0] rb_addr;
  input wire [APB_DATA_W-1:0] rb_wdata;
  input wire [3:0] rb_strb;
  input wire desc_rd_en;
  input wire [TABLE_W-1:0] desc_rd_table;
  input wire inc_valid;
  input wire [TAG_W-1:0] inc_tag;
  input wire inc_fwd;
  input wire inc_bwd;
  input wire [TABLE_W-1:0] inc_table;
  input wire dec_valid;
  input wire [TAG_W-1:0] dec_tag;
  input wire [NUM_PORTS-1:0] sweep_wrap;

  wire commit_apply;
  wire [EPOCH_SLOT_W-1:0] epoch_slot;
  wire [VER_W-1:0] inc_version;

  // JOB MODEL
  reg [NUM_TAGS-1:0] live_q;
  reg [NUM_TAGS-1:0] fwd_q;
  reg [NUM_TAGS-1:0] bwd_q;
  reg [TABLE_W-1:0] table_q[0:NUM_TAGS-1];
  reg [VER_W-1:0] version_q[0:NUM_TAGS-1];
  reg [EPOCH_SLOT_W-1:0] eslot_q[0:NUM_TAGS-1];

  emb_tdt u_tdt (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_strb          (rb_strb),
      .rb_hit           (),
      .rb_err           (),
      .rb_rdata         (),
      .commit_pending   (),
      .commit_apply     (commit_apply),
      .ring_enable      (),
      .ring_weight      (),
      .epoch            (),
      .epoch_slot       (epoch_slot),
      .desc_rd_en       (desc_rd_en),
      .desc_rd_table    (desc_rd_table),
      .desc_rd_grant    (),
      .desc_rd_data     (),
      .desc_rd_valid    (),
      .desc_rd_version  (),
      .cnt_inc_valid    (inc_valid),
      .cnt_inc_fwd      (inc_fwd),
      .cnt_inc_bwd      (inc_bwd),
      .cnt_inc_table    (inc_table),
      .cnt_inc_version  (inc_version),
      .cnt_dec_valid    (dec_valid),
      .cnt_dec_fwd      (fwd_q[dec_tag]),
      .cnt_dec_bwd      (bwd_q[dec_tag]),
      .cnt_dec_table    (table_q[dec_tag]),
      .cnt_dec_version  (version_q[dec_tag]),
      .cnt_dec_slot     (eslot_q[dec_tag]),
      .commit_tables    (),
      .class_mask       (),
      .bwd_busy         (),
      .bwd_start_valid  (),
      .bwd_start_table  (),
      .bwd_start_version(),
      .ver_dead         (),
      .sweep_wrap       (sweep_wrap)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // INTERNAL STATE
  wire [NUM_TABLES*VER_W-1:0] cur_slot = u_tdt.tdt_cur_slot_q;
  wire [NUM_TABLES*VER_W-1:0] next_slot = u_tdt.tdt_next_slot_q;
  wire [NUM_TABLES-1:0] captured = u_tdt.tdt_capt_q;
  wire [VCOUNT_N*COUNT_W-1:0] vcount = u_tdt.tdt_vcount_q;
  wire [VCOUNT_N*COUNT_W-1:0] bcount = u_tdt.tdt_bcount_q;
  wire [VCOUNT_N-1:0] ver_old = u_tdt.ver_old_q;
  wire [VCOUNT_N-1:0] ver_dead = u_tdt.ver_dead_q;
  wire [EPOCH_COUNTERS*COUNT_W-1:0] ecount = u_tdt.u_epoch.epoch_count_q;
  wire [EPOCH_SLOT_W-1:0] epoch_new_slot = u_tdt.u_epoch.epoch_new_slot;

  // Dispatch stamps the current version of the table.
  assign inc_version = cur_slot[inc_table*VER_W+:VER_W];

  // JOB COUNTS
  reg [COUNT_W-1:0] jobs[0:VCOUNT_N-1];
  reg [COUNT_W-1:0] bwd_jobs[0:VCOUNT_N-1];
  reg [COUNT_W-1:0] epoch_jobs[0:EPOCH_COUNTERS-1];
  integer t;
  integer n;

  always @(*) begin
    for (n = 0; n < VCOUNT_N; n = n + 1) begin
      jobs[n] = 0;
      bwd_jobs[n] = 0;
    end
    for (n = 0; n < EPOCH_COUNTERS; n = n + 1) begin
      epoch_jobs[n] = 0;
    end
    for (t = 0; t < NUM_TAGS; t = t + 1) begin
      if (live_q[t]) begin
        epoch_jobs[eslot_q[t]] = epoch_jobs[eslot_q[t]] + 1;
        if (fwd_q[t] || bwd_q[t]) begin
          jobs[{table_q[t], version_q[t]}] = jobs[{table_q[t], version_q[t]}] + 1;
        end
        if (bwd_q[t]) begin
          bwd_jobs[{table_q[t], version_q[t]}] = bwd_jobs[{table_q[t], version_q[t]}] + 1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 0;
    end else begin
      if (dec_valid) begin
        live_q[dec_tag] <= 1'b0;
      end
      if (inc_valid) begin
        live_q[inc_tag]    <= 1'b1;
        fwd_q[inc_tag]     <= inc_fwd;
        bwd_q[inc_tag]     <= inc_bwd;
        table_q[inc_tag]   <= inc_table;
        version_q[inc_tag] <= inc_version;
        eslot_q[inc_tag]   <= epoch_slot;
      end
    end
  end

  // DISPATCH AND RETIRE RULES
  reg init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  always @(*) begin
    if (rst_n && !init_q) begin
      assume (init_done || !init_done_q);
      if (!init_done) begin
        assume (!inc_valid && !dec_valid);
      end
      if (inc_valid) begin
        assume (!live_q[inc_tag] && !(inc_fwd && inc_bwd));
      end
      if (dec_valid) begin
        assume (live_q[dec_tag] && !(inc_valid && (inc_tag == dec_tag)));
      end
    end
  end

  // PROPERTIES
  integer i;

  always @(*) begin
    if (rst_n && !init_q) begin
      for (i = 0; i < VCOUNT_N; i = i + 1) begin
        assert (vcount[i*COUNT_W+:COUNT_W] == jobs[i] && bcount[i*COUNT_W+:COUNT_W] == bwd_jobs[i]);
      end
      for (i = 0; i < EPOCH_COUNTERS; i = i + 1) begin
        assert (ecount[i*COUNT_W+:COUNT_W] == epoch_jobs[i]);
        assert (ecount[i*COUNT_W+:COUNT_W] <= NUM_TAGS);
      end
      for (i = 0; i < VCOUNT_N; i = i + 1) begin
        assert (!(ver_old[i] && ver_dead[i]));
        if (ver_old[i] || ver_dead[i]) begin
          assert (cur_slot[(i/VERSIONS)*VER_W+:VER_W] != i % VERSIONS);
        end
        if (ver_dead[i]) begin
          assert (jobs[i] == 0);
        end
      end
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        if (live_q[t] && (fwd_q[t] || bwd_q[t])) begin
          assert ((cur_slot[table_q[t]*VER_W+:VER_W] == version_q[t]) || ver_old[{table_q[t], version_q[t]}]);
          assert (!ver_dead[{table_q[t], version_q[t]}]);
        end
      end
      if (commit_apply) begin
        for (i = 0; i < NUM_TABLES; i = i + 1) begin
          if (captured[i]) begin
            assert (jobs[{i[TABLE_W-1:0], next_slot[i*VER_W+:VER_W]}] == 0);
            assert (next_slot[i*VER_W+:VER_W] != cur_slot[i*VER_W+:VER_W]);
          end
        end
        assert (epoch_jobs[epoch_new_slot] == 0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (commit_apply && captured[0] && ver_old[0] && live_q != 0);
    end
  end

endmodule
