// Bus mastering, class independence, write contexts and checker cases

class mbo_tests_repair_b extends mbo_tests_ctrl;
  // Handshakes of the firmware control request and of the BAR write, by cycle
  static bit [63:0] fwc_taken;
  static bit [63:0] bar_aw_taken;
  static bit [63:0] bar_w_taken;
  static bit watch_on;

  // Response of the delete that a case forks off
  static mbo_fwc_rsp_t race_rsp;
  static bit race_done;

  // Get Features Number of Queues, which firmware answers at once without data
  static task admin_get_queues(output mbo_ref_cmd c);
    longint unsigned no_frames[$];
    host.admin(host.make_sqe(8'h0A, 0, 0, 0, 7, 0, 0), 0,
               {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)}, c, no_frames, 0);
  endtask

  static function int unsigned count_fetched(mbo_ref_cmd cmds[$]);
    int unsigned count = 0;
    foreach (cmds[i]) if (cmds[i].fetched) count++;
    return count;
  endfunction

  static function int unsigned count_dispatched(mbo_ref_cmd cmds[$]);
    int unsigned count = 0;
    foreach (cmds[i]) if (cmds[i].dispatches != 0) count++;
    return count;
  endfunction

  // Wait until every listed command is fetched or the fetches stop for a while
  static task wait_fetch_settled(mbo_ref_cmd cmds[$], int unsigned quiet, int unsigned limit);
    int unsigned last = 0;
    int unsigned still = 0;
    int unsigned waited = 0;
    while (count_fetched(cmds) < cmds.size() && (last == 0 || still < quiet) && waited < limit)
    begin
      @(posedge env.vif.clk);
      waited++;
      still = count_fetched(cmds) == last ? still + 1 : 0;
      last = count_fetched(cmds);
    end
  endtask

  // Bus mastering cleared while an address waits for its ready and more accesses are queued
  // The scoreboard checks every access issued after the clear. At most one read, the one on
  // offer, and at most nine writes may be issued. Each write but the one on offer must have its
  // first W beat on the bus by the cycle after the clear or before its AW is first offered. The
  // ports do not show when the block took a beat from its client, so a write begun inside the
  // block after the clear passes when its beats lead its AW, and one begun before the clear
  // that shows neither sign fails.
  static task bme_phase(mbo_ref_sq sq, bit h2d);
    string kind = h2d ? "read" : "write";
    mbo_ref_cmd cmds[$];
    longint unsigned reads_before = sb.data_reads;
    longint unsigned writes_before = sb.data_writes;
    longint unsigned offered_before = sb.bme_on_offer;
    longint unsigned begun_before = sb.bme_begun;
    longint unsigned reads_at_clear;
    longint unsigned writes_at_clear;
    longint unsigned issued;
    longint unsigned allowed = h2d ? 1 : 64'(sb.bme_write_limit);
    bit offered;
    bit [63:0] offer_addr;
    bit [63:0] clear_cycle;
    int unsigned waited = 0;
    int unsigned failed = 0;

    // Start four 16 KiB transfers and wait until their data moves
    env.be.hold_completions = 1;
    for (int n = 0; n < 4; n++) begin
      mbo_ref_cmd c;
      host.rw(sq, int'(h2d), 16384, 0, c);
      cmds.push_back(c);
    end
    host.ring(sq);
    while ((h2d ? sb.data_reads - reads_before < 4 : sb.data_writes - writes_before < 2) &&
           waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(waited < 20000, $sformatf("bme_clear_queued: no data %s under way", kind));

    // Hold the address channel, then clear bus mastering with an address on offer
    if (h2d) env.mem.ar_bp_pct = 100;
    else env.mem.aw_bp_pct = 100;
    repeat (100) @(posedge env.vif.clk);
    offered = h2d ? env.vif.m_axi_arvalid : env.vif.m_axi_awvalid;
    offer_addr = h2d ? env.vif.m_axi_araddr : env.vif.m_axi_awaddr;
    expect_true(offered, $sformatf("bme_clear_queued: no %s address on offer after 100 held cycles",
                                   kind));
    reads_at_clear = sb.data_reads;
    writes_at_clear = sb.data_writes;
    env.bus_master_en[host.fn] = 0;
    clear_cycle = env.cycle;
    sb.bus_master_cleared(host.fn);
    env.note($sformatf("tests: bus mastering cleared in cycle %0d with the %s address %h on offer, W up to %0d bursts ahead of the AW offers so far",
                       clear_cycle, kind, offer_addr, env.mem.w_lead_max));
    repeat (20) @(posedge env.vif.clk);
    env.mem.ar_bp_pct = 0;
    env.mem.aw_bp_pct = 0;
    env.note($sformatf("tests: %s ready raised in cycle %0d", kind, env.cycle));

    // The blocked transfers end inside the block, their completions wait
    waited = 0;
    while (env.be.held.size() < cmds.size() && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(env.be.held.size() == cmds.size(),
                $sformatf("bme_clear_queued: %0d of %0d transfers ended with bus mastering off",
                          env.be.held.size(), cmds.size()));
    repeat (200) @(posedge env.vif.clk);
    issued = h2d ? sb.data_reads - reads_at_clear : sb.data_writes - writes_at_clear;
    env.note($sformatf("tests: %0d data %ss issued after the clear, %0d on offer at the clear%s, at most %0d allowed",
                       issued, kind, sb.bme_on_offer - offered_before,
                       h2d ? "" : $sformatf(", %0d with W beats begun", sb.bme_begun - begun_before),
                       allowed));

    // The held address cannot be withdrawn, so exactly it is issued, with only begun writes
    expect_true(sb.bme_on_offer - offered_before == 1,
                $sformatf("bme_clear_queued: %0d %s addresses issued from before the clear, the one on offer expected",
                          sb.bme_on_offer - offered_before, kind));
    expect_true(issued <= allowed,
                $sformatf("bme_clear_queued: %0d data %ss issued after the clear, at most %0d allowed",
                          issued, kind, allowed));

    // Restore bus mastering before any CQE is written
    env.bus_master_en[host.fn] = 1;
    repeat (10) @(posedge env.vif.clk);
    env.be.release_completions();
    host.wait_done();
    foreach (cmds[i]) if (cmds[i].read_error || cmds[i].write_error) failed++;
    env.note($sformatf("tests: %s phase done, %0d of %0d commands ended with a blocked %s",
                       kind, failed, cmds.size(), kind));
    expect_true(failed != 0, $sformatf("bme_clear_queued: no %s was blocked", kind));
  endtask

  static task bme_clear_queued();
    mbo_ref_sq sqs[$];
    setup(env, 2, 64);
    env.mem.latency = 200;
    env.be.min_service = 20;
    env.be.max_service = 60;
    pairs(2, 8, 8, sqs);
    host.db_pct = 0;
    void'(model.expect_record(ERR_BME_BLOCKED, host.fn, -1, -1, 1, 512));
    bme_phase(sqs[0], 1);
    bme_phase(sqs[1], 0);
    host.final_check();
  endtask

  // Command stream held, admin commands rung behind fetched I/O entries
  static task class_cmd_held();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd io[$];
    mbo_ref_cmd admin[$];
    bit [63:0] rung;
    int unsigned waited = 0;
    setup(env);
    pairs(2, 64, 64, sqs);
    host.db_pct = 0;
    env.be.cmd_bp_pct = 100;
    for (int n = 0; n < 60; n++) begin
      mbo_ref_cmd c;
      flush(sqs[n % 2], c);
      io.push_back(c);
    end
    foreach (sqs[i]) host.ring(sqs[i]);
    wait_fetch_settled(io, 1000, 20000);
    env.note($sformatf("tests: command stream held, %0d of %0d I/O entries fetched",
                       count_fetched(io), io.size()));
    expect_true(count_fetched(io) == io.size(),
                $sformatf("class_cmd_held: %0d of %0d I/O entries fetched behind the held command stream",
                          count_fetched(io), io.size()));

    for (int n = 0; n < 10; n++) begin
      mbo_ref_cmd c;
      admin_get_queues(c);
      admin.push_back(c);
    end
    rung = env.cycle;
    while (count_dispatched(admin) < admin.size() && waited < 8000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: %0d of %0d admin commands reached the mailbox in %0d cycles from cycle %0d, %0d I/O commands taken",
                       count_dispatched(admin), admin.size(), waited, rung, env.be.commands));
    expect_true(env.be.commands == 0, "class_cmd_held: the held command stream took a command");
    expect_true(count_dispatched(admin) == admin.size(),
                $sformatf("class_cmd_held: %0d of %0d admin commands reached the mailbox while the command stream was held",
                          count_dispatched(admin), admin.size()));

    env.be.cmd_bp_pct = 0;
    host.final_check();
  endtask

  // Mailbox held, I/O commands rung behind fetched admin entries
  static task class_mbx_held();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd io[$];
    mbo_ref_cmd admin[$];
    bit [63:0] rung;
    int unsigned waited = 0;
    int unsigned mailbox_before;
    int unsigned admin_tags;
    setup(env);
    pairs(2, 64, 64, sqs);
    host.db_pct = 0;
    env.fw.mbx_bp_pct = 100;
    mailbox_before = env.fw.mbx_log.size();
    for (int n = 0; n < 10; n++) begin
      mbo_ref_cmd c;
      admin_get_queues(c);
      admin.push_back(c);
    end
    wait_fetch_settled(admin, 1000, 20000);
    env.note($sformatf("tests: mailbox held, %0d of %0d admin entries fetched",
                       count_fetched(admin), admin.size()));

    // Each admin fetch needs a free admin tag, and a function of the SR-IOV build has 8
    admin_tags = TB_FUNCS == 1 ? admin_tags_of(TB_FUNCS) : ADMIN_TAGS_PER_VF;
    expect_true(count_fetched(admin) == (admin.size() < admin_tags ? admin.size() : admin_tags),
                $sformatf("class_mbx_held: %0d of %0d admin entries fetched behind the held mailbox, %0d admin tags",
                          count_fetched(admin), admin.size(), admin_tags));

    for (int n = 0; n < 60; n++) begin
      mbo_ref_cmd c;
      flush(sqs[n % 2], c);
      io.push_back(c);
    end
    foreach (sqs[i]) host.ring(sqs[i]);
    rung = env.cycle;
    while (count_dispatched(io) < io.size() && waited < 8000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: %0d of %0d I/O commands reached the command stream in %0d cycles from cycle %0d, %0d mailbox entries taken",
                       count_dispatched(io), io.size(), waited, rung,
                       env.fw.mbx_log.size() - mailbox_before));
    expect_true(env.fw.mbx_log.size() == mailbox_before,
                "class_mbx_held: the held mailbox took an entry");
    expect_true(count_dispatched(io) == io.size(),
                $sformatf("class_mbx_held: %0d of %0d I/O commands reached the command stream while the mailbox was held",
                          count_dispatched(io), io.size()));

    env.fw.mbx_bp_pct = 0;
    host.final_check();
  endtask

  // Every list slot taken by commands whose completions are held, then an admin command.
  // The specification lets I/O commands wait behind a list command of their class, so the
  // flushes on the other SQ are only counted while the slots are full.
  static task class_list_slots();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd lists[$];
    mbo_ref_cmd flushes[$];
    mbo_ref_cmd admin[$];
    mbo_ref_cmd c;
    longint unsigned last = 0;
    int unsigned still = 0;
    int unsigned waited = 0;
    bit [63:0] rung;
    setup(env, 0, 512);
    pairs(2, 64, 64, sqs);
    host.db_pct = 0;
    env.be.hold_completions = 1;
    for (int n = 0; n < 40; n++) begin
      host.list_rw(sqs[0], 0, 12288, 0, 0, '{}, c);
      lists.push_back(c);
    end
    host.ring(sqs[0]);
    while ((last == 0 || still < 1000) && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
      still = env.be.commands == last ? still + 1 : 0;
      last = env.be.commands;
    end
    waited = 0;
    while (env.be.held.size() < count_dispatched(lists) && waited < 40000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: %0d of %0d list commands released, %0d completions held",
                       count_dispatched(lists), lists.size(), env.be.held.size()));
    expect_true(count_dispatched(lists) >= 32,
                $sformatf("class_list_slots: only %0d list commands released, 32 slots expected taken",
                          count_dispatched(lists)));
    expect_true(count_dispatched(lists) < lists.size(),
                "class_list_slots: every list command released, so the list slots never filled");

    for (int n = 0; n < 10; n++) begin
      flush(sqs[1], c);
      flushes.push_back(c);
    end
    host.ring(sqs[1]);
    admin_get_queues(c);
    admin.push_back(c);
    rung = env.cycle;
    waited = 0;
    while (count_dispatched(admin) == 0 && waited < 8000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    repeat (500) @(posedge env.vif.clk);
    env.note($sformatf("tests: admin command %s the mailbox %0d cycles after cycle %0d, %0d of %0d flushes released, %0d list commands released",
                       count_dispatched(admin) != 0 ? "reached" : "did not reach", waited, rung,
                       count_dispatched(flushes), flushes.size(), count_dispatched(lists)));
    expect_true(count_dispatched(admin) != 0,
                "class_list_slots: the admin command did not reach the mailbox while the I/O list commands held every list slot");

    env.be.release_completions();
    host.final_check();
  endtask

  // Random read with a PRP1 dword offset, through a list beyond two pages
  static task offset_read(mbo_ref_sq sq, int unsigned length, output mbo_ref_cmd c);
    if (length <= 8192) host.rw(sq, 0, length, two_page_offset(length), c);
    else host.list_rw(sq, 0, length, 4 * $urandom_range(0, 1023), -1, '{}, c);
  endtask

  // D2H packets interleaved across exactly 32 tags, every data write counted in bursts
  static task d2h_interleave_32_tags();
    mbo_ref_sq sqs[$];
    int unsigned rounds = 12;
    int unsigned open_tags = 32;
    int queues = TB_IOQ_PER_FUNC < 12 ? TB_IOQ_PER_FUNC : 12;
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("OPEN_TAGS=%d", open_tags));
    setup(env, 0, 1024);
    pairs(queues, 64, 64, sqs);
    host.db_pct = 0;
    env.mem.latency = 5;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 35;
    env.be.max_packet_beats = 4;
    env.be.min_service = 1;
    env.be.max_service = 40;
    env.d2h_port.max_open_tags = open_tags;
    sb.check_write_bursts = 1;
    for (int unsigned round = 0; round < rounds; round++) begin
      mbo_ref_sq used[$] = sqs;
      int unsigned count = $urandom_range(8, int'(queues));
      longint unsigned checked = sb.bursts_checked;
      int unsigned errors = env.errors;
      used.shuffle();
      while (used.size() > count) void'(used.pop_back());
      for (int n = 0; n < 36; n++) begin
        mbo_ref_cmd c;
        offset_read(used[n % count], 512 * $urandom_range(2, 24), c);
      end
      foreach (used[i]) host.ring(used[i]);
      host.wait_done();
      env.note($sformatf("tests: round %0d on %0d SQs, %0d commands checked for whole bursts, %0d errors, at most %0d tags open",
                         round, count, sb.bursts_checked - checked, env.errors - errors,
                         env.d2h_port.peak_open_tags));
      expect_true(sb.bursts_checked - checked == 36,
                  $sformatf("d2h_interleave_32_tags: round %0d, %0d of 36 commands checked for whole bursts",
                            round, sb.bursts_checked - checked));
    end
    expect_true(env.d2h_port.peak_open_tags == open_tags,
                $sformatf("d2h_interleave_32_tags: at most %0d tags were open at once, %0d expected",
                          env.d2h_port.peak_open_tags, open_tags));
    host.final_check();
  endtask

  // Limit lowered below the outstanding count of a function
  static task fn_limit_lowered();
    mbo_ref_sq sqs[$];
    int fns[$] = '{1};
    int limit = $urandom_range(2, 10);
    longint unsigned fetched_before;
    bit [63:0] released;
    bit [63:0] resumed = 0;
    int unsigned waited = 0;
    void'($value$plusargs("LIMIT=%d", limit));
    start(fns);
    env.mem.latency = 100;
    fn_queues(fns, 4, 32, sqs);
    env.be.hold_completions = 1;
    for (int n = 0; n < 40; n++) begin
      mbo_ref_cmd c;
      host.submit(sqs[n % 4], host.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
    end
    foreach (sqs[i]) host.ring(sqs[i]);
    while (env.be.held.size() < 40 && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(env.be.held.size() == 40,
                $sformatf("fn_limit_lowered: %0d of 40 completions held", env.be.held.size()));
    env.note($sformatf("tests: function 1 has %0d I/O commands outstanding, completions held",
                       arb.fetched_io[1] - arb.acked_io[1]));

    // Lower the limit, then ring more entries that must wait
    env.fw.set_fn_arb(1, limit, 0);
    arb.set_fn_arb(1, limit, 0);
    arb.limit[1] = limit;
    env.note($sformatf("tests: limit of function 1 lowered to %0d in cycle %0d", limit, env.cycle));
    fetched_before = arb.fetched_io[1];
    for (int n = 0; n < 20; n++) begin
      mbo_ref_cmd c;
      host.submit(sqs[n % 4], host.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
    end
    foreach (sqs[i]) host.ring(sqs[i]);
    repeat (3000) @(posedge env.vif.clk);
    env.note($sformatf("tests: %0d I/O entries of function 1 fetched in 3000 cycles at the limit",
                       arb.fetched_io[1] - fetched_before));
    expect_true(arb.fetched_io[1] == fetched_before,
                $sformatf("fn_limit_lowered: %0d entries fetched with 40 outstanding and limit %0d",
                          arb.fetched_io[1] - fetched_before, limit));

    // Completions bring the function below its limit and it goes on
    released = env.cycle;
    env.be.release_completions();
    waited = 0;
    while (arb.fetched_io[1] == fetched_before && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    foreach (arb.recs[i])
      if (resumed == 0 && arb.recs[i].fn == 1 && arb.recs[i].qid != 0 &&
          arb.recs[i].cycle >= released)
        resumed = arb.recs[i].cycle;
    env.note($sformatf("tests: completions released in cycle %0d, first fetch of function 1 in cycle %0d with %0d CQEs acknowledged",
                       released, resumed, arb.acked_io[1]));
    expect_true(resumed != 0, "fn_limit_lowered: function 1 fetched nothing after its completions");
    final_all();
  endtask

  // Handshake cycles of the control request and of the BAR write
  static task watch_handshakes();
    watch_on = 1;
    fork
      while (watch_on) begin
        @(posedge env.vif.clk);
        #(TB_SAMPLE_PS);
        if (env.vif.fwc_req_valid && env.vif.fwc_req_ready) fwc_taken = env.cycle;
        if (env.vif.s_axil_awvalid && env.vif.s_axil_awready) bar_aw_taken = env.cycle;
        if (env.vif.s_axil_wvalid && env.vif.s_axil_wready) bar_w_taken = env.cycle;
      end
    join_none
  endtask

  // One delete of an empty SQ and a doorbell to it that leaves its tail, spaced by a cycle count
  static task delete_race_case(int unsigned qid, int post_spacing, output int spacing,
                               output int outcome);
    mbo_ref_sq sq = model.sqs[model.gq(host.fn, qid)];
    mbo_fwc_req_t req = '0;
    int unsigned records = 0;
    int unsigned tail = sq.db_tail % sq.size;
    int delete_at = post_spacing < 0 ? -post_spacing : 0;
    int doorbell_at = delete_at + post_spacing;
    race_done = 0;
    req.op = FWC_DELETE_SQ;
    req.fn = FN_W'(host.fn);
    req.qid = QID_W'(qid);
    env.bar.wait_posted();
    foreach (env.fw.err_log[i]) if (env.fw.err_log[i].code == ERR_DB_DELETED) records++;
    void'(model.expect_record(ERR_DB_DELETED, host.fn, int'(qid), longint'(tail), 0, 1));

    // Post both requests from their own cycles
    for (int t = 0; t <= delete_at || t <= doorbell_at; t++) begin
      if (t == delete_at)
        fork
          begin
            env.fw.fwc(req, race_rsp);
            race_done = 1;
          end
        join_none
      if (t == doorbell_at) host.post_reg(14'h1000 + 14'(8 * qid), tail);
      @(posedge env.vif.clk);
    end
    while (!race_done) @(posedge env.vif.clk);
    expect_true(race_rsp.status == FWS_OK,
                $sformatf("delete_sq_doorbell_race: FWC_DELETE_SQ answered %0d", race_rsp.status));
    env.bar.wait_posted();
    model.delete_sq(host.fn, int'(qid));
    repeat (300) @(posedge env.vif.clk);

    // No record when the doorbell was applied first, ERR_DB_DELETED when it was checked after
    spacing = int'(bar_aw_taken > bar_w_taken ? bar_aw_taken : bar_w_taken) - int'(fwc_taken);
    outcome = 0;
    foreach (env.fw.err_log[i]) if (env.fw.err_log[i].code == ERR_DB_DELETED) outcome++;
    outcome -= int'(records);
    expect_true(outcome <= 1, $sformatf("delete_sq_doorbell_race: %0d ERR_DB_DELETED records for one doorbell",
                                        outcome));
    expect_true(sq.fetch_reads == 0, $sformatf("delete_sq_doorbell_race: SQ %0d fetched %0d times",
                                               qid, sq.fetch_reads));
  endtask

  static task delete_sq_doorbell_race();
    mbo_ref_sq sq;
    int unsigned qid = 2;
    int correction = 0;
    bit covered[int];
    setup(env);
    host.create_pair(qid, 8, 8, sq);
    watch_handshakes();
    for (int target = -4; target <= 12; target++) begin
      for (int attempt = 0; attempt < 3 && !covered.exists(target); attempt++) begin
        int spacing;
        int outcome;
        delete_race_case(qid, target + correction, spacing, outcome);
        covered[spacing] = 1;
        env.note($sformatf("tests: delete request taken in cycle %0d, doorbell in cycle %0d (%0d cycles after), %s",
                           fwc_taken, fwc_taken + 64'(longint'(spacing)), spacing,
                           outcome == 0 ? "no record" : "ERR_DB_DELETED"));
        correction += target - spacing;
        host.create_sq(qid, 8, qid, 0, sq);
      end
      expect_true(covered.exists(target), $sformatf("delete_sq_doorbell_race: spacing %0d not reached",
                                                    target));
    end
    watch_on = 0;
    for (int n = 0; n < 4; n++) begin
      mbo_ref_cmd c;
      host.rw(sq, n % 2, 4096, 0, c);
    end
    host.final_check();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "bme_clear_queued": bme_clear_queued();
      "class_cmd_held": class_cmd_held();
      "class_mbx_held": class_mbx_held();
      "class_list_slots": class_list_slots();
      "d2h_interleave_32_tags": d2h_interleave_32_tags();
      "fn_limit_lowered": fn_limit_lowered();
      "delete_sq_doorbell_race": delete_sq_doorbell_race();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
