// Fetch slots of one class held

class mbo_tests_fetch_held extends mbo_tests_parse_held;
  // Admin commands one at a time while every I/O slot waits on the held command stream
  // In the SR-IOV build the I/O SQs belong to function 1, so the admin SQ of function 0 meets
  // the round of another function.
  static task fetch_admin_io_held();
    int fns[$];
    mbo_host_driver h;
    mbo_host_driver other;
    mbo_ref_sq sqs[$];
    mbo_ref_cmd io[$];
    mbo_ref_cmd admin[$];
    int unsigned fetched;
    int unsigned handed = 0;
    int unsigned longest = 0;
    if (TB_FUNCS > 1) fns = '{0, 1};
    else fns = '{0};
    start(fns, 0, 1024, 33, 64);
    h = hosts[0];
    other = hosts[fns[fns.size()-1]];
    other.create_cq(1, 1024);
    for (int q = 1; q <= 8; q++) begin
      mbo_ref_sq sq;
      other.create_sq(q, 128, 1, 0, sq);
      sqs.push_back(sq);
    end
    env.note($sformatf("tests: admin SQ of function 0, eight I/O SQs of 128 entries in function %0d",
                       other.fn));
    h.db_pct = 0;
    other.db_pct = 0;
    env.be.cmd_bp_pct = 100;
    repeat (2) @(posedge env.vif.clk);
    watch_ports();

    // Ring 120 reads of 512 bytes on each I/O SQ
    for (int n = 0; n < 120; n++) begin
      foreach (sqs[i]) begin
        mbo_ref_cmd c;
        other.rw(sqs[i], 0, 512, 0, c);
        io.push_back(c);
      end
    end
    foreach (sqs[i]) other.ring(sqs[i]);
    env.note($sformatf("tests: %0d reads rung at cycle %0d with cmd_ready low", io.size(),
                       env.cycle));

    // Check that the I/O backlog has taken its slots
    repeat (3000) @(posedge env.vif.clk);
    fetched = mbo_tests_repair_b::count_fetched(io);
    env.note($sformatf("tests: %0d of %0d reads fetched by cycle %0d, %0d taken on the command stream",
                       fetched, io.size(), env.cycle, cmd_handshakes));
    expect_true(fetched >= 200,
                $sformatf("fetch_admin_io_held: only %0d reads fetched behind the held command stream, 200 needed",
                          fetched));
    expect_true(cmd_ready_cycles == 0 && cmd_handshakes == 0,
                "fetch_admin_io_held: cmd_ready rose while the command stream was to be held");

    // Ring eight Get Features one at a time, each after the last reached the mailbox
    for (int n = 0; n < 8; n++) begin
      mbo_ref_cmd c;
      int unsigned waited = 0;
      get_queues_of(h, c);
      admin.push_back(c);
      while (c.dispatches == 0 && waited < 2000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      env.note($sformatf("tests: Get Features %0d %s the mailbox after %0d cycles, %0d reads fetched",
                         n, c.dispatches != 0 ? "reached" : "did not reach", waited,
                         mbo_tests_repair_b::count_fetched(io)));
      if (c.dispatches == 0) break;
      handed++;
      if (waited > longest) longest = waited;
    end
    env.note($sformatf("tests: %0d of 8 Get Features handed over, longest wait %0d cycles, %0d mailbox handshakes",
                       handed, longest, mbx_handshakes));
    expect_true(cmd_ready_cycles == 0 && cmd_handshakes == 0,
                "fetch_admin_io_held: the held command stream took a command");
    expect_true(handed == 8,
                $sformatf("fetch_admin_io_held: Get Features %0d of function 0 did not reach the mailbox within 2000 cycles while %0d reads of function %0d waited for the held command stream",
                          handed, fetched, other.fn));

    // Open the stream and drain every command
    watch_on = 0;
    env.be.cmd_bp_pct = 0;
    env.note("tests: cmd_ready opened");
    final_all();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "fetch_admin_io_held": fetch_admin_io_held();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
