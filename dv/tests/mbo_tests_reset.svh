// Disable, shutdown and reset tests

class mbo_tests_reset extends mbo_tests_ctrl;
  static int running;
  static bit watching;

  // CC as the host driver writes it, with EN and SHN chosen
  static function bit [31:0] cc_value(mbo_host_driver h, bit en, bit [1:0] shn);
    return {8'd0, 4'd4, 4'd6, shn, 3'(h.ams), model.mps[h.fn], 3'd0, 3'd0, en};
  endfunction

  // Records that a disable may send in any number
  static function void expect_disable_records(int fn);
    void'(model.expect_record(ERR_CPL_STALE, fn, -1, -1, 0, 4096));
    void'(model.expect_record(ERR_ENTRY_DISCARDED, fn, -1, -1, 0, 4096));
    void'(model.expect_record(ERR_D2H_CLOSED, fn, -1, -1, 0, 1 << 20));

    // A closed TID has no owner, so its record can carry function 0
    if (fn != 0) void'(model.expect_record(ERR_D2H_CLOSED, 0, -1, -1, 0, 1 << 20));
    void'(model.expect_record(ERR_DB_DELETED, fn, -1, -1, 0, 4096));
  endfunction

  // Close the function's data paths once the disable has begun by the mark cycle
  static function void disable_started(mbo_host_driver h, bit [63:0] mark);
    env.be.close_function(h.fn);
    sb.close_function(h.fn, mark);
  endfunction

  // Pulse cfg_flr_req and read CC until it shows its reset value. The reset has begun by the
  // response of that read, which gives the mark for the hand-over check.
  static task flr_pulse(mbo_host_driver h, output bit [63:0] mark);
    bit [31:0] value;
    int unsigned polls = 0;
    @(posedge env.vif.clk);
    env.flr_req[h.fn] = 1;
    @(posedge env.vif.clk);
    env.flr_req[h.fn] = 0;
    do begin
      h.reg_read(14'h14, value);
      polls++;
    end while (value != 0 && polls < 1000);
    mark = h.last_response;
    if (value != 0)
      env.fail($sformatf("flr: CC of function %0d still %h after %0d reads", h.fn, value, polls));
  endtask

  // Apply the disable rule once CSTS.RDY has cleared
  static function void disable_finished(mbo_host_driver h, string what);
    int unsigned completed;
    int unsigned lost;
    sb.quiet[h.fn] = 1;
    h.forget_queues();
    model.disable_function(h.fn, completed, lost);
    sb.disabled_function(h.fn);
    h.reclaim_lost();
    env.note($sformatf("tests: %s of function %0d done, %0d commands completed before it, %0d lost",
                       what, h.fn, completed, lost));
  endfunction

  // Clear CC.EN and wait for CSTS.RDY to clear
  static task disable_fn(mbo_host_driver h, bit [1:0] shn = 0);
    bit [31:0] value;
    int unsigned polls = 0;
    h.halted = 1;
    void'(model.expect_record(EVT_DISABLED, h.fn));
    expect_disable_records(h.fn);
    h.reg_write(14'h14, cc_value(h, 0, shn));
    disable_started(h, h.last_response);
    do begin
      h.reg_read(14'h1C, value);
      polls++;
    end while (value[0] && polls < 20000);
    if (value[0]) begin
      env.fail($sformatf("disable: CSTS.RDY of function %0d still set after %0d polls", h.fn,
                         polls));
      return;
    end
    disable_finished(h, "disable");
    expect_true(value[3:0] == 0, $sformatf("disable: CSTS %h of function %0d after RDY cleared",
                                           value, h.fn));
    h.reg_read(14'h3000, value);
    expect_true(value == 0, $sformatf("disable: PBA %h of function %0d after RDY cleared", value,
                                      h.fn));
  endtask

  // Every tag comes back once the back end and firmware have completed what they hold
  static task tags_return(mbo_host_driver h, string what, int unsigned admin_held = 0,
                          bit disabled = 1, int unsigned io_held = 0);
    bit [31:0] value;
    int unsigned waited = 0;
    int unsigned admin_full = admin_tags_of(TB_FUNCS) / TB_FUNCS;
    while (!(env.be.idle() && env.cpl_port.idle() && env.d2h_port.idle()) && waited < 100000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (waited >= 100000)
      env.fail($sformatf("%s: back end still holds %0d commands and %0d cut transfers", what,
                         env.be.in_flight.size(), env.be.h2d_discard.size()));
    repeat (500) @(posedge env.vif.clk);
    h.fwc_status(STAT_IO_TAGS_FREE, value);
    expect_true(value == IO_TAGS - io_held,
                $sformatf("%s: %0d free I/O tags after the disable, expected %0d", what, value,
                          IO_TAGS - io_held));
    h.fwc_status(STAT_ADMIN_TAGS_FREE, value);
    expect_true(value == admin_full - admin_held,
                $sformatf("%s: %0d free admin tags after the disable, expected %0d", what, value,
                          admin_full - admin_held));
    if (disabled) begin
      h.fwc_status(STAT_FN_STATE, value);
      expect_true(value[3:0] == 0, $sformatf("%s: function state %h after the disable", what,
                                             value));
    end
  endtask

  // Enable again once every doorbell posted before the disable has landed
  static task reenable(mbo_host_driver h, int unsigned mps = 0);
    env.bar.wait_posted();
    repeat (100) @(posedge env.vif.clk);
    sb.quiet[h.fn] = 0;
    h.halted = 0;
    h.enable(mps, 32, 32, TB_QUEUES_PER_FUNC < 33 ? TB_QUEUES_PER_FUNC : 33);
  endtask

  // Reads and writes that run until the count is reached or the host halts
  static task background(mbo_host_driver h, mbo_ref_sq sqs[$], int unsigned per_queue,
                         int unsigned max_gap);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      running++;
      fork
        begin
          for (int unsigned n = 0; n < per_queue && !h.halted; n++) begin
            mbo_ref_cmd c;
            int unsigned length = $urandom_range(0, 1) != 0 ? 4096 : 8192;
            h.rw(sq, $urandom_range(0, 1), length, two_page_offset(length), c);
            repeat ($urandom_range(0, max_gap)) @(posedge env.vif.clk);
          end
          h.ring(sq);
          running--;
        end
      join_none
    end
  endtask

  static task wait_background();
    int unsigned waited = 0;
    while (running != 0 && waited < 400000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (running != 0) env.fail($sformatf("tests: %0d traffic threads still running", running));
  endtask

  // Queues with one small CQ left unread, so that completions park, and vector 2 masked
  static task disable_queues(output mbo_ref_sq sqs[$]);
    for (int q = 1; q <= 8; q++) begin
      mbo_ref_sq sq;
      host.create_pair(q, $urandom_range(4, 32), q == 1 ? 4 : $urandom_range(4, 32), sq);
      sqs.push_back(sq);
    end
    host.set_consuming(model.gq(host.fn, 1), 0);
    host.reg_write(14'h202C, 1);
  endtask

  static task disable_traffic();
    mbo_ref_sq sqs[$];
    setup(env, 0, 1024);
    backpressure($urandom_range(5, 30));
    sb.status_pct = 5;
    for (int round = 0; round < 3; round++) begin
      int unsigned delay = $urandom_range(300, 12000);
      sqs.delete();
      disable_queues(sqs);
      background(host, sqs, 40, 30);
      repeat (delay) @(posedge env.vif.clk);
      env.note($sformatf("tests: round %0d, disable after %0d cycles of traffic", round, delay));
      disable_fn(host);
      wait_background();
      tags_return(host, "disable_traffic");
      reenable(host);
    end

    // Traffic resumes on new queues
    sqs.delete();
    pairs(8, 16, 16, sqs);
    rw_traffic(sqs, 10, 40);
    host.final_check();
  endtask

  // A claim of eight held in flight by a slow fetch read when CC.EN clears
  static task disable_fetch_race();
    mbo_ref_sq sq;
    mbo_ref_cmd held[$];
    setup(env);
    for (int round = 0; round < 3; round++) begin
      longint unsigned fetches;
      int unsigned waited = 0;
      host.create_pair(1, 64, 64, sq);
      env.mem.add_delay(sq.base, sq.base + 64'(64 * sq.size), 3000);
      host.db_pct = 0;
      held.delete();
      for (int n = 0; n < 8; n++) begin
        mbo_ref_cmd c;
        host.rw(sq, n % 2, 4096, 0, c);
        held.push_back(c);
      end
      fetches = sb.fetch_reads;
      host.ring(sq);
      while (sb.fetch_reads == fetches && waited < 5000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      expect_true(sb.fetch_reads != fetches, "disable_fetch_race: the claim was never fetched");
      repeat ($urandom_range(0, 200)) @(posedge env.vif.clk);
      env.note($sformatf("tests: round %0d, disable with %0d fetch reads held", round,
                         sb.fetch_reads - fetches));
      disable_fn(host);
      foreach (held[i])
        expect_true(held[i].tag < 0 && held[i].dispatches == 0 && held[i].reports == 0,
                    $sformatf("disable_fetch_race: %s got tag %0d, %0d dispatches, %0d reports",
                              held[i].name(), held[i].tag, held[i].dispatches, held[i].reports));
      tags_return(host, "disable_fetch_race");
      env.mem.delays.delete();
      host.db_pct = 50;
      reenable(host);
    end
    host.create_pair(1, 16, 16, sq);
    for (int n = 0; n < 8; n++) begin
      mbo_ref_cmd c;
      host.rw(sq, n % 2, 4096, 0, c);
    end
    host.final_check();
  endtask

  // Forty disables, each while list commands wait for delayed list reads
  static task disable_list_leak();
    mbo_ref_sq sq;
    setup(env, 0, 1024);
    for (int round = 0; round < 40; round++) begin
      mbo_ref_cmd waiting[$];
      host.create_pair(1, 16, 16, sq);
      host.db_pct = 0;
      for (int n = 0; n < 3; n++) begin
        mbo_ref_cmd c;
        int chain[$];
        host.list_rw(sq, n % 2, 16384, 0, -1, chain, c);
        foreach (c.slot_addr[k])
          env.mem.add_delay(c.slot_addr[k] & ~64'h1FF, (c.slot_addr[k] & ~64'h1FF) + 512, 1500);
        waiting.push_back(c);
      end
      host.ring(sq);
      repeat ($urandom_range(600, 1400)) @(posedge env.vif.clk);
      if (round % 10 == 0) env.note($sformatf("tests: disable %0d of 40", round + 1));
      disable_fn(host);

      // The first list group returns only after CC.EN cleared, so none of them may be released
      foreach (waiting[i])
        expect_true(waiting[i].dispatches == 0 && waiting[i].reports == 0,
                    $sformatf("disable_list_leak: %s released or reported after the disable",
                              waiting[i].name()));
      tags_return(host, $sformatf("disable_list_leak round %0d", round));
      env.mem.delays.delete();
      host.db_pct = 50;
      reenable(host);
    end
    host.create_pair(1, 16, 16, sq);
    for (int n = 0; n < 6; n++) begin
      mbo_ref_cmd c;
      int chain[$];
      host.list_rw(sq, n % 2, 16384, 0, -1, chain, c);
    end
    host.final_check();
  endtask

  static task shutdown_ack(int fn, output bit [3:0] status);
    mbo_fwc_req_t req = '0;
    mbo_fwc_rsp_t rsp;
    req.op = FWC_SHUTDOWN_ACK;
    req.fn = FN_W'(fn);
    env.fw.fwc(req, rsp);
    status = rsp.status;
  endtask

  static function int find_record(bit [7:0] code, int fn, int from);
    for (int i = from; i < env.fw.err_log.size(); i++)
      if (env.fw.err_log[i].code == code && int'(env.fw.err_log[i].fn) == fn) return i;
    return -1;
  endfunction

  // Shutdown under traffic, then a disable and a new enable
  static task shutdown_traffic(bit [1:0] shn, bit hold_aers);
    mbo_ref_sq sqs[$];
    mbo_ref_cmd aers[$];
    longint unsigned none[$];
    bit [31:0] value;
    bit [3:0] status;
    int start_index;
    int request_at;
    int done_at;
    int unsigned waited = 0;
    setup(env, 0, 512);
    backpressure(20);

    // Acknowledge the shutdown from the test, not from the firmware model
    env.fw.shutdown_ack = 0;
    if (hold_aers) begin
      env.fw.set_opcode(1, 8'h0C, DIR_NONE, LEN_NONE);
      model.set_opcode(1, 8'h0C, DIR_NONE, LEN_NONE);
      for (int n = 0; n < 2; n++) begin
        mbo_ref_cmd c;
        host.admin(host.make_sqe(8'h0C, 0, 0, 0, 0, 0, 0), 0, 0, c, none, 0);
        aers.push_back(c);
      end
    end

    // Acknowledge without a shutdown
    shutdown_ack(host.fn, status);
    expect_true(status == FWS_NOT_READY,
                $sformatf("shutdown: FWC_SHUTDOWN_ACK without a shutdown answered %0d", status));

    pairs(4, 16, 16, sqs);
    background(host, sqs, 30, 30);
    repeat ($urandom_range(2000, 8000)) @(posedge env.vif.clk);
    host.halted = 1;
    start_index = env.fw.err_log.size();
    void'(model.expect_record(EVT_SHUTDOWN_REQ, host.fn, -1, longint'(shn)));
    void'(model.expect_record(EVT_SHUTDOWN_DONE, host.fn));
    host.reg_write(14'h14, cc_value(host, 1, shn));
    begin
      int unsigned outstanding = 0;
      foreach (model.history[i]) if (!model.history[i].consumed) outstanding++;
      env.note($sformatf("tests: SHN %0d written with %0d commands outstanding", shn,
                         outstanding));
    end
    host.reg_read(14'h1C, value);
    expect_true(value[3:2] == 2'd1, $sformatf("shutdown: SHST %0d right after SHN %0d", value[3:2],
                                              shn));
    while (find_record(EVT_SHUTDOWN_REQ, host.fn, start_index) < 0 && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    request_at = find_record(EVT_SHUTDOWN_REQ, host.fn, start_index);
    expect_true(request_at >= 0, "shutdown: no EVT_SHUTDOWN_REQ");
    if (request_at >= 0)
      expect_true(env.fw.err_log[request_at].info[1:0] == shn,
                  $sformatf("shutdown: EVT_SHUTDOWN_REQ info %h for SHN %0d",
                            env.fw.err_log[request_at].info, shn));

    // Without the acknowledgement SHST stays at 1
    for (int n = 0; n < 30; n++) begin
      repeat (100) @(posedge env.vif.clk);
      host.reg_read(14'h1C, value);
      if (value[3:2] != 2'd1) begin
        env.fail($sformatf("shutdown: SHST %0d before FWC_SHUTDOWN_ACK", value[3:2]));
        break;
      end
    end
    expect_true(find_record(EVT_SHUTDOWN_DONE, host.fn, start_index) < 0,
                "shutdown: EVT_SHUTDOWN_DONE before FWC_SHUTDOWN_ACK");
    env.note($sformatf("tests: SHST 1 held for 3000 cycles, %0d AERs held by firmware",
                       env.fw.aer_held.size()));
    wait_background();

    shutdown_ack(host.fn, status);
    expect_true(status == FWS_OK, $sformatf("shutdown: FWC_SHUTDOWN_ACK answered %0d", status));
    waited = 0;
    do begin
      host.reg_read(14'h1C, value);
      waited++;
    end while (value[3:2] != 2'd2 && waited < 5000);
    expect_true(value[3:2] == 2'd2 && value[0], $sformatf("shutdown: CSTS %h after the ack", value));
    done_at = find_record(EVT_SHUTDOWN_DONE, host.fn, start_index);
    waited = 0;
    while (done_at < 0 && waited < 5000) begin
      @(posedge env.vif.clk);
      waited++;
      done_at = find_record(EVT_SHUTDOWN_DONE, host.fn, start_index);
    end
    expect_true(done_at > request_at, $sformatf("shutdown: EVT_SHUTDOWN_DONE at %0d, request at %0d",
                                                done_at, request_at));
    env.note($sformatf("tests: SHST 2 after the ack, CSTS %h", value));

    // Completions that firmware sends after the acknowledgement are still posted
    if (hold_aers) env.fw.release_aers(host.fn, 0);
    waited = 0;
    forever begin
      bit busy = 0;
      foreach (model.history[i])
        if (model.history[i].fetched && !model.history[i].consumed) busy = 1;
      if (!busy || waited >= 100000) break;
      repeat (16) @(posedge env.vif.clk);
      waited += 16;
    end
    foreach (model.history[i])
      if (model.history[i].fetched && !model.history[i].consumed)
        env.fail($sformatf("shutdown: %s fetched but never completed", model.history[i].name()));
    foreach (aers[i])
      expect_true(aers[i].consumed, $sformatf("shutdown: %s released after the ack not posted",
                                              aers[i].name()));

    // A disable after the shutdown loses what was never fetched
    disable_fn(host, shn);
    tags_return(host, "shutdown");
    reenable(host);
    sqs.delete();
    pairs(4, 16, 16, sqs);
    rw_traffic(sqs, 6, 30);
    host.final_check();
  endtask

  // The fourth completion to a CQ of four parks, and the head doorbell for the three lands late
  static task park_race();
    mbo_ref_sq sq;
    mbo_ref_cq cq;
    int g;
    setup(env);
    host.create_cq(1, 4);
    host.create_sq(1, 16, 1, 0, sq);
    g = model.gq(host.fn, 1);
    cq = model.cqs[g];
    for (int delay = 0; delay < 16; delay++) begin
      mbo_ref_cmd c;
      mbo_ref_cmd last;
      int unsigned posted = cq.posted;
      int unsigned arrived = sb.arrivals[g].size();
      int unsigned head = cq.db_head;
      int unsigned waited = 0;
      host.set_consuming(g, 0);
      for (int n = 0; n < 3; n++) flush(sq, c);
      host.ring(sq);
      while (cq.posted < posted + 3 && waited < 20000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      repeat (100) @(posedge env.vif.clk);
      flush(sq, last);
      host.ring(sq);
      while (sb.arrivals[g].size() < arrived + 4 && waited < 40000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      repeat (delay) @(posedge env.vif.clk);
      host.set_consuming(g, 1);
      waited = 0;
      while (last.cqes == 0 && waited < 3000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      expect_true(last.cqes == 1, $sformatf("park_race: %s not posted %0d cycles after the head doorbell, delay %0d, head %0d to %0d",
                                            last.name(), waited, delay, head, cq.db_head));
      host.wait_done();
    end
    env.note("tests: parked CQE posted at every doorbell delay from 0 to 15 cycles");
    host.final_check();
  endtask

  // A disable with the command stream held, so that its offered command is handed over late
  static task disable_held_stream();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd held[$];
    mbo_ref_cmd offered = null;
    int unsigned waited = 0;
    setup(env);
    pairs(1, 64, 64, sqs);

    // Hold the stream with flushes fetched behind its offered beat
    env.be.cmd_bp_pct = 100;
    for (int n = 0; n < 16; n++) begin
      mbo_ref_cmd c;
      flush(sqs[0], c);
      held.push_back(c);
    end
    host.ring(sqs[0]);
    while (env.vif.cmd_valid !== 1'b1 && waited < 5000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    repeat (200) @(posedge env.vif.clk);
    foreach (held[i]) if (env.vif.cmd_valid === 1'b1 && held[i].cid == env.vif.cmd.sqe[31:16]) offered = held[i];
    if (offered == null) begin
      env.fail("disable_held_stream: no flush offered on the held command stream");
      env.be.cmd_bp_pct = 0;
      return;
    end
    env.note($sformatf("tests: %s offered on the held command stream", offered.name()));

    // Disable with the stream held, then let the back end take it
    disable_fn(host);
    env.be.cmd_bp_pct = 0;
    tags_return(host, "disable_held_stream");
    expect_true(offered.dispatches == 1 && sb.handed_late[host.fn][0] == offered,
                $sformatf("disable_held_stream: %s handed over %0d times after the disable",
                          offered.name(), offered.dispatches));
    foreach (held[i])
      expect_true(held[i] == offered || held[i].dispatches == 0,
                  $sformatf("disable_held_stream: %s reached the command stream", held[i].name()));

    // New queues carry traffic afterwards
    reenable(host);
    sqs.delete();
    pairs(2, 16, 16, sqs);
    rw_traffic(sqs, 4, 20);
    host.final_check();
  endtask

  // NSSR ignores the reset value
  static task nssr();
    mbo_ref_sq sqs[$];
    bit [31:0] original[4];
    bit [31:0] value;
    bit [13:0] regs[4] = '{14'h00, 14'h04, 14'h14, 14'h1C};
    setup(env);
    pairs(2, 8, 8, sqs);
    background(host, sqs, 8, 20);
    foreach (regs[i]) host.reg_read(regs[i], original[i]);
    host.reg_write(14'h20, 32'h4E56_4D65);
    host.reg_read(14'h20, value);
    expect_true(value == 0, $sformatf("nssr: NSSR reads %h", value));
    foreach (regs[i]) begin
      host.reg_read(regs[i], value);
      expect_true(value == original[i], $sformatf("nssr: register %h changed from %h to %h", regs[i],
                                                original[i], value));
    end
    wait_background();
    rw_traffic(sqs, 4, 20);
    host.final_check();
  endtask

  // Report every command of the function taken from the command stream while the flag is set
  static task watch_handover(int fn);
    watching = 1;
    fork
      begin
        while (watching) begin
          @(posedge env.vif.clk);
          #(TB_SAMPLE_PS);
          if (env.vif.cmd_valid === 1'b1 && env.vif.cmd_ready === 1'b1 && int'(env.vif.cmd.fn) == fn)
            env.note($sformatf("tests: command stream hands over fn %0d SQ %0d CID %h on tag %0d",
                               fn, env.vif.cmd.qid, env.vif.cmd.sqe[31:16], env.vif.cmd.tag));
        end
      end
    join_none
  endtask

  // Reset or disable function 1 with its entries held on the command stream, behind it in the
  // parser and in the fetch buffer, while function 2 keeps its own traffic running
  static task held_reset(mbo_host_driver h1, mbo_host_driver h2, mbo_ref_sq sqs2[$], bit flr,
                         int unsigned count, output bit finished);
    mbo_ref_sq sq1;
    mbo_ref_cmd held[$];
    mbo_ref_cmd offered;
    bit [15:0] offered_cid;
    bit [TAG_W-1:0] offered_tag;
    int unsigned fetched = 0;
    int unsigned last = 0;
    int unsigned still = 0;
    int unsigned waited = 0;
    bit [63:0] mark;
    int unsigned dispatched = 0;
    int unsigned stale = 0;
    int records_from;
    bit done = 0;
    bit [31:0] value;
    string what = flr ? "function-level reset" : "disable";

    finished = 0;
    h1.create_pair(1, 128, 128, sq1);

    // Stall the command stream, then fill the path with entries of function 1
    env.be.cmd_bp_pct = 100;
    h1.db_pct = 0;
    for (int n = 0; n < int'(count); n++) begin
      mbo_ref_cmd c;
      h1.submit(sq1, h1.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
      held.push_back(c);
    end
    h1.ring(sq1);

    // Wait until fetching stops and a beat of function 1 is offered
    while (still < 1000 && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
      fetched = 0;
      foreach (held[i]) if (held[i].fetched) fetched++;
      still = fetched == last && env.vif.cmd_valid === 1'b1 ? still + 1 : 0;
      last = fetched;
    end
    offered_cid = env.vif.cmd.sqe[31:16];
    offered_tag = env.vif.cmd.tag;
    offered = null;
    foreach (held[i]) if (held[i].cid == offered_cid) offered = held[i];
    env.note($sformatf("tests: %0d of %0d entries of function 1 fetched, CID %h offered on tag %0d",
                       fetched, count, offered_cid, offered_tag));
    if (env.vif.cmd_valid !== 1'b1 || int'(env.vif.cmd.fn) != 1 || offered == null) begin
      env.fail("fetched_before_reset: no command of function 1 offered on the held command stream");
      env.be.cmd_bp_pct = 0;
      return;
    end
    expect_true(fetched > 1, "fetched_before_reset: only the offered entry was fetched");

    // Function 2 starts traffic that waits behind the held stream
    background(h2, sqs2, 6, 10);

    // Start the reset with the stream still held
    records_from = env.fw.err_log.size();
    h1.halted = 1;
    if (flr) begin
      void'(model.expect_record(EVT_FLR_DONE, 1));
      env.flr_done_seen[1] = 0;
      flr_pulse(h1, mark);
    end else begin
      void'(model.expect_record(EVT_DISABLED, 1));
      h1.reg_write(14'h14, cc_value(h1, 0, 0));
      mark = h1.last_response;
    end
    disable_started(h1, mark);
    expect_disable_records(1);
    watch_handover(1);

    // The reset must finish without the back end taking the offered command
    waited = 0;
    mark = env.cycle;
    while (!done && waited < 20000) begin
      repeat (16) @(posedge env.vif.clk);
      waited = int'(env.cycle - mark);
      if (flr) begin
        done = env.flr_done_seen[1];
      end else begin
        h1.reg_read(14'h1C, value);
        done = !value[0];
      end
    end
    env.note($sformatf("tests: %s of function 1 %s after %0d cycles with the command stream held",
                       what, done ? "finished" : "not finished", waited));
    expect_true(done, $sformatf("fetched_before_reset: %s of function 1 not finished %0d cycles after it began, with the command stream held",
                                what, waited));
    expect_true(env.vif.cmd_valid === 1'b1 && env.vif.cmd.sqe[31:16] == offered_cid &&
                int'(env.vif.cmd.fn) == 1 && env.vif.cmd.tag == offered_tag,
                "fetched_before_reset: the offered command was withdrawn from the command stream");

    // Let the back end take the stream again
    env.be.cmd_bp_pct = 0;
    env.note("tests: command stream released");
    waited = 0;
    mark = env.cycle;
    while (!done && waited < 40000) begin
      repeat (16) @(posedge env.vif.clk);
      waited = int'(env.cycle - mark);
      if (flr) begin
        done = env.flr_done_seen[1];
      end else begin
        h1.reg_read(14'h1C, value);
        done = !value[0];
      end
    end
    if (!done) begin
      env.fail($sformatf("fetched_before_reset: %s of function 1 never finished, also %0d cycles after the stream was released",
                         what, waited));
      watching = 0;
      return;
    end
    if (waited != 0) env.note($sformatf("tests: %s of function 1 finished %0d cycles after the stream was released",
                                        what, waited));
    disable_finished(h1, what);
    if (flr) check_flr_regs(h1);

    // Only the offered command is handed over, and it is freed without a CQE
    wait_background();
    h2.wait_done();
    repeat (2000) @(posedge env.vif.clk);
    foreach (held[i]) begin
      if (held[i].dispatches != 0) dispatched++;
      expect_true(held[i].dispatches == 0 || held[i] == offered,
                  $sformatf("fetched_before_reset: %s reached the command stream after the %s began",
                            held[i].name(), what));
      expect_true(held[i].cqes == 0, $sformatf("fetched_before_reset: %s got a CQE", held[i].name()));
    end
    watching = 0;
    for (int i = records_from; i < env.fw.err_log.size(); i++)
      if (env.fw.err_log[i].code == ERR_CPL_STALE && int'(env.fw.err_log[i].fn) == 1) stale++;
    env.note($sformatf("tests: %0d held commands of function 1 handed over, %0d stale completions",
                       dispatched, stale));
    expect_true(offered.dispatches == 1,
                $sformatf("fetched_before_reset: the offered %s was handed over %0d times",
                          offered.name(), offered.dispatches));
    expect_true(stale == 1, $sformatf("fetched_before_reset: %0d stale completions of function 1, expected 1 for the offered command",
                                      stale));
    reenable(h1);
    finished = 1;
  endtask

  // Disable function 2 while its admin entry waits in the parser behind a held admin entry of
  // function 1, with I/O entries of function 1 held on the command stream as well
  static task held_other_disable(mbo_host_driver h1, mbo_host_driver h2, int unsigned count,
                                 output bit finished);
    mbo_ref_sq sq1;
    mbo_ref_cmd last;
    mbo_ref_cmd front;
    mbo_ref_cmd old;
    longint unsigned none[$];
    int unsigned waited = 0;
    bit [63:0] mark;
    int unsigned mailbox_before;
    bit done = 0;
    bit [31:0] value;

    finished = 0;
    h1.create_pair(3, 128, 128, sq1);
    env.be.cmd_bp_pct = 100;
    h1.db_pct = 0;
    for (int n = 0; n < int'(count); n++) h1.submit(sq1, h1.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), last);
    h1.ring(sq1);
    while (!last.fetched && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    repeat (1000) @(posedge env.vif.clk);

    // Hold the mailbox with an admin entry of function 1 on offer
    // Admin entries leave the fetcher beside held I/O entries, so only a held mailbox keeps
    // the admin entry of function 2 waiting in the parser.
    env.fw.mbx_bp_pct = 100;
    mailbox_before = env.fw.mbx_log.size();
    h1.admin(h1.make_sqe(8'h0A, 0, 0, 0, 32'h7, 0, 0), 0,
             {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)}, front, none, 0);
    waited = 0;
    while (!(env.vif.mbx_valid === 1'b1 && int'(env.vif.mbx.fn) == 1 &&
             env.vif.mbx.sqe[31:16] == front.cid) && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (env.vif.mbx_valid !== 1'b1 || int'(env.vif.mbx.fn) != 1 || env.vif.mbx.sqe[31:16] != front.cid) begin
      env.fail($sformatf("fetched_before_reset: %s of function 1 not offered on the held mailbox after %0d cycles",
                         front.name(), waited));
      env.fw.mbx_bp_pct = 0;
      env.be.cmd_bp_pct = 0;
      return;
    end
    env.note($sformatf("tests: mailbox held with %s of function 1 on offer", front.name()));

    // Fetch an admin entry of function 2 behind it
    h2.admin(h2.make_sqe(8'h0A, 0, 0, 0, 32'h7, 0, 0), 0,
             {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)}, old, none, 0);
    waited = 0;
    while (!old.fetched && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    repeat (1000) @(posedge env.vif.clk);
    if (!last.fetched || !old.fetched || old.dispatches != 0 || front.dispatches != 0) begin
      env.fail($sformatf("fetched_before_reset: the admin entry of function 2 is not held behind function 1 (fetched %0d and %0d, in the mailbox %0d times, the held entry of function 1 %0d times)",
                         last.fetched, old.fetched, old.dispatches, front.dispatches));
      env.fw.mbx_bp_pct = 0;
      env.be.cmd_bp_pct = 0;
      return;
    end

    // Disable function 2 with the stream and the mailbox still held
    env.note("tests: function 2 disabled with its admin entry behind a held admin entry and held I/O entries of function 1");
    h2.halted = 1;
    void'(model.expect_record(EVT_DISABLED, 2));
    expect_disable_records(2);
    h2.reg_write(14'h14, cc_value(h2, 0, 0));
    disable_started(h2, h2.last_response);
    waited = 0;
    mark = env.cycle;
    while (!done && waited < 20000) begin
      repeat (16) @(posedge env.vif.clk);
      waited = int'(env.cycle - mark);
      h2.reg_read(14'h1C, value);
      done = !value[0];
    end
    env.note($sformatf("tests: disable of function 2 %s after %0d cycles with the command stream and the mailbox held",
                       done ? "finished" : "not finished", waited));
    expect_true(done, $sformatf("fetched_before_reset: disable of function 2 not finished %0d cycles after it began, with its admin entry behind a held admin entry of function 1",
                                waited));
    expect_true(env.vif.mbx_valid === 1'b1 && int'(env.vif.mbx.fn) == 1 &&
                env.vif.mbx.sqe[31:16] == front.cid && front.dispatches == 0,
                $sformatf("fetched_before_reset: %s of function 1 was withdrawn from the held mailbox",
                          front.name()));
    env.fw.mbx_bp_pct = 0;
    env.be.cmd_bp_pct = 0;
    waited = 0;
    mark = env.cycle;
    while (!done && waited < 40000) begin
      repeat (16) @(posedge env.vif.clk);
      waited = int'(env.cycle - mark);
      h2.reg_read(14'h1C, value);
      done = !value[0];
    end
    if (!done) begin
      env.fail($sformatf("fetched_before_reset: disable of function 2 never finished, also %0d cycles after the stream and the mailbox were released",
                         waited));
      return;
    end
    if (waited != 0) env.note($sformatf("tests: disable of function 2 finished %0d cycles after the stream and the mailbox were released",
                                        waited));
    disable_finished(h2, "disable");
    reenable(h2);
    h1.wait_done();
    repeat (2000) @(posedge env.vif.clk);
    for (int i = int'(mailbox_before); i < env.fw.mbx_log.size(); i++)
      expect_true(!(env.fw.mbx_log[i].fn == 2 && env.fw.mbx_log[i].sqe[31:16] == old.cid &&
                    env.fw.mbx_log[i].sqe[7:0] == 8'h0A),
                  $sformatf("fetched_before_reset: old %s reached the mailbox", old.name()));
    expect_true(old.cqes == 0, $sformatf("fetched_before_reset: old %s got a CQE", old.name()));
    expect_true(front.dispatches == 1 && front.cqes == 1,
                $sformatf("fetched_before_reset: held %s of function 1 reached the mailbox %0d times and got %0d CQEs",
                          front.name(), front.dispatches, front.cqes));
    finished = 1;
  endtask

  // Entries fetched before a function-level reset and before a disable
  static task fetched_before_reset();
    int fns[$] = '{1, 2};
    mbo_ref_sq sqs2[$];
    mbo_ref_sq sq1;
    mbo_ref_sq sq2;
    bit finished;
    start(fns);
    for (int q = 1; q <= 2; q++) begin
      mbo_ref_sq sq;
      hosts[2].create_pair(q, 16, 16, sq);
      sqs2.push_back(sq);
    end

    // Stop at a reset that never finishes, because every later step would wait on it
    held_reset(hosts[1], hosts[2], sqs2, 1, 64, finished);
    if (!finished) return;
    held_reset(hosts[1], hosts[2], sqs2, 0, 64, finished);
    if (!finished) return;
    held_other_disable(hosts[1], hosts[2], 64, finished);
    if (!finished) return;

    // Both functions carry traffic afterwards
    hosts[1].create_pair(2, 8, 8, sq1);
    hosts[2].create_pair(1, 8, 8, sq2);
    for (int n = 0; n < 6; n++) begin
      mbo_ref_cmd c;
      hosts[1].rw(sq1, n % 2, 4096, 0, c);
      hosts[2].rw(sq2, n % 2, 4096, 0, c);
    end
    hosts[1].ring(sq1);
    hosts[2].ring(sq2);
    final_all();
  endtask

  // Reset values of the registers and MSI-X table of a function after a function-level reset
  static task check_flr_regs(mbo_host_driver h);
    bit [13:0] zero_regs[8] = '{14'h0C, 14'h14, 14'h1C, 14'h24, 14'h28, 14'h2C, 14'h30, 14'h34};
    bit [31:0] value;
    foreach (zero_regs[i]) begin
      h.reg_read(zero_regs[i], value);
      expect_true(value == 0, $sformatf("flr: function %0d register %h reads %h after the reset",
                                        h.fn, zero_regs[i], value));
    end
    for (int v = 0; v < TB_QUEUES_PER_FUNC && v < 32; v++) begin
      for (int k = 0; k < 4; k++) begin
        h.reg_read(14'h2000 + 14'(16 * v + 4 * k), value);
        expect_true(value == (k == 3 ? 1 : 0),
                    $sformatf("flr: function %0d MSI-X entry %0d dword %0d reads %h", h.fn, v, k,
                              value));
      end
    end
    h.reg_read(14'h3000, value);
    expect_true(value == 0, $sformatf("flr: function %0d PBA reads %h", h.fn, value));
  endtask

  // One function reset, one disabled and one shut down while the others keep running
  static task flr_traffic();
    int fns[$] = '{0, 5, 17, 30};
    bit [63:0] mark;
    mbo_ref_sq sqs[int][$];
    mbo_host_driver h;
    bit [3:0] status;
    bit [31:0] value;
    int unsigned waited = 0;
    start(fns);
    backpressure($urandom_range(5, 20));
    foreach (fns[i]) begin
      for (int q = 1; q <= 3; q++) begin
        mbo_ref_sq sq;
        hosts[fns[i]].create_pair(q, $urandom_range(4, 16), $urandom_range(4, 16), sq);
        sqs[fns[i]].push_back(sq);
      end
      background(hosts[fns[i]], sqs[fns[i]], 30, 40);
    end
    h = hosts[5];
    h.reg_write(14'h0C, 32'h6);
    repeat ($urandom_range(2000, 6000)) @(posedge env.vif.clk);

    // Function-level reset of function 5
    env.note("tests: function-level reset of function 5 under traffic");
    h.halted = 1;
    void'(model.expect_record(EVT_FLR_DONE, 5));
    void'(model.expect_record(EVT_DISABLED, 5, -1, -1, 0, 1));
    expect_disable_records(5);
    env.flr_done_seen[5] = 0;
    flr_pulse(h, mark);
    disable_started(h, mark);
    while (!env.flr_done_seen[5] && waited < 200000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(env.flr_done_seen[5], "flr: cfg_flr_done of function 5 never pulsed");
    disable_finished(h, "function-level reset");
    check_flr_regs(h);

    // Function 17 disabled and function 30 shut down
    disable_fn(hosts[17]);
    void'(model.expect_record(EVT_SHUTDOWN_REQ, 30, -1, 1));
    void'(model.expect_record(EVT_SHUTDOWN_DONE, 30));
    hosts[30].halted = 1;
    hosts[30].reg_write(14'h14, cc_value(hosts[30], 1, 2'd1));
    waited = 0;
    while (find_record(EVT_SHUTDOWN_REQ, 30, 0) < 0 && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    shutdown_ack(30, status);
    expect_true(status == FWS_OK, $sformatf("flr: FWC_SHUTDOWN_ACK of function 30 answered %0d",
                                            status));
    waited = 0;
    do begin
      hosts[30].reg_read(14'h1C, value);
      waited++;
    end while (value[3:2] != 2'd2 && waited < 5000);
    expect_true(value[3:2] == 2'd2, $sformatf("flr: function 30 CSTS %h after its shutdown", value));
    wait_background();
    disable_fn(hosts[30], 2'd1);

    // Every function back in service
    foreach (fns[i]) begin
      automatic int f = fns[i];
      if (f == 5 || f == 17 || f == 30) begin
        reenable(hosts[f]);
        sqs[f].delete();
        for (int q = 1; q <= 2; q++) begin
          mbo_ref_sq sq;
          hosts[f].create_pair(q, 8, 8, sq);
          sqs[f].push_back(sq);
        end
      end
      background(hosts[f], sqs[f], 6, 20);
    end
    wait_background();
    final_all();
  endtask

  // Remove a scoreboard from the models that report to it
  static function void detach(mbo_scoreboard old);
    mbo_mem_observer mem_kept[$];
    mbo_be_observer be_kept[$];
    foreach (env.mem.observers[i])
      if (env.mem.observers[i] != old) mem_kept.push_back(env.mem.observers[i]);
    foreach (env.be.observers[i])
      if (env.be.observers[i] != old.be_observer) be_kept.push_back(env.be.observers[i]);
    env.mem.observers = mem_kept;
    env.be.observers = be_kept;
  endfunction

  // Device reset in the middle of mixed traffic, then the first-release traffic again
  static task reset_traffic();
    mbo_ref_sq sqs[$];
    setup(env, 0, 512);
    backpressure($urandom_range(10, 30));
    pairs(8, 16, 16, sqs);
    background(host, sqs, 40, 30);
    repeat ($urandom_range(3000, 15000)) @(posedge env.vif.clk);
    env.note($sformatf("tests: rst_n asserted with %0d commands submitted", model.history.size()));

    // Retire the models of the traffic that the reset drops
    host.halted = 1;
    host.forget_queues();
    sb.stopped = 1;
    detach(sb);
    env.reset($urandom_range(2, 40));
    wait_background();
    repeat (5) @(posedge env.vif.clk);

    model = new;
    sb = new(env, model);
    sb.err_seen = env.fw.err_log.size();
    sb.mbx_seen = env.fw.mbx_log.size();
    sb.vendor_seen = env.fw.vendor_h2d.size();
    host = new(env, model, sb);
    fork
      sb.run();
      host.monitor();
    join_none
    host.load_tables();
    host.enable(0);
    host.make_frames(256);
    backpressure($urandom_range(10, 40));
    sb.status_pct = 5;
    sqs.delete();
    for (int q = 1; q <= 16; q++) begin
      mbo_ref_sq sq;
      host.create_pair(q, q == 1 ? 2 : $urandom_range(3, 40), q == 2 ? 2 : $urandom_range(2, 40),
                       sq);
      sqs.push_back(sq);
    end
    env.note("tests: 16 I/O queue pairs created after the reset");
    rw_traffic(sqs, 20, 60);
    host.final_check();
  endtask

  static task fwc_delete(bit [3:0] op, int qid, string what);
    mbo_fwc_req_t req = '0;
    mbo_fwc_rsp_t rsp;
    req.op = op;
    req.fn = FN_W'(host.fn);
    req.qid = QID_W'(qid);
    env.fw.fwc(req, rsp);
    expect_true(rsp.status == FWS_OK, $sformatf("delete_outstanding: %s answered %0d", what,
                                                rsp.status));
  endtask

  // Firmware deletes an I/O SQ and then its CQ with commands outstanding
  static task delete_outstanding();
    mbo_ref_sq sq;
    mbo_ref_sq other;
    mbo_ref_cmd cmds[$];
    int g;
    int unsigned waited = 0;
    int unsigned released = 0;
    int unsigned absent = 0;
    int unsigned reported = 0;
    int unsigned discarded = 0;
    setup(env);
    host.create_pair(2, 16, 16, other);
    host.create_cq(1, 4);
    host.create_sq(1, 32, 1, 0, sq);
    g = model.gq(host.fn, 1);
    host.set_consuming(g, 0);
    env.be.min_service = 1500;
    env.be.max_service = 2500;
    host.db_pct = 0;
    for (int n = 0; n < 24; n++) begin
      mbo_ref_cmd c;
      host.rw(sq, n % 2, 4096, 0, c);
      cmds.push_back(c);
      if (n % 4 == 3) host.ring(sq);
    end
    while (env.be.commands < 4 && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end

    // Delete the SQ while entries are still being fetched and parsed. Entries claimed after the
    // delete began may be discarded without a tag once the SQ is gone.
    sb.sq_deleting[g] = 1;
    void'(model.expect_record(ERR_ENTRY_DISCARDED, host.fn, 1, -1, 0, cmds.size()));
    fwc_delete(FWC_DELETE_SQ, 1, "FWC_DELETE_SQ");
    repeat (200) @(posedge env.vif.clk);
    foreach (cmds[i]) begin
      int outcomes = cmds[i].dispatches + cmds[i].reports;
      foreach (env.fw.err_log[k])
        if (env.fw.err_log[k].code == ERR_ENTRY_DISCARDED && env.fw.err_log[k].qid == 1 &&
            env.fw.err_log[k].info[15:0] == cmds[i].cid) begin
          outcomes++;
          cmds[i].lost = 1;
          discarded++;
        end
      if (!cmds[i].fetched) begin
        cmds[i].lost = 1;
        outcomes++;
      end
      expect_true(outcomes == 1, $sformatf("delete_outstanding: %s has %0d outcomes at the delete",
                                           cmds[i].name(), outcomes));
      if (cmds[i].dispatches != 0) released++;
      if (cmds[i].check == ERR_CMD_SQ_DELETING) reported++;
    end
    model.delete_sq(host.fn, 1);
    env.note($sformatf("tests: SQ 1 deleted with %0d commands released, %0d reported, %0d discarded",
                       released, reported, discarded));

    // Delete the CQ with completions parked and commands still in the back end
    repeat (3000) @(posedge env.vif.clk);
    fwc_delete(FWC_DELETE_CQ, 1, "FWC_DELETE_CQ");
    foreach (cmds[i]) begin
      mbo_ref_cmd c = cmds[i];
      if (c.lost) continue;
      if (c.cqes != 0) begin
        c.consumed = 1;
        model.retire(c);
        sb.release_frames(c);
      end else begin
        c.lost = 1;
        c.disable_lost = 1;
        if (c.tag >= 0 && sb.tag_owner.exists(c.tag) && c.cpl_sent) sb.tag_owner.delete(c.tag);
        absent++;
      end
    end
    model.delete_cq(host.fn, 1);
    void'(model.expect_record(ERR_CPL_CQ_ABSENT, host.fn, -1, -1, int'(absent), int'(absent)));
    env.note($sformatf("tests: CQ 1 deleted, %0d completions expected to be reported absent",
                       absent));
    host.wait_done();
    env.be.min_service = 20;
    env.be.max_service = 200;
    host.db_pct = 50;
    tags_return(host, "delete_outstanding", 0, 0);

    // The queue pair works again, with a new consumer for every CQ
    host.forget_queues();
    foreach (model.cqs[q]) host.start_consumer(model.cqs[q]);
    host.create_cq(1, 8);
    host.create_sq(1, 8, 1, 0, sq);
    for (int n = 0; n < 8; n++) begin
      mbo_ref_cmd c;
      host.rw(n % 2 != 0 ? sq : other, n % 2, 4096, 0, c);
    end
    host.final_check();
  endtask

  // Tagless records dropped under a stalled error stream are counted, events are not dropped
  static task err_overflow();
    bit [31:0] first_count;
    bit [31:0] count;
    int start_index;
    int unsigned delivered = 0;
    int unsigned events = 0;
    int unsigned bad = 200;
    setup(env);
    host.fwc_status(STAT_ERR_OVERFLOW, first_count);
    env.bar.wait_posted();
    repeat (200) @(posedge env.vif.clk);
    start_index = env.fw.err_log.size();
    env.fw.err_gap_left = 1_000_000;
    env.note("tests: error stream stalled");
    void'(model.expect_record(ERR_DB_RANGE, host.fn, -1, -1, 0, int'(bad)));
    for (int n = 0; n < int'(bad); n++) host.post_reg(14'h1000 + 14'(8 * 200), 32'(n % 4));
    env.bar.wait_posted();
    disable_fn(host);
    repeat (2000) @(posedge env.vif.clk);
    env.fw.err_gap_left = 0;
    repeat (3000) @(posedge env.vif.clk);
    for (int i = start_index; i < env.fw.err_log.size(); i++) begin
      if (env.fw.err_log[i].code == ERR_DB_RANGE) delivered++;
      if (env.fw.err_log[i].code == EVT_DISABLED) events++;
    end
    host.fwc_status(STAT_ERR_OVERFLOW, count);
    env.note($sformatf("tests: %0d of %0d range records delivered, overflow count %0d to %0d",
                       delivered, bad, first_count, count));
    expect_true(events == 1, $sformatf("err_overflow: EVT_DISABLED delivered %0d times", events));
    expect_true(delivered < bad, "err_overflow: every record delivered through a stalled stream");
    expect_true(delivered + (count - first_count) == bad,
                $sformatf("err_overflow: %0d delivered and %0d counted of %0d records", delivered,
                          count - first_count, bad));
    tags_return(host, "err_overflow");
    reenable(host);
    host.final_check();
  endtask

  // A tag that firmware holds from an error record survives a disable until firmware completes it
  static task disable_err_tag();
    mbo_ref_sq sq;
    mbo_ref_cmd bad;
    bit [31:0] value;
    int tag;
    int unsigned waited = 0;
    int unsigned reused = 0;
    setup(env);
    host.create_pair(1, 16, 16, sq);
    env.fw.hold_err_tags = 1;
    host.submit(sq, host.make_sqe(8'h02, 1, 64'h0000_0002_0000_0002, 0, 0, 0, 7), bad);
    host.ring(sq);
    while (env.fw.err_held.size() == 0 && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(env.fw.err_held.size() == 1, "disable_err_tag: no ERR_CMD_PRP_OFFSET record held");
    if (env.fw.err_held.size() != 1) begin
      env.fw.hold_err_tags = 0;
      host.final_check();
      return;
    end
    tag = int'(env.fw.err_held[0].tag);
    env.note($sformatf("tests: firmware holds tag %0d of %s", tag, bad.name()));

    disable_fn(host);
    tags_return(host, "disable_err_tag held", 0, 1, 1);
    reenable(host);
    host.fwc_status(STAT_IO_TAGS_FREE, value);
    expect_true(value == IO_TAGS - 1,
                $sformatf("disable_err_tag: %0d free I/O tags while firmware holds one", value));

    // Traffic while the tag is held must not get it
    host.create_pair(1, 64, 64, sq);
    for (int n = 0; n < 48; n++) begin
      mbo_ref_cmd c;
      host.rw(sq, n % 2, 4096, 0, c);
    end
    host.wait_done();
    foreach (model.history[i]) if (model.history[i].tag == tag && model.history[i] != bad) reused++;
    expect_true(reused == 0, $sformatf("disable_err_tag: tag %0d reused %0d times while held", tag,
                                       reused));

    // Completion by firmware frees it without a CQE, and the tag works again
    begin
      int from = env.fw.err_log.size();
      int stale = 0;
      env.fw.hold_err_tags = 0;
      env.fw.release_err_tags();
      repeat (500) @(posedge env.vif.clk);
      for (int i = from; i < env.fw.err_log.size(); i++)
        if (env.fw.err_log[i].code == ERR_CPL_STALE &&
            (int'(env.fw.err_log[i].tag) == tag || int'(env.fw.err_log[i].info[10:0]) == tag))
          stale++;
      expect_true(stale == 1, $sformatf("disable_err_tag: %0d ERR_CPL_STALE records for tag %0d",
                                        stale, tag));
    end
    host.fwc_status(STAT_IO_TAGS_FREE, value);
    expect_true(value == IO_TAGS, $sformatf("disable_err_tag: %0d free I/O tags after the release",
                                            value));
    for (int n = 0; n < 48; n++) begin
      mbo_ref_cmd c;
      host.rw(sq, n % 2, 4096, 0, c);
    end
    host.wait_done();
    reused = 0;
    foreach (model.history[i]) if (model.history[i].tag == tag && model.history[i] != bad) reused++;
    env.note($sformatf("tests: tag %0d given to %0d commands after the release", tag, reused));
    expect_true(bad.cqes == 0, $sformatf("disable_err_tag: %s got a CQE", bad.name()));
    host.final_check();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "disable_traffic": disable_traffic();
      "reset_traffic": reset_traffic();
      "disable_fetch_race": disable_fetch_race();
      "disable_list_leak": disable_list_leak();
      "shutdown_normal": shutdown_traffic(2'd1, 0);
      "shutdown_abrupt": shutdown_traffic(2'd2, 0);
      "shutdown_aer": shutdown_traffic(2'd1, 1);
      "park_race": park_race();
      "delete_outstanding": delete_outstanding();
      "err_overflow": err_overflow();
      "disable_err_tag": disable_err_tag();
      "nssr": nssr();
      "disable_held_stream": disable_held_stream();
      "fetched_before_reset": fetched_before_reset();
      "flr_traffic": flr_traffic();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
