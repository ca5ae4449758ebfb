// Backward expander walker: indices and weights of the current job into combining tokens.
module emb_bxp_walk (
    clk,
    rst_n,
    cur_slot,
    job_live,
    job_init,
    job_cut,
    job_done,
    job_nbags,
    job_idx64,
    job_weighted,
    job_mean,
    job_policy,
    job_rows,
    first_valid,
    first_pos,
    first_iaddr,
    first_waddr,
    next_live,
    next_nbags,
    ix_wr_en,
    wt_wr_en,
    wr_slot,
    wr_data,
    bq_valid,
    bq_head_slot,
    bq_head_bad,
    bq_head_n,
    bq_head_recip,
    ev_room,
    bags_sent,
    cut_drained,
    wk_pop,
    wk_step,
    wk_oob,
    wk_bag,
    wk_pos,
    wk_addr_init,
    wk_ibeat,
    wk_wbeat,
    job_ended,
    btk_valid,
    btk_ready,
    btk_bag,
    btk_pos,
    btk_row,
    btk_scale,
    btk_skip,
    btk_bag_last,
    btk_end,
    btk_cut
);

  `include "emb_defs.vh"

  localparam BADDR_W = ADDR_W - BEAT_SHIFT;
  localparam JOBS = 2;
  localparam IX_BEATS = 32;
  localparam WT_BEATS = 16;

  input wire clk;
  input wire rst_n;

  // CURRENT JOB
  input wire cur_slot;
  input wire job_live;
  input wire job_init;
  input wire job_cut;
  input wire job_done;
  input wire [BAG_W-1:0] job_nbags;
  input wire job_idx64;
  input wire job_weighted;
  input wire job_mean;
  input wire job_policy;
  input wire [ROWS_W-1:0] job_rows;
  input wire first_valid;  // offsets[0] read
  input wire [31:0] first_pos;
  input wire [ADDR_W-1:0] first_iaddr;
  input wire [ADDR_W-1:0] first_waddr;
  input wire next_live;
  input wire [BAG_W-1:0] next_nbags;

  // STREAM BUFFER WRITES
  input wire ix_wr_en;
  input wire wt_wr_en;
  input wire [5:0] wr_slot;
  input wire [DATA_W-1:0] wr_data;

  // BAG QUEUE HEAD
  input wire bq_valid;
  input wire bq_head_slot;
  input wire bq_head_bad;
  input wire [31:0] bq_head_n;
  input wire [31:0] bq_head_recip;

  // EXPANDER STATE
  input wire ev_room;
  input wire [BAG_W-1:0] bags_sent;  // bag items of the current job taken by emb_bwd
  input wire cut_drained;  // no bag item, burst or reciprocal of the current job left
  output wire wk_pop;
  output wire wk_step;
  output wire wk_oob;
  output reg [BAG_W-1:0] wk_bag;
  output reg [POS_W-1:0] wk_pos;
  output reg wk_addr_init;
  output wire [BADDR_W-1:0] wk_ibeat;
  output wire [BADDR_W-1:0] wk_wbeat;
  output reg job_ended;  // end token sent

  // TOKENS
  output reg btk_valid;
  input wire btk_ready;
  output reg [BAG_W-1:0] btk_bag;
  output reg [POS_W-1:0] btk_pos;
  output reg [31:0] btk_row;
  output reg [31:0] btk_scale;
  output reg btk_skip;
  output reg btk_bag_last;
  output reg btk_end;
  output reg btk_cut;

  // WALKER STATE
  reg [JOBS*IX_BEATS-1:0] ix_valid;
  reg [JOBS*WT_BEATS-1:0] wt_valid;
  reg wk_have;
  reg wk_rd_q;
  reg [31:0] wk_left;
  reg [31:0] wk_recip;
  reg [ADDR_W-1:0] wk_iaddr;
  reg [ADDR_W-1:0] wk_waddr;
  reg [BAG_W-1:0] bag_closed;
  reg fl_active;  // flush of bags that emb_bwd holds for a cut job
  reg [BAG_W-1:0] fl_left;
  reg [BEAT_SHIFT-1:2] wk_ilane_q;
  reg [BEAT_SHIFT-1:2] wk_wlane_q;
  wire [ADDR_W-1:0] job_isize = job_idx64 ? 48'd8 : 48'd4;

  assign wk_ibeat = wk_iaddr[ADDR_W-1:BEAT_SHIFT];
  assign wk_wbeat = wk_waddr[ADDR_W-1:BEAT_SHIFT];

  // INDEX AND WEIGHT BUFFERS
  // The walker keeps using the index and weight words while an out-of-range index waits for
  // room in the error queue, so these two RAMs hold their read word.
  wire wk_rd_en;
  wire [DATA_W-1:0] ix_rd_data;
  wire [DATA_W-1:0] wt_rd_data;

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (JOBS * IX_BEATS),
      .ADDR_W(6),
      .HOLD  (1)
  ) u_ix_ram (
      .clk    (clk),
      .wr_en  (ix_wr_en),
      .wr_addr(wr_slot),
      .wr_data(wr_data),
      .rd_en  (wk_rd_en),
      .rd_addr({cur_slot, wk_ibeat[4:0]}),
      .rd_data(ix_rd_data)
  );

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (JOBS * WT_BEATS),
      .ADDR_W(5),
      .HOLD  (1)
  ) u_wt_ram (
      .clk    (clk),
      .wr_en  (wt_wr_en),
      .wr_addr({wr_slot[5], wr_slot[3:0]}),
      .wr_data(wr_data),
      .rd_en  (wk_rd_en && job_weighted),
      .rd_addr({cur_slot, wk_wbeat[3:0]}),
      .rd_data(wt_rd_data)
  );

  // WALKER
  wire [5:0] wk_ivbeat = {cur_slot, wk_ibeat[4:0]};
  wire [4:0] wk_wvbeat = {cur_slot, wk_wbeat[3:0]};
  wire wk_beats_ready = ix_valid[wk_ivbeat] && (!job_weighted || wt_valid[wk_wvbeat]);
  wire btk_free = !btk_valid || btk_ready;
  wire wk_all_bags = (wk_bag == job_nbags);
  wire wk_go = wk_have && !wk_rd_q && !job_cut && wk_addr_init && wk_beats_ready && btk_free;
  wire [31:0] wk_lo = ix_rd_data[{wk_ilane_q[BEAT_SHIFT-1:2], 5'd0}+:32];
  wire [31:0] wk_hi = ix_rd_data[{wk_ilane_q[BEAT_SHIFT-1:3], 6'd32}+:32];
  wire [31:0] wk_weight = wt_rd_data[{wk_wlane_q[BEAT_SHIFT-1:2], 5'd0}+:32];
  wire wk_neg = job_idx64 ? wk_hi[31] : wk_lo[31];
  wire [ADDR_W-1:0] wk_iaddr_next = wk_iaddr + job_isize;
  wire [ADDR_W-1:0] wk_waddr_next = wk_waddr + 48'd4;

  assign wk_oob = wk_neg || (job_idx64 && (wk_hi != 32'd0)) || (wk_lo >= job_rows);
  assign wk_step = wk_rd_q && !job_cut && (!wk_oob || ev_room);
  assign wk_pop = job_live && !wk_have && !wk_rd_q && !job_cut && !wk_all_bags &&
                  bq_valid && (bq_head_slot == cur_slot) &&
                  (bq_head_bad ? ev_room : wk_addr_init);
  assign wk_rd_en = wk_go;

  // TOKEN REGISTER AND WALK
  wire end_go = job_live && !job_init && !job_ended && !btk_valid && !wk_rd_q && !fl_active &&
                ((!job_cut && wk_all_bags && !wk_have && wk_addr_init) ||
                 (job_cut && (bags_sent == bag_closed) && cut_drained));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_have      <= 1'b0;
      wk_rd_q      <= 1'b0;
      wk_left      <= 32'd0;
      wk_bag       <= {BAG_W{1'b0}};
      wk_pos       <= {POS_W{1'b0}};
      wk_recip     <= 32'd0;
      wk_iaddr     <= {ADDR_W{1'b0}};
      wk_waddr     <= {ADDR_W{1'b0}};
      wk_ilane_q   <= {(BEAT_SHIFT - 2) {1'b0}};
      wk_wlane_q   <= {(BEAT_SHIFT - 2) {1'b0}};
      wk_addr_init <= 1'b0;
      ix_valid     <= {(JOBS * IX_BEATS) {1'b0}};
      wt_valid     <= {(JOBS * WT_BEATS) {1'b0}};
      btk_valid    <= 1'b0;
      btk_bag      <= {BAG_W{1'b0}};
      btk_pos      <= {POS_W{1'b0}};
      btk_row      <= 32'd0;
      btk_scale    <= 32'd0;
      btk_skip     <= 1'b0;
      btk_bag_last <= 1'b0;
      btk_end      <= 1'b0;
      btk_cut      <= 1'b0;
      bag_closed   <= {BAG_W{1'b0}};
      fl_active    <= 1'b0;
      fl_left      <= {BAG_W{1'b0}};
      job_ended    <= 1'b0;
    end else begin
      // finished job's half first, as for the offsets
      if (job_done) begin
        ix_valid <= ix_valid & (cur_slot ? {{IX_BEATS{1'b0}}, {IX_BEATS{1'b1}}} :
                                           {{IX_BEATS{1'b1}}, {IX_BEATS{1'b0}}});
        wt_valid <= wt_valid & (cur_slot ? {{WT_BEATS{1'b0}}, {WT_BEATS{1'b1}}} :
                                           {{WT_BEATS{1'b1}}, {WT_BEATS{1'b0}}});
      end
      if (ix_wr_en) begin
        ix_valid[wr_slot] <= 1'b1;
      end
      if (wt_wr_en) begin
        wt_valid[{wr_slot[5], wr_slot[3:0]}] <= 1'b1;
      end
      if (btk_valid && btk_ready) begin
        btk_valid <= 1'b0;
        if (btk_bag_last) begin
          bag_closed <= bag_closed + 1'b1;
        end
        if (btk_end) begin
          job_ended <= 1'b1;
        end
      end

      // addresses of the first index, once offsets[0] is known
      if (!wk_addr_init && job_live && first_valid && !job_init) begin
        wk_addr_init <= 1'b1;
        wk_iaddr     <= first_iaddr;
        wk_waddr     <= first_waddr;
        wk_pos       <= first_pos;
      end

      // next bag
      if (wk_pop) begin
        if (!bq_head_bad) begin
          if (bq_head_n == 32'd0) begin
            wk_bag <= wk_bag + 1'b1;
          end else begin
            wk_have  <= 1'b1;
            wk_left  <= bq_head_n;
            wk_recip <= bq_head_recip;
          end
        end
      end

      // index read
      if (wk_go) begin
        wk_rd_q    <= 1'b1;
        wk_ilane_q <= wk_iaddr[BEAT_SHIFT-1:2];
        wk_wlane_q <= wk_waddr[BEAT_SHIFT-1:2];
      end
      if (wk_rd_q && job_cut) begin
        wk_rd_q <= 1'b0;
      end
      if (wk_step) begin
        wk_rd_q  <= 1'b0;
        wk_pos   <= wk_pos + 1'b1;
        wk_left  <= wk_left - 32'd1;
        wk_iaddr <= wk_iaddr_next;
        wk_waddr <= wk_waddr_next;
        if (wk_iaddr_next[ADDR_W-1:BEAT_SHIFT] != wk_ibeat) begin
          ix_valid[wk_ivbeat] <= 1'b0;
        end
        if (job_weighted && (wk_waddr_next[ADDR_W-1:BEAT_SHIFT] != wk_wbeat)) begin
          wt_valid[wk_wvbeat] <= 1'b0;
        end
        if ((wk_left == 32'd1) && !(wk_oob && (job_policy == POLICY_FAULT))) begin
          wk_have <= 1'b0;
          wk_bag  <= wk_bag + 1'b1;
        end
        if (!wk_oob || (job_policy == POLICY_ZERO)) begin
          btk_valid    <= 1'b1;
          btk_bag      <= wk_bag;
          btk_pos      <= wk_pos;
          btk_row      <= wk_lo;
          btk_scale    <= job_weighted ? wk_weight : job_mean ? wk_recip : BWD_SCALE_ONE;
          btk_skip     <= wk_oob;
          btk_bag_last <= (wk_left == 32'd1);
          btk_end      <= 1'b0;
          btk_cut      <= 1'b0;
        end
      end

      // bags that emb_bwd holds for a cut job are closed by skip tokens
      if (job_live && job_cut && !fl_active && !wk_rd_q && !job_ended &&
          (fl_left == {BAG_W{1'b0}}) &&
          (bags_sent != bag_closed) && !btk_valid) begin
        fl_active <= 1'b1;
        fl_left   <= bags_sent - bag_closed;
      end
      if (fl_active && btk_free) begin
        btk_valid    <= 1'b1;
        btk_skip     <= 1'b1;
        btk_bag_last <= 1'b1;
        btk_end      <= 1'b0;
        btk_cut      <= 1'b0;
        fl_left      <= fl_left - 1'b1;
        if (fl_left == {{(BAG_W - 1) {1'b0}}, 1'b1}) begin
          fl_active <= 1'b0;
        end
      end

      // job end marker
      if (end_go) begin
        btk_valid    <= 1'b1;
        btk_skip     <= 1'b0;
        btk_bag_last <= 1'b0;
        btk_end      <= 1'b1;
        btk_cut      <= job_cut;
      end

      // a job dispatched while none is live starts here
      if (job_init) begin
        wk_have      <= 1'b0;
        wk_bag       <= {BAG_W{1'b0}};
        wk_addr_init <= (job_nbags == {BAG_W{1'b0}});
        bag_closed   <= {BAG_W{1'b0}};
      end

      // job end, and the next job takes the walker
      if (job_done) begin
        job_ended    <= 1'b0;
        wk_have      <= 1'b0;
        wk_bag       <= {BAG_W{1'b0}};
        bag_closed   <= {BAG_W{1'b0}};
        wk_addr_init <= next_live && (next_nbags == {BAG_W{1'b0}});
      end
    end
  end

endmodule
