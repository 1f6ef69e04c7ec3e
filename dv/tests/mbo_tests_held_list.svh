// Held list releases of both classes

class mbo_tests_held_list extends mbo_tests_repair_a;
  // Vendor admin read of three pages, which goes through a PRP list
  static task admin_list_read(output mbo_ref_cmd c);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    int unsigned dwords = 3072;
    host.build_prps(4 * dwords, 0, 0, '{}, prp1, prp2, frames);
    host.admin(host.make_sqe(8'hC2, 0, prp1, prp2, 32'(dwords - 1), 0, $urandom), 0, 0, c,
               frames, 0);
  endtask

  // Wait until the first list group of a command is back
  static task wait_first_group(mbo_ref_cmd c, string what);
    int unsigned waited = 0;
    while ((c.list_reads == 0 || c.pending_list_reads != 0) && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(c.list_reads != 0 && c.pending_list_reads == 0,
                $sformatf("%s: the first list group of %s did not return", what, c.name()));
    repeat (200) @(posedge env.vif.clk);
    env.note($sformatf("tests: first list group of %s back, %0d list reads, dispatched %0d times",
                       c.name(), c.list_reads, c.dispatches));
  endtask

  // Wait for every listed command to be handed over
  static task wait_dispatched(mbo_ref_cmd cmds[$], int unsigned limit, output int unsigned waited);
    waited = 0;
    while (mbo_tests_repair_b::count_dispatched(cmds) < cmds.size() && waited < limit) begin
      @(posedge env.vif.clk);
      waited++;
    end
  endtask

  // Mailbox held with an admin list command waiting for it, then I/O list commands
  static task class_list_mbx_held();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd lists[$];
    mbo_ref_cmd c;
    int unsigned waited;
    int unsigned mailbox_before;
    setup(env, 0, 512);
    pairs(1, 64, 64, sqs);
    host.db_pct = 0;
    env.fw.mbx_bp_pct = 100;
    mailbox_before = env.fw.mbx_log.size();

    // Fill the mailbox offer, then queue an admin list read behind it
    mbo_tests_repair_b::admin_get_queues(c);
    admin_list_read(c);
    wait_first_group(c, "class_list_mbx_held");

    // Send I/O list reads while the mailbox stays held
    for (int n = 0; n < 8; n++) begin
      host.list_rw(sqs[0], 0, 12288, 0, 0, '{}, c);
      lists.push_back(c);
    end
    host.ring(sqs[0]);
    wait_dispatched(lists, 8000, waited);
    env.note($sformatf("tests: %0d of %0d I/O list commands reached the command stream in %0d cycles, %0d mailbox entries taken",
                       mbo_tests_repair_b::count_dispatched(lists), lists.size(), waited,
                       env.fw.mbx_log.size() - mailbox_before));
    expect_true(env.fw.mbx_log.size() == mailbox_before,
                "class_list_mbx_held: the held mailbox took an entry");
    expect_true(mbo_tests_repair_b::count_dispatched(lists) == lists.size(),
                $sformatf("class_list_mbx_held: %0d of %0d I/O list commands reached the command stream while the mailbox was held",
                          mbo_tests_repair_b::count_dispatched(lists), lists.size()));

    env.fw.mbx_bp_pct = 0;
    host.final_check();
  endtask

  // Command stream held with an I/O list command waiting for it, then an admin list command
  static task class_list_cmd_held();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd admin[$];
    mbo_ref_cmd c;
    int unsigned waited;
    setup(env, 0, 512);
    pairs(1, 64, 64, sqs);
    host.db_pct = 0;
    env.be.cmd_bp_pct = 100;

    // Fill the command offer, then queue an I/O list read behind it
    flush(sqs[0], c);
    host.list_rw(sqs[0], 0, 12288, 0, 0, '{}, c);
    host.ring(sqs[0]);
    wait_first_group(c, "class_list_cmd_held");

    // Send admin list reads while the command stream stays held
    for (int n = 0; n < 2; n++) begin
      admin_list_read(c);
      admin.push_back(c);
    end
    wait_dispatched(admin, 8000, waited);
    env.note($sformatf("tests: %0d of %0d admin list commands reached the mailbox in %0d cycles, %0d I/O commands taken",
                       mbo_tests_repair_b::count_dispatched(admin), admin.size(), waited, env.be.commands));
    expect_true(env.be.commands == 0, "class_list_cmd_held: the held command stream took a command");
    expect_true(mbo_tests_repair_b::count_dispatched(admin) == admin.size(),
                $sformatf("class_list_cmd_held: %0d of %0d admin list commands reached the mailbox while the command stream was held",
                          mbo_tests_repair_b::count_dispatched(admin), admin.size()));

    env.be.cmd_bp_pct = 0;
    host.final_check();
  endtask

  // Function 1 fills the command offer and the held stage, then function 0 disables with its
  // own list release queued behind them
  static task disable_list_behind_fn();
    int fns[$] = '{0, 1};
    mbo_host_driver h;
    mbo_host_driver other;
    mbo_ref_sq sq;
    mbo_ref_sq other_sq;
    mbo_ref_cmd c;
    mbo_ref_cmd picked;
    bit [31:0] value;
    bit [63:0] mark;
    int unsigned polls = 0;
    string state = "clear";
    start(fns, 0, 512);
    h = hosts[0];
    other = hosts[1];
    h.create_pair(1, 16, 16, sq);
    other.create_pair(1, 16, 16, other_sq);
    h.db_pct = 0;
    other.db_pct = 0;
    env.be.cmd_bp_pct = 100;

    // Hold a flush and a list read of function 1
    other.submit(other_sq, other.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
    other.list_rw(other_sq, 0, 12288, 0, 0, '{}, c);
    other.ring(other_sq);
    wait_first_group(c, "disable_list_behind_fn");

    // Queue a list read of function 0 behind them
    h.list_rw(sq, 0, 12288, 0, 0, '{}, picked);
    h.ring(sq);
    wait_first_group(picked, "disable_list_behind_fn");

    // Clear CC.EN of function 0 while the stream stays held
    h.halted = 1;
    void'(model.expect_record(EVT_DISABLED, h.fn));
    expect_disable_records(h.fn);
    h.reg_write(14'h14, cc_value(h, 0, 0));
    mark = h.last_response;
    disable_started(h, mark);
    do h.reg_read(14'h1C, value); while (value[0] && env.cycle - mark < 20000);
    if (value[0]) state = "still set";
    env.note($sformatf("tests: CSTS.RDY of function 0 %s %0d cycles after the B of its CC.EN clear, %0d commands taken, %s dispatched %0d times",
                       state, env.cycle - mark, env.be.commands, picked.name(),
                       picked.dispatches));
    expect_true(!value[0],
                "disable_list_behind_fn: the disable of function 0 waited for commands of function 1 that the back end holds");

    // Open the stream and finish the disable
    env.be.cmd_bp_pct = 0;
    while (value[0] && polls < 20000) begin
      h.reg_read(14'h1C, value);
      polls++;
    end
    expect_true(!value[0], "disable_list_behind_fn: CSTS.RDY of function 0 still set with the stream open");
    disable_finished(h, "disable");
    other.wait_done();
    other.settle();
    tags_return(h, "disable_list_behind_fn");
    reenable(h);
    final_all();
  endtask

  // Entries of function 0 fetched behind held entries of function 1 outlive a disable, then
  // function 0 deletes a new SQ of the same ID that has claimed nothing
  static task delete_sq_after_disable();
    int fns[$] = '{0, 1};
    mbo_host_driver h;
    mbo_host_driver other;
    mbo_ref_sq sq;
    mbo_ref_sq other_sq;
    mbo_ref_cmd held[$];
    mbo_ref_cmd dropped[$];
    mbo_fwc_req_t req = '0;
    bit [31:0] value;
    bit [63:0] sent;
    int unsigned polls = 0;
    int unsigned waited = 0;
    string state = "answered";
    start(fns, 0, 512);
    h = hosts[0];
    other = hosts[1];
    h.create_pair(1, 64, 64, sq);
    other.create_pair(1, 64, 64, other_sq);
    h.db_pct = 0;
    other.db_pct = 0;
    env.be.cmd_bp_pct = 100;

    // Fill the I/O side of the parser with flushes of function 1
    for (int n = 0; n < 40; n++) begin
      mbo_ref_cmd c;
      other.submit(other_sq, other.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
      held.push_back(c);
    end
    other.ring(other_sq);
    mbo_tests_repair_b::wait_fetch_settled(held, 1000, 20000);

    // Fetch flushes of function 0 behind them
    for (int n = 0; n < 16; n++) begin
      mbo_ref_cmd c;
      h.submit(sq, h.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
      dropped.push_back(c);
    end
    h.ring(sq);
    mbo_tests_repair_b::wait_fetch_settled(dropped, 1000, 20000);
    env.note($sformatf("tests: command stream held, %0d of %0d flushes of function 1 and %0d of %0d of function 0 fetched",
                       mbo_tests_repair_b::count_fetched(held), held.size(),
                       mbo_tests_repair_b::count_fetched(dropped), dropped.size()));

    // Disable and enable function 0 again, and create SQ 1 anew
    h.halted = 1;
    void'(model.expect_record(EVT_DISABLED, h.fn));
    expect_disable_records(h.fn);
    h.reg_write(14'h14, cc_value(h, 0, 0));
    disable_started(h, h.last_response);
    do begin
      h.reg_read(14'h1C, value);
      polls++;
    end while (value[0] && polls < 20000);
    expect_true(!value[0], "delete_sq_after_disable: CSTS.RDY of function 0 still set");
    disable_finished(h, "disable");
    reenable(h);
    h.create_pair(1, 64, 64, sq);
    h.db_pct = 0;

    // Delete the new SQ while the stream stays held
    mbo_tests_repair_b::race_done = 0;
    req.op = FWC_DELETE_SQ;
    req.fn = FN_W'(h.fn);
    req.qid = QID_W'(1);
    sb.sq_deleting[model.gq(h.fn, 1)] = 1;
    sent = env.cycle;
    fork
      begin
        env.fw.fwc(req, mbo_tests_repair_b::race_rsp);
        mbo_tests_repair_b::race_done = 1;
      end
    join_none
    while (!mbo_tests_repair_b::race_done && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (!mbo_tests_repair_b::race_done) state = "not answered";
    env.note($sformatf("tests: FWC_DELETE_SQ of the new SQ 1 sent at cycle %0d, %s after %0d cycles, %0d commands taken",
                       sent, state, waited, env.be.commands));
    expect_true(mbo_tests_repair_b::race_done,
                "delete_sq_after_disable: the delete of an SQ with nothing claimed waited for entries of the SQ it replaced");

    // Open the stream and finish
    env.be.cmd_bp_pct = 0;
    while (!mbo_tests_repair_b::race_done) @(posedge env.vif.clk);
    expect_true(mbo_tests_repair_b::race_rsp.status == FWS_OK,
                $sformatf("delete_sq_after_disable: FWC_DELETE_SQ answered %0d",
                          mbo_tests_repair_b::race_rsp.status));
    model.delete_sq(h.fn, 1);
    final_all();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "class_list_mbx_held": class_list_mbx_held();
      "class_list_cmd_held": class_list_cmd_held();
      "disable_list_behind_fn": disable_list_behind_fn();
      "delete_sq_after_disable": delete_sq_after_disable();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
