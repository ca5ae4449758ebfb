// Offset beat buffer and in-order offset reader feeding the bag queue.
module emb_idx_offs (
    clk,
    rst_n,
    dsp_fire,
    dsp_ctx,
    job_live,
    job_cut,
    job_nbags,
    job_off_base,
    job_idx64,
    job_of_done,
    job_er_done,
    off_end_slot,
    off_commit_ptr,
    off_wr_en,
    off_wr_slot,
    off_wr_data,
    off_rd_ptr,
    off_stop,
    o0_valid,
    o0_value,
    lim_k,
    lim_final,
    er_done_pulse,
    er_done_ctx,
    bagq_valid,
    bagq_data,
    bagq_pop
);

  `include "emb_defs.vh"

  localparam OFF_BEATS = 32;
  localparam LANE32_W = BEAT_SHIFT - 2;
  localparam BAGQ_W = 35;

  input wire clk;
  input wire rst_n;
  input wire dsp_fire;
  input wire [IDX_JOB_W-1:0] dsp_ctx;
  input wire [IDX_JOBS-1:0] job_live;
  input wire [IDX_JOBS-1:0] job_cut;
  input wire [IDX_JOBS*BAG_W-1:0] job_nbags;
  input wire [IDX_JOBS*ADDR_W-1:0] job_off_base;
  input wire [IDX_JOBS-1:0] job_idx64;
  input wire [IDX_JOBS-1:0] job_of_done;
  input wire [IDX_JOBS-1:0] job_er_done;
  input wire [IDX_JOBS*6-1:0] off_end_slot;
  input wire [5:0] off_commit_ptr;
  input wire off_wr_en;
  input wire [4:0] off_wr_slot;
  input wire [DATA_W-1:0] off_wr_data;
  output reg [5:0] off_rd_ptr;
  output reg [IDX_JOBS-1:0] off_stop;
  output reg [IDX_JOBS-1:0] o0_valid;
  output reg [IDX_JOBS*32-1:0] o0_value;
  output reg [IDX_JOBS*32-1:0] lim_k;
  output reg [IDX_JOBS-1:0] lim_final;
  output reg er_done_pulse;
  output reg [IDX_JOB_W-1:0] er_done_ctx;
  output wire bagq_valid;
  output wire [BAGQ_W-1:0] bagq_data;
  input wire bagq_pop;

  // OFFSET BEAT RAM
  // The RAM reads the beat at the read pointer in every cycle, and the reader takes it only
  // after a read it asked for. The macro read enables then carry none of the reader's logic.
  reg               ram_rd_en;
  wire [DATA_W-1:0] ram_rd_data;

  emb_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (OFF_BEATS),
      .ADDR_W(5)
  ) u_off_ram (
      .clk    (clk),
      .wr_en  (off_wr_en),
      .wr_addr(off_wr_slot),
      .wr_data(off_wr_data),
      .rd_en  (1'b1),
      .rd_addr(off_rd_ptr[4:0]),
      .rd_data(ram_rd_data)
  );

  // READER STATE
  reg [IDX_JOB_W-1:0] er_ctx;
  localparam ER_IDLE = 3'd0;
  localparam ER_PREP = 3'd1;
  localparam ER_SIZE = 3'd2;
  localparam ER_RUN = 3'd3;
  localparam ER_TERM = 3'd4;
  localparam ER_SKIP = 3'd5;

  reg [2:0] er_state;
  reg [32:0] er_pos;  // offset element number
  reg [LANE32_W-1:0] er_lane;
  reg [31:0] er_prev;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat number of the last byte is used.
  reg [ADDR_W-1:0] er_last_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] er_beats;  // beats of the job not yet read from the RAM
  reg er_rd_q;  // RAM read in flight

  // two-beat prefetch buffer
  reg [DATA_W-1:0] bb_data0;
  reg [DATA_W-1:0] bb_data1;
  reg [1:0] bb_count;

  wire [BAG_W-1:0] er_nbags = job_nbags[er_ctx*BAG_W+:BAG_W];
  wire [ADDR_W-1:0] er_base = job_off_base[er_ctx*ADDR_W+:ADDR_W];
  wire er_i64 = job_idx64[er_ctx];
  wire er_cut = job_cut[er_ctx];
  wire [        35:0] er_bytes = er_i64 ? {({1'b0, er_nbags} + 33'd1), 3'b000} :
      {1'b0, ({1'b0, er_nbags} + 33'd1), 2'b00};

  // ELEMENT EXTRACTION
  wire [31:0] el_lo32 = bb_data0[{er_lane, 5'd0}+:32];
  wire [63:0] el_v64 = bb_data0[{er_lane[LANE32_W-2:0], 6'd0}+:64];
  wire [31:0] el_value = er_i64 ? el_v64[31:0] : el_lo32;
  wire el_range_bad = er_i64 ? (|el_v64[63:32]) : el_lo32[31];
  wire el_bad = el_range_bad || ((er_pos != 33'd0) && (el_value < er_prev));
  wire el_last = (er_pos == {1'b0, er_nbags}) || el_bad;
  wire [LANE32_W-1:0] el_lane_max = er_i64 ? {1'b0, {(LANE32_W - 1) {1'b1}}} : {LANE32_W{1'b1}};
  wire bagq_in_ready;
  wire el_take = (er_state == ER_RUN) && !er_cut && (bb_count != 2'd0) && bagq_in_ready;
  wire term_take = (er_state == ER_TERM) && bagq_in_ready;
  wire bb_pop = el_take && (el_last || (er_lane == el_lane_max));
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue space is checked through in_ready.
  wire [5:0] bagq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  emb_fifo #(
      .WIDTH (BAGQ_W),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_bagq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (el_take || term_take),
      .in_ready (bagq_in_ready),
      .in_data  (term_take ? {3'b101, 32'd0} : {1'b0, el_bad, el_last, el_value}),
      .out_valid(bagq_valid),
      .out_ready(bagq_pop),
      .out_data (bagq_data),
      .level    (bagq_level)
  );

  // the commit pointer may already be past the job's last beat
  wire [5:0] skip_need = off_end_slot[er_ctx*6+:6] - off_rd_ptr;
  wire [5:0] skip_have = off_commit_ptr - off_rd_ptr;
  wire       skip_reached = (skip_need <= skip_have);

  // prefetch read
  always @(*) begin
    ram_rd_en = (er_state == ER_RUN) && !er_cut && (er_beats != 32'd0) &&
        (off_rd_ptr != off_commit_ptr) &&
        (({1'b0, bb_count} + {1'b0, er_rd_q} - {1'b0, bb_pop}) < 3'd2);
  end

  // PREFETCH BUFFER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bb_count <= 2'd0;
    end else begin
      if ((er_state == ER_SKIP) || (er_state == ER_IDLE)) begin
        bb_count <= 2'd0;
      end else begin
        bb_count <= bb_count + {1'b0, er_rd_q} - {1'b0, bb_pop};
      end
    end
  end

  always @(posedge clk) begin
    if (bb_pop) begin
      bb_data0 <= (bb_count == 2'd2) ? bb_data1 : ram_rd_data;
    end else if (er_rd_q && (bb_count == 2'd0)) begin
      bb_data0 <= ram_rd_data;
    end
    if (er_rd_q && ((bb_count == 2'd2) || ((bb_count == 2'd1) && !bb_pop))) begin
      bb_data1 <= ram_rd_data;
    end
  end

  // READER SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_state      <= ER_IDLE;
      er_ctx        <= {IDX_JOB_W{1'b0}};
      er_pos        <= 33'd0;
      er_lane       <= {LANE32_W{1'b0}};
      er_prev       <= 32'd0;
      er_last_byte  <= {ADDR_W{1'b0}};
      er_beats      <= 32'd0;
      er_rd_q       <= 1'b0;
      off_rd_ptr    <= 6'd0;
      off_stop      <= {IDX_JOBS{1'b0}};
      o0_valid      <= {IDX_JOBS{1'b0}};
      o0_value      <= {(IDX_JOBS * 32) {1'b0}};
      lim_k         <= {(IDX_JOBS * 32) {1'b0}};
      lim_final     <= {IDX_JOBS{1'b0}};
      er_done_pulse <= 1'b0;
      er_done_ctx   <= {IDX_JOB_W{1'b0}};
    end else begin
      er_done_pulse <= 1'b0;
      er_rd_q       <= ram_rd_en;
      if (ram_rd_en) begin
        off_rd_ptr <= off_rd_ptr + 6'd1;
        er_beats   <= er_beats - 32'd1;
      end

      if (el_take) begin
        er_pos  <= er_pos + 33'd1;
        er_prev <= el_value;
        er_lane <= bb_pop ? {LANE32_W{1'b0}} : er_lane + {{(LANE32_W - 1) {1'b0}}, 1'b1};
        if (!el_bad) begin
          lim_k[er_ctx*32+:32] <= el_value;
          if (er_pos == 33'd0) begin
            o0_valid[er_ctx]        <= 1'b1;
            o0_value[er_ctx*32+:32] <= el_value;
          end
        end
        if (el_last) lim_final[er_ctx] <= 1'b1;
        if (el_bad) off_stop[er_ctx] <= 1'b1;
      end

      case (er_state)
        ER_IDLE: begin
          if (job_live[er_ctx] && !job_er_done[er_ctx] && !er_done_pulse) begin
            if (er_nbags == {BAG_W{1'b0}}) begin
              er_done_pulse     <= 1'b1;
              er_done_ctx       <= er_ctx;
              lim_final[er_ctx] <= 1'b1;
              er_ctx            <= er_ctx + 1'b1;
            end else if (er_cut) begin
              er_state <= ER_TERM;
            end else begin
              er_pos <= 33'd0;
              er_lane <= er_i64 ? {1'b0, er_base[BEAT_SHIFT-1:3]} : er_base[BEAT_SHIFT-1:2];
              er_last_byte <= er_base + {{(ADDR_W - 36) {1'b0}}, er_bytes} - {{(ADDR_W - 1) {1'b0}}, 1'b1};
              er_state <= ER_PREP;
            end
          end
        end
        ER_PREP: begin
          er_beats <= er_last_byte[BEAT_SHIFT+:32] - er_base[BEAT_SHIFT+:32] + 32'd1;
          er_state <= ER_SIZE;
        end
        ER_SIZE: begin
          er_state <= ER_RUN;
        end
        ER_RUN: begin
          if (er_cut) begin
            er_state <= ER_TERM;
          end else if (el_take && el_last) begin
            if (el_bad) begin
              er_state <= ER_SKIP;
            end else begin
              er_done_pulse <= 1'b1;
              er_done_ctx   <= er_ctx;
              er_ctx        <= er_ctx + 1'b1;
              er_state      <= ER_IDLE;
            end
          end
        end
        ER_TERM: begin
          if (term_take) begin
            lim_final[er_ctx] <= 1'b1;
            er_state          <= ER_SKIP;
          end
        end
        default: begin
          // skip the job's remaining beats once all of them have returned
          if (job_of_done[er_ctx] && !er_rd_q && skip_reached) begin
            off_rd_ptr    <= off_end_slot[er_ctx*6+:6];
            er_done_pulse <= 1'b1;
            er_done_ctx   <= er_ctx;
            er_ctx        <= er_ctx + 1'b1;
            er_state      <= ER_IDLE;
          end
        end
      endcase

      // a new job in a context clears its stream state
      if (dsp_fire) begin
        o0_valid[dsp_ctx] <= 1'b0;
        lim_final[dsp_ctx] <= 1'b0;
        off_stop[dsp_ctx] <= 1'b0;
        lim_k[dsp_ctx*32+:32] <= 32'd0;
      end
    end
  end

endmodule
