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

  // Grants to other functions while the admin SQ of the last function waits under load
  static task sriov_admin_wait();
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

    for (int f = 0; f < int'(FUNCS); f++) fns.push_back(f);
    start(fns, 0, 16, 33, 32);
    watched = hosts[FUNCS - 1];
    foreach (fns[i]) begin
      env.fw.set_fn_arb(fns[i], IO_TAGS, 0);
      arb.set_fn_arb(fns[i], IO_TAGS, 0);
    end
    fn_queues(fns, 1, 1024, sqs);
    watched.db_pct = 0;
    for (int f = 0; f < TB_FUNCS; f++) total_weight += arb.fn_weight[f] + 1;
    bound = total_weight - (arb.fn_weight[watched.fn] + 1) + 31;
    env.note($sformatf("tests: %0d functions of weight 0, S = %0d over %0d functions, at most %0d grants to other functions while the admin SQ of function %0d waits",
                       FUNCS, total_weight, TB_FUNCS, bound, watched.fn));

    // Slow the host reads alone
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
    probe = new(model, watched.fn, watched.asq_base, watched.asq_base + 64'(64 * watched.asq.size));
    env.mem.add_observer(probe);

    // Load every I/O SQ and seven admin SQs
    stock_all(sqs, 32'hFFFF_FFFF, IO_AHEAD);
    admin_streams_stop = 0;
    for (int f = 0; f < int'(FUNCS) - 1; f++) admin_feed(hosts[f], ADMIN_AHEAD);
    repeat (WARM_CYCLES) @(posedge env.vif.clk);
    foreach (admin_before[f]) begin
      admin_before[f] = probe.admin_reads[f];
      io_before[f] = probe.io_reads[f];
    end
    env.note($sformatf("tests: %0d I/O SQs kept %0d entries ahead and %0d admin SQs %0d Get Features ahead for %0d cycles",
                       sqs.size(), IO_AHEAD, FUNCS - 1, ADMIN_AHEAD, WARM_CYCLES));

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
      int unsigned cycles;
      bit [63:0] rung;
      foreach (admin_by_fn[f]) admin_by_fn[f] = 0;
      repeat ($urandom_range(GAP_MIN, GAP_MAX)) @(posedge env.vif.clk);
      probe.arm();
      get_features(watched, c);
      watched.ring(watched.asq);
      rung = env.cycle;
      op = watched.bar_ops[watched.bar_ops.size() - 1];
      expect_true(op.addr == 14'h1000, $sformatf("sriov_admin_wait: last BAR write of function %0d is at %h, not the admin SQ doorbell",
                                                 watched.fn, op.addr));
      while (!(op.done && probe.seen) && waited < WAIT_LIMIT) begin
        @(posedge env.vif.clk);
        waited++;
        if (!op.done) continue;
        if (probe.id_now[SHARED_ID - ID_FETCH_BASE] >= HID_READS) id_full++;
        if (probe.admin_now > admin_peak) admin_peak = probe.admin_now;
      end
      if (!op.done || !probe.seen) begin
        env.fail($sformatf("sriov_admin_wait: Get Features %0d of function %0d rung at cycle %0d, doorbell %s, no admin fetch read within %0d cycles",
                           n, watched.fn, rung, op.done ? "answered" : "not answered", WAIT_LIMIT));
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
      if (grants > bound) begin
        over++;
        env.fail($sformatf("sriov_admin_wait: Get Features %0d on the admin SQ of function %0d, doorbell answered at cycle %0d with 7 of its 8 admin tags free: expected at most %0d grants to other functions before its admin fetch read, seen %0d (%0d admin, %0d I/O) in %0d cycles",
                           n, watched.fn, op.done_cycle, bound, grants, admin_grants,
                           grants - admin_grants, cycles));
      end

      // Let the command complete, so its tag is free again
      waited = 0;
      while (!c.consumed && waited < WAIT_LIMIT) begin
        @(posedge env.vif.clk);
        waited++;
      end
      expect_true(c.consumed, $sformatf("sriov_admin_wait: Get Features %0d of function %0d not completed within %0d cycles of its fetch",
                                        n, watched.fn, WAIT_LIMIT));
    end
    env.note($sformatf("tests: %0d of %0d waits measured, %0d over the bound of %0d, at most %0d grants to other functions, longest wait %0d cycles",
                       measured, WAITS, over, bound, worst_grants, worst_cycles));

    // Report the fetch reads while measured
    line = "";
    foreach (fns[i]) begin
      int f = fns[i];
      line = {line, $sformatf(" %0d:%0d/%0d", f, probe.io_reads[f] - io_before[f],
                              probe.admin_reads[f] - admin_before[f])};
      expect_true(probe.io_reads[f] != io_before[f],
                  $sformatf("sriov_admin_wait: no I/O fetch read of function %0d while the waits were measured", f));
      if (f != watched.fn)
        expect_true(probe.admin_reads[f] != admin_before[f],
                    $sformatf("sriov_admin_wait: no admin fetch read of function %0d while the waits were measured, so its admin SQ put no load on the admin slots",
                              f));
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

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "sriov_admin_wait": begin
        if (TB_FUNCS < int'(FUNCS)) env.fail("sriov_admin_wait needs the SR-IOV build");
        else sriov_admin_wait();
      end
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
