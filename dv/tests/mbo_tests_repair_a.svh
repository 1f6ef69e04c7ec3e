// Early completion, disable and queue deletion cases

class mbo_tests_repair_a extends mbo_tests_load;
  // Cycles from an early completion's handshake to the last data read address of its command
  // that may still be first offered on AR
  static int unsigned early_stop_bound = 6;

  // Records of the entries parsed before a delete's response may still queue on the error
  // stream, one a cycle
  static int unsigned record_slack = 64;

  // I/O write whose length comes from CDW10 in dwords, for transfers under one block
  static task load_dword_write();
    env.fw.set_opcode(0, 8'h81, DIR_H2D, LEN_DWORDS);
    model.set_opcode(0, 8'h81, DIR_H2D, LEN_DWORDS);
  endtask

  static task dword_write(mbo_host_driver h, mbo_ref_sq sq, int unsigned length,
                          int unsigned offset, output mbo_ref_cmd c);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    int chain[$];
    h.build_prps(length, offset, -1, chain, prp1, prp2, frames);
    h.submit(sq, h.make_sqe(8'h81, 1, prp1, prp2, 32'(length / 4 - 1), 0, 0), c, frames);
  endtask

  static task fwc_queue(mbo_fwc_req_t req, string what, output bit [63:0] answered);
    mbo_fwc_rsp_t rsp;
    req.fn = FN_W'(host.fn);
    env.fw.fwc(req, rsp);
    answered = env.cycle;
    expect_true(rsp.status == FWS_OK, $sformatf("%s answered %0d", what, rsp.status));
  endtask

  static task fwc_delete_queue(bit [3:0] op, int qid, string what, output bit [63:0] answered);
    mbo_fwc_req_t req = '0;
    req.op = op;
    req.qid = QID_W'(qid);
    fwc_queue(req, what, answered);
  endtask

  // Every byte of the reads written and acknowledged, and their completions held
  static task wait_held(mbo_ref_cmd cmds[$]);
    int unsigned waited = 0;
    bit done = 0;
    while (!done && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
      done = env.be.held.size() == cmds.size();
      foreach (cmds[i])
        if (cmds[i].written_count != cmds[i].length || cmds[i].pending_writes != 0) done = 0;
    end
    expect_true(done, $sformatf("%0d of %0d completions held with their data written",
                                env.be.held.size(), cmds.size()));
  endtask

  static function int count_records(bit [7:0] code, int from);
    int count = 0;
    for (int i = from; i < env.fw.err_log.size(); i++)
      if (env.fw.err_log[i].code == code && int'(env.fw.err_log[i].fn) == host.fn) count++;
    return count;
  endfunction

  // Hold the H2D stream, ring the writes and fail the chosen ones within 8 cycles of their
  // handshake. Returns once the command stream has stopped, with the count handed over.
  static task held_writes(mbo_ref_sq sq, int unsigned lengths[$], int unsigned offsets[$],
                          int early[$], output int unsigned handed, output int unsigned taken,
                          output int unsigned written);
    mbo_ref_cmd cmds[$];
    longint unsigned first_count = env.be.commands;
    longint unsigned last_count = env.be.commands;
    int unsigned still = 0;
    int unsigned waited = 0;
    env.be.h2d_bp_pct = 100;
    foreach (lengths[n]) begin
      mbo_ref_cmd c;
      dword_write(host, sq, lengths[n], offsets[n], c);
      foreach (early[k]) begin
        if (early[k] != n) continue;
        sb.mark_early(c);
        c.forced_status = 32'h4012;
        env.be.complete_early(c.fn, c.sqid, c.cid, $urandom_range(0, 7));
      end
      cmds.push_back(c);
    end
    host.ring(sq);

    // Wait until the command stream stops
    while (still < 1000 && waited < 40000) begin
      @(posedge env.vif.clk);
      waited++;
      if (env.be.commands != last_count) begin
        last_count = env.be.commands;
        still = 0;
      end else begin
        still++;
      end
    end
    expect_true(still >= 1000, $sformatf("early_cpl_held_release: command stream still moving after %0d cycles with h2d_tready low",
                                         waited));
    repeat (2000) @(posedge env.vif.clk);
    handed = int'(env.be.commands - first_count);
    taken = 0;
    written = 0;
    foreach (early[k]) begin
      mbo_ref_cmd c = cmds[early[k]];
      if (c.dispatches == 0) continue;
      taken++;
      env.note($sformatf("tests: write %0d, %s, handed over on tag %0d and failed early, %0d CQEs with the stream held",
                         early[k], c.name(), c.tag, c.cqes));
      if (c.cqes != 0) written++;
    end
    env.be.h2d_bp_pct = 0;
    host.wait_done();
  endtask

  // Small writes pile up behind a held H2D stream until the read side takes no more. A first
  // round finds how many are handed over, and the next rounds repeat the same writes with the
  // last one or two handed over failed early. Each CQE of those must wait for the cut tlast
  // beat, which can leave only once the stream is released, and the scoreboard checks that
  // at every CQE write.
  static task early_cpl_held_release();
    mbo_ref_sq sq;
    int unsigned lengths[$];
    int unsigned offsets[$];
    int none[$];
    int unsigned handed;
    int unsigned taken;
    int unsigned written;
    int unsigned stop;
    int unsigned early_handed = 0;
    int unsigned early_written = 0;
    setup(env);
    load_dword_write();
    host.create_pair(1, 256, 256, sq);
    host.db_pct = 0;
    for (int n = 0; n < 120; n++) begin
      int unsigned length = 4 * $urandom_range(8, 32);
      lengths.push_back(length);
      offsets.push_back(4 * $urandom_range(0, (4096 - length) / 4));
    end

    // Find where the command stream stops
    held_writes(sq, lengths, offsets, none, stop, taken, written);
    env.note($sformatf("tests: %0d of 120 writes of 32 to 128 bytes handed over with h2d_tready low",
                       stop));

    // Fail the last one or two handed over
    for (int round = 0; round < 4; round++) begin
      int early[$];
      int last = int'(stop) - 1 + (round == 3 ? 1 : 0);
      early.push_back(last);
      if (round % 2 != 0) early.push_back(last - 1);
      held_writes(sq, lengths, offsets, early, handed, taken, written);
      env.note($sformatf("tests: round %0d, %0d writes handed over with h2d_tready low, %0d of the %0d failed early handed over and %0d of them have a CQE",
                         round, handed, taken, early.size(), written));
      early_handed += taken;
      early_written += written;
    end
    expect_true(early_handed != 0,
                "early_cpl_held_release: no early-failed write handed over while the stream was held");
    expect_true(early_written == 0,
                $sformatf("early_cpl_held_release: %0d CQEs written before their cut tlast left on the held stream",
                          early_written));
    host.final_check();
  endtask

  // List writes wait on a mostly held command stream while their list reads return. One whose
  // first group is back is caught waiting when CC.EN clears, and the stream opens after the
  // write's B. The scoreboard takes the disable as begun by that B, so every command of the
  // function offered after it fails its hand-over check.
  static task disable_held_list_release();
    mbo_host_driver fn_hosts[$];
    mbo_ref_sq other_sqs[$];
    int unsigned rounds = 4;
    int unsigned caught = 0;
    if (TB_FUNCS == 1) begin
      setup(env, 0, 1024);
      fn_hosts.push_back(host);
    end else begin
      int fns[$] = '{0, 1};
      start(fns, 0, 512);
      fn_hosts.push_back(hosts[0]);
      fn_hosts.push_back(hosts[1]);
      for (int q = 1; q <= 2; q++) begin
        mbo_ref_sq sq;
        hosts[1].create_pair(q, 16, 16, sq);
        other_sqs.push_back(sq);
      end
    end
    env.mem.latency = 100;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 500;

    for (int round = 0; round < int'(rounds); round++) begin
      mbo_host_driver h = fn_hosts[0];
      mbo_ref_sq sqs[$];
      mbo_ref_cmd cmds[$];
      mbo_ref_cmd picked = null;
      bit [31:0] value;
      bit [63:0] mark;
      int unsigned polls = 0;
      int unsigned waited = 0;
      for (int q = 1; q <= 2; q++) begin
        mbo_ref_sq sq;
        h.create_pair(q, 16, 16, sq);
        sqs.push_back(sq);
      end
      env.be.cmd_bp_pct = 90;
      h.db_pct = 0;
      for (int n = 0; n < 12; n++) begin
        mbo_ref_cmd c;
        int chain[$];
        h.list_rw(sqs[n % 2], 1, 4096 * $urandom_range(3, 6), 0, -1, chain, c);
        cmds.push_back(c);
      end
      foreach (other_sqs[i]) begin
        for (int n = 0; n < 3; n++) begin
          mbo_ref_cmd c;
          int chain[$];
          hosts[1].list_rw(other_sqs[i], 1, 4096 * $urandom_range(3, 6), 0, -1, chain, c);
        end
        hosts[1].ring(other_sqs[i]);
      end
      foreach (sqs[i]) h.ring(sqs[i]);

      // Hold the stream once a first group is back, then find a command still waiting with it
      while (picked == null && waited < 20000) begin
        @(posedge env.vif.clk);
        waited++;
        foreach (cmds[i])
          if (cmds[i].list_reads != 0 && cmds[i].pending_list_reads == 0 &&
              cmds[i].dispatches == 0 && cmds[i].reports == 0)
            picked = cmds[i];
      end
      env.be.cmd_bp_pct = 100;
      repeat ($urandom_range(20, 300)) @(posedge env.vif.clk);

      // Skip the command on offer, which is handed over after the disable as the rules allow
      picked = null;
      foreach (cmds[i])
        if (cmds[i].list_reads != 0 && cmds[i].pending_list_reads == 0 &&
            cmds[i].dispatches == 0 && cmds[i].reports == 0 && picked == null &&
            !(env.vif.cmd_valid === 1'b1 && int'(env.vif.cmd.fn) == cmds[i].fn &&
              int'(env.vif.cmd.qid) == cmds[i].sqid && env.vif.cmd.sqe[31:16] == cmds[i].cid))
          picked = cmds[i];

      // Clear CC.EN and open the stream after its B
      h.halted = 1;
      void'(model.expect_record(EVT_DISABLED, h.fn));
      expect_disable_records(h.fn);
      h.reg_write(14'h14, cc_value(h, 0, 0));
      mark = h.last_response;
      disable_started(h, mark);
      env.be.cmd_bp_pct = 0;
      env.note($sformatf("tests: round %0d, CC.EN of function %0d cleared with B at cycle %0d, %s waiting with its first list group back",
                         round, h.fn, mark, picked != null ? picked.name() : "no command"));
      do begin
        h.reg_read(14'h1C, value);
        polls++;
      end while (value[0] && polls < 20000);
      expect_true(!value[0], $sformatf("disable_held_list_release: CSTS.RDY of function %0d still set",
                                       h.fn));
      disable_finished(h, "disable");
      // Count the disable as caught when the waiting command was closed in the block
      if (picked != null) begin
        env.note($sformatf("tests: %s handed over %0d times, CSTS.RDY clear by cycle %0d",
                           picked.name(), picked.dispatches, h.last_response));
        if (picked.dispatches == 0) caught++;
      end
      foreach (cmds[i])
        if (cmds[i].dispatches != 0 && cmds[i].outcome_cycle > mark)
          env.note($sformatf("tests: %s taken at cycle %0d, %0d cycles after the B", cmds[i].name(),
                             cmds[i].outcome_cycle, cmds[i].outcome_cycle - mark));
      // CQE writes of the other function answer after up to 600 cycles, and free their tags then
      if (fn_hosts.size() > 1) begin
        fn_hosts[1].wait_done();
        fn_hosts[1].settle();
      end
      tags_return(h, $sformatf("disable_held_list_release round %0d", round));
      reenable(h);
    end
    env.note($sformatf("tests: %0d of %0d disables closed a list command that waited in the block with its first group back",
                       caught, rounds));
    expect_true(caught != 0,
                "disable_held_list_release: no disable closed a list command that waited in the block with its first group");

    // Traffic resumes on new queues
    begin
      mbo_ref_sq sq;
      host.create_pair(1, 16, 16, sq);
      for (int n = 0; n < 6; n++) begin
        mbo_ref_cmd c;
        int chain[$];
        host.list_rw(sq, n % 2, 16384, 0, -1, chain, c);
      end
    end
    if (TB_FUNCS == 1) host.final_check();
    else final_all();
  endtask

  // Six reads of SQ 1 are done at the back end when firmware deletes SQ 1, and their
  // completions must still post to CQ 1, which SQ 2 keeps using
  static task cpl_sq_deleted();
    mbo_ref_sq sq1;
    mbo_ref_sq sq2;
    mbo_ref_cmd cmds[$];
    bit [63:0] answered;
    int unsigned waited = 0;
    int unsigned posted = 0;
    int first_record;
    setup(env);
    host.create_cq(1, 16);
    host.create_sq(1, 16, 1, 0, sq1);
    host.create_sq(2, 16, 1, 0, sq2);
    env.be.hold_completions = 1;
    host.db_pct = 0;
    for (int n = 0; n < 6; n++) begin
      mbo_ref_cmd c;
      host.rw(sq1, 0, 4096, 0, c);
      cmds.push_back(c);
    end
    host.ring(sq1);
    wait_held(cmds);
    env.note($sformatf("tests: %0d reads of SQ 1 done at the back end, completions held",
                       env.be.held.size()));

    // Delete SQ 1, then send the completions
    fwc_delete_queue(FWC_DELETE_SQ, 1, "cpl_sq_deleted: FWC_DELETE_SQ 1", answered);
    model.delete_sq(host.fn, 1);
    first_record = env.fw.err_log.size();
    env.note($sformatf("tests: SQ 1 deleted at cycle %0d, completions released", answered));
    env.be.hold_completions = 0;
    env.be.release_completions();
    waited = 0;
    while (posted < 6 && waited < 3000) begin
      @(posedge env.vif.clk);
      waited++;
      posted = 0;
      foreach (cmds[i]) if (cmds[i].cqes != 0) posted++;
    end
    repeat (200) @(posedge env.vif.clk);
    env.note($sformatf("tests: %0d of 6 CQEs posted to CQ 1, %0d ERR_CPL_CQ_ABSENT records", posted,
                       count_records(ERR_CPL_CQ_ABSENT, first_record)));
    expect_true(posted == 6,
                $sformatf("cpl_sq_deleted: %0d of 6 completions of the deleted SQ 1 posted to CQ 1",
                          posted));

    // Every entry was consumed before the delete, so each CQE carries the head the delete ended at
    foreach (cmds[i])
      if (cmds[i].cqes != 0)
        expect_true(cmds[i].cqe_sq_head == sq1.db_tail % sq1.size,
                    $sformatf("cpl_sq_deleted: %s CQE carries SQ head %0d, the delete finished at %0d",
                              cmds[i].name(), cmds[i].cqe_sq_head, sq1.db_tail % sq1.size));

    // Forget the commands that got no CQE, so the checks below end
    foreach (cmds[i]) begin
      if (cmds[i].cqes != 0) continue;
      cmds[i].lost = 1;
      cmds[i].disable_lost = 1;
      if (cmds[i].tag >= 0 && sb.tag_owner.exists(cmds[i].tag)) sb.tag_owner.delete(cmds[i].tag);
    end

    // SQ 2 still completes through CQ 1
    for (int n = 0; n < 4; n++) begin
      mbo_ref_cmd c;
      host.rw(sq2, n % 2, 4096, 0, c);
    end
    host.final_check();
  endtask

  // Six reads of SQ 1 are held at the back end while firmware deletes SQ 1 and CQ 1, sends the
  // completions and at once creates CQ 1 and SQ 1 again. Every one of them must be dropped as
  // absent, and none may land in the new CQ.
  static task cpl_cq_recreated();
    mbo_ref_sq sq;
    mbo_ref_cq cq;
    int unsigned gaps[3] = '{0, 3, 8};
    setup(env);
    host.create_cq(1, 16);
    host.create_sq(1, 16, 1, 0, sq);
    foreach (gaps[round]) begin
      mbo_ref_cmd cmds[$];
      mbo_fwc_req_t req = '0;
      bit [63:0] answered;
      bit [63:0] released;
      int unsigned waited = 0;
      int first_record;
      int absent;
      longint unsigned cq_base = host.iocq_region + 64'h10_0000;
      longint unsigned sq_base = host.iosq_region + 64'h40_0000;
      byte unsigned zero[] = new[16 * 16];

      env.be.hold_completions = 1;
      host.db_pct = 0;
      for (int n = 0; n < 6; n++) begin
        mbo_ref_cmd c;
        host.rw(sq, 0, 4096, 0, c);
        cmds.push_back(c);
      end
      host.ring(sq);
      wait_held(cmds);
      env.note($sformatf("tests: round %0d, %0d reads of SQ 1 done at the back end, completions held",
                         round, env.be.held.size()));

      // Delete both queues; the held completions can only be reported absent
      fwc_delete_queue(FWC_DELETE_SQ, 1, "cpl_cq_recreated: FWC_DELETE_SQ 1", answered);
      model.delete_sq(host.fn, 1);
      fwc_delete_queue(FWC_DELETE_CQ, 1, "cpl_cq_recreated: FWC_DELETE_CQ 1", answered);
      foreach (cmds[i]) begin
        cmds[i].lost = 1;
        cmds[i].disable_lost = 1;
      end
      model.delete_cq(host.fn, 1);
      void'(model.expect_record(ERR_CPL_CQ_ABSENT, host.fn, -1, -1, 6, 6));
      first_record = env.fw.err_log.size();

      // Send the completions, then create CQ 1 and SQ 1 again
      env.be.hold_completions = 0;
      released = env.cycle;
      env.be.release_completions();
      waited = 0;
      while (!env.cpl_port.idle() && waited < 100) begin
        @(posedge env.vif.clk);
        waited++;
      end
      env.note($sformatf("tests: six completions sent from cycle %0d and taken in %0d cycles",
                         released, env.cycle - released));
      expect_true(env.cpl_port.idle(),
                  $sformatf("cpl_cq_recreated: round %0d, completions not all taken in %0d cycles",
                            round, waited));
      repeat (gaps[round]) @(posedge env.vif.clk);
      env.mem.write(cq_base, zero);
      req.op = FWC_CREATE_CQ;
      req.qid = 1;
      req.addr = cq_base;
      req.size = 15;
      req.aux = 1;
      req.flags = 8'h03;
      fwc_queue(req, "cpl_cq_recreated: FWC_CREATE_CQ 1", answered);
      cq = model.add_cq(host.fn, 1, cq_base, 16, 1, 1);
      req = '0;
      req.op = FWC_CREATE_SQ;
      req.qid = 1;
      req.addr = sq_base;
      req.size = 15;
      req.aux = 1;
      req.flags = 8'h01;
      fwc_queue(req, "cpl_cq_recreated: FWC_CREATE_SQ 1", answered);
      sq = model.add_sq(host.fn, 1, sq_base, 16, 1);
      host.forget_queues();
      foreach (model.cqs[q]) host.start_consumer(model.cqs[q]);
      env.note($sformatf("tests: CQ 1 and SQ 1 created again %0d cycles after the completions were taken, SQ 1 answered at cycle %0d",
                         gaps[round], answered));

      repeat (2000) @(posedge env.vif.clk);
      absent = count_records(ERR_CPL_CQ_ABSENT, first_record);
      env.note($sformatf("tests: %0d of 6 completions reported ERR_CPL_CQ_ABSENT, %0d CQEs in the new CQ 1",
                         absent, cq.posted));
      expect_true(cq.posted == 0,
                  $sformatf("cpl_cq_recreated: round %0d, %0d completions of the deleted CQ written into the new CQ 1",
                            round, cq.posted));
      expect_true(absent == 6,
                  $sformatf("cpl_cq_recreated: round %0d, %0d of 6 completions reported ERR_CPL_CQ_ABSENT",
                            round, absent));
    end

    // The new pair carries traffic
    host.db_pct = 50;
    for (int n = 0; n < 6; n++) begin
      mbo_ref_cmd c;
      host.rw(sq, n % 2, 4096, 0, c);
    end
    host.final_check();
  endtask

  // Firmware deletes an SQ while its claims' reads are still out. Every entry whose fetch
  // read was issued must be handed over or reported with ERR_CMD_SQ_DELETING and a tag before
  // the delete answers.
  static task delete_sq_claims_in_flight();
    mbo_ref_sq sq;
    mbo_ref_cmd cmds[$];
    bit [63:0] answered;
    bit [63:0] last_outcome = 0;
    int unsigned waited = 0;
    int unsigned fetched = 0;
    int unsigned released = 0;
    int unsigned reported = 0;
    int unsigned discarded = 0;
    int unsigned late = 0;
    int g;
    setup(env);
    env.mem.latency = 300;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 600;
    host.create_pair(1, 64, 64, sq);
    g = model.gq(host.fn, 1);
    host.db_pct = 0;
    for (int n = 0; n < 40; n++) begin
      mbo_ref_cmd c;
      flush(sq, c);
      cmds.push_back(c);
    end
    host.ring(sq);
    while (sq.fetch_reads == 0 && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    repeat ($urandom_range(20, 200)) @(posedge env.vif.clk);
    env.note($sformatf("tests: 40 entries rung, %0d fetch reads issued, FWC_DELETE_SQ sent at cycle %0d",
                       sq.fetch_reads, env.cycle));

    // Delete the SQ with its claims in flight
    sb.sq_deleting[g] = 1;
    fwc_delete_queue(FWC_DELETE_SQ, 1, "delete_sq_claims_in_flight: FWC_DELETE_SQ 1", answered);
    repeat (3000) @(posedge env.vif.clk);
    foreach (cmds[i]) begin
      mbo_ref_cmd c = cmds[i];
      bit dropped = 0;
      foreach (env.fw.err_log[k])
        if (env.fw.err_log[k].code == ERR_ENTRY_DISCARDED && env.fw.err_log[k].qid == 1 &&
            env.fw.err_log[k].info[15:0] == c.cid)
          dropped = 1;
      if (!c.fetched) begin
        c.lost = 1;
        continue;
      end
      fetched++;
      if (c.dispatches != 0) released++;
      if (c.reports != 0) reported++;
      if (dropped) begin
        discarded++;
        c.lost = 1;
        env.fail($sformatf("delete_sq_claims_in_flight: %s fetched and discarded without a tag",
                           c.name()));
        continue;
      end
      if (c.dispatches + c.reports != 1) begin
        env.fail($sformatf("delete_sq_claims_in_flight: %s fetched, handed over %0d times and reported %0d times",
                           c.name(), c.dispatches, c.reports));
        continue;
      end
      if (c.outcome_cycle > last_outcome) last_outcome = c.outcome_cycle;
      if (c.outcome_cycle > answered + 64'(record_slack)) begin
        late++;
        env.fail($sformatf("delete_sq_claims_in_flight: %s retired at cycle %0d, after the delete answered at %0d",
                           c.name(), c.outcome_cycle, answered));
      end
    end
    env.note($sformatf("tests: delete answered at cycle %0d, of %0d fetched entries %0d handed over, %0d reported ERR_CMD_SQ_DELETING, %0d discarded, %0d retired after the answer, last at cycle %0d",
                       answered, fetched, released, reported, discarded, late, last_outcome));
    expect_true(fetched != 0, "delete_sq_claims_in_flight: no entry fetched before the delete");

    // Fetch reads answer after at least 300 cycles and the delete goes out within about 200
    // cycles of the first, so entries reach the parser while the delete runs
    expect_true(reported != 0,
                "delete_sq_claims_in_flight: no entry reported with ERR_CMD_SQ_DELETING, so no claim was in flight at the delete");
    model.delete_sq(host.fn, 1);

    // Reported entries complete within a few thousand cycles, so a lost one ends the test early
    host.poll_limit = 20000;
    host.final_check();
  endtask

  // Write of a random length, failed early after the chosen beat when after_beats is not
  // negative
  static task early_write(mbo_ref_sq sq, int unsigned length, int after_beats,
                          output mbo_ref_cmd c);
    dword_write(host, sq, length, 4 * $urandom_range(0, 1023), c);
    if (after_beats < 0) return;
    sb.mark_early(c);
    c.forced_status = 32'h0286;
    env.be.complete_early(c.fn, c.sqid, c.cid, 0, after_beats);
  endtask

  // Writes of 4 bytes to 96 KiB on two SQs, about half failed by the back end at once, after
  // their first beat, half of their beats or all but the last. SQ 1 also carries pairs of large
  // writes in which the second is failed at once, so that its close waits for the first one's
  // data, and the first is failed halfway. The data reads of each failed write must stop within
  // the bound of its completion's handshake, which the scoreboard checks at every AR.
  static task early_cpl_stop_bound();
    mbo_ref_sq sqs[$];
    int unsigned early_count = 0;
    int unsigned unread = 0;
    int unsigned read_after = 0;
    setup(env, 0, 1024);
    load_dword_write();
    env.mem.latency = 50;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 350;

    // AR is never held here, so the handshake is the cycle the address is first offered
    env.mem.ar_bp_pct = 0;
    sb.early_read_window = early_stop_bound;
    pairs(2, 64, 64, sqs);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int n = 0; n < 40; n++) begin
            mbo_ref_cmd c;
            int unsigned length = $urandom_range(0, 3) == 0 ? 4 * $urandom_range(1, 64) :
                4 * $urandom_range(1024, 24576);
            int unsigned beats = (length + 31) / 32;
            int after = -1;
            if ($urandom_range(0, 1) != 0) begin
              after = 0;
              if (beats > 2) begin
                case ($urandom_range(0, 2))
                  0: after = 1;
                  1: after = int'(beats / 2);
                  default: after = int'(beats - 1);
                endcase
              end
              early_count++;
            end
            early_write(sq, length, after, c);

            // Follow with a pair on SQ 1 now and then
            if (sq.qid == 1 && n % 5 == 4) begin
              length = 4 * $urandom_range(16384, 24576);
              early_write(sq, length, int'((length + 31) / 64), c);
              early_write(sq, 4 * $urandom_range(16384, 24576), 0, c);
              early_count += 2;
            end
          end
          host.ring(sq);
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    env.note($sformatf("tests: %0d writes of 4 bytes to 96 KiB submitted, %0d failed early, read stop bound %0d cycles",
                       model.history.size(), early_count, early_stop_bound));
    host.final_check();

    // Count the failed writes whose reads were still under way at their completion
    foreach (model.history[i]) begin
      mbo_ref_cmd c = model.history[i];
      if (!c.early || !c.cpl_sent) continue;
      if (c.read_bytes_at_cpl < c.length) unread++;
      if (c.read_bytes > c.read_bytes_at_cpl) read_after++;
    end
    env.note($sformatf("tests: %0d failed writes had unread data at their completion, %0d read more after it",
                       unread, read_after));
    expect_true(unread != 0,
                "early_cpl_stop_bound: every failed write was read in full before its completion, so no stop was checked");
  endtask

  // Test dispatch
  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "early_cpl_held_release": early_cpl_held_release();
      "disable_held_list_release": disable_held_list_release();
      "cpl_sq_deleted": cpl_sq_deleted();
      "cpl_cq_recreated": cpl_cq_recreated();
      "delete_sq_claims_in_flight": delete_sq_claims_in_flight();
      "early_cpl_stop_bound": early_cpl_stop_bound();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
