// Admin SQ wait in the function rounds

// Fetch reads at the host port by ARUSER, and those of other functions while one admin SQ waits
class mbo_admin_wait_probe extends mbo_mem_observer;
  mbo_ref_model model;
  int fn;
  longint unsigned asq_lo;
  longint unsigned asq_hi;
  longint unsigned io_reads[MAX_FUNCS];
  longint unsigned admin_reads[MAX_FUNCS];
  int unsigned admin_now;
  int unsigned id_now[ID_FETCH_NUM];

  // Open wait
  bit armed;
  bit seen;
  bit [63:0] fetch_cycle;
  bit [63:0] other_cycles[$];
  int other_fns[$];
  bit other_admin[$];
  bit [63:0] own_io_cycles[$];

  function new(mbo_ref_model model, int fn, longint unsigned asq_lo, longint unsigned asq_hi);
    this.model = model;
    this.fn = fn;
    this.asq_lo = asq_lo;
    this.asq_hi = asq_hi;
    foreach (io_reads[f]) begin
      io_reads[f] = 0;
      admin_reads[f] = 0;
    end
    foreach (id_now[i]) id_now[i] = 0;
  endfunction

  function void arm();
    armed = 1;
    seen = 0;
    other_cycles.delete();
    other_fns.delete();
    other_admin.delete();
    own_io_cycles.delete();
  endfunction

  function bit is_fetch(mbo_mem_access a);
    return !a.is_write && int'(a.id) >= ID_FETCH_BASE && int'(a.id) < ID_FETCH_BASE + ID_FETCH_NUM;
  endfunction

  function bit is_admin(mbo_mem_access a);
    mbo_ref_sq sq = model.sq_at(a.addr);
    return sq != null && sq.qid == 0;
  endfunction

  virtual function void access(mbo_mem_access a);
    bit admin;
    if (!is_fetch(a)) return;
    admin = is_admin(a);
    id_now[int'(a.id) - ID_FETCH_BASE]++;
    if (admin) begin
      admin_reads[a.fn]++;
      admin_now++;
    end else begin
      io_reads[a.fn]++;
    end
    if (!armed) return;
    if (int'(a.fn) == fn && a.addr >= asq_lo && a.addr < asq_hi) begin
      armed = 0;
      seen = 1;
      fetch_cycle = a.cycle;
    end else if (int'(a.fn) != fn) begin
      other_cycles.push_back(a.cycle);
      other_fns.push_back(int'(a.fn));
      other_admin.push_back(admin);
    end else begin
      own_io_cycles.push_back(a.cycle);
    end
  endfunction

  virtual function void read_done(mbo_mem_access a);
    if (!is_fetch(a)) return;
    if (id_now[int'(a.id) - ID_FETCH_BASE] != 0) id_now[int'(a.id) - ID_FETCH_BASE]--;
    if (is_admin(a) && admin_now != 0) admin_now--;
  endfunction
endclass

class mbo_tests_admin_wait extends mbo_tests_ctrl;
  localparam int unsigned FUNCS = 8;
  localparam int unsigned FLOOD_FUNCS = 32;
  localparam int unsigned WAITS = 8;
  localparam int unsigned IO_AHEAD = 40;
  localparam int unsigned ADMIN_AHEAD = 16;
  localparam int unsigned READ_CYCLES = 455;
  localparam int unsigned READ_SPREAD = 10;
  localparam int unsigned WRITE_CYCLES = 40;
  localparam int unsigned WARM_CYCLES = 3000;
  localparam int unsigned GAP_MIN = 200;
  localparam int unsigned GAP_MAX = 2500;
  localparam int unsigned WAIT_LIMIT = 20000;
  localparam int SHARED_ID = ID_FETCH_BASE + ID_FETCH_NUM - 1;
  localparam int unsigned FAST_MIN = 5;
  localparam int unsigned FAST_MAX = 40;
  localparam int unsigned HOLD_CYCLES = 20000;
  localparam int unsigned HOLD_STEP = 2000;
  localparam int unsigned HOLD_RINGS = 7;
  localparam int unsigned RESUME_LIMIT = 40000;

  static int admin_streams;
  static bit admin_streams_stop;

  // Get Features Number of Queues, answered without data
  static task get_features(mbo_host_driver h, output mbo_ref_cmd c);
    h.submit(h.asq, h.make_sqe(8'h0A, 0, 0, 0, 7, 0, 0), c);
    if (c == null || c.check != ERR_NONE) return;
    c.status_known = 1;
    c.status = 0;
    c.dw0 = {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)};
    c.dw1 = 0;
  endtask

  // Keep an admin SQ rung a number of Get Features ahead of its fetches
  static task admin_feed(mbo_host_driver h, int unsigned level);
    admin_streams++;
    fork
      begin
        while (!admin_streams_stop) begin
          int unsigned ahead = h.asq.host_tail - h.asq.fetch_low;
          for (int unsigned k = ahead; k < level && !admin_streams_stop; k++) begin
            mbo_ref_cmd c;
            get_features(h, c);
          end
          h.ring(h.asq);
          @(posedge env.vif.clk);
        end
        h.ring(h.asq);
        admin_streams--;
      end
    join_none
  endtask

  // Answer fetch reads on the shared ID slowly and every other access fast
  static function void flood_memory();
    env.mem.latency = FAST_MIN;
    env.mem.reorder = 1;
    env.mem.reorder_spread = FAST_MAX - FAST_MIN;
    env.mem.set_id_latency(SHARED_ID, READ_CYCLES, READ_CYCLES + READ_SPREAD);
    env.be.min_service = 0;
    env.be.max_service = 4;
    env.fw.admin_delay_min = 1;
    env.fw.admin_delay_max = 60;
    env.note($sformatf("tests: reads on ID %0d answered after %0d to %0d cycles, other reads and writes after %0d to %0d, back end after 0 to 4, firmware after 1 to 60",
                       SHARED_ID, READ_CYCLES, READ_CYCLES + READ_SPREAD, FAST_MIN, FAST_MAX));
  endfunction

  // Grants to other functions while the admin SQ of the last function waits under load. With
  // flood set only the reads of the shared ID are slow, so admin reads hold the admin slots while
  // the I/O reads of the other IDs are answered fast.
  static task admin_wait(string name, bit flood, int unsigned funcs);
    int fns[$];
    mbo_ref_sq sqs[$];
    mbo_host_driver watched;
    mbo_admin_wait_probe probe;
    int unsigned total_weight = 0;
    int unsigned bound;
    int unsigned worst_grants = 0;
    int unsigned worst_cycles = 0;
    int unsigned over = 0;
    int unsigned measured = 0;
    longint unsigned admin_before[MAX_FUNCS];
    longint unsigned io_before[MAX_FUNCS];
    string line;

    for (int f = 0; f < int'(funcs); f++) fns.push_back(f);
    start(fns, 0, 16, 33, 32);
    watched = hosts[funcs - 1];
    foreach (fns[i]) begin
      env.fw.set_fn_arb(fns[i], IO_TAGS, 0);
      arb.set_fn_arb(fns[i], IO_TAGS, 0);
    end
    fn_queues(fns, 1, 1024, sqs);
    watched.db_pct = 0;
    for (int f = 0; f < TB_FUNCS; f++) total_weight += arb.fn_weight[f] + 1;
    bound = total_weight - (arb.fn_weight[watched.fn] + 1) + 31;
    env.note($sformatf("tests: %0d functions of weight 0, S = %0d over %0d functions, at most %0d grants to other functions while the admin SQ of function %0d waits",
                       funcs, total_weight, TB_FUNCS, bound, watched.fn));

    // Slow the host reads alone, or only those of the shared ID
    if (flood) begin
      flood_memory();
    end else begin
      env.mem.latency = WRITE_CYCLES;
      env.mem.reorder = 1;
      env.mem.reorder_spread = READ_SPREAD;
      env.mem.add_delay(0, 64'hFFFF_FFFF_FFFF_FFFF, READ_CYCLES - WRITE_CYCLES);
      env.be.min_service = 0;
      env.be.max_service = 4;
      env.fw.admin_delay_min = 1;
      env.fw.admin_delay_max = 60;
      env.note($sformatf("tests: host reads answered after %0d to %0d cycles, writes after %0d to %0d, back end after 0 to 4, firmware after 1 to 60",
                         READ_CYCLES, READ_CYCLES + READ_SPREAD, WRITE_CYCLES,
                         WRITE_CYCLES + READ_SPREAD));
    end
    probe = new(model, watched.fn, watched.asq_base, watched.asq_base + 64'(64 * watched.asq.size));
    env.mem.add_observer(probe);

    // Load every I/O SQ and the admin SQs of the other functions
    stock_all(sqs, 32'hFFFF_FFFF, IO_AHEAD);
    admin_streams_stop = 0;
    for (int f = 0; f < int'(funcs) - 1; f++) admin_feed(hosts[f], ADMIN_AHEAD);
    repeat (WARM_CYCLES) @(posedge env.vif.clk);
    foreach (admin_before[f]) begin
      admin_before[f] = probe.admin_reads[f];
      io_before[f] = probe.io_reads[f];
    end
    env.note($sformatf("tests: %0d I/O SQs kept %0d entries ahead and %0d admin SQs %0d Get Features ahead for %0d cycles",
                       sqs.size(), IO_AHEAD, funcs - 1, ADMIN_AHEAD, WARM_CYCLES));

    // Ring one Get Features at a time on the watched admin SQ
    for (int n = 0; n < int'(WAITS); n++) begin
      mbo_ref_cmd c;
      mbo_bar_op op;
      int unsigned waited = 0;
      int unsigned grants = 0;
      int unsigned admin_grants = 0;
      int unsigned admin_by_fn[MAX_FUNCS];
      int unsigned admin_most = 0;
      int unsigned own_io = 0;
      int unsigned id_full = 0;
      int unsigned admin_peak = 0;
      int unsigned dry_cycles = 0;
      int unsigned cycles;
      bit [63:0] rung;
      foreach (admin_by_fn[f]) admin_by_fn[f] = 0;
      repeat ($urandom_range(GAP_MIN, GAP_MAX)) @(posedge env.vif.clk);
      probe.arm();
      get_features(watched, c);
      watched.ring(watched.asq);
      rung = env.cycle;
      op = watched.bar_ops[watched.bar_ops.size() - 1];
      expect_true(op.addr == 14'h1000, $sformatf("%s: last BAR write of function %0d is at %h, not the admin SQ doorbell",
                                                 name, watched.fn, op.addr));
      while (!(op.done && probe.seen) && waited < WAIT_LIMIT) begin
        @(posedge env.vif.clk);
        waited++;
        if (!op.done) continue;
        if (probe.id_now[SHARED_ID - ID_FETCH_BASE] >= HID_READS) id_full++;
        if (probe.admin_now > admin_peak) admin_peak = probe.admin_now;
        if (flood)
          foreach (sqs[i])
            if (sqs[i].fn != watched.fn && sqs[i].db_tail == sqs[i].fetch_low) begin
              dry_cycles++;
              break;
            end
      end
      if (!op.done || !probe.seen) begin
        env.fail($sformatf("%s: Get Features %0d of function %0d rung at cycle %0d, doorbell %s, no admin fetch read within %0d cycles",
                           name, n, watched.fn, rung, op.done ? "answered" : "not answered", WAIT_LIMIT));
        break;
      end

      // Count the grants from the doorbell response to the admin fetch read
      foreach (probe.other_cycles[i]) begin
        if (probe.other_cycles[i] <= op.done_cycle) continue;
        grants++;
        if (!probe.other_admin[i]) continue;
        admin_grants++;
        admin_by_fn[probe.other_fns[i]]++;
        if (admin_by_fn[probe.other_fns[i]] > admin_most) admin_most = admin_by_fn[probe.other_fns[i]];
      end
      foreach (probe.own_io_cycles[i]) if (probe.own_io_cycles[i] > op.done_cycle) own_io++;
      cycles = probe.fetch_cycle > op.done_cycle ? int'(probe.fetch_cycle - op.done_cycle) : 0;
      measured++;
      if (grants > worst_grants) worst_grants = grants;
      if (cycles > worst_cycles) worst_cycles = cycles;
      env.note($sformatf("tests: wait %0d, doorbell answered at cycle %0d, admin fetch read at %0d after %0d cycles, %0d grants to other functions (%0d admin, at most %0d to one function, %0d I/O), %0d I/O grants of function %0d, ID %0d holding %0d reads in %0d of the cycles, at most %0d admin reads out",
                         n, op.done_cycle, probe.fetch_cycle, cycles, grants, admin_grants,
                         admin_most, grants - admin_grants, own_io, watched.fn, SHARED_ID,
                         HID_READS, id_full, admin_peak));
      if (flood)
        expect_true(dry_cycles == 0,
                    $sformatf("%s: in %0d cycles of wait %0d an I/O SQ of another function had no rung entry left to fetch, so the wait was not measured under I/O load",
                              name, dry_cycles, n));
      if (grants > bound) begin
        over++;
        env.fail($sformatf("%s: Get Features %0d on the admin SQ of function %0d, doorbell answered at cycle %0d with 7 of its 8 admin tags free: expected at most %0d grants to other functions before its admin fetch read, seen %0d (%0d admin, %0d I/O) in %0d cycles",
                           name, n, watched.fn, op.done_cycle, bound, grants, admin_grants,
                           grants - admin_grants, cycles));
      end

      // Let the command complete, so its tag is free again
      waited = 0;
      while (!c.consumed && waited < WAIT_LIMIT) begin
        @(posedge env.vif.clk);
        waited++;
      end
      expect_true(c.consumed, $sformatf("%s: Get Features %0d of function %0d not completed within %0d cycles of its fetch",
                                        name, n, watched.fn, WAIT_LIMIT));
    end
    env.note($sformatf("tests: %0d of %0d waits measured, %0d over the bound of %0d, at most %0d grants to other functions, longest wait %0d cycles",
                       measured, WAITS, over, bound, worst_grants, worst_cycles));

    // Report the fetch reads while measured
    line = "";
    foreach (fns[i]) begin
      int f = fns[i];
      line = {line, $sformatf(" %0d:%0d/%0d", f, probe.io_reads[f] - io_before[f],
                              probe.admin_reads[f] - admin_before[f])};

      // Require I/O reads of every function without the flood only. Under the flood the bound can
      // leave a function without an I/O grant for the whole run, so the waits check instead that
      // no I/O SQ ran dry.
      if (!flood)
        expect_true(probe.io_reads[f] != io_before[f],
                    $sformatf("%s: no I/O fetch read of function %0d while the waits were measured", name, f));
      if (f != watched.fn)
        expect_true(probe.admin_reads[f] != admin_before[f],
                    $sformatf("%s: no admin fetch read of function %0d while the waits were measured, so its admin SQ put no load on the admin slots",
                              name, f));
    end
    env.note($sformatf("tests: fetch reads while measured, function:I/O/admin%s", line));
    line = "";
    foreach (fns[i]) line = {line, $sformatf(" %0d:%0d", fns[i], probe.io_reads[fns[i]])};
    env.note($sformatf("tests: I/O fetch reads in the run, function:reads%s", line));

    // Stop the feeds and drain
    stop_feed = 1;
    admin_streams_stop = 1;
    wait_fed();
    while (admin_streams != 0) @(posedge env.vif.clk);
    env.note($sformatf("tests: feeds stopped at cycle %0d, %0d flushes submitted", env.cycle,
                       submitted));
    final_all();
  endtask

  // I/O of every function while firmware takes no admin command and admin SQs wait
  static task sriov_admin_held_io();
    int fns[$];
    mbo_ref_sq sqs[$];
    mbo_host_driver late;
    mbo_admin_wait_probe probe;
    mbo_ref_cmd held[$];
    real grant_share[int];
    real entry_share[int];
    longint unsigned admin_mark[MAX_FUNCS];
    int unsigned hold_done[MAX_FUNCS];
    int unsigned hold_total = 0;
    int unsigned lowest_step = 32'hFFFF_FFFF;
    int unsigned least_low = 32'hFFFF_FFFF;
    int unsigned least_high = 0;
    int unsigned mailbox_mark;
    int unsigned rung_in_hold = 0;
    int unsigned waiting = 0;
    int unsigned waited = 0;
    int left = 0;
    bit rings_done = 0;
    bit [63:0] held_at;
    bit [63:0] resumed_at;
    string line;

    for (int f = 0; f < int'(FUNCS); f++) fns.push_back(f);
    start(fns, 0, 16, 33, 32);
    late = hosts[FUNCS - 1];
    foreach (fns[i]) begin
      env.fw.set_fn_arb(fns[i], IO_TAGS, 0);
      arb.set_fn_arb(fns[i], IO_TAGS, 0);
    end
    fn_queues(fns, 1, 1024, sqs);
    late.db_pct = 0;
    arb.fn_targets(fns, grant_share, entry_share);
    flood_memory();
    probe = new(model, -1, 0, 0);
    env.mem.add_observer(probe);

    // Load every I/O SQ and seven admin SQs
    stock_all(sqs, 32'hFFFF_FFFF, IO_AHEAD);
    admin_streams_stop = 0;
    for (int f = 0; f < int'(FUNCS) - 1; f++) admin_feed(hosts[f], ADMIN_AHEAD);
    repeat (WARM_CYCLES) @(posedge env.vif.clk);

    // Hold the mailbox
    env.fw.mbx_bp_pct = 100;
    repeat (2) @(posedge env.vif.clk);
    mailbox_mark = env.fw.mbx_log.size();
    held_at = env.cycle;
    foreach (admin_mark[f]) admin_mark[f] = probe.admin_reads[f];
    foreach (hold_done[f]) hold_done[f] = 0;
    env.note($sformatf("tests: mailbox held from cycle %0d for %0d cycles, %0d admin commands taken before",
                       held_at, HOLD_CYCLES, mailbox_mark));

    // Ring Get Features one at a time on the last admin SQ, each with a tag free
    fork
      begin
        for (int n = 0; n < int'(HOLD_RINGS); n++) begin
          mbo_ref_cmd c;
          repeat ($urandom_range(HOLD_STEP / 2, HOLD_STEP + HOLD_STEP / 2)) @(posedge env.vif.clk);
          get_features(late, c);
          late.ring(late.asq);
          rung_in_hold++;
        end
        rings_done = 1;
      end
    join_none

    // Count the I/O completions of every function in each step of the hold
    for (int step = 0; step < int'(HOLD_CYCLES / HOLD_STEP); step++) begin
      int unsigned counted[MAX_FUNCS];
      int unsigned done[MAX_FUNCS];
      int unsigned total = 0;
      foreach (sqs[i]) counted[sqs[i].fn] = sqs[i].consumed;
      repeat (HOLD_STEP) @(posedge env.vif.clk);
      line = "";
      foreach (sqs[i]) begin
        int f = sqs[i].fn;
        done[f] = sqs[i].consumed - counted[f];
        hold_done[f] += done[f];
        total += done[f];
        if (done[f] < lowest_step) lowest_step = done[f];
        line = {line, $sformatf(" %0d:%0d", f, done[f])};
      end
      hold_total += total;
      env.note($sformatf("tests: hold step %0d to cycle %0d, %0d I/O completions, function:completions%s",
                         step, env.cycle, total, line));
      foreach (sqs[i]) begin
        int f = sqs[i].fn;
        int unsigned least = int'(entry_share[f] * real'(total) / 2.0);
        if (least == 0) least = 1;
        if (least < least_low) least_low = least;
        if (least > least_high) least_high = least;
        expect_true(done[f] >= least,
                    $sformatf("sriov_admin_held_io: function %0d completed %0d I/O commands in the %0d cycles to cycle %0d with the mailbox held, below the floor of %0d (half its share %0.4f of %0d)",
                              f, done[f], HOLD_STEP, env.cycle, least, entry_share[f], total));
      end
    end

    // Check that the mailbox stayed held and admin SQs waited with tags free
    line = "";
    foreach (fns[i]) begin
      int f = fns[i];
      bit [31:0] free_tags;
      int unsigned unread = hosts[f].asq.db_tail - hosts[f].asq.fetch_low;
      hosts[f].fwc_status(STAT_ADMIN_TAGS_FREE, free_tags);
      if (unread != 0 && free_tags != 0) waiting++;
      line = {line, $sformatf(" %0d:%0d/%0d/%0d", f, probe.admin_reads[f] - admin_mark[f], unread,
                              free_tags)};
    end
    env.note($sformatf("tests: at the end of the hold, function:admin fetch reads/unread entries/free admin tags%s",
                       line));
    env.note($sformatf("tests: %0d I/O completions in the hold, at least %0d in a step by one function against floors of %0d to %0d, %0d admin SQs with entries and free tags, %0d Get Features rung on function %0d",
                       hold_total, lowest_step, least_low, least_high, waiting, rung_in_hold,
                       late.fn));
    expect_true(env.fw.mbx_log.size() == mailbox_mark,
                $sformatf("sriov_admin_held_io: the held mailbox took %0d admin commands",
                          env.fw.mbx_log.size() - mailbox_mark));
    expect_true(rings_done && rung_in_hold == HOLD_RINGS,
                $sformatf("sriov_admin_held_io: %0d of %0d Get Features rung in the hold", rung_in_hold,
                          HOLD_RINGS));
    expect_true(waiting != 0,
                "sriov_admin_held_io: no admin SQ had entries and a free tag at the end of the hold, so I/O was not run beside a waiting admin SQ");

    // Release the mailbox and wait for every admin command
    foreach (model.history[i])
      if (model.history[i].admin && !model.history[i].consumed) held.push_back(model.history[i]);
    foreach (fns[i]) begin
      int count = 0;
      foreach (held[k]) if (held[k].fn == fns[i]) count++;
      expect_true(count != 0, $sformatf("sriov_admin_held_io: function %0d had no admin command waiting when the mailbox was released",
                                        fns[i]));
    end
    env.fw.mbx_bp_pct = 0;
    resumed_at = env.cycle;
    admin_streams_stop = 1;
    while (waited < RESUME_LIMIT) begin
      left = 0;
      foreach (held[k]) if (!held[k].consumed) left++;
      if (left == 0) break;
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: mailbox released at cycle %0d, %0d of %0d waiting admin commands completed in %0d cycles",
                       resumed_at, held.size() - left, held.size(), waited));
    foreach (held[k])
      expect_true(held[k].consumed,
                  $sformatf("sriov_admin_held_io: admin %s not completed within %0d cycles of the mailbox release",
                            held[k].name(), RESUME_LIMIT));

    // Stop the feeds and drain
    stop_feed = 1;
    wait_fed();
    while (admin_streams != 0) @(posedge env.vif.clk);
    line = "";
    foreach (fns[i]) line = {line, $sformatf(" %0d:%0d", fns[i], hold_done[fns[i]])};
    env.note($sformatf("tests: I/O completions in the hold, function:completions%s", line));
    env.note($sformatf("tests: feeds stopped at cycle %0d, %0d flushes submitted", env.cycle,
                       submitted));
    final_all();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "sriov_admin_wait": begin
        if (TB_FUNCS < int'(FUNCS)) env.fail("sriov_admin_wait needs the SR-IOV build");
        else admin_wait(name, 0, FUNCS);
      end
      "sriov_admin_wait_flood": begin
        if (TB_FUNCS < int'(FLOOD_FUNCS)) env.fail("sriov_admin_wait_flood needs the SR-IOV build");
        else admin_wait(name, 1, FLOOD_FUNCS);
      end
      "sriov_admin_held_io": begin
        if (TB_FUNCS < int'(FUNCS)) env.fail("sriov_admin_held_io needs the SR-IOV build");
        else sriov_admin_held_io();
      end
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
