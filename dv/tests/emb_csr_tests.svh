  // INITIALIZATION SWEEP LENGTH
  // Cycle 0 is the rising edge of clk after which rst_n is high. The synchronizer releases the
  // internal reset at edge 2, the sweep runs to edge 1,026, and an access that waited in it
  // completes at edge 1,027.
  localparam int SWEEP_FIRST_ACCESS = 1027;

  task automatic sweep_access(input string label, input int first_access);
    int status;
    longint done;
    errlog_poll = 1'b0;
    drain_errlog();
    rst_n <= 1'b0;
    @(posedge clk);
    emb_model_reset();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;

    // STATUS read posted in the cycle of the release
    rd('h008, status);
    done = cycle - release_cycle;
    $display("METRIC %s_first_access_cycle %0d %0d", label, done, first_access);
    if (done != first_access)
      fail($sformatf("%s: an access started in the sweep completed in cycle %0d, not %0d", label,
                     done, first_access));
    if (!status[0]) fail($sformatf("%s: STATUS.init_done clear in the first access", label));
    errlog_poll = 1'b1;
  endtask

  task automatic test_reset_sweep();
    int saved_gap, saved_gap_max;
    saved_gap = apb.gap;
    saved_gap_max = apb.gap_max;
    apb.gap = 0;
    apb.gap_max = 0;

    sweep_access("reset_sweep", SWEEP_FIRST_ACCESS);

    // the same after a reset that falls in the sweep of the one before
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (300) @(posedge clk);
    sweep_access("reset_sweep_again", SWEEP_FIRST_ACCESS);

    apb.gap = saved_gap;
    apb.gap_max = saved_gap_max;
  endtask

  // WRITE POSTED DURING RESET
  // A write started while rst_n is low waits through the reset and the sweep, completes in the
  // same cycle as an access started in the sweep, and takes effect.
  task automatic test_reset_apb_write();
    int value;
    bit err;
    longint done;
    apb.gap = 0;
    apb.gap_max = 0;
    errlog_poll = 1'b0;
    drain_errlog();
    rst_n <= 1'b0;
    @(posedge clk);
    emb_model_reset();
    fork
      apb.write('h04C, 5, err);
      begin
        repeat (10) @(posedge clk);
        rst_n <= 1'b1;
        release_cycle = cycle;
      end
    join
    done = cycle - release_cycle;
    $display("METRIC reset_write_done_cycle %0d %0d", done, SWEEP_FIRST_ACCESS);
    if (err) fail("write posted during reset got PSLVERR");
    if (done != SWEEP_FIRST_ACCESS)
      fail($sformatf("write posted during reset completed in cycle %0d, not %0d", done, SWEEP_FIRST_ACCESS));
    rd('h04C, value);
    if (value != 5) fail($sformatf("BWD_READ_LIMIT reads %0d after a write posted during reset, 5 expected", value));
    wr('h04C, 16);
    errlog_poll = 1'b1;
  endtask
