// Held list releases at a disable

class mbo_tests_parse_held extends mbo_tests_class;
  // Vendor admin read of three pages through a PRP list, for any function
  static task admin_list_read_of(mbo_host_driver h, output mbo_ref_cmd c);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    int unsigned dwords = 3072;
    h.build_prps(4 * dwords, 0, 0, '{}, prp1, prp2, frames);
    h.admin(h.make_sqe(8'hC2, 0, prp1, prp2, 32'(dwords - 1), 0, $urandom), 0, 0, c, frames, 0);
  endtask

  // Get Features Number of Queues, answered by firmware without data
  static task get_queues_of(mbo_host_driver h, output mbo_ref_cmd c);
    longint unsigned no_frames[$];
    h.admin(h.make_sqe(8'h0A, 0, 0, 0, 7, 0, 0), 0,
            {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)}, c, no_frames, 0);
  endtask

  static function bit mbx_offers(mbo_ref_cmd c);
    return env.vif.mbx_valid === 1'b1 && int'(env.vif.mbx.fn) == c.fn
        && env.vif.mbx.sqe[31:16] == c.cid;
  endfunction

  static function bit cmd_offers(mbo_ref_cmd c);
    return env.vif.cmd_valid === 1'b1 && int'(env.vif.cmd.fn) == c.fn
        && int'(env.vif.cmd.qid) == c.sqid && env.vif.cmd.sqe[31:16] == c.cid;
  endfunction

  // Wait until every listed command has its CQE
  static task wait_consumed(mbo_ref_cmd cmds[$], int unsigned limit, output int unsigned waited);
    int unsigned done;
    waited = 0;
    do begin
      done = 0;
      foreach (cmds[i]) if (cmds[i].consumed) done++;
      if (done == cmds.size()) break;
      @(posedge env.vif.clk);
      waited++;
    end while (waited < limit);
  endtask

  // Mailbox held with an admin list read waiting behind the offered entry, then CC.EN cleared.
  // The list read must be closed in the block and never reach the mailbox, and I/O list reads
  // must pass the held mailbox before and during the disable.
  static task parse_mbx_disable();
    int fns[$];
    mbo_host_driver h;
    mbo_host_driver io_host;
    mbo_ref_sq sq;
    mbo_ref_cmd offered;
    mbo_ref_cmd picked;
    mbo_ref_cmd first_lists[$];
    mbo_ref_cmd second_lists[$];
    mbo_ref_cmd c;
    bit [31:0] value;
    bit [63:0] mark;
    int unsigned waited;
    int unsigned polls = 0;
    int unsigned mailbox_before;
    bit held_at_disable;
    string state;
    if (TB_FUNCS == 1) fns = '{0};
    else fns = '{0, 1};
    start(fns, 0, 512);
    h = hosts[0];
    io_host = TB_FUNCS == 1 ? h : hosts[1];
    io_host.create_pair(1, 64, 64, sq);
    h.db_pct = 0;
    io_host.db_pct = 0;
    env.fw.mbx_bp_pct = 100;
    mailbox_before = env.fw.mbx_log.size();

    // Hold Get Features on the mailbox, then queue an admin list read behind it
    get_queues_of(h, offered);
    admin_list_read_of(h, picked);
    wait_first_group(picked, "parse_mbx_disable");
    expect_true(mbx_offers(offered),
                "parse_mbx_disable: Get Features is not the entry offered on the held mailbox");
    expect_true(picked.dispatches == 0,
                "parse_mbx_disable: the admin list read reached the held mailbox");

    // Pass I/O list reads by the held mailbox
    for (int n = 0; n < 4; n++) begin
      io_host.list_rw(sq, n % 2, 12288, 0, 0, '{}, c);
      first_lists.push_back(c);
    end
    io_host.ring(sq);
    wait_consumed(first_lists, 20000, waited);
    env.note($sformatf("tests: %0d of %0d I/O list commands completed in %0d cycles with the mailbox held",
                       count_with_cqe(first_lists), first_lists.size(), waited));
    expect_true(count_with_cqe(first_lists) == first_lists.size(),
                "parse_mbx_disable: I/O list commands did not complete while the mailbox was held");

    // Clear CC.EN of function 0 with the mailbox still held
    held_at_disable = mbx_offers(offered) && picked.dispatches == 0
        && env.fw.mbx_log.size() == mailbox_before;
    h.halted = 1;
    void'(model.expect_record(EVT_DISABLED, h.fn));
    expect_disable_records(h.fn);
    h.reg_write(14'h14, cc_value(h, 0, 0));
    mark = h.last_response;
    disable_started(h, mark);
    env.note($sformatf("tests: CC.EN of function 0 cleared with B at cycle %0d, mailbox held %0d, %s waiting with its first list group back",
                       mark, held_at_disable, picked.name()));
    expect_true(held_at_disable,
                "parse_mbx_disable: the mailbox was not held with the list read waiting when CC.EN cleared");

    // Send more I/O list reads of the other function while the disable runs
    if (TB_FUNCS > 1) begin
      for (int n = 0; n < 4; n++) begin
        io_host.list_rw(sq, n % 2, 12288, 0, 0, '{}, c);
        second_lists.push_back(c);
      end
      io_host.ring(sq);
    end

    // Wait for CSTS.RDY to clear with the mailbox still held
    do begin
      h.reg_read(14'h1C, value);
      polls++;
    end while (value[0] && polls < 20000);
    state = value[0] ? "still set" : "clear";
    env.note($sformatf("tests: CSTS.RDY of function 0 %s %0d cycles after the B, %0d mailbox entries taken",
                       state, env.cycle - mark, env.fw.mbx_log.size() - mailbox_before));
    expect_true(!value[0],
                "parse_mbx_disable: the disable waited for the held mailbox");
    expect_true(env.fw.mbx_log.size() == mailbox_before,
                "parse_mbx_disable: the held mailbox took an entry during the disable");
    disable_finished(h, "disable");
    if (TB_FUNCS > 1) begin
      wait_consumed(second_lists, 20000, waited);
      env.note($sformatf("tests: %0d of %0d I/O list commands of function 1 completed %0d cycles after the disable",
                         count_with_cqe(second_lists), second_lists.size(), waited));
      expect_true(count_with_cqe(second_lists) == second_lists.size(),
                  "parse_mbx_disable: I/O list commands of function 1 did not complete during the disable");
    end

    // Open the mailbox and check that only the offered entry leaves
    env.fw.mbx_bp_pct = 0;
    repeat (3000) @(posedge env.vif.clk);
    env.note($sformatf("tests: mailbox open, %s taken %0d times, %s taken %0d times",
                       offered.name(), offered.dispatches, picked.name(), picked.dispatches));
    expect_true(offered.dispatches == 1,
                $sformatf("parse_mbx_disable: the offered Get Features was handed over %0d times",
                          offered.dispatches));
    expect_true(picked.dispatches == 0,
                "parse_mbx_disable: the admin list read that waited at the disable reached the mailbox");
    tags_return(h, "parse_mbx_disable");
    reenable(h);
    final_all();
  endtask

  // Both outputs held by commands of function 0 while list releases of function 1 wait behind
  // them in both classes, then a function-level reset of function 1
  static task parse_flr_held();
    int fns[$] = '{0, 1};
    mbo_host_driver h;
    mbo_host_driver victim;
    mbo_ref_sq sq;
    mbo_ref_sq victim_sq;
    mbo_ref_cmd flush_cmd;
    mbo_ref_cmd features;
    mbo_ref_cmd io_list;
    mbo_ref_cmd admin_list;
    mbo_ref_cmd later_lists[$];
    mbo_ref_cmd c;
    bit [63:0] mark;
    int unsigned waited = 0;
    bit held_at_reset;
    string state;
    if (TB_FUNCS == 1) begin
      env.fail("parse_flr_held: needs the SR-IOV build");
      return;
    end
    start(fns, 0, 512);
    h = hosts[0];
    victim = hosts[1];
    h.create_pair(1, 16, 16, sq);
    victim.create_pair(1, 16, 16, victim_sq);
    h.db_pct = 0;
    victim.db_pct = 0;
    env.be.cmd_bp_pct = 100;
    env.fw.mbx_bp_pct = 100;

    // Hold a flush and Get Features of function 0 on the two outputs
    h.submit(sq, h.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), flush_cmd);
    h.ring(sq);
    get_queues_of(h, features);

    // Queue a list read of each class of function 1 behind them
    victim.list_rw(victim_sq, 0, 12288, 0, 0, '{}, io_list);
    victim.ring(victim_sq);
    admin_list_read_of(victim, admin_list);
    wait_first_group(io_list, "parse_flr_held");
    wait_first_group(admin_list, "parse_flr_held");
    held_at_reset = cmd_offers(flush_cmd) && mbx_offers(features) && io_list.dispatches == 0
        && admin_list.dispatches == 0 && io_list.reports == 0 && admin_list.reports == 0;
    env.note($sformatf("tests: flush and Get Features of function 0 offered %0d, %s and %s of function 1 waiting",
                       held_at_reset, io_list.name(), admin_list.name()));
    expect_true(held_at_reset,
                "parse_flr_held: the outputs were not held by function 0 with both list releases waiting");

    // Reset function 1 with both outputs held
    victim.halted = 1;
    void'(model.expect_record(EVT_FLR_DONE, victim.fn));
    expect_disable_records(victim.fn);
    env.flr_done_seen[victim.fn] = 0;
    flr_pulse(victim, mark);
    disable_started(victim, mark);
    while (!env.flr_done_seen[victim.fn] && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    state = env.flr_done_seen[victim.fn] ? "done" : "not done";
    env.note($sformatf("tests: function-level reset of function 1 %s %0d cycles after cycle %0d, outputs held %0d",
                       state, waited, mark, cmd_offers(flush_cmd) && mbx_offers(features)));
    expect_true(env.flr_done_seen[victim.fn],
                "parse_flr_held: the reset of function 1 waited for outputs held by function 0");
    expect_true(cmd_offers(flush_cmd) && mbx_offers(features),
                "parse_flr_held: the offered commands of function 0 changed during the reset");
    disable_finished(victim, "function-level reset");

    // Open both outputs, then check that function 1 sent nothing and function 0 runs on
    env.be.cmd_bp_pct = 0;
    env.fw.mbx_bp_pct = 0;
    for (int n = 0; n < 4; n++) begin
      h.list_rw(sq, n % 2, 12288, 0, 0, '{}, c);
      later_lists.push_back(c);
    end
    h.ring(sq);
    wait_consumed(later_lists, 20000, waited);
    repeat (1000) @(posedge env.vif.clk);
    env.note($sformatf("tests: outputs open, %s taken %0d times, %s taken %0d times, %0d of %0d list commands of function 0 completed",
                       io_list.name(), io_list.dispatches, admin_list.name(),
                       admin_list.dispatches, count_with_cqe(later_lists), later_lists.size()));
    expect_true(io_list.dispatches == 0 && admin_list.dispatches == 0,
                "parse_flr_held: a list release of function 1 that waited at the reset was handed over");
    expect_true(io_list.reports == 0 && admin_list.reports == 0,
                "parse_flr_held: a list release of function 1 that waited at the reset was reported");
    expect_true(count_with_cqe(later_lists) == later_lists.size(),
                "parse_flr_held: list commands of function 0 did not complete after the reset");
    tags_return(victim, "parse_flr_held");
    reenable(victim);
    final_all();
  endtask

  // A command of the list that waits with its first group back and is not on offer
  static function mbo_ref_cmd waiting_of(mbo_ref_cmd cmds[$]);
    foreach (cmds[i])
      if (cmds[i].list_reads != 0 && cmds[i].pending_list_reads == 0 && cmds[i].dispatches == 0
          && cmds[i].reports == 0 && !cmd_offers(cmds[i]) && !mbx_offers(cmds[i]))
        return cmds[i];
    return null;
  endfunction

  // List commands of both classes on mostly held outputs, then both outputs held and CC.EN
  // cleared at a random point once a command of each class waits with its first group back, in
  // several rounds
  static task parse_mixed_disable();
    int fns[$];
    mbo_host_driver h;
    mbo_ref_sq other_sq;
    int unsigned rounds = 4;
    int unsigned caught_io = 0;
    int unsigned caught_admin = 0;
    if (TB_FUNCS == 1) fns = '{0};
    else fns = '{0, 1};
    start(fns, 0, 1024);
    h = hosts[0];
    if (TB_FUNCS > 1) hosts[1].create_pair(1, 16, 16, other_sq);
    env.mem.latency = 100;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 500;

    for (int round = 0; round < int'(rounds); round++) begin
      mbo_ref_sq sq;
      mbo_ref_cmd io[$];
      mbo_ref_cmd admin[$];
      mbo_ref_cmd io_picked = null;
      mbo_ref_cmd admin_picked = null;
      mbo_ref_cmd c;
      bit [31:0] value;
      bit [63:0] mark;
      int unsigned polls = 0;
      int unsigned waited = 0;
      h.create_pair(1, 16, 16, sq);
      h.db_pct = 0;
      env.be.cmd_bp_pct = 90;
      env.be.h2d_bp_pct = 30;
      env.fw.mbx_bp_pct = 90;

      // Queue list commands of both classes, and of the other function in the SR-IOV build
      for (int n = 0; n < 8; n++) begin
        int chain[$];
        h.list_rw(sq, n % 2, 4096 * $urandom_range(3, 6), 0, -1, chain, c);
        io.push_back(c);
      end
      h.ring(sq);
      for (int n = 0; n < 4; n++) begin
        admin_list_read_of(h, c);
        admin.push_back(c);
      end
      if (TB_FUNCS > 1) begin
        for (int n = 0; n < 4; n++) begin
          int chain[$];
          hosts[1].list_rw(other_sq, n % 2, 4096 * $urandom_range(3, 6), 0, -1, chain, c);
        end
        hosts[1].ring(other_sq);
      end

      // Run mostly held for a while, then hold both outputs until each class has a command waiting
      repeat ($urandom_range(0, 300)) @(posedge env.vif.clk);
      env.be.cmd_bp_pct = 100;
      env.fw.mbx_bp_pct = 100;
      while ((waiting_of(io) == null || waiting_of(admin) == null) && waited < 20000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      repeat ($urandom_range(20, 300)) @(posedge env.vif.clk);
      io_picked = waiting_of(io);
      admin_picked = waiting_of(admin);

      // Clear CC.EN, then open the outputs
      h.halted = 1;
      void'(model.expect_record(EVT_DISABLED, h.fn));
      expect_disable_records(h.fn);
      h.reg_write(14'h14, cc_value(h, 0, 0));
      mark = h.last_response;
      disable_started(h, mark);
      env.be.cmd_bp_pct = 0;
      env.be.h2d_bp_pct = 0;
      env.fw.mbx_bp_pct = 0;
      env.note($sformatf("tests: round %0d, CC.EN cleared with B at cycle %0d, I/O %s and admin %s waiting",
                         round, mark, io_picked != null ? io_picked.name() : "none",
                         admin_picked != null ? admin_picked.name() : "none"));
      do begin
        h.reg_read(14'h1C, value);
        polls++;
      end while (value[0] && polls < 20000);
      expect_true(!value[0], "parse_mixed_disable: CSTS.RDY of function 0 still set");
      disable_finished(h, "disable");

      // Count each class whose waiting command was closed in the block
      repeat (2000) @(posedge env.vif.clk);
      if (io_picked != null && io_picked.dispatches == 0) caught_io++;
      if (admin_picked != null && admin_picked.dispatches == 0) caught_admin++;
      if (io_picked != null)
        env.note($sformatf("tests: %s handed over %0d times", io_picked.name(),
                           io_picked.dispatches));
      if (admin_picked != null)
        env.note($sformatf("tests: %s handed over %0d times", admin_picked.name(),
                           admin_picked.dispatches));
      if (TB_FUNCS > 1) begin
        hosts[1].wait_done();
        hosts[1].settle();
      end
      tags_return(h, $sformatf("parse_mixed_disable round %0d", round));
      reenable(h);
    end
    env.note($sformatf("tests: %0d of %0d disables closed a waiting I/O list command, %0d a waiting admin list command",
                       caught_io, rounds, caught_admin));
    expect_true(caught_io != 0 && caught_admin != 0,
                "parse_mixed_disable: no disable closed a waiting list command of each class");

    // Run list commands of both classes again
    begin
      mbo_ref_sq sq;
      mbo_ref_cmd c;
      h.create_pair(1, 16, 16, sq);
      for (int n = 0; n < 6; n++) begin
        int chain[$];
        h.list_rw(sq, n % 2, 16384, 0, -1, chain, c);
      end
      h.ring(sq);
      admin_list_read_of(h, c);
    end
    final_all();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "parse_mbx_disable": parse_mbx_disable();
      "parse_flr_held": parse_flr_held();
      "parse_mixed_disable": parse_mixed_disable();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
