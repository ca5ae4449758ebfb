// Job table, retirement, per-ring completion queues and completion record output.
module emb_cq_job (
    clk,
    rst_n,
    init_done,
    alloc_valid,
    alloc_tag,
    alloc_ring,
    alloc_index,
    alloc_table,
    alloc_version,
    alloc_epoch,
    alloc_epoch_slot,
    alloc_cookie,
    alloc_status,
    alloc_fwd,
    alloc_bwd,
    alloc_out_mem,
    alloc_irq,
    tag_free,
    ring_cq_room,
    ring_cq_empty,
    ring_jobs_idle,
    all_idle,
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
    rd_tag_busy,
    out_tag_busy,
    out_first_seq,
    acc_valid,
    acc_tag,
    acc_code,
    acc_fault,
    acc_zero,
    abort_ring,
    cancel,
    cancel_abort,
    lk_tag,
    lk_ring,
    lk_table,
    lk_cookie,
    ring_size,
    ring_cpl_base,
    cpl_pi_set,
    cpl_pi_value,
    cpl_pi,
    cpl_valid,
    cpl_ready,
    cpl_addr,
    cpl_data,
    cpl_done,
    cpl_done_err,
    ret_valid,
    ret_fwd,
    ret_bwd,
    ret_table,
    ret_version,
    ret_epoch_slot,
    int_cpl,
    cerr_valid,
    cerr_ring,
    cerr_tag,
    cerr_table,
    cerr_cookie,
    cerr_index
);

  `include "emb_defs.vh"

  localparam EPOCH_SLOT_W = 5;
  localparam SIZE_W = 4;
  localparam CQ_SLOT_W = CPL_QUEUE_W;
  localparam CQ_CNT_W = CPL_QUEUE_W + 1;  // 0 to CPL_QUEUE
  localparam JOBS_W = CPL_QUEUE_W + 1;  // 0 to CPL_QUEUE jobs of a ring
  localparam CQ_ADDR_W = RING_W + CQ_SLOT_W;
  localparam CQ_DEPTH = NUM_RINGS * CPL_QUEUE;
  localparam REC_W = 224;  // record bytes 0x00 to 0x1B, the rest is zero
  localparam CQ_W = REC_W + 1;  // record and its IRQ flag
  localparam DONE_W = RING_W + 1 + TAG_W + 8 + 32 + RING_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire alloc_valid;
  input wire [TAG_W-1:0] alloc_tag;
  input wire [RING_W-1:0] alloc_ring;
  input wire [RING_IDX_W-1:0] alloc_index;
  input wire [7:0] alloc_table;
  input wire [VER_W-1:0] alloc_version;
  input wire [EPOCH_W-1:0] alloc_epoch;
  input wire [EPOCH_SLOT_W-1:0] alloc_epoch_slot;
  input wire [31:0] alloc_cookie;
  input wire [STATUS_W-1:0] alloc_status;
  input wire alloc_fwd;
  input wire alloc_bwd;
  input wire alloc_out_mem;
  input wire alloc_irq;
  output wire [NUM_TAGS-1:0] tag_free;
  output wire [NUM_RINGS-1:0] ring_cq_room;
  output wire [NUM_RINGS-1:0] ring_cq_empty;
  output wire [NUM_RINGS-1:0] ring_jobs_idle;
  output wire all_idle;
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
  input wire [NUM_PORTS*NUM_TAGS-1:0] rd_tag_busy;
  input wire [NUM_TAGS-1:0] out_tag_busy;
  input wire [NUM_TAGS*32-1:0] out_first_seq;
  input wire acc_valid;
  input wire [TAG_W-1:0] acc_tag;
  input wire [ERR_CODE_W-1:0] acc_code;
  input wire acc_fault;
  input wire acc_zero;
  input wire [NUM_RINGS-1:0] abort_ring;
  output wire [NUM_TAGS-1:0] cancel;
  output wire [NUM_TAGS-1:0] cancel_abort;
  input wire [TAG_W-1:0] lk_tag;
  output wire [RING_W-1:0] lk_ring;
  output wire [7:0] lk_table;
  output wire [31:0] lk_cookie;
  input wire [NUM_RINGS*SIZE_W-1:0] ring_size;
  input wire [NUM_RINGS*ADDR_W-1:0] ring_cpl_base;
  input wire [NUM_RINGS-1:0] cpl_pi_set;
  input wire [RING_IDX_W-1:0] cpl_pi_value;
  output wire [NUM_RINGS*RING_IDX_W-1:0] cpl_pi;
  output wire cpl_valid;
  input wire cpl_ready;
  output wire [ADDR_W-1:0] cpl_addr;
  output wire [CPL_W-1:0] cpl_data;
  input wire cpl_done;
  input wire cpl_done_err;
  output wire ret_valid;
  output wire ret_fwd;
  output wire ret_bwd;
  output wire [TABLE_W-1:0] ret_table;
  output wire [VER_W-1:0] ret_version;
  output wire [EPOCH_SLOT_W-1:0] ret_epoch_slot;
  output wire [NUM_RINGS-1:0] int_cpl;
  output wire cerr_valid;
  output wire [RING_W-1:0] cerr_ring;
  output wire [TAG_W-1:0] cerr_tag;
  output wire [7:0] cerr_table;
  output wire [31:0] cerr_cookie;
  output wire [RING_IDX_W-1:0] cerr_index;

  integer t;
  integer r;
  integer p;

  // JOB TABLE
  reg [NUM_TAGS-1:0] job_busy_q;
  reg [NUM_TAGS*RING_W-1:0] job_ring_q;
  reg [NUM_TAGS*RING_IDX_W-1:0] job_index_q;
  reg [NUM_TAGS*8-1:0] job_table_q;
  reg [NUM_TAGS*VER_W-1:0] job_version_q;
  reg [NUM_TAGS*EPOCH_W-1:0] job_epoch_q;
  reg [NUM_TAGS*EPOCH_SLOT_W-1:0] job_eslot_q;
  reg [NUM_TAGS*32-1:0] job_cookie_q;
  reg [NUM_TAGS*STATUS_W-1:0] job_status_q;
  reg [NUM_TAGS*32-1:0] job_zeros_q;
  reg [NUM_TAGS*BAG_W-1:0] job_bags_q;
  reg [NUM_TAGS*CQ_SLOT_W-1:0] job_cq_slot_q;
  reg [NUM_TAGS-1:0] job_fwd_q;
  reg [NUM_TAGS-1:0] job_bwd_q;
  reg [NUM_TAGS-1:0] job_out_mem_q;
  reg [NUM_TAGS-1:0] job_irq_q;
  reg [NUM_TAGS-1:0] job_done_q;
  reg [NUM_TAGS-1:0] job_settled_q;  // done for a full cycle, busy inputs caught up
  reg [NUM_TAGS-1:0] job_cancel_q;
  reg [NUM_TAGS-1:0] job_abort_q;
  reg [NUM_TAGS-1:0] job_active_q;  // registered OR of every busy input

  // PER-RING QUEUES
  reg [NUM_RINGS*CQ_SLOT_W-1:0] cq_alloc_q;
  reg [NUM_RINGS*CQ_SLOT_W-1:0] cq_send_q;
  reg [NUM_RINGS*CQ_CNT_W-1:0] cq_count_q;
  reg [NUM_RINGS*CPL_QUEUE-1:0] cq_filled_q;
  reg [NUM_RINGS*JOBS_W-1:0] cq_jobs_q;
  reg [NUM_RINGS*RING_IDX_W-1:0] cq_cpl_pi_q;

  assign tag_free = ~job_busy_q;

  genvar ring;
  generate
    for (ring = 0; ring < NUM_RINGS; ring = ring + 1) begin : g_ring
      assign ring_cq_room[ring]   = (cq_count_q[ring*CQ_CNT_W+:CQ_CNT_W] < CPL_QUEUE);
      assign ring_cq_empty[ring]  = (cq_count_q[ring*CQ_CNT_W+:CQ_CNT_W] == {CQ_CNT_W{1'b0}});
      assign ring_jobs_idle[ring] = (cq_jobs_q[ring*JOBS_W+:JOBS_W] == {JOBS_W{1'b0}});
    end
  endgenerate

  assign all_idle     = !(|job_busy_q) && (&ring_cq_empty);

  assign lk_ring      = job_ring_q[lk_tag*RING_W+:RING_W];
  assign lk_table     = job_table_q[lk_tag*8+:8];
  assign lk_cookie    = job_cookie_q[lk_tag*32+:32];

  assign cancel       = job_cancel_q;
  assign cancel_abort = job_abort_q;

  // FAULT STATUS OF AN ERROR CODE
  function [STATUS_W-1:0] fault_status;
    input [ERR_CODE_W-1:0] code;
    begin
      case (code)
        ERR_INDEX_RANGE: fault_status = ST_INDEX_FAULT;
        ERR_ROW_SLVERR, ERR_ROW_DECERR: fault_status = ST_ROW_FAULT;
        ERR_CTRL_SLVERR, ERR_CTRL_DECERR: fault_status = ST_CTRL_ERROR;
        ERR_WRITE: fault_status = ST_WRITE_ERROR;
        ERR_BAD_OFFSETS: fault_status = ST_BAD_OFFSETS;
        default: fault_status = ST_OK;
      endcase
    end
  endfunction

  // RETIRE SELECTION
  reg [NUM_TAGS-1:0] rd_busy_any;
  reg ret_valid_q;
  reg [TAG_W-1:0] ret_tag_q;
  reg [NUM_TAGS-1:0] ret_eligible;
  wire [NUM_TAGS-1:0] ret_grant;
  reg [TAG_W-1:0] ret_grant_tag;

  always @* begin
    rd_busy_any = {NUM_TAGS{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      rd_busy_any = rd_busy_any | rd_tag_busy[p*NUM_TAGS+:NUM_TAGS];
    end
    ret_grant_tag = {TAG_W{1'b0}};
    for (t = 0; t < NUM_TAGS; t = t + 1) begin
      ret_eligible[t] = job_busy_q[t] && job_settled_q[t] && !job_active_q[t] &&
          !(ret_valid_q && (ret_tag_q == t[TAG_W-1:0]));
      if (ret_grant[t]) begin
        ret_grant_tag = t[TAG_W-1:0];
      end
    end
  end

  emb_rr_arb #(
      .N(NUM_TAGS)
  ) u_ret_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ret_eligible),
      .take (|ret_eligible),
      .grant(ret_grant)
  );

  // RETIRE RECORD
  wire [RING_W-1:0] rt_ring = job_ring_q[ret_tag_q*RING_W+:RING_W];
  wire [RING_IDX_W-1:0] rt_index = job_index_q[ret_tag_q*RING_IDX_W+:RING_IDX_W];
  wire [BAG_W-1:0] rt_bags = job_bags_q[ret_tag_q*BAG_W+:BAG_W];
  wire [31:0] rt_zeros = job_zeros_q[ret_tag_q*32+:32];
  wire rt_fwd = job_fwd_q[ret_tag_q];
  wire rt_stream_first = rt_fwd && !job_out_mem_q[ret_tag_q] && (rt_bags != {BAG_W{1'b0}});
  wire [31:0] rt_first_seq = rt_stream_first ? out_first_seq[ret_tag_q*32+:32] : 32'd0;
  wire [SIZE_W-1:0] rt_size_raw = ring_size[rt_ring*SIZE_W+:SIZE_W];
  wire [SIZE_W-1:0] rt_size = (rt_size_raw == {SIZE_W{1'b0}}) ? 4'd1 : rt_size_raw;
  wire rt_phase = rt_index[rt_size];
  wire [CQ_SLOT_W-1:0] rt_slot = job_cq_slot_q[ret_tag_q*CQ_SLOT_W+:CQ_SLOT_W];
  wire [REC_W-1:0] rt_record = {
    6'd0,
    job_version_q[ret_tag_q*VER_W+:VER_W],
    job_table_q[ret_tag_q*8+:8],
    rt_index,
    rt_first_seq,
    rt_zeros,
    rt_bags,
    job_epoch_q[ret_tag_q*EPOCH_W+:EPOCH_W],
    job_cookie_q[ret_tag_q*32+:32],
    rt_phase,
    6'd0,
    (rt_zeros != 32'd0),
    {(8 - TAG_W) {1'b0}},
    ret_tag_q,
    {(8 - RING_W) {1'b0}},
    rt_ring,
    job_status_q[ret_tag_q*STATUS_W+:STATUS_W]
  };

  assign ret_valid      = ret_valid_q;
  assign ret_fwd        = rt_fwd;
  assign ret_bwd        = job_bwd_q[ret_tag_q];
  assign ret_table      = job_table_q[ret_tag_q*8+:TABLE_W];
  assign ret_version    = job_version_q[ret_tag_q*VER_W+:VER_W];
  assign ret_epoch_slot = job_eslot_q[ret_tag_q*EPOCH_SLOT_W+:EPOCH_SLOT_W];

  // FAULTS AND ABORTS, THE FIRST STATUS WINS
  reg [NUM_TAGS*STATUS_W-1:0] job_status_next;
  reg [STATUS_W-1:0] upd_status;

  always @* begin
    for (t = 0; t < NUM_TAGS; t = t + 1) begin
      upd_status = job_status_q[t*STATUS_W+:STATUS_W];
      if (job_busy_q[t] && acc_valid && (acc_tag == t[TAG_W-1:0]) && acc_fault && (upd_status == ST_OK)) begin
        upd_status = fault_status(acc_code);
      end
      if (job_busy_q[t] && abort_ring[job_ring_q[t*RING_W+:RING_W]] && (upd_status == ST_OK)) begin
        upd_status = ST_ABORTED;
      end
      job_status_next[t*STATUS_W+:STATUS_W] = upd_status;
    end
  end

  // JOB TABLE UPDATE

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ring_q    <= {NUM_TAGS * RING_W{1'b0}};
      job_index_q   <= {NUM_TAGS * RING_IDX_W{1'b0}};
      job_table_q   <= {NUM_TAGS * 8{1'b0}};
      job_version_q <= {NUM_TAGS * VER_W{1'b0}};
      job_epoch_q   <= {NUM_TAGS * EPOCH_W{1'b0}};
      job_eslot_q   <= {NUM_TAGS * EPOCH_SLOT_W{1'b0}};
      job_cookie_q  <= {NUM_TAGS * 32{1'b0}};
      job_status_q  <= {NUM_TAGS * STATUS_W{1'b0}};
      job_zeros_q   <= {NUM_TAGS * 32{1'b0}};
      job_bags_q    <= {NUM_TAGS * BAG_W{1'b0}};
      job_cq_slot_q <= {NUM_TAGS * CQ_SLOT_W{1'b0}};
      job_active_q  <= {NUM_TAGS{1'b0}};
      ret_valid_q   <= 1'b0;
      ret_tag_q     <= {TAG_W{1'b0}};

      // Flags that the tag loop below updates are reset by the same loop, so that its index
      // also has a reset value and elaboration infers no register for it.
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        job_busy_q[t]    <= 1'b0;
        job_fwd_q[t]     <= 1'b0;
        job_bwd_q[t]     <= 1'b0;
        job_out_mem_q[t] <= 1'b0;
        job_irq_q[t]     <= 1'b0;
        job_done_q[t]    <= 1'b0;
        job_settled_q[t] <= 1'b0;
        job_cancel_q[t]  <= 1'b0;
        job_abort_q[t]   <= 1'b0;
      end
    end else begin
      job_active_q <= idx_tag_busy | out_tag_busy | rd_busy_any | bxp_tag_busy | bwd_tag_busy |
          opt_tag_busy;
      ret_valid_q <= |ret_eligible;
      if (|ret_eligible) begin
        ret_tag_q <= ret_grant_tag;
      end
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        job_settled_q[t] <= job_done_q[t] && job_busy_q[t] && !(ret_valid_q && (ret_tag_q == t[TAG_W-1:0]));

        if (job_busy_q[t] && acc_valid && (acc_tag == t[TAG_W-1:0])) begin
          if (acc_zero) begin
            job_zeros_q[t*32+:32] <= job_zeros_q[t*32+:32] + 1'b1;
          end
          // A write error leaves the job running, so its other bags are still written.
          if (acc_fault && (acc_code != ERR_WRITE)) begin
            job_cancel_q[t] <= 1'b1;
          end
        end
        if (job_busy_q[t] && abort_ring[job_ring_q[t*RING_W+:RING_W]]) begin
          job_cancel_q[t] <= 1'b1;
          job_abort_q[t]  <= 1'b1;
        end
        job_status_q[t*STATUS_W+:STATUS_W] <= job_status_next[t*STATUS_W+:STATUS_W];

        if (idx_done_valid && (idx_done_tag == t[TAG_W-1:0]) && job_busy_q[t]) begin
          job_done_q[t]              <= 1'b1;
          job_bags_q[t*BAG_W+:BAG_W] <= idx_done_bags;
        end
        if (bxp_done_valid && (bxp_done_tag == t[TAG_W-1:0]) && job_busy_q[t]) begin
          job_done_q[t]              <= 1'b1;
          job_bags_q[t*BAG_W+:BAG_W] <= bxp_done_bags;
        end

        if (ret_valid_q && (ret_tag_q == t[TAG_W-1:0])) begin
          job_busy_q[t]    <= 1'b0;
          job_done_q[t]    <= 1'b0;
          job_settled_q[t] <= 1'b0;
        end

        if (alloc_valid && (alloc_tag == t[TAG_W-1:0])) begin
          job_busy_q[t]                             <= 1'b1;
          job_ring_q[t*RING_W+:RING_W]              <= alloc_ring;
          job_index_q[t*RING_IDX_W+:RING_IDX_W]     <= alloc_index;
          job_table_q[t*8+:8]                       <= alloc_table;
          job_version_q[t*VER_W+:VER_W]             <= alloc_version;
          job_epoch_q[t*EPOCH_W+:EPOCH_W]           <= alloc_epoch;
          job_eslot_q[t*EPOCH_SLOT_W+:EPOCH_SLOT_W] <= alloc_epoch_slot;
          job_cookie_q[t*32+:32]                    <= alloc_cookie;
          job_status_q[t*STATUS_W+:STATUS_W]        <= alloc_status;
          job_zeros_q[t*32+:32]                     <= 32'd0;
          job_bags_q[t*BAG_W+:BAG_W]                <= {BAG_W{1'b0}};
          job_cq_slot_q[t*CQ_SLOT_W+:CQ_SLOT_W]     <= cq_alloc_q[alloc_ring*CQ_SLOT_W+:CQ_SLOT_W];
          job_fwd_q[t]                              <= alloc_fwd;
          job_bwd_q[t]                              <= alloc_bwd;
          job_out_mem_q[t]                          <= alloc_out_mem;
          job_irq_q[t]                              <= alloc_irq;
          job_done_q[t]                             <= !alloc_fwd && !alloc_bwd;
          job_settled_q[t]                          <= 1'b0;
          job_cancel_q[t]                           <= 1'b0;
          job_abort_q[t]                            <= 1'b0;
        end
      end
    end
  end

  // COMPLETION QUEUE RAM
  reg snd_valid_q;
  reg [RING_W-1:0] snd_ring_q;
  reg out_valid_q;
  reg [ADDR_W-1:0] out_addr_q;
  reg [REC_W-1:0] out_record_q;
  reg out_irq_q;
  reg [NUM_RINGS-1:0] snd_candidate;
  wire [NUM_RINGS-1:0] snd_grant;
  reg [RING_W-1:0] snd_grant_ring;
  wire snd_take = !snd_valid_q && !out_valid_q && (|snd_candidate) && init_done;
  wire [CQ_W-1:0] cq_rd_data;

  always @* begin
    snd_grant_ring = {RING_W{1'b0}};
    for (r = 0; r < NUM_RINGS; r = r + 1) begin
      snd_candidate[r] = cq_filled_q[r*CPL_QUEUE+{{(32 - CQ_SLOT_W) {1'b0}}, cq_send_q[r*CQ_SLOT_W+:CQ_SLOT_W]}];
      if (snd_grant[r]) begin
        snd_grant_ring = r[RING_W-1:0];
      end
    end
  end

  emb_rr_arb #(
      .N(NUM_RINGS)
  ) u_snd_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (snd_candidate),
      .take (snd_take),
      .grant(snd_grant)
  );

  emb_ram_1r1w #(
      .WIDTH (CQ_W),
      .DEPTH (CQ_DEPTH),
      .ADDR_W(CQ_ADDR_W)
  ) u_cq_ram (
      .clk    (clk),
      .wr_en  (ret_valid_q),
      .wr_addr({rt_ring, rt_slot}),
      .wr_data({job_irq_q[ret_tag_q], rt_record}),
      .rd_en  (snd_take),
      .rd_addr({snd_grant_ring, cq_send_q[snd_grant_ring*CQ_SLOT_W+:CQ_SLOT_W]}),
      .rd_data(cq_rd_data)
  );

  // RECORD ADDRESS AND OUTPUT REGISTER
  wire [RING_IDX_W-1:0] snd_index = cq_rd_data[192+:RING_IDX_W];
  wire [SIZE_W-1:0] snd_size_raw = ring_size[snd_ring_q*SIZE_W+:SIZE_W];
  wire [SIZE_W-1:0] snd_size = (snd_size_raw == {SIZE_W{1'b0}}) ? 4'd1 : snd_size_raw;
  wire [RING_IDX_W-1:0] snd_slot = snd_index & ~({RING_IDX_W{1'b1}} << snd_size);
  wire [ADDR_W-1:0] snd_addr = ring_cpl_base[snd_ring_q*ADDR_W+:ADDR_W] +
      {{(ADDR_W - RING_IDX_W - 5) {1'b0}}, snd_slot, 5'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snd_valid_q  <= 1'b0;
      snd_ring_q   <= {RING_W{1'b0}};
      out_valid_q  <= 1'b0;
      out_addr_q   <= {ADDR_W{1'b0}};
      out_record_q <= {REC_W{1'b0}};
      out_irq_q    <= 1'b0;
    end else begin
      snd_valid_q <= snd_take;
      if (snd_take) begin
        snd_ring_q <= snd_grant_ring;
      end
      if (snd_valid_q) begin
        out_valid_q  <= 1'b1;
        out_addr_q   <= snd_addr;
        out_record_q <= cq_rd_data[REC_W-1:0];
        out_irq_q    <= cq_rd_data[REC_W];
      end else if (cpl_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign cpl_valid = out_valid_q;
  assign cpl_addr  = out_addr_q;
  assign cpl_data  = {{(CPL_W - REC_W) {1'b0}}, out_record_q};

  // RECORDS AWAITING THEIR WRITE RESPONSE
  // The head is the RAM's held read word, or the bypass register when a record
  // arrives at an empty queue. The bypass puts the record at the head in the
  // cycle after it is accepted, so its write response may come in any later
  // cycle. A record behind others is written to the RAM and read into the head
  // no earlier than the cycle after its write, to avoid the old-data collision.
  /* verilator lint_off UNUSEDSIGNAL */
  // Flow flags of the queue are checked by the bound assertions only.
  wire done_in_ready;
  wire done_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DONE_W-1:0] done_ram_head;
  reg [DONE_W-1:0] done_bypass_q;
  reg [CQ_ADDR_W-1:0] done_wr_ptr_q;
  reg [CQ_ADDR_W-1:0] done_rd_ptr_q;
  reg [CQ_ADDR_W:0] done_unread_q;  // written, not yet read into the head
  reg done_head_q;
  reg done_from_bypass_q;  // head is the bypass register

  wire done_accept = out_valid_q && cpl_ready;
  wire done_empty = (done_unread_q == {(CQ_ADDR_W + 1) {1'b0}});
  wire done_bypass = done_accept && done_empty && (!done_head_q || cpl_done);
  wire done_push = done_accept && !done_bypass;
  wire done_fetch = !done_empty && (!done_head_q || cpl_done);

  wire [RING_W-1:0] out_ring = out_record_q[8+:RING_W];
  wire [DONE_W-1:0] done_entry = {
    out_ring,
    out_irq_q,
    out_record_q[16+:TAG_W],
    out_record_q[208+:8],
    out_record_q[32+:32],
    out_record_q[192+:RING_IDX_W]
  };
  wire [DONE_W-1:0] done_head = done_from_bypass_q ? done_bypass_q : done_ram_head;
  wire [RING_W-1:0] done_ring = done_head[DONE_W-1-:RING_W];
  wire done_irq = done_head[DONE_W-1-RING_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wr_ptr_q      <= {CQ_ADDR_W{1'b0}};
      done_rd_ptr_q      <= {CQ_ADDR_W{1'b0}};
      done_unread_q      <= {(CQ_ADDR_W + 1) {1'b0}};
      done_head_q        <= 1'b0;
      done_from_bypass_q <= 1'b0;
    end else begin
      if (done_push) begin
        done_wr_ptr_q <= done_wr_ptr_q + 1'b1;
      end
      if (done_fetch) begin
        done_rd_ptr_q <= done_rd_ptr_q + 1'b1;
      end
      case ({
        done_push, done_fetch
      })
        2'b10:   done_unread_q <= done_unread_q + 1'b1;
        2'b01:   done_unread_q <= done_unread_q - 1'b1;
        default: ;
      endcase
      if (done_fetch || done_bypass) begin
        done_head_q        <= 1'b1;
        done_from_bypass_q <= done_bypass;
      end else if (cpl_done) begin
        done_head_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (done_bypass) begin
      done_bypass_q <= done_entry;
    end
  end

  emb_ram_1r1w #(
      .WIDTH (DONE_W),
      .DEPTH (CQ_DEPTH),
      .ADDR_W(CQ_ADDR_W),
      .HOLD  (1)
  ) u_done_ram (
      .clk    (clk),
      .wr_en  (done_push),
      .wr_addr(done_wr_ptr_q),
      .wr_data(done_entry),
      .rd_en  (done_fetch),
      .rd_addr(done_rd_ptr_q),
      .rd_data(done_ram_head)
  );

  assign done_in_ready  = ({1'b0, done_unread_q} + {{(CQ_ADDR_W + 1) {1'b0}}, done_head_q}) < CQ_DEPTH;
  assign done_out_valid = done_head_q;

  assign cerr_valid = cpl_done && cpl_done_err;
  assign cerr_ring = done_ring;
  assign cerr_tag = done_head[8+32+RING_IDX_W+:TAG_W];
  assign cerr_table = done_head[32+RING_IDX_W+:8];
  assign cerr_cookie = done_head[RING_IDX_W+:32];
  assign cerr_index = done_head[0+:RING_IDX_W];

  genvar irq_ring;
  generate
    for (irq_ring = 0; irq_ring < NUM_RINGS; irq_ring = irq_ring + 1) begin : g_int
      assign int_cpl[irq_ring] = cpl_done && done_irq && (done_ring == irq_ring);
    end
  endgenerate

  // QUEUE POINTERS AND COUNTS
  reg [NUM_RINGS*CQ_CNT_W-1:0] cq_count_next;
  reg [CQ_CNT_W-1:0] upd_count;

  always @* begin
    for (r = 0; r < NUM_RINGS; r = r + 1) begin
      upd_count = cq_count_q[r*CQ_CNT_W+:CQ_CNT_W];
      if (alloc_valid && (alloc_ring == r[RING_W-1:0])) begin
        upd_count = upd_count + 1'b1;
      end
      if (cpl_done && (done_ring == r[RING_W-1:0])) begin
        upd_count = upd_count - 1'b1;
      end
      cq_count_next[r*CQ_CNT_W+:CQ_CNT_W] = upd_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_send_q   <= {NUM_RINGS * CQ_SLOT_W{1'b0}};
      cq_filled_q <= {NUM_RINGS * CPL_QUEUE{1'b0}};
      for (r = 0; r < NUM_RINGS; r = r + 1) begin
        cq_alloc_q[r*CQ_SLOT_W+:CQ_SLOT_W]    <= {CQ_SLOT_W{1'b0}};
        cq_count_q[r*CQ_CNT_W+:CQ_CNT_W]      <= {CQ_CNT_W{1'b0}};
        cq_jobs_q[r*JOBS_W+:JOBS_W]           <= {JOBS_W{1'b0}};
        cq_cpl_pi_q[r*RING_IDX_W+:RING_IDX_W] <= {RING_IDX_W{1'b0}};
      end
    end else begin
      if (ret_valid_q) begin
        cq_filled_q[rt_ring*CPL_QUEUE+rt_slot] <= 1'b1;
      end
      if (snd_take) begin
        cq_filled_q[snd_grant_ring*CPL_QUEUE+cq_send_q[snd_grant_ring*CQ_SLOT_W+:CQ_SLOT_W]] <= 1'b0;
        cq_send_q[snd_grant_ring*CQ_SLOT_W+:CQ_SLOT_W] <=
            cq_send_q[snd_grant_ring*CQ_SLOT_W+:CQ_SLOT_W] + 1'b1;
      end
      for (r = 0; r < NUM_RINGS; r = r + 1) begin
        if (alloc_valid && (alloc_ring == r[RING_W-1:0])) begin
          cq_alloc_q[r*CQ_SLOT_W+:CQ_SLOT_W] <= cq_alloc_q[r*CQ_SLOT_W+:CQ_SLOT_W] + 1'b1;
        end
        cq_count_q[r*CQ_CNT_W+:CQ_CNT_W] <= cq_count_next[r*CQ_CNT_W+:CQ_CNT_W];
        case ({
          alloc_valid && (alloc_ring == r[RING_W-1:0]), ret_valid_q && (rt_ring == r[RING_W-1:0])
        })
          2'b10:   cq_jobs_q[r*JOBS_W+:JOBS_W] <= cq_jobs_q[r*JOBS_W+:JOBS_W] + 1'b1;
          2'b01:   cq_jobs_q[r*JOBS_W+:JOBS_W] <= cq_jobs_q[r*JOBS_W+:JOBS_W] - 1'b1;
          default: ;
        endcase
        if (cpl_pi_set[r]) begin
          cq_cpl_pi_q[r*RING_IDX_W+:RING_IDX_W] <= cpl_pi_value;
        end else if (cpl_done && (done_ring == r[RING_W-1:0])) begin
          cq_cpl_pi_q[r*RING_IDX_W+:RING_IDX_W] <= cq_cpl_pi_q[r*RING_IDX_W+:RING_IDX_W] + 1'b1;
        end
      end
    end
  end

  assign cpl_pi = cq_cpl_pi_q;

endmodule
