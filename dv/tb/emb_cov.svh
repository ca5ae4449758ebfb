  // FUNCTIONAL COVERAGE
  localparam int COV_OP = 0, COV_STATUS = 1, COV_FMT = 2, COV_DIM = 3, COV_POOL = 4, COV_OFMT = 5;
  localparam int COV_IDX64 = 6, COV_WFLAG = 7, COV_STRIDE = 8, COV_SCALE = 9, COV_POLICY = 10;
  localparam int COV_OPT = 11, COV_MEM = 12, COV_ROW_BYTES = 13, COV_VALID = 14;

  localparam int COV_HIT = 0, COV_MISS = 1, COV_MERGE = 2, COV_BYPASS = 3, COV_FILL_ERROR = 4;
  localparam int COV_LINE_BEATS = 256 * 8 / DATA_W;

  int cov_op, cov_status, cov_fmt, cov_pool, cov_ofmt, cov_idx64, cov_wflag;
  int cov_scale, cov_opt, cov_mem;
  int cov_dim_class;  // 0 dim 4, 1 under one beat, 2 not a multiple of LANES, 3 dim 1,024
  int cov_stride_kind;  // 0 8 bytes, 1 16, 2 32, 3 row size in 64-byte steps, 4 padded past it
  int cov_err_code, cov_err_policy;
  int cov_taken;

  // JOBS
  covergroup cg_fwd_job;
    cp_fmt: coverpoint cov_fmt {
      bins fp32 = {0}; bins fp16 = {1}; bins bf16 = {2}; bins int8 = {3}; bins int4 = {4};
    }
    cp_pool: coverpoint cov_pool {bins sum = {0}; bins wsum = {1}; bins mean = {2}; bins max = {3};}
    cp_ofmt: coverpoint cov_ofmt {bins fp32 = {0}; bins fp16 = {1}; bins bf16 = {2};}
    cp_sink: coverpoint cov_mem {bins stream = {0}; bins memory = {1};}
    x_fmt_pool_ofmt: cross cp_fmt, cp_pool, cp_ofmt;
  endgroup

  covergroup cg_job_index;
    cp_op: coverpoint cov_op {bins forward = {1}; bins backward = {2};}
    cp_idx64: coverpoint cov_idx64 {bins int32 = {0}; bins int64 = {1};}
    cp_weights: coverpoint cov_wflag {bins none = {0}; bins present = {1};}
    x_idx_weights: cross cp_op, cp_idx64, cp_weights;
  endgroup

  covergroup cg_table;
    cp_dim_class: coverpoint cov_dim_class {
      bins dim_4 = {0}; bins under_beat = {1}; bins not_lane_multiple = {2}; bins dim_1024 = {3};
    }
  endgroup

  covergroup cg_stride;
    cp_stride: coverpoint cov_stride_kind {
      bins stride_8 = {0}; bins stride_16 = {1}; bins stride_32 = {2}; bins stride_64n = {3};
      bins stride_padded = {4};
    }
  endgroup

  covergroup cg_scale;
    cp_fmt: coverpoint cov_fmt {bins int8 = {3}; bins int4 = {4};}
    cp_scale: coverpoint cov_scale {bins fp16 = {0}; bins fp32 = {1};}
    x_fmt_scale: cross cp_fmt, cp_scale;
  endgroup

  covergroup cg_status;
    cp_op: coverpoint cov_op {bins nop = {0}; bins forward = {1}; bins backward = {2}; bins other = {[3:255]};}
    cp_status: coverpoint cov_status {
      bins ok = {0}; bins index_fault = {1}; bins row_fault = {2}; bins ctrl_error = {3};
      bins write_error = {4}; bins aborted = {5}; bins unsupported = {6}; bins bad_table = {7};
      bins bad_command = {8}; bins bad_offsets = {9};
    }
  endgroup

  covergroup cg_bwd_job;
    cp_opt: coverpoint cov_opt {bins sgd = {0}; bins adagrad = {1};}
    cp_fmt: coverpoint cov_fmt {bins fp32 = {0}; bins fp16 = {1}; bins bf16 = {2};}
    cp_pool: coverpoint cov_pool {bins sum = {0}; bins wsum = {1}; bins mean = {2};}
    x_opt_fmt_pool: cross cp_opt, cp_fmt, cp_pool;
  endgroup

  // ERRORS AND INTERRUPTS
  covergroup cg_error;
    cp_code: coverpoint cov_err_code {
      bins index_range = {1}; bins row_slverr = {2}; bins row_decerr = {3}; bins ctrl_slverr = {4};
      bins ctrl_decerr = {5}; bins write = {6}; bins fetch = {7}; bins bad_offsets = {8};
    }
    cp_policy: coverpoint cov_err_policy {bins zero = {0}; bins fault = {1};}
    x_code_policy: cross cp_code, cp_policy;
  endgroup

  covergroup cg_interrupt with function sample(int cause);
    cp_cause: coverpoint cause {
      bins completion = {0}; bins fetch_error = {1}; bins ring_stopped = {2}; bins log_added = {3};
      bins log_dropped = {4}; bins commit_applied = {5};
    }
  endgroup

  // ROW CACHE AND READ LIMITS
  covergroup cg_cache with function sample(int outcome, int cls);
    cp_outcome: coverpoint outcome {
      bins hit = {COV_HIT}; bins miss = {COV_MISS}; bins merge = {COV_MERGE}; bins bypass = {COV_BYPASS};
      bins fill_error = {COV_FILL_ERROR};
    }
    cp_class: coverpoint cls {
      bins class_0 = {0}; bins class_1 = {1}; bins class_2 = {2}; bins class_3 = {3};
      bins class_4 = {4}; bins class_5 = {5}; bins class_6 = {6}; bins class_7 = {7};
    }
    x_outcome_class: cross cp_outcome, cp_class;
  endgroup

  covergroup cg_limits with function sample(int limit);
    cp_limit: coverpoint limit {bins mshr_full = {0}; bins rob_full = {1}; bins read_ids_exhausted = {2};}
  endgroup

  // COMMITS AND VERSION SLOTS
  covergroup cg_commit with function sample(int event_kind);
    cp_event: coverpoint event_kind {
      bins commit_idle = {0}; bins commit_under_traffic = {1}; bins commit_waits_slot = {2};
      bins slot_replaced_with_jobs = {3}; bins slot_swept = {4}; bins slot_freed = {5};
      bins slot_reused = {6};
    }
  endgroup

  // DRAIN AND ABORT
  covergroup cg_ring_stop with function sample(int stop_kind, int phase);
    cp_stop: coverpoint stop_kind {bins drain = {0}; bins abort = {1};}
    cp_phase: coverpoint phase {
      bins command_fetch = {0}; bins expansion = {1}; bins rows_in_flight = {2}; bins output_writes = {3};
    }
    x_stop_phase: cross cp_stop, cp_phase;
  endgroup

  // BACKWARD PATH
  covergroup cg_bwd_segments with function sample(int segments);
    cp_segments: coverpoint segments {bins one = {1}; bins two = {2}; bins three_or_more = {[3:$]};}
  endgroup

  covergroup cg_bwd_hazard with function sample(int in_flight);
    cp_chain: coverpoint in_flight {bins row_twice = {2}; bins row_three_times = {[3:$]};}
  endgroup

  covergroup cg_bwd_fence with function sample(int fence);
    cp_fence: coverpoint fence {
      bins backward_waits_commit = {0}; bins commit_waits_backward = {1}; bins forward_row_fenced = {2};
      bins barrier_waits = {3};
    }
  endgroup

  cg_fwd_job      cov_fwd_job = new;
  cg_job_index    cov_job_index = new;
  cg_table        cov_table = new;
  cg_stride       cov_stride = new;
  cg_scale        cov_scale_cg = new;
  cg_status       cov_status_cg = new;
  cg_bwd_job      cov_bwd_job = new;
  cg_error        cov_error = new;
  cg_interrupt    cov_interrupt = new;
  cg_cache        cov_cache = new;
  cg_limits       cov_limits = new;
  cg_commit       cov_commit = new;
  cg_ring_stop    cov_ring_stop = new;
  cg_bwd_segments cov_bwd_segments = new;
  cg_bwd_hazard   cov_bwd_hazard = new;
  cg_bwd_fence    cov_bwd_fence = new;

  // COMPLETED JOBS
  task automatic cov_sample_job(input int i);
    int dim, bytes, stride;
    cov_op = emb_cov_job_field(i, COV_OP);
    cov_status = emb_cov_job_field(i, COV_STATUS);
    cov_status_cg.sample();
    if (cov_op != 1 && cov_op != 2) return;
    if (!emb_cov_job_field(i, COV_VALID) || (cov_status >= 6 && cov_status <= 8)) return;
    cov_fmt = emb_cov_job_field(i, COV_FMT);
    cov_pool = emb_cov_job_field(i, COV_POOL);
    cov_ofmt = emb_cov_job_field(i, COV_OFMT);
    cov_idx64 = emb_cov_job_field(i, COV_IDX64);
    cov_wflag = emb_cov_job_field(i, COV_WFLAG);
    cov_scale = emb_cov_job_field(i, COV_SCALE);
    cov_opt = emb_cov_job_field(i, COV_OPT);
    cov_mem = emb_cov_job_field(i, COV_MEM);
    cov_job_index.sample();
    if (cov_op == 1) cov_fwd_job.sample();
    else cov_bwd_job.sample();
    if (cov_fmt >= 3) cov_scale_cg.sample();

    // a table can fall in several dimension classes
    dim = emb_cov_job_field(i, COV_DIM);
    bytes = emb_cov_job_field(i, COV_ROW_BYTES);
    stride = emb_cov_job_field(i, COV_STRIDE);
    if (dim == 4) begin
      cov_dim_class = 0;
      cov_table.sample();
    end
    if (bytes < DATA_W / 8) begin
      cov_dim_class = 1;
      cov_table.sample();
    end
    if (dim % LANES != 0) begin
      cov_dim_class = 2;
      cov_table.sample();
    end
    if (dim == 1024) begin
      cov_dim_class = 3;
      cov_table.sample();
    end
    cov_stride_kind = stride == 8 ? 0 : stride == 16 ? 1 : stride == 32 ? 2 :
                      stride == (bytes + 63) / 64 * 64 ? 3 : 4;
    cov_stride.sample();
  endtask

  // ERROR RECORDS
  // Records are taken from the testbench's reads of ERR_DATA0.
  task automatic cov_apb_read(input int addr, input int data);
    if (addr == 'h028 && data != 0) begin
      cov_err_code = data & 'hFF;
      cov_err_policy = emb_cov_table_policy((data >> 16) & 'hFF);
      cov_error.sample();
    end
  endtask

  initial begin
    cov_taken = 0;
    forever begin
      @(posedge clk);
      while (cov_taken < emb_cov_jobs()) begin
        cov_sample_job(cov_taken);
        cov_taken++;
      end
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b0 &&
          apb.pslverr === 1'b0)
        cov_apb_read(int'(apb.paddr), int'(apb.prdata));
    end
  end

  // INTERRUPT CAUSES
  // A cause is counted when it sets its INT_STATUS bit, whether or not it is enabled.
  always @(posedge clk) begin
    if (rst_n) begin
      if (|dut.u_ctl.u_csr.int_cpl) cov_interrupt.sample(0);
      if (|dut.u_ctl.u_csr.int_fetch) cov_interrupt.sample(1);
      if (|dut.u_ctl.u_csr.int_stop) cov_interrupt.sample(2);
      if (dut.u_ctl.u_csr.log_added) cov_interrupt.sample(3);
      if (dut.u_ctl.u_csr.log_dropped) cov_interrupt.sample(4);
      if (dut.u_ctl.u_csr.commit_apply) cov_interrupt.sample(5);
    end
  end

  // SLICE EVENTS
  // Lookups are taken at the row cache's decision stage. An errored fill is
  // counted once per MSHR fill, with the class of the lookup that allocated it.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cov_slice
    int mshr_class[MSHRS];
    bit mshr_err_seen[MSHRS];

    always @(posedge clk) begin
      if (rst_n) begin
        if (dut.g_slice[p].u_slice.u_rc.o_hit) cov_cache.sample(COV_HIT, dut.g_slice[p].u_slice.u_rc.c_class_q);
        if (dut.g_slice[p].u_slice.u_rc.o_alloc)
          cov_cache.sample(COV_MISS, dut.g_slice[p].u_slice.u_rc.c_class_q);
        if (dut.g_slice[p].u_slice.u_rc.o_merge)
          cov_cache.sample(COV_MERGE, dut.g_slice[p].u_slice.u_rc.c_class_q);
        if (dut.g_slice[p].u_slice.u_rc.o_bypass && !dut.g_slice[p].u_slice.u_rc.c_nocache_q)
          cov_cache.sample(COV_BYPASS, dut.g_slice[p].u_slice.u_rc.c_class_q);
        if (dut.g_slice[p].u_slice.u_rc.o_alloc) begin
          mshr_class[dut.g_slice[p].u_slice.u_rc.free_idx] = dut.g_slice[p].u_slice.u_rc.c_class_q;
          mshr_err_seen[dut.g_slice[p].u_slice.u_rc.free_idx] = 1'b0;
        end
        if (dut.g_slice[p].u_slice.u_rc.fil_valid && dut.g_slice[p].u_slice.u_rc.fil_resp != 2'b00 &&
            !mshr_err_seen[dut.g_slice[p].u_slice.u_rc.fil_mshr]) begin
          mshr_err_seen[dut.g_slice[p].u_slice.u_rc.fil_mshr] = 1'b1;
          cov_cache.sample(COV_FILL_ERROR, mshr_class[dut.g_slice[p].u_slice.u_rc.fil_mshr]);
        end

        // a miss that could allocate but found every MSHR taken
        if (dut.g_slice[p].u_slice.u_rc.c_cached && !dut.g_slice[p].u_slice.u_rc.c_hit &&
            !dut.g_slice[p].u_slice.u_rc.live_match && !dut.g_slice[p].u_slice.u_rc.bwd_blocked &&
            (|dut.g_slice[p].u_slice.u_rc.c_whole) && !dut.g_slice[p].u_slice.u_rc.free_any)
          cov_limits.sample(0);
        if (dut.g_slice[p].u_slice.u_rob.rob_free_beats < COV_LINE_BEATS) cov_limits.sample(1);
        if (dut.g_slice[p].u_slice.u_rd.init_done && !dut.g_slice[p].u_slice.u_rd.rd_fill_active &&
            dut.g_slice[p].u_slice.u_rd.head_valid && !dut.g_slice[p].u_slice.u_rd.head_cancel &&
            !dut.g_slice[p].u_slice.u_rd.fid_valid)
          cov_limits.sample(2);
        if (dut.g_slice[p].u_slice.u_rd.fwd_fenced) cov_bwd_fence.sample(2);
      end
    end
  end

  // VERSION SLOTS
  bit cov_slot_used[NUM_TABLES*4];
  bit cov_old_had_jobs[NUM_TABLES*4];

  initial for (int t = 0; t < NUM_TABLES; t++) cov_slot_used[t*4] = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_ctl.u_tdt.commit_apply) begin
        cov_commit.sample(dut.u_ctl.u_cq.status_idle ? 0 : 1);
        for (int t = 0; t < NUM_TABLES; t++)
          if (dut.u_ctl.u_tdt.tdt_capt_q[t]) begin
            automatic int slot = t * 4 + int'(dut.u_ctl.u_tdt.tdt_next_slot_q[t*VER_W+:VER_W]);
            if (cov_slot_used[slot]) cov_commit.sample(6);
            cov_slot_used[slot] = 1'b1;
          end
      end
      if (dut.u_ctl.u_tdt.tdt_pending_q && |(dut.u_ctl.u_tdt.tdt_capt_q & ~dut.u_ctl.u_tdt.tdt_has_free_q))
        cov_commit.sample(2);
      for (int v = 0; v < NUM_TABLES * 4; v++) begin
        if (dut.u_ctl.u_tdt.ver_old_q[v] && !dut.u_ctl.u_tdt.ver_idle[v]) cov_old_had_jobs[v] = 1'b1;
        if (dut.u_ctl.u_tdt.ver_old_q[v] && dut.u_ctl.u_tdt.ver_idle[v]) begin
          if (cov_old_had_jobs[v]) cov_commit.sample(3);
          cov_old_had_jobs[v] = 1'b0;
          cov_commit.sample(4);
        end
        if (dut.u_ctl.u_tdt.ver_dead_q[v] && dut.u_ctl.u_tdt.swp_round_end &&
            dut.u_ctl.u_tdt.ver_rounds_q[v*2+:2] == 2'd2)
          cov_commit.sample(5);
      end
    end else begin
      for (int v = 0; v < NUM_TABLES * 4; v++) begin
        cov_slot_used[v] = (v % 4) == 0;
        cov_old_had_jobs[v] = 1'b0;
      end
    end
  end

  // DRAIN AND ABORT PHASES
  // The phase is read from the ports at the edge that completes the CMD write: a read of the
  // ring's command area in flight, another control read (port 0, ID 0xC0 and up), a row read, or
  // a stream beat held by TREADY or an output write (AWID 0x00) awaiting its response. Only the
  // command fetch is told apart by ring, so the other phases stand for the stopped ring's jobs
  // when no other ring has traffic.
  localparam int COV_RD_CMD = 0, COV_RD_CTRL = 1, COV_RD_ROW = 2;

  longint cov_ring_base[NUM_RINGS];
  int cov_ring_size[NUM_RINGS];
  byte cov_rd_kind[NUM_PORTS*256][$];
  int cov_rd_cmd[NUM_RINGS];
  int cov_rd_ctrl, cov_rd_row, cov_wr_out;

  function automatic int cov_cmd_ring(input longint addr);
    for (int r = 0; r < NUM_RINGS; r++)
      if (addr >= cov_ring_base[r] && addr < cov_ring_base[r] + (longint'(64) << cov_ring_size[r])) return r;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        cov_ring_base[r] = 0;
        cov_ring_size[r] = 0;
        cov_rd_cmd[r] = 0;
      end
      for (int q = 0; q < NUM_PORTS * 256; q++) cov_rd_kind[q].delete();
      cov_rd_ctrl = 0;
      cov_rd_row = 0;
      cov_wr_out = 0;
    end else begin
      // command written
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b1 &&
          apb.pslverr === 1'b0 && apb.paddr >= 16'h0100 && apb.paddr < 16'h0100 + 16'h0040 * NUM_RINGS) begin
        automatic int ring = (int'(apb.paddr) - 'h100) / 'h40;
        automatic int offset = int'(apb.paddr) % 'h40;
        if (offset == 'h00 && apb.pstrb == 4'hF) cov_ring_base[ring][31:0] = {apb.pwdata[31:6], 6'd0};
        if (offset == 'h04 && apb.pstrb == 4'hF) cov_ring_base[ring][47:32] = apb.pwdata[15:0];
        if (offset == 'h10 && apb.pstrb == 4'hF) cov_ring_size[ring] = int'(apb.pwdata[3:0]);
        if (offset == 'h28 && apb.pstrb[0] && (apb.pwdata[0] || apb.pwdata[1])) begin
          automatic int stop = apb.pwdata[1] ? 1 : 0;
          if (cov_rd_cmd[ring] > 0) cov_ring_stop.sample(stop, 0);
          if (cov_rd_ctrl > 0) cov_ring_stop.sample(stop, 1);
          if (cov_rd_row > 0) cov_ring_stop.sample(stop, 2);
          if (cov_wr_out > 0 || (m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1)) cov_ring_stop.sample(stop, 3);
        end
      end

      // reads in flight, in order per port and ID
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (m_axi_arvalid[p] === 1'b1 && m_axi_arready[p] === 1'b1) begin
          automatic int id = int'(m_axi_arid[p*AXI_ID_W+:AXI_ID_W]);
          automatic longint addr = longint'(m_axi_araddr[p*ADDR_W+:ADDR_W]);
          automatic int ring = cov_cmd_ring(addr);
          automatic byte kind = (p != 0 || id < 'hC0) ? COV_RD_ROW : ring >= 0 ? COV_RD_CMD : COV_RD_CTRL;
          if (kind == COV_RD_CMD) begin
            cov_rd_cmd[ring]++;
            kind = byte'(8 + ring);
          end else if (kind == COV_RD_CTRL) begin
            cov_rd_ctrl++;
          end else begin
            cov_rd_row++;
          end
          cov_rd_kind[p*256+id].push_back(kind);
        end
        if (m_axi_rvalid[p] === 1'b1 && m_axi_rready[p] === 1'b1 && m_axi_rlast[p] === 1'b1) begin
          automatic int id = int'(m_axi_rid[p*AXI_ID_W+:AXI_ID_W]);
          if (cov_rd_kind[p*256+id].size() > 0) begin
            automatic byte kind = cov_rd_kind[p*256+id].pop_front();
            if (kind >= 8) cov_rd_cmd[kind-8]--;
            else if (kind == COV_RD_CTRL) cov_rd_ctrl--;
            else cov_rd_row--;
          end
        end
        if (m_axi_awvalid[p] === 1'b1 && m_axi_awready[p] === 1'b1 && m_axi_awid[p*AXI_ID_W+:AXI_ID_W] == 8'h00)
          cov_wr_out++;
        if (m_axi_bvalid[p] === 1'b1 && m_axi_bready[p] === 1'b1 && m_axi_bid[p*AXI_ID_W+:AXI_ID_W] == 8'h00)
          cov_wr_out--;
      end
    end
  end

  // HAZARD CHAINS
  // Updates are followed at the hazard table's ports, from admission (its entry and row) to
  // the release of the entry after its last write response.
  bit cov_haz_live[64];
  logic [TABLE_W+31:0] cov_haz_key[64];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < 64; e++) cov_haz_live[e] = 1'b0;
    end else begin
      if (dut.u_opt.u_haz.wfn_clr_valid) cov_haz_live[dut.u_opt.u_haz.wfn_clr_entry] = 1'b0;
      if (dut.u_opt.u_haz.admit) begin
        automatic logic [TABLE_W+31:0] key = {dut.u_opt.u_haz.hdr_table, dut.u_opt.u_haz.start_row};
        automatic int in_flight = 1;
        for (int e = 0; e < 64; e++)
          if (cov_haz_live[e] && cov_haz_key[e] == key) in_flight++;
        cov_bwd_hazard.sample(in_flight);
        cov_haz_live[dut.u_opt.u_haz.free_entry] = 1'b1;
        cov_haz_key[dut.u_opt.u_haz.free_entry] = key;
      end
    end
  end

  // BACKWARD SEGMENTS AND FENCES
  int cov_seg_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      cov_seg_full = 0;
    end else begin
      if (dut.u_bwd.tok_overflow) cov_seg_full++;
      if (dut.u_bwd.btk_valid && dut.u_bwd.btk_end && dut.u_bwd.btk_ready) begin
        cov_bwd_segments.sample(cov_seg_full + 1);
        cov_seg_full = 0;
      end
      // a backward command at a ring's head while a commit of its table is pending
      for (int r = 0; r < NUM_RINGS; r++)
        if (dut.u_ctl.u_cq.head_valid[r] && dut.u_ctl.u_cq.head_bwd[r] &&
            int'(dut.u_ctl.u_cq.head_table[r*8+:8]) < NUM_TABLES &&
            dut.u_ctl.u_cq.commit_tables[dut.u_ctl.u_cq.head_table[r*8+:TABLE_W]])
          cov_bwd_fence.sample(0);
      if (dut.u_ctl.u_tdt.tdt_pending_q && |(dut.u_ctl.u_tdt.tdt_capt_q & dut.u_ctl.u_tdt.tdt_bwd_live))
        cov_bwd_fence.sample(1);
      if (|(dut.u_ctl.u_cq.head_valid & dut.u_ctl.u_cq.head_barrier & ~dut.u_ctl.u_cq.ring_jobs_idle))
        cov_bwd_fence.sample(3);
    end
  end
