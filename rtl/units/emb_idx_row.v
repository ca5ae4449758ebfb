// Bounds check and row address per lane, then a row queue, piece split and request register per slice.
module emb_idx_row (
    clk,
    rst_n,
    s0_valid,
    s0_kind,
    s0_entry,
    s0_k,
    s0_first,
    s0_last,
    s0_ctx,
    s0_slice,
    buf_rd_idx,
    buf_rd_wgt,
    job_rows,
    job_tbase,
    job_units,
    job_shift,
    job_small,
    job_row_bytes,
    job_row_beats,
    job_policy,
    job_weighted,
    job_cut,
    job_abort,
    ent_slot,
    ent_bag,
    ent_len,
    ent_out_addr,
    ent_sent,
    ent_ended,
    row_credit,
    ld_valid,
    ld_entry,
    ld_last,
    cl_valid,
    cl_entry,
    pop_valid,
    pop_ctx,
    reg_ctx_busy,
    ix_req,
    ix_fault,
    ix_bag,
    ix_pos,
    ix_ctx,
    ix_grant,
    o_valid,
    o_ctx,
    sreq_ready,
    sreq_kind,
    sreq_addr,
    sreq_beats,
    sreq_row_last,
    sreq_row_beats,
    sreq_slot,
    sreq_bag_first,
    sreq_bag_last,
    sreq_weight,
    sreq_pos,
    sreq_flags,
    sreq_bag,
    sreq_bag_len,
    sreq_out_addr
);

  `include "emb_defs.vh"

  localparam ENTRIES = IDX_BAGS;
  localparam ENTRY_W = IDX_BAG_W;
  localparam LANES_I = IDX_LANES;
  localparam JOBS = IDX_JOBS;
  localparam JOB_W = IDX_JOB_W;
  localparam S0_ELEM = 2'd0;
  localparam S0_EMPTY = 2'd1;
  localparam S0_CLOSE = 2'd2;
  localparam RK_ROW = 3'd0;
  localparam RK_ZERO = 3'd1;
  localparam RK_FAULT = 3'd2;
  localparam RK_EMPTY = 3'd3;
  localparam RK_CLOSE = 3'd4;
  localparam ROWQ_DEPTH = 8;
  localparam ROWQ_W = 3 + ENTRY_W + 32 + 2 + 32 + ADDR_W + JOB_W;
  localparam FP32_ONE = 32'h3F80_0000;

  input wire clk;
  input wire rst_n;
  input wire [LANES_I-1:0] s0_valid;
  input wire [LANES_I*2-1:0] s0_kind;
  input wire [LANES_I*ENTRY_W-1:0] s0_entry;
  input wire [LANES_I*32-1:0] s0_k;
  input wire [LANES_I-1:0] s0_first;
  input wire [LANES_I-1:0] s0_last;
  input wire [LANES_I*JOB_W-1:0] s0_ctx;
  input wire [LANES_I*PORT_W-1:0] s0_slice;
  input wire [LANES_I*33-1:0] buf_rd_idx;
  input wire [LANES_I*32-1:0] buf_rd_wgt;
  input wire [JOBS*ROWS_W-1:0] job_rows;
  input wire [JOBS*ADDR_W-1:0] job_tbase;
  input wire [JOBS*14-1:0] job_units;
  input wire [JOBS*3-1:0] job_shift;
  input wire [JOBS-1:0] job_small;
  input wire [JOBS*13-1:0] job_row_bytes;
  input wire [JOBS*ROW_BEATS_W-1:0] job_row_beats;
  input wire [JOBS-1:0] job_policy;
  input wire [JOBS-1:0] job_weighted;
  input wire [JOBS-1:0] job_cut;
  input wire [JOBS-1:0] job_abort;
  input wire [ENTRIES*BAG_SLOT_W-1:0] ent_slot;
  input wire [ENTRIES*BAG_W-1:0] ent_bag;
  input wire [ENTRIES*BAG_W-1:0] ent_len;
  input wire [ENTRIES*OUT_ADDR_W-1:0] ent_out_addr;
  input wire [ENTRIES-1:0] ent_sent;
  input wire [ENTRIES-1:0] ent_ended;
  output reg [NUM_PORTS-1:0] row_credit;
  output wire [NUM_PORTS-1:0] ld_valid;
  output wire [NUM_PORTS*ENTRY_W-1:0] ld_entry;
  output wire [NUM_PORTS-1:0] ld_last;
  output wire [NUM_PORTS-1:0] cl_valid;
  output wire [NUM_PORTS*ENTRY_W-1:0] cl_entry;
  output wire [NUM_PORTS-1:0] pop_valid;
  output wire [NUM_PORTS*JOB_W-1:0] pop_ctx;
  output reg [JOBS-1:0] reg_ctx_busy;
  output wire ix_req;
  output reg ix_fault;
  output reg [BAG_W-1:0] ix_bag;
  output reg [POS_W-1:0] ix_pos;
  output reg [JOB_W-1:0] ix_ctx;
  input wire ix_grant;
  output wire [NUM_PORTS-1:0] o_valid;
  output wire [NUM_PORTS*JOB_W-1:0] o_ctx;
  input wire [NUM_PORTS-1:0] sreq_ready;
  output wire [NUM_PORTS*KIND_W-1:0] sreq_kind;
  output wire [NUM_PORTS*ADDR_W-1:0] sreq_addr;
  output wire [NUM_PORTS*PIECE_BEATS_W-1:0] sreq_beats;
  output wire [NUM_PORTS-1:0] sreq_row_last;
  output wire [NUM_PORTS*ROW_BEATS_W-1:0] sreq_row_beats;
  output wire [NUM_PORTS*BAG_SLOT_W-1:0] sreq_slot;
  output wire [NUM_PORTS-1:0] sreq_bag_first;
  output wire [NUM_PORTS-1:0] sreq_bag_last;
  output wire [NUM_PORTS*32-1:0] sreq_weight;
  output wire [NUM_PORTS*POS_W-1:0] sreq_pos;
  output wire [NUM_PORTS*BFLAG_W-1:0] sreq_flags;
  output wire [NUM_PORTS*BAG_W-1:0] sreq_bag;
  output wire [NUM_PORTS*BAG_W-1:0] sreq_bag_len;
  output wire [NUM_PORTS*OUT_ADDR_W-1:0] sreq_out_addr;

  integer s;

  /* verilator lint_off UNUSEDSIGNAL */
  // The issue credit keeps every row queue from filling, and the bound checker asserts it.
  wire [NUM_PORTS-1:0] rowq_push;
  wire [NUM_PORTS-1:0] rowq_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // LANE PIPELINES
  reg [LANES_I-1:0] ln_valid;
  reg [LANES_I*PORT_W-1:0] ln_slice;
  reg [LANES_I*ROWQ_W-1:0] ln_data;
  reg [NUM_PORTS-1:0] stage_slice_r[0:LANES_I-1];
  reg [NUM_PORTS-1:0] stage_slice_a[0:LANES_I-1];
  reg [NUM_PORTS-1:0] stage_slice_b[0:LANES_I-1];

  genvar lane;
  generate
    for (lane = 0; lane < IDX_LANES; lane = lane + 1) begin : g_lane
      // STAGE R, BUFFER READ
      // Built with two lanes only, where the stream buffer registers the read request.
      wire               r_valid;
      wire [        1:0] r_kind;
      wire [ENTRY_W-1:0] r_entry;
      wire [       31:0] r_k;
      wire               r_first;
      wire               r_last;
      wire [  JOB_W-1:0] r_ctx;
      wire [ PORT_W-1:0] r_slice;

      if (LANES_I > 1) begin : g_stage_r
        reg               q_valid;
        reg [        1:0] q_kind;
        reg [ENTRY_W-1:0] q_entry;
        reg [       31:0] q_k;
        reg               q_first;
        reg               q_last;
        reg [  JOB_W-1:0] q_ctx;
        reg [ PORT_W-1:0] q_slice;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            q_valid <= 1'b0;
            q_kind  <= 2'd0;
            q_entry <= {ENTRY_W{1'b0}};
            q_k     <= 32'd0;
            q_first <= 1'b0;
            q_last  <= 1'b0;
            q_ctx   <= {JOB_W{1'b0}};
            q_slice <= {PORT_W{1'b0}};
          end else begin
            q_valid <= s0_valid[lane];
            if (s0_valid[lane]) begin
              q_kind  <= s0_kind[lane*2+:2];
              q_entry <= s0_entry[lane*ENTRY_W+:ENTRY_W];
              q_k     <= s0_k[lane*32+:32];
              q_first <= s0_first[lane];
              q_last  <= s0_last[lane];
              q_ctx   <= s0_ctx[lane*JOB_W+:JOB_W];
              q_slice <= s0_slice[lane*PORT_W+:PORT_W];
            end
          end
        end

        assign r_valid = q_valid;
        assign r_kind  = q_kind;
        assign r_entry = q_entry;
        assign r_k     = q_k;
        assign r_first = q_first;
        assign r_last  = q_last;
        assign r_ctx   = q_ctx;
        assign r_slice = q_slice;
      end else begin : g_stage_s0
        assign r_valid = s0_valid[lane];
        assign r_kind  = s0_kind[lane*2+:2];
        assign r_entry = s0_entry[lane*ENTRY_W+:ENTRY_W];
        assign r_k     = s0_k[lane*32+:32];
        assign r_first = s0_first[lane];
        assign r_last  = s0_last[lane];
        assign r_ctx   = s0_ctx[lane*JOB_W+:JOB_W];
        assign r_slice = s0_slice[lane*PORT_W+:PORT_W];
      end

      // STAGE A, BUFFER OUTPUT, BOUNDS CHECK AND PARTIAL PRODUCTS
      // The checks and products work on the buffer output directly, so no register sits
      // between the read and the multiplier.
      reg                a_valid;
      reg  [        1:0] a_kind;
      reg  [ENTRY_W-1:0] a_entry;
      reg  [       31:0] a_k;
      reg                a_first;
      reg                a_last;
      reg  [  JOB_W-1:0] a_ctx;
      reg  [ PORT_W-1:0] a_slice;

      // STAGE B, ROW ADDRESS
      reg                b_valid;
      reg  [        2:0] b_kind;
      reg  [ENTRY_W-1:0] b_entry;
      reg  [       31:0] b_k;
      reg                b_first;
      reg                b_last;
      reg  [  JOB_W-1:0] b_ctx;
      reg  [ PORT_W-1:0] b_slice;
      reg  [       31:0] b_wgt;
      reg  [       29:0] b_prod_lo;
      reg  [       29:0] b_prod_hi;

      wire               a_elem = (a_kind == S0_ELEM);
      wire [       32:0] a_idx = a_elem ? buf_rd_idx[lane*33+:33] : 33'd0;
      wire [       13:0] a_units = job_units[a_ctx*14+:14];
      wire               a_oor = a_idx[32] || (a_idx[31:0] >= job_rows[a_ctx*ROWS_W+:ROWS_W]);
      wire [       29:0] a_prod_lo = a_idx[15:0] * a_units;
      wire [       29:0] a_prod_hi = a_idx[31:16] * a_units;
      reg  [        2:0] a_rkind;

      always @(*) begin
        case (a_kind)
          S0_EMPTY: a_rkind = RK_EMPTY;
          S0_CLOSE: a_rkind = RK_CLOSE;
          default:
          a_rkind = !a_oor ? RK_ROW : (job_policy[a_ctx] == POLICY_FAULT) ? RK_FAULT : RK_ZERO;
        endcase
      end

      // three-operand add: base + low product + high product shifted by 16
      wire [       2:0] b_shift = job_shift[b_ctx*3+:3];
      wire [ADDR_W-1:0] b_off_lo = {{(ADDR_W - 30) {1'b0}}, b_prod_lo} << b_shift;
      wire [ADDR_W-1:0] b_off_hi = {{(ADDR_W - 46) {1'b0}}, b_prod_hi, 16'd0} << b_shift;
      wire [ADDR_W-1:0] b_addr = job_tbase[b_ctx*ADDR_W+:ADDR_W] + b_off_lo + b_off_hi;

      always @(*) begin
        ln_valid[lane] = b_valid;
        ln_slice[lane*PORT_W+:PORT_W] = b_slice;
        ln_data[lane*ROWQ_W+:ROWQ_W] = {
          b_kind, b_entry, b_k, b_first, b_last, b_wgt, b_addr, b_ctx
        };
        stage_slice_r[lane] = ((LANES_I > 1) && r_valid) ? ({{(NUM_PORTS - 1) {1'b0}}, 1'b1} << r_slice) : {NUM_PORTS{1'b0}};
        stage_slice_a[lane] = a_valid ? ({{(NUM_PORTS - 1) {1'b0}}, 1'b1} << a_slice) : {NUM_PORTS{1'b0}};
        stage_slice_b[lane] = b_valid ? ({{(NUM_PORTS - 1) {1'b0}}, 1'b1} << b_slice) : {NUM_PORTS{1'b0}};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          a_valid   <= 1'b0;
          a_kind    <= 2'd0;
          a_entry   <= {ENTRY_W{1'b0}};
          a_k       <= 32'd0;
          a_first   <= 1'b0;
          a_last    <= 1'b0;
          a_ctx     <= {JOB_W{1'b0}};
          a_slice   <= {PORT_W{1'b0}};
          b_valid   <= 1'b0;
          b_kind    <= 3'd0;
          b_entry   <= {ENTRY_W{1'b0}};
          b_k       <= 32'd0;
          b_first   <= 1'b0;
          b_last    <= 1'b0;
          b_ctx     <= {JOB_W{1'b0}};
          b_slice   <= {PORT_W{1'b0}};
          b_wgt     <= 32'd0;
          b_prod_lo <= 30'd0;
          b_prod_hi <= 30'd0;
        end else begin
          a_valid <= r_valid;
          if (r_valid) begin
            a_kind  <= r_kind;
            a_entry <= r_entry;
            a_k     <= r_k;
            a_first <= r_first;
            a_last  <= r_last;
            a_ctx   <= r_ctx;
            a_slice <= r_slice;
          end

          b_valid <= a_valid;
          if (a_valid) begin
            b_kind    <= a_rkind;
            b_entry   <= a_entry;
            b_k       <= a_k;
            b_first   <= a_first;
            b_last    <= a_last;
            b_ctx     <= a_ctx;
            b_slice   <= a_slice;
            b_wgt     <= (a_elem && job_weighted[a_ctx]) ? buf_rd_wgt[lane*32+:32] : FP32_ONE;
            b_prod_lo <= a_prod_lo;
            b_prod_hi <= a_prod_hi;
          end
        end
      end
    end
  endgenerate

  // EVENT ARBITRATION OVER THE SLICES
  wire [NUM_PORTS-1:0] ix_req_s;
  wire [NUM_PORTS-1:0] ix_fault_s;
  wire [NUM_PORTS*BAG_W-1:0] ix_bag_s;
  wire [NUM_PORTS*POS_W-1:0] ix_pos_s;
  wire [NUM_PORTS*JOB_W-1:0] ix_ctx_s;
  wire [NUM_PORTS-1:0] ix_gnt;

  generate
    if (NUM_PORTS > 1) begin : g_ix_arb
      emb_rr_arb #(
          .N(NUM_PORTS)
      ) u_ix_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (ix_req_s),
          .take (ix_grant),
          .grant(ix_gnt)
      );
    end else begin : g_ix_one
      assign ix_gnt = ix_req_s;
    end
  endgenerate

  assign ix_req = |ix_req_s;

  always @(*) begin
    ix_fault = 1'b0;
    ix_bag   = {BAG_W{1'b0}};
    ix_pos   = {POS_W{1'b0}};
    ix_ctx   = {JOB_W{1'b0}};
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      if (ix_gnt[s]) begin
        ix_fault = ix_fault_s[s];
        ix_bag   = ix_bag_s[s*BAG_W+:BAG_W];
        ix_pos   = ix_pos_s[s*POS_W+:POS_W];
        ix_ctx   = ix_ctx_s[s*JOB_W+:JOB_W];
      end
    end
  end

  // REQUEST REGISTER OCCUPANCY PER JOB
  always @(*) begin
    reg_ctx_busy = {JOBS{1'b0}};
    for (s = 0; s < NUM_PORTS; s = s + 1) begin
      if (o_valid[s]) reg_ctx_busy[o_ctx[s*JOB_W+:JOB_W]] = 1'b1;
    end
  end

  // SLICES
  genvar slice;
  generate
    for (slice = 0; slice < NUM_PORTS; slice = slice + 1) begin : g_slice
      // ROW QUEUE
      reg                  q_in_valid;
      reg     [ROWQ_W-1:0] q_in_data;
      reg     [       3:0] q_inflight;
      wire                 rq_in_ready;
      wire                 fq_valid;
      wire    [ROWQ_W-1:0] fq_data;
      wire    [       3:0] rq_level;
      reg                  rq_pop;
      integer              m;

      always @(*) begin
        q_in_valid = 1'b0;
        q_in_data  = {ROWQ_W{1'b0}};
        q_inflight = 4'd0;
        for (m = 0; m < LANES_I; m = m + 1) begin
          if (ln_valid[m] && (ln_slice[m*PORT_W+:PORT_W] == slice)) begin
            q_in_valid = 1'b1;
            q_in_data  = ln_data[m*ROWQ_W+:ROWQ_W];
          end
          q_inflight = q_inflight + {3'd0, stage_slice_r[m][slice]} +
              {3'd0, stage_slice_a[m][slice]} + {3'd0, stage_slice_b[m][slice]};
        end
        row_credit[slice] = ({1'b0, rq_level} + {1'b0, q_inflight}) < ROWQ_DEPTH[4:0];
      end

      // An empty queue passes the arriving row straight to the splitter, and the row is
      // written to the queue only if the splitter does not finish with it in that cycle.
      wire q_bypass = !fq_valid && q_in_valid;
      wire rq_valid = fq_valid || q_in_valid;
      wire [ROWQ_W-1:0] rq_data = fq_valid ? fq_data : q_in_data;

      emb_fifo #(
          .WIDTH (ROWQ_W),
          .DEPTH (ROWQ_DEPTH),
          .ADDR_W(3)
      ) u_rowq (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (q_in_valid && !(q_bypass && rq_pop)),
          .in_ready (rq_in_ready),
          .in_data  (q_in_data),
          .out_valid(fq_valid),
          .out_ready(rq_pop && fq_valid),
          .out_data (fq_data),
          .level    (rq_level)
      );

      assign rowq_push[slice] = q_in_valid && !(q_bypass && rq_pop);
      assign rowq_room[slice] = rq_in_ready;


      wire [2:0] h_kind = rq_data[ROWQ_W-1-:3];
      wire [ENTRY_W-1:0] h_entry = rq_data[ROWQ_W-4-:ENTRY_W];
      wire [31:0] h_k = rq_data[JOB_W+ADDR_W+32+2+:32];
      wire h_first = rq_data[JOB_W+ADDR_W+32+1];
      wire h_last = rq_data[JOB_W+ADDR_W+32];
      wire [31:0] h_wgt = rq_data[JOB_W+ADDR_W+:32];
      wire [ADDR_W-1:0] h_addr = rq_data[JOB_W+:ADDR_W];
      wire [JOB_W-1:0] h_ctx = rq_data[JOB_W-1:0];
      wire h_small = job_small[h_ctx];
      wire h_cut = job_cut[h_ctx];

      // PIECE SPLIT AT LINE BOUNDARIES
      // Every piece but the last ends at a line boundary, so the next piece starts on the next
      // line and its address needs no adder after the piece size.
      reg pc_active;  // a row is part way through its pieces
      reg [ADDR_W-1:0] pc_addr;
      reg [12:0] pc_rem;
      reg o_valid_q;
      reg [JOB_W-1:0] o_ctx_q;

      wire [ADDR_W-1:0] cur_addr = pc_active ? pc_addr : h_addr;
      wire [12:0] cur_rem = pc_active ? pc_rem : job_row_bytes[h_ctx*13+:13];
      wire [8:0] line_room = 9'd256 - {1'b0, cur_addr[7:0]};
      wire piece_last = h_small || (cur_rem <= {4'd0, line_room});
      wire [12:0] piece_bytes = piece_last ? cur_rem : {4'd0, line_room};
      /* verilator lint_off UNUSEDSIGNAL */
      // Only the beat count bits of the rounded size are used.
      wire [12:0] piece_round = piece_bytes + (BEAT_BYTES[12:0] - 13'd1);
      /* verilator lint_on UNUSEDSIGNAL */
      wire [PIECE_BEATS_W-1:0] piece_beats =
          h_small ? {{(PIECE_BEATS_W - 1) {1'b0}}, 1'b1} : piece_round[BEAT_SHIFT+:PIECE_BEATS_W];

      // A close token for a bag whose last token has already gone is dropped.
      wire o_accept = o_valid_q && sreq_ready[slice];
      wire o_free = !o_valid_q || o_accept;
      wire h_squash = h_cut && !pc_active && (h_kind != RK_CLOSE);
      wire h_drop = (h_kind == RK_CLOSE) && ent_ended[h_entry];
      wire h_event = rq_valid && !h_squash && ((h_kind == RK_ZERO) || (h_kind == RK_FAULT));
      wire h_grant = ix_grant && ix_gnt[slice];
      reg h_load;

      assign ix_req_s[slice] = h_event && ((h_kind == RK_FAULT) || o_free);
      assign ix_fault_s[slice] = (h_kind == RK_FAULT);
      assign ix_bag_s[slice*BAG_W+:BAG_W] = ent_bag[h_entry*BAG_W+:BAG_W];
      assign ix_pos_s[slice*POS_W+:POS_W] = h_k;
      assign ix_ctx_s[slice*JOB_W+:JOB_W] = h_ctx;

      always @(*) begin
        rq_pop = 1'b0;
        h_load = 1'b0;
        if (rq_valid) begin
          if (h_squash || h_drop) begin
            rq_pop = 1'b1;
          end else begin
            case (h_kind)
              RK_FAULT: rq_pop = h_grant;
              RK_ZERO: begin
                rq_pop = o_free && h_grant;
                h_load = rq_pop;
              end
              RK_ROW: begin
                h_load = o_free;
                rq_pop = o_free && piece_last;
              end
              default: begin
                rq_pop = o_free;
                h_load = o_free;
              end
            endcase
          end
        end
      end

      wire h_bag_last = (h_kind == RK_CLOSE) || (h_kind == RK_EMPTY) ||
          (h_last && ((h_kind != RK_ROW) || piece_last));

      assign ld_valid[slice] = h_load;
      assign ld_entry[slice*ENTRY_W+:ENTRY_W] = h_entry;
      assign ld_last[slice] = h_load && h_bag_last && (h_kind != RK_CLOSE);
      assign cl_valid[slice] = rq_pop && (h_kind == RK_CLOSE);
      assign cl_entry[slice*ENTRY_W+:ENTRY_W] = h_entry;
      assign pop_valid[slice] = rq_pop;
      assign pop_ctx[slice*JOB_W+:JOB_W] = h_ctx;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pc_active <= 1'b0;
          pc_addr   <= {ADDR_W{1'b0}};
          pc_rem    <= 13'd0;
        end else if (h_load && (h_kind == RK_ROW)) begin
          pc_active <= !piece_last;
          pc_addr   <= {cur_addr[ADDR_W-1:8] + {{(ADDR_W - 9) {1'b0}}, 1'b1}, 8'd0};
          pc_rem    <= cur_rem - piece_bytes;
        end
      end

      // SLICE REQUEST REGISTER
      reg [KIND_W-1:0] r_kind;
      reg [ADDR_W-1:0] r_addr;
      reg [PIECE_BEATS_W-1:0] r_beats;
      reg r_row_last;
      reg [ROW_BEATS_W-1:0] r_row_beats;
      reg [BAG_SLOT_W-1:0] r_slot;
      reg r_bag_first;
      reg r_bag_last;
      reg [31:0] r_weight;
      reg [POS_W-1:0] r_pos;
      reg [BFLAG_W-1:0] r_flags;
      reg [BAG_W-1:0] r_bag;
      reg [BAG_W-1:0] r_bag_len;
      reg [OUT_ADDR_W-1:0] r_out_addr;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          o_valid_q   <= 1'b0;
          o_ctx_q     <= {JOB_W{1'b0}};
          r_kind      <= KIND_END;
          r_addr      <= {ADDR_W{1'b0}};
          r_beats     <= {PIECE_BEATS_W{1'b0}};
          r_row_last  <= 1'b0;
          r_row_beats <= {ROW_BEATS_W{1'b0}};
          r_slot      <= {BAG_SLOT_W{1'b0}};
          r_bag_first <= 1'b0;
          r_bag_last  <= 1'b0;
          r_weight    <= 32'd0;
          r_pos       <= {POS_W{1'b0}};
          r_flags     <= {BFLAG_W{1'b0}};
          r_bag       <= {BAG_W{1'b0}};
          r_bag_len   <= {BAG_W{1'b0}};
          r_out_addr  <= {OUT_ADDR_W{1'b0}};
        end else begin
          if (o_accept) o_valid_q <= 1'b0;
          if (h_load) begin
            o_valid_q   <= 1'b1;
            o_ctx_q     <= h_ctx;
            r_slot      <= ent_slot[h_entry*BAG_SLOT_W+:BAG_SLOT_W];
            r_bag       <= ent_bag[h_entry*BAG_W+:BAG_W];
            r_bag_len   <= ent_len[h_entry*BAG_W+:BAG_W];
            r_out_addr  <= ent_out_addr[h_entry*OUT_ADDR_W+:OUT_ADDR_W];
            r_bag_last  <= h_bag_last;
            r_row_beats <= job_row_beats[h_ctx*ROW_BEATS_W+:ROW_BEATS_W];
            r_addr      <= {ADDR_W{1'b0}};
            r_beats     <= {PIECE_BEATS_W{1'b0}};
            r_row_last  <= 1'b1;
            r_weight    <= FP32_ONE;
            r_pos       <= {POS_W{1'b0}};
            r_flags     <= {BFLAG_W{1'b0}};
            case (h_kind)
              RK_ROW: begin
                r_kind      <= KIND_ROW;
                r_addr      <= cur_addr;
                r_beats     <= piece_beats;
                r_row_last  <= piece_last;
                r_weight    <= h_wgt;
                r_pos       <= h_k;
                r_bag_first <= h_first && !pc_active;
              end
              RK_ZERO: begin
                r_kind               <= KIND_ZERO;
                r_weight             <= h_wgt;
                r_pos                <= h_k;
                r_flags[BFLAG_ERROR] <= 1'b1;
                r_bag_first          <= h_first;
              end
              RK_EMPTY: begin
                r_kind               <= KIND_END;
                r_row_beats          <= {ROW_BEATS_W{1'b0}};
                r_flags[BFLAG_EMPTY] <= 1'b1;
                r_bag_first          <= 1'b1;
              end
              default: begin
                r_kind                 <= KIND_END;
                r_row_beats            <= {ROW_BEATS_W{1'b0}};
                r_flags[BFLAG_ERROR]   <= !job_abort[h_ctx];
                r_flags[BFLAG_ABORTED] <= job_abort[h_ctx];
                r_bag_first            <= !ent_sent[h_entry];
              end
            endcase
          end
        end
      end

      assign o_valid[slice] = o_valid_q;
      assign o_ctx[slice*JOB_W+:JOB_W] = o_ctx_q;
      assign sreq_kind[slice*KIND_W+:KIND_W] = r_kind;
      assign sreq_addr[slice*ADDR_W+:ADDR_W] = r_addr;
      assign sreq_beats[slice*PIECE_BEATS_W+:PIECE_BEATS_W] = r_beats;
      assign sreq_row_last[slice] = r_row_last;
      assign sreq_row_beats[slice*ROW_BEATS_W+:ROW_BEATS_W] = r_row_beats;
      assign sreq_slot[slice*BAG_SLOT_W+:BAG_SLOT_W] = r_slot;
      assign sreq_bag_first[slice] = r_bag_first;
      assign sreq_bag_last[slice] = r_bag_last;
      assign sreq_weight[slice*32+:32] = r_weight;
      assign sreq_pos[slice*POS_W+:POS_W] = r_pos;
      assign sreq_flags[slice*BFLAG_W+:BFLAG_W] = r_flags;
      assign sreq_bag[slice*BAG_W+:BAG_W] = r_bag;
      assign sreq_bag_len[slice*BAG_W+:BAG_W] = r_bag_len;
      assign sreq_out_addr[slice*OUT_ADDR_W+:OUT_ADDR_W] = r_out_addr;
    end
  endgenerate

endmodule
