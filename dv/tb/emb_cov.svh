  // FUNCTIONAL COVERAGE
  localparam int COV_OP = 0, COV_STATUS = 1, COV_FMT = 2, COV_DIM = 3, COV_POOL = 4, COV_OFMT = 5;
  localparam int COV_IDX64 = 6, COV_WFLAG = 7, COV_STRIDE = 8, COV_SCALE = 9, COV_POLICY = 10;
  localparam int COV_OPT = 11, COV_MEM = 12, COV_ROW_BYTES = 13, COV_VALID = 14;

  int cov_op, cov_status, cov_fmt, cov_pool, cov_ofmt, cov_idx64, cov_wflag;
  int cov_scale, cov_opt, cov_mem;
  int cov_dim_class;  // 0 dim 4, 1 under one beat, 2 not a multiple of LANES, 3 dim 1,024
  int cov_stride_kind;  // 0 8 bytes, 1 16, 2 32, 3 row size in 64-byte steps, 4 padded past it
  int cov_err_code, cov_err_policy;
  int cov_int_cause;
  int cov_taken;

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

  covergroup cg_error;
    cp_code: coverpoint cov_err_code {
      bins index_range = {1}; bins row_slverr = {2}; bins row_decerr = {3}; bins ctrl_slverr = {4};
      bins ctrl_decerr = {5}; bins write = {6}; bins fetch = {7}; bins bad_offsets = {8};
    }
    cp_policy: coverpoint cov_err_policy {bins zero = {0}; bins fault = {1};}
    x_code_policy: cross cp_code, cp_policy;
  endgroup

  covergroup cg_interrupt;
    cp_cause: coverpoint cov_int_cause {
      bins completion = {0}; bins fetch_error = {1}; bins ring_stopped = {2}; bins log_added = {3};
      bins log_dropped = {4}; bins commit_applied = {5};
    }
  endgroup

  cg_fwd_job   cov_fwd_job = new;
  cg_job_index cov_job_index = new;
  cg_table     cov_table = new;
  cg_stride    cov_stride = new;
  cg_scale     cov_scale_cg = new;
  cg_status    cov_status_cg = new;
  cg_bwd_job   cov_bwd_job = new;
  cg_error     cov_error = new;
  cg_interrupt cov_interrupt = new;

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

  // REGISTER READS
  // Error records and interrupt causes are taken from the reads that the tests make.
  task automatic cov_apb_read(input int addr, input int data);
    if (addr == 'h028 && data != 0) begin
      cov_err_code = data & 'hFF;
      cov_err_policy = emb_cov_table_policy((data >> 16) & 'hFF);
      cov_error.sample();
    end
    if (addr == 'h018) begin
      if (data & 'hFF) begin
        cov_int_cause = 0;
        cov_interrupt.sample();
      end
      if (data & 'hFF00) begin
        cov_int_cause = 1;
        cov_interrupt.sample();
      end
      if (data & 'hFF0000) begin
        cov_int_cause = 2;
        cov_interrupt.sample();
      end
      for (int b = 24; b <= 26; b++)
        if (data[b]) begin
          cov_int_cause = b - 21;
          cov_interrupt.sample();
        end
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
