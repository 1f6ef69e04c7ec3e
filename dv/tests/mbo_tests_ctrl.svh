// Arbitration, function, rate and coalescing tests

// 4 KiB read that replaces a reaped one until the feed stops
class mbo_read_refill extends mbo_refill;
  virtual task submit_one(mbo_host_driver host, mbo_ref_sq sq);
    mbo_ref_cmd c;
    if (stop) return;
    host.rw(sq, 0, 4096, 0, c);
    submitted++;
  endtask
endclass

class mbo_tests_ctrl extends mbo_tests;
  static mbo_arb_model arb;
  static mbo_intr_model intr;
  static mbo_host_driver hosts[int];
  static int unsigned budget;
  static int unsigned submitted;
  static bit stop_feed;
  static bit [63:0] stop_cycle;
  static int feeding;
  static bit admin_stop;
  static bit admin_running;

  // Host memory layout of one function
  static function mbo_host_driver host_for(int fn, bit reuse);
    mbo_host_driver h = host;
    if (!reuse) h = new(env, model, sb);
    h.fn = fn;
    h.asq_base = 64'h0000_0001_0000_0000 + 64'(fn) * 64'h2_0000;
    h.acq_base = h.asq_base + 64'h1_0000;
    h.iocq_region = 64'h0000_0001_2000_0000 + 64'(fn) * 64'h100_0000;
    h.iosq_region = 64'h0000_0001_4000_0000 + 64'(fn) * 64'h400_0000;
    h.frame_region = 64'h0000_0002_0000_0000 + 64'(fn) * 64'h1000_0000;
    env.fn_map.add(h.asq_base, h.asq_base + 64'h2_0000, fn);
    env.fn_map.add(h.iocq_region, h.iocq_region + 64'(TB_QUEUES_PER_FUNC) * 64'h10_0000, fn);
    env.fn_map.add(h.iosq_region, h.iosq_region + 64'(TB_QUEUES_PER_FUNC) * 64'h40_0000, fn);
    env.fn_map.add(h.frame_region, h.frame_region + 64'h1000_0000, fn);
    env.fn_map.add(h.msix_base + 64'(16 * model.gq(fn, 0)),
                   h.msix_base + 64'(16 * model.gq(fn, TB_QUEUES_PER_FUNC)), fn);
    hosts[fn] = h;
    return h;
  endfunction

  // Models, tables and the enable of every listed function
  static task start(int fns[$], int unsigned ams = 0, int unsigned frames = 256,
                    int unsigned vectors = 33, int unsigned admin_entries = 32);
    int left = fns.size();
    model = new;
    sb = new(env, model);
    host = new(env, model, sb);
    arb = new(env, model);
    intr = new(env, model);
    env.mem.add_observer(arb);
    env.mem.add_observer(intr);
    fork
      sb.run();
      host.monitor();
      arb.run();
      intr.run();
    join_none
    hosts.delete();
    foreach (fns[i]) void'(host_for(fns[i], i == 0));
    env.fn_map.strict = 1;
    host.load_tables();
    foreach (fns[i]) begin
      automatic mbo_host_driver h = hosts[fns[i]];
      fork
        begin
          h.ams = ams;
          h.enable(0, admin_entries, admin_entries,
                   vectors < TB_QUEUES_PER_FUNC ? vectors : TB_QUEUES_PER_FUNC);
          h.make_frames(frames);
          left--;
        end
      join_none
    end
    while (left != 0) @(posedge env.vif.clk);
    env.note($sformatf("tests: %0d functions enabled", fns.size()));
  endtask

  // I/O SQ in a priority class (QPRIO of CDW11)
  static task create_sq_class(mbo_host_driver h, int qid, int unsigned size, int cqid,
                              mbo_class_e cls, output mbo_ref_sq sq);
    mbo_ref_cmd c;
    longint unsigned base = h.iosq_region + 64'(qid) * 64'h40_0000;
    h.admin(h.make_sqe(8'h01, 0, base, 0, {16'(size - 1), 16'(qid)},
                       {16'(cqid), 13'd0, 2'(cls), 1'b1}, 0), 0, 0, c);
    sq = model.add_sq(h.fn, qid, base, size, cqid);
    arb.cls_of[model.gq(h.fn, qid)] = int'(cls);
  endtask

  // Set Features Arbitration through the admin queue
  static task set_arb(mbo_host_driver h, int hpw, int mpw, int lpw, int burst);
    mbo_ref_cmd c;
    bit [31:0] cdw11 = {8'(hpw), 8'(mpw), 8'(lpw), 5'd0, 3'(burst)};
    h.admin(h.make_sqe(8'h09, 0, 0, 0, 32'h1, cdw11, 0), 0, 0, c);
    arb.set_arb(h.fn, h.ams != 0, hpw, mpw, lpw, burst);
    env.note($sformatf("tests: function %0d arbitration HPW %0d MPW %0d LPW %0d AB %0d", h.fn,
                       hpw, mpw, lpw, burst));
  endtask

  // Keep one SQ stocked with flush commands until the budget is spent
  static task feed(mbo_host_driver h, mbo_ref_sq sq, int unsigned max_batch);
    feeding++;
    fork
      begin
        while (!stop_feed) begin
          int unsigned batch = $urandom_range(1, max_batch);
          for (int unsigned k = 0; k < batch && !stop_feed; k++) begin
            mbo_ref_cmd c;
            h.submit(sq, h.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
            submitted++;
            if (submitted % 10000 == 0) env.note($sformatf("tests: %0d commands submitted",
                                                           submitted));
            if (submitted >= budget && !stop_feed) begin
              stop_feed = 1;
              stop_cycle = env.cycle;
            end
          end
          h.ring(sq);
          @(posedge env.vif.clk);
        end
        h.ring(sq);
        feeding--;
      end
    join_none
  endtask

  static task feed_all(mbo_ref_sq sqs[$], int unsigned count, int unsigned max_batch);
    budget = count;
    submitted = 0;
    stop_feed = 0;
    foreach (sqs[i]) feed(hosts[sqs[i].fn], sqs[i], max_batch);
  endtask

  // Keep one SQ rung a fixed number of entries ahead of its fetches until the budget is spent
  static task stock(mbo_host_driver h, mbo_ref_sq sq, int unsigned level);
    feeding++;
    fork
      begin
        while (!stop_feed) begin
          int unsigned ahead = sq.host_tail - sq.fetch_low;
          for (int unsigned k = ahead; k < level && !stop_feed; k++) begin
            mbo_ref_cmd c;
            h.submit(sq, h.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
            submitted++;
            if (submitted % 10000 == 0) env.note($sformatf("tests: %0d commands submitted",
                                                           submitted));
            if (submitted >= budget && !stop_feed) begin
              stop_feed = 1;
              stop_cycle = env.cycle;
            end
          end
          h.ring(sq);
          @(posedge env.vif.clk);
        end
        h.ring(sq);
        feeding--;
      end
    join_none
  endtask

  static task stock_all(mbo_ref_sq sqs[$], int unsigned count, int unsigned level);
    budget = count;
    submitted = 0;
    stop_feed = 0;
    foreach (sqs[i]) stock(hosts[sqs[i].fn], sqs[i], level);
  endtask

  static task wait_fed();
    while (feeding != 0) @(posedge env.vif.clk);
  endtask

  // Cycle by which every listed SQ has been fetched once after a mark
  static function bit [63:0] all_started(mbo_ref_sq sqs[$], bit [63:0] after);
    bit [63:0] latest = 0;
    foreach (sqs[i]) begin
      bit found = 0;
      int g = model.gq(sqs[i].fn, sqs[i].qid);
      foreach (arb.recs[k]) begin
        if (arb.recs[k].gq == g && arb.recs[k].cycle >= after) begin
          if (arb.recs[k].cycle > latest) latest = arb.recs[k].cycle;
          found = 1;
          break;
        end
      end
      if (!found) return 64'hFFFF_FFFF_FFFF_FFFF;
    end
    return latest;
  endfunction

  // Share of each weighted class against weight / (HPW + MPW + LPW + 3)
  static function void check_shares(string what, int fn, bit [63:0] lo, bit [63:0] hi,
                                    int epoch = -1, longint unsigned min_total = 0);
    longint unsigned by_class[4];
    longint unsigned total;
    real targets[4];
    int unsigned dry = arb.dry_fetches(fn, lo, hi);
    arb.class_targets(fn, targets, epoch);
    arb.class_entries(fn, lo, hi, by_class);
    total = by_class[CLASS_HIGH] + by_class[CLASS_MEDIUM] + by_class[CLASS_LOW];
    if (dry != 0)
      env.fail($sformatf("%s: %0d fetches found a weighted class without rung entries, so the shares are not measured under saturation",
                         what, dry));
    if (total == 0) begin
      env.fail($sformatf("%s: no weighted entries fetched between cycles %0d and %0d", what, lo,
                         hi));
      return;
    end
    if (total < min_total)
      env.fail($sformatf("%s: %0d weighted entries fetched in the window, fewer than the %0d the shares are measured over",
                         what, total, min_total));
    for (int c = int'(CLASS_HIGH); c <= int'(CLASS_LOW); c++) begin
      real share = real'(by_class[c]) / real'(total);
      real target = targets[c];
      env.note($sformatf("%s: class %0d fetched %0d of %0d entries, share %0.4f, target %0.4f",
                         what, c, by_class[c], total, share, target));
      if (share < target * 0.95 || share > target * 1.05)
        env.fail($sformatf("%s: class %0d share %0.4f outside 5%% of %0.4f", what, c, share,
                           target));
    end
  endfunction

  // Every class still had rung, unfetched entries when the window closed
  static function void check_saturated(string what, mbo_ref_sq sqs[$]);
    int left[4];
    foreach (left[c]) left[c] = 0;
    foreach (sqs[i]) left[arb.cls_of[model.gq(sqs[i].fn, sqs[i].qid)]] +=
        int'(sqs[i].host_tail - sqs[i].fetch_low);
    for (int c = int'(CLASS_HIGH); c <= int'(CLASS_LOW); c++)
      if (left[c] == 0) env.fail($sformatf("%s: class %0d ran dry inside the window", what, c));
  endfunction

  // Weighted classes, four SQs each, with interrupts off
  static task class_queues(int per_class, int unsigned depth, output mbo_ref_sq sqs[$]);
    int qid = 1;
    for (int c = int'(CLASS_HIGH); c <= int'(CLASS_LOW); c++) begin
      for (int k = 0; k < per_class; k++) begin
        mbo_ref_sq sq;
        host.create_cq(qid, depth, qid, 0);
        create_sq_class(host, qid, depth, qid, mbo_class_e'(c), sq);
        sqs.push_back(sq);
        qid++;
      end
    end
    host.db_pct = 0;
    env.note($sformatf("tests: %0d weighted SQs of %0d entries created", sqs.size(), depth));
  endtask

  static function void fast_models();
    env.mem.latency = 40;
    env.be.min_service = 1;
    env.be.max_service = 4;
    host.head_db_pct = 10;
  endfunction

  // Weighted round robin 8:4:2 over 100,000 fetched commands, host answering after 800 ns
  static task arb_wrr_shares();
    mbo_ref_sq sqs[$];
    bit [63:0] begin_cycle;
    int fns[$] = '{0};
    start(fns, 1);
    fast_models();
    env.mem.latency = 460;

    // Raise the watchdog, because 103,000 commands take about 6.1 million cycles at 800 ns
    env.cycle_limit = 8_000_000;

    // Feed past 100,000, so the saturated window alone holds 100,000 fetched entries
    class_queues(4, 256, sqs);
    set_arb(host, 7, 3, 1, 3);
    begin_cycle = env.cycle;
    feed_all(sqs, 103000, 32);
    wait_fed();
    check_saturated("arb_wrr_shares", sqs);
    host.wait_done();
    check_shares("arb_wrr_shares", 0, all_started(sqs, begin_cycle), stop_cycle, -1, 100000);
    host.final_check();
  endtask

  // Claim sizes of one phase against the floor the arbitration model gives each claim
  static function int unsigned check_claims(int p, bit [63:0] lo, bit [63:0] hi);
    int weights[4] = arb.epochs[0][p].weight;
    int burst = arb.epochs[0][p].ab;
    int unsigned cap = burst >= 3 ? 8 : 1 << burst;
    int unsigned sizes[9];
    int unsigned floors[9];
    int unsigned limits[string];
    int unsigned expected = 0;
    int unsigned at_cap = 0;
    int unsigned short_claims = 0;
    string text = "";
    string floor_text = "";
    string limit_text = "";
    foreach (sizes[k]) begin
      sizes[k] = 0;
      floors[k] = 0;
    end
    foreach (arb.recs[i]) begin
      mbo_fetch_rec rec = arb.recs[i];
      string limit;
      int unsigned floor;
      if (rec.fn != 0 || rec.cls < int'(CLASS_HIGH) || rec.cls > int'(CLASS_LOW) ||
          rec.cycle < lo || rec.cycle >= hi)
        continue;
      floor = arb.claim_floor(i, weights, burst, limit);
      sizes[rec.entries > 8 ? 8 : rec.entries]++;
      floors[floor > 8 ? 8 : floor]++;
      limits[limit] = limits.exists(limit) ? limits[limit] + 1 : 1;
      if (floor > expected) expected = floor;
      if (floor == cap) at_cap++;
      if (rec.entries < floor) begin
        short_claims++;
        if (short_claims <= 8)
          env.fail($sformatf("arb_set_traffic: phase %0d, SQ %0d slot %0d claimed %0d entries at cycle %0d where every limit allows %0d (credit %0d, rung %0d, room %0d, free tags %0d)",
                             p, rec.qid, rec.slot, rec.entries, rec.cycle, floor,
                             arb.credit_low(i, weights), rec.rung_low, rec.room, rec.tags_low));
      end
    end
    for (int k = 1; k <= 8; k++) begin
      text = {text, $sformatf(" %0d:%0d", k, sizes[k])};
      floor_text = {floor_text, $sformatf(" %0d:%0d", k, floors[k])};
    end
    floor_text = {$sformatf(" 0:%0d", floors[0]), floor_text};
    foreach (limits[name]) limit_text = {limit_text, $sformatf(" %s %0d", name, limits[name])};
    env.note($sformatf("tests: phase %0d claim sizes%s", p, text));
    env.note($sformatf("tests: phase %0d claim floors%s, set by%s", p, floor_text, limit_text));
    env.note($sformatf("tests: phase %0d, %0d claims whose limits all allow %0d entries, %0d claims below their floor",
                       p, at_cap, cap, short_claims));
    expect_true(expected == cap,
                $sformatf("arb_set_traffic: phase %0d gives no claim whose limits all allow %0d entries, largest floor %0d",
                          p, cap, expected));
    return expected;
  endfunction

  // Free I/O tags as the block reports them, sampled through the phases
  static int unsigned tags_low[3];
  static int unsigned tags_high[3];
  static bit tags_stop;

  static task sample_tags(int p);
    tags_low[p] = '1;
    tags_high[p] = 0;
    fork
      while (!tags_stop) begin
        bit [31:0] value;
        host.fwc_status(STAT_IO_TAGS_FREE, value);
        if (value < tags_low[p]) tags_low[p] = value;
        if (value > tags_high[p]) tags_high[p] = value;
        repeat (500) @(posedge env.vif.clk);
      end
    join_none
  endtask

  // FWC_SET_ARB twice under saturated weighted traffic, shares and claim sizes in each phase
  static task arb_set_traffic();
    mbo_ref_sq sqs[$];
    int settings[3][4] = '{'{7, 3, 1, 3}, '{1, 3, 7, 2}, '{3, 3, 3, 1}};
    bit [63:0] lo[3];
    bit [63:0] hi[3];
    bit [63:0] begin_cycle;
    int unsigned phase_entries = 12000;
    int unsigned latency = 4;
    int unsigned depth = 256;
    int unsigned level = 0;
    int fns[$] = '{0};
    void'($value$plusargs("ARB_LATENCY=%d", latency));
    void'($value$plusargs("ARB_DEPTH=%d", depth));
    void'($value$plusargs("ARB_STOCK=%d", level));
    start(fns, 1);
    fast_models();
    env.mem.latency = latency;
    arb.claim_host = host;
    arb.claim_scanned = host.bar_ops.size();
    class_queues(4, depth, sqs);
    set_arb(host, settings[0][0], settings[0][1], settings[0][2], settings[0][3]);
    begin_cycle = env.cycle;
    if (level != 0) stock_all(sqs, 3 * phase_entries + 6000, level);
    else feed_all(sqs, 3 * phase_entries + 6000, 32);
    tags_stop = 0;
    sample_tags(0);

    // Change the settings once each phase has fetched its entries
    for (int p = 1; p < 3; p++) begin
      longint unsigned mark = arb.fetched_io[0];
      int unsigned grace;
      bit [63:0] asked;
      bit [63:0] answered;
      while (arb.fetched_io[0] < mark + 64'(phase_entries) && !stop_feed)
        repeat (16) @(posedge env.vif.clk);
      expect_true(!stop_feed, $sformatf("arb_set_traffic: budget spent before change %0d", p));
      env.note(arb.tag_report());
      tags_stop = 1;
      repeat (600) @(posedge env.vif.clk);
      tags_stop = 0;
      // Claims may follow either settings from the request on, and the old ones for at most the
      // allowance after the response
      grace = arb.change_grace(0);
      asked = env.cycle;
      hi[p-1] = asked;
      arb.set_arb(0, 1, settings[p][0], settings[p][1], settings[p][2], settings[p][3], '1);
      env.fw.set_arb(0, settings[p][0], settings[p][1], settings[p][2], settings[p][3]);
      answered = env.cycle;
      arb.grace_left[0] = grace;
      env.note($sformatf("tests: FWC_SET_ARB HPW %0d MPW %0d LPW %0d AB %0d asked at cycle %0d, answered at %0d, %0d claims may follow the old settings",
                         settings[p][0], settings[p][1], settings[p][2], settings[p][3], asked,
                         answered, grace));

      // The new settings hold from the first claim after the allowance
      while (arb.settled_cycle[0] == 0 && !stop_feed) @(posedge env.vif.clk);
      lo[p] = arb.settled_cycle[0];
      expect_true(lo[p] != 0, $sformatf("arb_set_traffic: no claim after the allowance of change %0d",
                                        p));
      env.note($sformatf("tests: settings of change %0d in force from cycle %0d", p, lo[p]));
      sample_tags(p);
    end
    wait_fed();
    tags_stop = 1;
    hi[2] = stop_cycle;
    lo[0] = all_started(sqs, begin_cycle);
    check_saturated("arb_set_traffic", sqs);
    host.wait_done();
    env.note(arb.tag_report());

    // Shares against the model's settings of each phase, and claims against the model's floors
    for (int p = 0; p < 3; p++) begin
      int unsigned best = arb.max_claim(0, lo[p], hi[p]);
      int unsigned expected = check_claims(p, lo[p], hi[p]);
      env.note($sformatf("tests: phase %0d, cycles %0d to %0d, largest claim %0d, expected %0d, free I/O tags reported %0d to %0d",
                         p, lo[p], hi[p], best, expected, tags_low[p], tags_high[p]));
      expect_true(best == expected, $sformatf("arb_set_traffic: phase %0d largest claim %0d, expected %0d",
                                              p, best, expected));
      check_shares($sformatf("arb_set_traffic phase %0d", p), 0, lo[p], hi[p], p);
    end
    host.final_check();
  endtask

  // Keep the admin SQ rung a fixed number of Get Features commands ahead of its fetches, one
  // doorbell a cycle at most
  static task admin_stream(int unsigned level);
    admin_stop = 0;
    admin_running = 1;
    fork
      begin
        while (!admin_stop) begin
          int unsigned ahead = host.asq.host_tail - host.asq.fetch_low;
          for (int unsigned k = ahead; k < level && !admin_stop; k++) begin
            mbo_ref_cmd c;
            host.submit(host.asq, host.make_sqe(8'h0A, 0, 0, 0, 32'h1, 0, 0), c);
            if (c != null && c.check == ERR_NONE) begin
              c.status_known = 1;
              c.status = 0;
              c.dw0 = env.fw.arb_feature[0];
              c.dw1 = 0;
            end
          end
          host.ring(host.asq);
          @(posedge env.vif.clk);
        end
        host.ring(host.asq);
        admin_running = 0;
      end
    join_none
  endtask

  // Sink held in runs, with its own hold chance in the ready runs between them
  static bit runs_stop;
  static int runs_active;

  static task sink_runs(bit mailbox, int unsigned chance, int unsigned ready_run,
                        int unsigned hold_run);
    runs_active++;
    fork
      begin
        while (!runs_stop) begin
          int unsigned length = $urandom_range(ready_run / 2, ready_run * 3 / 2);
          if (mailbox) env.fw.mbx_bp_pct = chance;
          else env.be.cmd_bp_pct = chance;
          for (int unsigned k = 0; k < length && !runs_stop; k++) @(posedge env.vif.clk);
          if (runs_stop) break;
          length = $urandom_range(hold_run / 2, hold_run * 3 / 2);
          if (mailbox) env.fw.mbx_bp_pct = 100;
          else env.be.cmd_bp_pct = 100;
          for (int unsigned k = 0; k < length && !runs_stop; k++) @(posedge env.vif.clk);
        end
        if (mailbox) env.fw.mbx_bp_pct = 0;
        else env.be.cmd_bp_pct = 0;
        runs_active--;
      end
    join_none
  endtask

  // Admin SQ kept full beside saturated I/O SQs, with both parser outputs timed
  static task parse_admin_fair();
    mbo_ref_sq sqs[$];
    int unsigned window = 40000;
    int unsigned allowed_gap = 1000;
    int unsigned admin_entries = 256;
    int unsigned latency = 1;
    int unsigned mbx_bp = 0;
    int unsigned cmd_bp = 25;
    int unsigned level = 64;
    int unsigned backlog = 16;
    int unsigned ready_run = 12;
    int unsigned cmd_hold_run = 24;
    int unsigned mbx_hold_run = 72;
    longint unsigned both_busy = 0;
    longint unsigned cmd_rule = 0;
    longint unsigned mbx_rule = 0;
    longint unsigned both_rule = 0;
    bit [63:0] start_cycle;
    bit [63:0] last_io;
    bit [63:0] last_admin;
    bit [63:0] last_io_dispatch;
    bit [63:0] last_mbx;
    bit [63:0] io_gap = 0;
    bit [63:0] admin_gap = 0;
    bit [63:0] io_dispatch_gap = 0;
    bit [63:0] mbx_gap = 0;
    longint unsigned io_cqes = 0;
    longint unsigned admin_cqes = 0;
    longint unsigned io_dispatches = 0;
    longint unsigned mbx_dispatches = 0;
    longint unsigned both_valid = 0;
    longint unsigned cmd_held = 0;
    longint unsigned mbx_held = 0;
    longint unsigned both_backlog = 0;
    int unsigned cmd_idle_run = 0;
    int unsigned mbx_idle_run = 0;
    int unsigned cmd_idle_worst = 0;
    int unsigned mbx_idle_worst = 0;
    int unsigned turn_gap = 4;
    bit [63:0] cmd_since;
    bit [63:0] mbx_since;
    bit [63:0] cmd_busy_gap = 0;
    bit [63:0] mbx_busy_gap = 0;
    bit [63:0] cmd_busy_end = 0;
    bit [63:0] mbx_busy_end = 0;
    time cmd_busy_time = 0;
    time mbx_busy_time = 0;
    int unsigned parse_stages = 6;
    bit [63:0] io_taken[$];
    bit [63:0] admin_taken[$];
    longint unsigned io_parsed = 0;
    longint unsigned admin_parsed = 0;
    longint unsigned io_sent = 0;
    longint unsigned admin_sent = 0;
    bit track_stop = 0;
    int unsigned admin_low = '1;
    int unsigned io_low = '1;
    longint unsigned io_seen;
    longint unsigned admin_seen;
    int fns[$] = '{0};
    void'($value$plusargs("FAIR_LATENCY=%d", latency));
    void'($value$plusargs("FAIR_MBX_BP=%d", mbx_bp));
    void'($value$plusargs("FAIR_CMD_BP=%d", cmd_bp));
    void'($value$plusargs("FAIR_LEVEL=%d", level));
    void'($value$plusargs("FAIR_READY_RUN=%d", ready_run));
    void'($value$plusargs("FAIR_CMD_HOLD_RUN=%d", cmd_hold_run));
    void'($value$plusargs("FAIR_MBX_HOLD_RUN=%d", mbx_hold_run));
    start(fns, 0, 256, 1, admin_entries);
    fast_models();
    env.mem.latency = latency;
    for (int q = 1; q <= 16; q++) begin
      mbo_ref_sq sq;
      host.create_cq(q, 256, 0, 0);
      host.create_sq(q, 256, q, 0, sq);
      sqs.push_back(sq);
    end
    host.db_pct = 0;
    env.note($sformatf("tests: admin SQ of %0d entries and %0d I/O SQs of 256 entries, host latency %0d, mailbox and command stream held %0d%% and %0d%%",
                       admin_entries, sqs.size(), latency, mbx_bp, cmd_bp));

    // Track the entries the parser takes and sends, from before the first one
    // Sample just ahead of the main loop, so each of its cycles sees the counts of that cycle.
    fork
      while (!track_stop) begin
        @(posedge env.vif.clk);
        #(TB_SAMPLE_PS - 20);
        if (env.vif.parse_take && env.vif.parse_take_admin) admin_taken.push_back(env.cycle);
        if (env.vif.parse_take && !env.vif.parse_take_admin) io_taken.push_back(env.cycle);
        if (env.vif.cmd_valid && env.vif.cmd_ready) io_sent++;
        if (env.vif.mbx_valid && env.vif.mbx_ready) admin_sent++;
      end
    join_none

    admin_stream(level);
    stock_all(sqs, 200000, level);
    repeat (5000) @(posedge env.vif.clk);
    // Hold both sinks in runs to keep both parser heads loaded
    // The fetcher passes about one entry every four cycles and each output takes one every two,
    // so with sinks that are mostly ready the parser runs dry. The mailbox is held longest
    // because the admin SQ gets the smaller share of claims.
    runs_stop = 0;
    sink_runs(0, cmd_bp, ready_run, cmd_hold_run);
    sink_runs(1, mbx_bp, ready_run, mbx_hold_run);
    tags_stop = 0;
    sample_tags(0);

    // Time the completions and parser outputs of each class over the window
    start_cycle = env.cycle;
    last_io = env.cycle;
    last_admin = env.cycle;
    last_io_dispatch = env.cycle;
    last_mbx = env.cycle;
    cmd_since = env.cycle;
    mbx_since = env.cycle;
    io_seen = sb.cqe_writes - 64'(host.acq.posted);
    admin_seen = 64'(host.acq.posted);
    while (env.cycle < start_cycle + 64'(window)) begin
      longint unsigned admin_now;
      longint unsigned io_now;
      int unsigned admin_left;
      int unsigned io_left;
      bit io_waiting;
      bit admin_waiting;
      bit io_held;
      bit admin_held;
      @(posedge env.vif.clk);
      #(TB_SAMPLE_PS - 10);
      admin_now = 64'(host.acq.posted);
      io_now = sb.cqe_writes - admin_now;
      if (io_now != io_seen) begin
        io_cqes += io_now - io_seen;
        last_io = env.cycle;
      end
      if (admin_now != admin_seen) begin
        admin_cqes += admin_now - admin_seen;
        last_admin = env.cycle;
      end
      io_seen = io_now;
      admin_seen = admin_now;

      // Load of fetched entries on both classes
      io_waiting = arb.returned_io >= env.be.commands + 64'(backlog);
      admin_waiting = arb.returned_admin >= 64'(env.fw.mbx_log.size()) + 64'(backlog);
      if (env.vif.cmd_valid && env.vif.mbx_valid) both_valid++;
      if (env.vif.cmd_valid) cmd_held++;
      if (env.vif.mbx_valid) mbx_held++;
      if (io_waiting && admin_waiting) both_backlog++;

      // Entries the parser holds past its six stages and has not sent
      // Every entry of this test passes its checks and leaves on the output of its class.
      while (io_taken.size() != 0 && io_taken[0] + 64'(parse_stages) <= env.cycle) begin
        void'(io_taken.pop_front());
        io_parsed++;
      end
      while (admin_taken.size() != 0 && admin_taken[0] + 64'(parse_stages) <= env.cycle) begin
        void'(admin_taken.pop_front());
        admin_parsed++;
      end
      io_held = io_parsed > io_sent;
      admin_held = admin_parsed > admin_sent;
      cmd_idle_run = io_held && !env.vif.cmd_valid ? cmd_idle_run + 1 : 0;
      mbx_idle_run = admin_held && !env.vif.mbx_valid ? mbx_idle_run + 1 : 0;
      if (cmd_idle_run > cmd_idle_worst) cmd_idle_worst = cmd_idle_run;
      if (mbx_idle_run > mbx_idle_worst) mbx_idle_worst = mbx_idle_run;
      if (io_held && admin_held) both_busy++;
      if (io_held && env.vif.cmd_ready) cmd_rule++;
      if (admin_held && env.vif.mbx_ready) mbx_rule++;
      if (io_held && admin_held && env.vif.cmd_ready && env.vif.mbx_ready) both_rule++;

      // Gaps of each output while the parser holds an entry of its class and its sink is ready
      if (!io_held || !env.vif.cmd_ready) cmd_since = env.cycle;
      else if (env.cycle - cmd_since > cmd_busy_gap) begin
        cmd_busy_gap = env.cycle - cmd_since;
        cmd_busy_end = env.cycle;
        cmd_busy_time = $time;
      end
      if (!admin_held || !env.vif.mbx_ready) mbx_since = env.cycle;
      else if (env.cycle - mbx_since > mbx_busy_gap) begin
        mbx_busy_gap = env.cycle - mbx_since;
        mbx_busy_end = env.cycle;
        mbx_busy_time = $time;
      end
      if (env.vif.cmd_valid && env.vif.cmd_ready) begin
        io_dispatches++;
        last_io_dispatch = env.cycle;
        cmd_since = env.cycle;
      end
      if (env.vif.mbx_valid && env.vif.mbx_ready) begin
        mbx_dispatches++;
        last_mbx = env.cycle;
        mbx_since = env.cycle;
      end
      if (env.cycle - last_io > io_gap) io_gap = env.cycle - last_io;
      if (env.cycle - last_admin > admin_gap) admin_gap = env.cycle - last_admin;
      if (env.cycle - last_io_dispatch > io_dispatch_gap) io_dispatch_gap = env.cycle - last_io_dispatch;
      if (env.cycle - last_mbx > mbx_gap) mbx_gap = env.cycle - last_mbx;
      admin_left = host.asq.db_tail - host.asq.fetch_low;
      if (admin_left < admin_low) admin_low = admin_left;
      io_left = 0;
      foreach (sqs[i]) io_left += sqs[i].db_tail - sqs[i].fetch_low;
      if (io_left < io_low) io_low = io_left;
    end
    tags_stop = 1;
    track_stop = 1;
    runs_stop = 1;
    env.note($sformatf("parse_admin_fair: both parser heads held parsed entries in %0d cycles (%0.1f%%), the bound was in force on the command stream in %0d, on the mailbox in %0d and on both in %0d cycles",
                       both_busy, 100.0 * real'(both_busy) / real'(window), cmd_rule, mbx_rule, both_rule));
    env.note($sformatf("parse_admin_fair: %0d I/O and %0d admin CQEs in %0d cycles, longest gaps %0d and %0d cycles (allowed %0d)",
                       io_cqes, admin_cqes, window, io_gap, admin_gap, allowed_gap));
    env.note($sformatf("parse_admin_fair: %0d command stream and %0d mailbox entries, longest gaps %0d and %0d cycles, fewest entries waiting in the admin SQ %0d and in the I/O SQs %0d",
                       io_dispatches, mbx_dispatches, io_dispatch_gap, mbx_gap, admin_low, io_low));
    env.note($sformatf("parse_admin_fair: both outputs valid in %0d of %0d cycles (%0.1f%%), command stream valid %0.1f%%, mailbox valid %0.1f%%, %0.1f%% of cycles with %0d fetched entries of each class waiting",
                       both_valid, window, 100.0 * real'(both_valid) / real'(window),
                       100.0 * real'(cmd_held) / real'(window), 100.0 * real'(mbx_held) / real'(window),
                       100.0 * real'(both_backlog) / real'(window), backlog));
    env.note($sformatf("parse_admin_fair: longest idle output with parsed entries held, command stream %0d and mailbox %0d cycles, free I/O tags reported %0d to %0d",
                       cmd_idle_worst, mbx_idle_worst, tags_low[0], tags_high[0]));
    env.note($sformatf("parse_admin_fair: longest gap between entries of a class with a parsed entry held, command stream %0d and mailbox %0d cycles (bound %0d)",
                       cmd_busy_gap, mbx_busy_gap, turn_gap));
    env.note($sformatf("parse_admin_fair: the longest gaps end at cycle %0d (%0t) on the command stream and at cycle %0d (%0t) on the mailbox",
                       cmd_busy_end, cmd_busy_time, mbx_busy_end, mbx_busy_time));
    expect_true(both_backlog * 2 >= 64'(window),
                $sformatf("parse_admin_fair: both classes had %0d fetched entries waiting in only %0d of %0d cycles",
                          backlog, both_backlog, window));
    expect_true(both_busy * 2 >= 64'(window),
                $sformatf("parse_admin_fair: both parser heads held parsed entries in only %0d of %0d cycles",
                          both_busy, window));
    // Apply the bound in enough cycles of each output for a gap to show
    expect_true(cmd_rule * 20 >= 64'(window) && mbx_rule * 20 >= 64'(window),
                $sformatf("parse_admin_fair: the bound was in force in only %0d command stream and %0d mailbox cycles of %0d",
                          cmd_rule, mbx_rule, window));
    expect_true(cmd_busy_gap <= 64'(turn_gap),
                $sformatf("parse_admin_fair: command stream idle for %0d cycles with a parsed I/O entry held",
                          cmd_busy_gap));
    expect_true(mbx_busy_gap <= 64'(turn_gap),
                $sformatf("parse_admin_fair: mailbox idle for %0d cycles with a parsed admin entry held",
                          mbx_busy_gap));
    expect_true(admin_low != 0, "parse_admin_fair: the admin SQ ran dry inside the window");
    expect_true(io_low != 0, "parse_admin_fair: the I/O SQs ran dry inside the window");
    expect_true(io_gap <= 64'(allowed_gap),
                $sformatf("parse_admin_fair: no I/O completion for %0d cycles beside the full admin SQ",
                          io_gap));
    expect_true(admin_gap <= 64'(allowed_gap),
                $sformatf("parse_admin_fair: no admin completion for %0d cycles under saturated I/O",
                          admin_gap));
    while (runs_active != 0) @(posedge env.vif.clk);

    // Let both streams drain
    admin_stop = 1;
    stop_feed = 1;
    stop_cycle = env.cycle;
    wait_fed();
    while (admin_running) @(posedge env.vif.clk);
    host.final_check();
  endtask

  // Urgent SQs starve the weighted classes while ready, admin commands still run
  static task arb_urgent();
    mbo_ref_sq sqs[$];
    mbo_ref_sq urgent[$];
    bit [63:0] windows_hi[$];
    int bursts = 4;
    int fns[$] = '{0};
    start(fns, 1);
    fast_models();
    class_queues(2, 512, sqs);
    // Give each urgent SQ room for two bursts, so the host writes a burst at once and rings it
    // with one doorbell while CQEs of the burst before may still report an older head
    for (int k = 0; k < 4; k++) begin
      mbo_ref_sq sq;
      host.create_cq(20 + k, 256, 20 + k, 0);
      create_sq_class(host, 20 + k, 256, 20 + k, CLASS_URGENT, sq);
      urgent.push_back(sq);
    end
    set_arb(host, 7, 3, 1, 3);
    feed_all(sqs, 40000, 32);
    repeat (5000) @(posedge env.vif.clk);

    // Run three bursts on every urgent SQ, then one on a single urgent SQ
    for (int burst = 0; burst < bursts; burst++) begin
      mbo_ref_sq active[$];
      bit [63:0] mark = env.cycle;
      bit [63:0] lo = 0;
      bit [63:0] hi = '1;
      mbo_ref_cmd c;
      longint unsigned none[$];
      if (burst < bursts - 1) active = urgent;
      else active.push_back(urgent[0]);
      foreach (active[i]) for (int n = 0; n < 120; n++) flush(active[i], c);
      foreach (active[i]) host.ring(active[i]);
      for (int n = 0; n < 3; n++)
        host.admin(host.make_sqe(8'h0A, 0, 0, 0, 32'h1, 0, 0), 0, env.fw.arb_feature[0], c, none, 0);
      foreach (active[i]) begin
        while (active[i].fetch_low != active[i].host_tail) @(posedge env.vif.clk);
      end

      // Window from the last urgent SQ's first claim to the first urgent SQ's last claim
      foreach (active[i]) begin
        bit [63:0] first_at = '1;
        bit [63:0] last_at = 0;
        int g = model.gq(0, active[i].qid);
        foreach (arb.recs[k]) begin
          if (arb.recs[k].gq != g || arb.recs[k].cycle < mark) continue;
          if (arb.recs[k].cycle < first_at) first_at = arb.recs[k].cycle;
          if (arb.recs[k].cycle > last_at) last_at = arb.recs[k].cycle;
        end
        if (first_at > lo) lo = first_at;
        if (last_at < hi) hi = last_at;
      end
      expect_true(hi > lo + 16, $sformatf("arb_urgent: burst %0d left no window with every urgent SQ ready",
                                         burst));
      check_urgent_window(burst, active, mark, env.cycle, lo, hi);
      windows_hi.push_back(hi);
      repeat (burst == bursts - 1 ? 6000 : 3000) @(posedge env.vif.clk);
    end
    stop_feed = 1;
    stop_cycle = env.cycle;
    wait_fed();
    check_saturated("arb_urgent", sqs);
    host.wait_done();

    // Weighted shares after the last burst
    check_shares("arb_urgent", 0, windows_hi[bursts-1] + 200, stop_cycle);
    host.final_check();
  endtask

  // Write responses of the tail doorbells of an SQ and the entries rung by each, counted from
  // the creation of the SQ
  static function void doorbells_of(mbo_ref_sq sq, output bit [63:0] at[$],
                                    output int unsigned rung[$]);
    int unsigned total = 0;
    int unsigned slot = 0;
    at = {};
    rung = {};
    foreach (host.bar_ops[i]) begin
      mbo_bar_op op = host.bar_ops[i];
      if (!op.is_write || op.fn != sq.fn || op.addr != 14'(14'h1000 + 8 * sq.qid)) continue;
      if (!op.done) break;
      total += (int'(op.data[15:0]) + int'(sq.size) - int'(slot)) % int'(sq.size);
      slot = int'(op.data[15:0]);
      at.push_back(op.done_cycle);
      rung.push_back(total);
    end
  endfunction

  // Each weighted claim of a burst must find every urgent SQ that still has rung entries with a
  // fetch read outstanding, because only such an SQ can wait for its claim to be applied. A
  // doorbell counts once its write response is older than the arbitration model's drain slack,
  // or once a read has claimed an entry that only this doorbell or a later one can have rung.
  static function void check_urgent_window(int burst, mbo_ref_sq active[$], bit [63:0] first_cycle,
                                           bit [63:0] last_cycle, bit [63:0] lo, bit [63:0] hi);
    int unsigned slack = 16;
    int unsigned drain = arb.rr_slack;
    bit [63:0] db_at[int][$];
    int unsigned db_rung[int][$];
    bit [63:0] read_at[int][$];
    int unsigned read_total[int][$];
    int unsigned weighted = 0;
    int unsigned weighted_entries = 0;
    int unsigned urgent_claims = 0;
    int unsigned passed_over = 0;
    int unsigned checked = 0;
    int unsigned most_between = 0;
    int unsigned shown = 0;
    int unsigned longest_idle = 0;
    int between[int];
    foreach (active[i]) between[model.gq(0, active[i].qid)] = 0;

    // Collect the doorbells and fetch reads of each urgent SQ of the burst
    foreach (active[i]) begin
      int g = model.gq(0, active[i].qid);
      int unsigned total = 0;
      string text = "";
      bit [63:0] at_list[$];
      int unsigned rung_list[$];
      doorbells_of(active[i], at_list, rung_list);
      db_at[i] = at_list;
      db_rung[i] = rung_list;
      read_at[i] = {};
      read_total[i] = {};
      foreach (arb.recs[k]) begin
        if (arb.recs[k].gq != g) continue;
        total += arb.recs[k].entries;
        read_at[i].push_back(arb.recs[k].cycle);
        read_total[i].push_back(total);
      end
      foreach (db_at[i][d]) if (db_at[i][d] >= first_cycle) text = {text, $sformatf(" %0d", db_at[i][d])};
      env.note($sformatf("tests: burst %0d, urgent SQ %0d doorbell responses at%s", burst,
                         active[i].qid, text));
    end

    foreach (arb.recs[k]) begin
      mbo_fetch_rec rec = arb.recs[k];
      if (rec.fn != 0 || rec.qid == 0 || rec.cycle < first_cycle || rec.cycle > last_cycle) continue;

      // Count weighted claims between two claims of each urgent SQ inside the window
      if (rec.cls == int'(CLASS_URGENT)) begin
        if (rec.cycle >= lo && rec.cycle <= hi) urgent_claims++;
        if (between.exists(rec.gq)) between[rec.gq] = 0;
        continue;
      end
      if (rec.cycle >= lo && rec.cycle <= hi) begin
        weighted++;
        weighted_entries += rec.entries;
        foreach (between[g]) begin
          between[g]++;
          if (between[g] > most_between) most_between = between[g];
        end
      end

      // Check every urgent SQ with rung entries left had a read in flight
      foreach (active[i]) begin
        int g = model.gq(0, active[i].qid);
        int unsigned rung = 0;
        int unsigned claimed = 0;
        mbo_fetch_rec last = arb.last_read(g, rec.cycle);
        foreach (db_at[i][d]) if (db_at[i][d] + 64'(drain) <= rec.cycle) rung = db_rung[i][d];
        foreach (read_at[i][r]) if (read_at[i][r] < rec.cycle) claimed = read_total[i][r];

        // A read past the tail of one doorbell shows that the next doorbell was applied
        foreach (db_rung[i][d])
          if (db_rung[i][d] >= claimed && claimed != 0) begin
            if (db_rung[i][d] > rung) rung = db_rung[i][d];
            break;
          end
        if (rung <= claimed) continue;
        if (arb.in_flight(g, rec.cycle, slack) != null) begin
          checked++;
          continue;
        end
        passed_over++;
        env.fail($sformatf("arb_urgent: burst %0d, weighted SQ %0d claimed %0d entries at cycle %0d while urgent SQ %0d had %0d rung entries left and no fetch read in flight (its last read issued at %0d, returned at %0d)",
                           burst, rec.qid, rec.entries, rec.cycle, active[i].qid, rung - claimed,
                           last == null ? 64'd0 : last.cycle, last == null ? 64'd0 : last.done_cycle));
      end

      // Show the reads around the first few weighted claims
      if (shown < 4) begin
        string text = "";
        for (int j = (k > 8 ? k - 8 : 0); j <= k + 2 && j < arb.recs.size(); j++)
          text = {text, $sformatf(" SQ %0d x%0d at %0d to %0d", arb.recs[j].qid,
                                  arb.recs[j].entries, arb.recs[j].cycle, arb.recs[j].done_cycle)};
        env.note($sformatf("tests: burst %0d, reads around the weighted claim at %0d:%s", burst,
                           rec.cycle, text));
        shown++;
      end
    end

    // Find the longest time an urgent SQ of the burst sat without a read in flight
    foreach (active[i]) begin
      int g = model.gq(0, active[i].qid);
      bit [63:0] returned = 0;
      foreach (arb.recs[k]) begin
        if (arb.recs[k].gq != g || arb.recs[k].cycle < lo || arb.recs[k].cycle > hi) continue;
        if (returned != 0 && arb.recs[k].cycle > returned &&
            arb.recs[k].cycle - returned > 64'(longest_idle))
          longest_idle = int'(arb.recs[k].cycle - returned);
        if (arb.recs[k].done_cycle > returned) returned = arb.recs[k].done_cycle;
      end
    end
    env.note($sformatf("tests: urgent burst %0d on %0d SQs held cycles %0d to %0d, %0d urgent claims and %0d weighted claims of %0d entries, at most %0d weighted claims between two claims of one urgent SQ, longest wait of an urgent SQ without a read in flight %0d cycles",
                       burst, active.size(), lo, hi, urgent_claims, weighted, weighted_entries,
                       most_between, longest_idle));
    env.note($sformatf("tests: burst %0d, %0d times a weighted claim found an urgent SQ with rung entries and a read in flight, %0d times without one",
                       burst, checked, passed_over));
    expect_true(urgent_claims != 0, $sformatf("arb_urgent: burst %0d has no urgent claim in its window",
                                              burst));
  endfunction

  // Arbitration bursts of 1, 4 and 8 entries
  static task arb_burst();
    mbo_ref_sq sqs[$];
    int bursts[3] = '{0, 2, 7};
    int fns[$] = '{0};
    start(fns, 1);
    fast_models();
    class_queues(3, 1024, sqs);
    foreach (bursts[b]) begin
      bit [63:0] begin_cycle;
      int unsigned cap;
      int unsigned best;
      set_arb(host, 7, 3, 1, bursts[b]);
      cap = arb.burst_cap(0);
      begin_cycle = env.cycle;

      // Keep every SQ rung well ahead of its fetches. The rings hold more entries than the block
      // can have outstanding, so no class runs out of room while its commands are in flight.
      stock_all(sqs, 8000, 128);
      wait_fed();
      check_saturated($sformatf("arb_burst AB %0d", bursts[b]), sqs);
      host.wait_done();
      best = arb.max_claim(0, begin_cycle, env.cycle);
      env.note($sformatf("tests: AB %0d, largest claim %0d entries, bound %0d", bursts[b], best,
                         cap));
      expect_true(best == cap, $sformatf("arb_burst: AB %0d gave claims of at most %0d, expected %0d",
                                         bursts[b], best, cap));
      check_shares($sformatf("arb_burst AB %0d", bursts[b]), 0, all_started(sqs, begin_cycle),
                   stop_cycle);
    end
    host.final_check();
  endtask

  // Round-robin grant bound over every I/O SQ with mixed claim sizes
  static task arb_rr_bound();
    mbo_ref_sq sqs[$];
    int fns[$] = '{0};
    start(fns, 0, 64, 1);
    fast_models();
    for (int q = 1; q <= TB_IOQ_PER_FUNC; q++) begin
      mbo_ref_sq sq;
      host.create_cq(q, 32, 0, 0);
      host.create_sq(q, $urandom_range(6, 30), q, 0, sq);
      sqs.push_back(sq);
    end
    host.db_pct = 0;
    env.note($sformatf("tests: %0d I/O queue pairs created", sqs.size()));
    arb.rr_fn = 0;
    arb.rr_host = host;
    arb.rr_scanned = host.bar_ops.size();
    feed_all(sqs, 10000, 9);
    wait_fed();
    host.wait_done();
    env.note($sformatf("tests: %0d grant pairs checked against waiting SQs, %0d violations",
                       arb.rr_checked, arb.rr_errors));
    expect_true(arb.rr_checked > 10000, "arb_rr_bound: too few grants checked");
    begin
      int sizes[int];
      foreach (arb.recs[i]) if (arb.recs[i].qid != 0) sizes[arb.recs[i].entries] = 1;
      env.note($sformatf("tests: %0d different claim sizes", sizes.size()));
      expect_true(sizes.size() >= 6, "arb_rr_bound: claim sizes were not mixed");
    end
    host.final_check();
  endtask

  static function string sizes_text(int unsigned sizes[$]);
    string text = "";
    foreach (sizes[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", sizes[i])};
    return text;
  endfunction

  // Claim sizes from single doorbells on an idle SQ, then merged doorbells
  static task fetch_batch();
    mbo_ref_sq sqs[$];
    int unsigned steps[$] = '{64, 36, 13, 50, 5, 40, 20, 7};
    mbo_ref_sq sq;
    int fns[$] = '{0};
    start(fns, 0);
    host.create_cq(1, 128, 1, 1);
    host.create_sq(1, 100, 1, 0, sq);
    sqs.push_back(sq);
    host.db_pct = 0;
    foreach (steps[s]) begin
      int unsigned expected_sizes[$];
      int unsigned seen[$];
      int unsigned from = sqs[0].host_tail;
      int first_rec = arb.recs.size();
      mbo_ref_cmd c;
      if (s == 6) set_arb(host, 0, 0, 0, 1);
      if (s == 7) set_arb(host, 0, 0, 0, 0);
      for (int unsigned n = 0; n < steps[s]; n++) flush(sqs[0], c);
      host.ring(sqs[0]);
      host.wait_done();
      arb.predict_claims(sqs[0], from, sqs[0].host_tail, arb.burst_cap(0), expected_sizes);
      for (int k = first_rec; k < arb.recs.size(); k++)
        if (arb.recs[k].qid == 1) seen.push_back(arb.recs[k].entries);
      env.note($sformatf("tests: %0d entries from slot %0d, claims %s, expected %s", steps[s],
                         from % sqs[0].size, sizes_text(seen), sizes_text(expected_sizes)));
      expect_true(sizes_text(seen) == sizes_text(expected_sizes),
                  $sformatf("fetch_batch: step %0d claims differ", s));
    end

    // Merged doorbells, one per entry
    set_arb(host, 0, 0, 0, 3);
    for (int round = 0; round < 4; round++) begin
      int first_rec = arb.recs.size();
      int unsigned first = sqs[0].host_tail;
      int reads = 0;
      for (int n = 0; n < 24; n++) begin
        mbo_ref_cmd c;
        flush(sqs[0], c);
      end
      for (int unsigned t = first + 1; t <= first + 24; t++) begin
        sqs[0].db_tail = t;
        host.post_reg(14'h1008, t % sqs[0].size);
      end
      host.wait_done();
      for (int k = first_rec; k < arb.recs.size(); k++) if (arb.recs[k].qid == 1) reads++;
      env.note($sformatf("tests: 24 doorbells gave %0d fetch reads", reads));
      expect_true(reads >= 3 && reads < 24,
                  $sformatf("fetch_batch: %0d fetch reads for 24 merged doorbells", reads));
    end
    host.final_check();
  endtask

  static task perf_rand_read();
    mbo_ref_sq sqs[$];
    longint unsigned cqes_before;
    bit [63:0] window_start;
    int unsigned window = 100000;
    int unsigned depth = 64;
    real rate;
    int fns[$] = '{0};
    mbo_read_refill refill = new;
    start(fns, 0, TB_IOQ_PER_FUNC * depth + 64, TB_QUEUES_PER_FUNC);
    env.mem.latency = 40;
    env.be.min_service = 20;
    env.be.max_service = 200;

    // Rings of twice the depth, because the host reuses a slot only once the command one ring
    // behind it has completed, and reads complete out of order
    for (int q = 1; q <= TB_IOQ_PER_FUNC; q++) begin
      mbo_ref_sq sq;
      host.create_pair(q, 2 * depth, depth + 1, sq);
      sqs.push_back(sq);
    end
    env.note($sformatf("tests: %0d I/O queue pairs, SQs of %0d entries", sqs.size(), 2 * depth));

    // Send each read's 4 KiB as one packet in arrival order
    // A uniform random pick among 1,000 waiting tags leaves about 1% of the reads in the back end
    // for more than 400,000 cycles, which trips the host driver's room wait on some seeds.
    env.mem.latency = 460;
    env.be.max_packet_beats = 128;
    env.d2h_port.interleave = 0;
    host.db_per_cmd = 1;

    // Keep every SQ at 64 outstanding reads, each replaced in the step that reaps its CQE
    host.keep_depth(sqs, depth, refill);

    // Open the window once the first doorbells have drained and 1,000 reads have completed
    begin
      int unsigned waited = 0;
      longint unsigned cqes_at_start = sb.cqe_writes;
      while ((env.bar.b_pending.size() > 64 || sb.cqe_writes < cqes_at_start + 1000) &&
             waited < 200000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      env.note($sformatf("tests: window opens after %0d cycles of warm-up, %0d reads submitted",
                         waited, refill.submitted));
    end
    cqes_before = sb.cqe_writes;
    window_start = env.cycle;
    sample_depth(sqs);
    for (int part = 0; part < 5; part++) begin
      repeat (window / 5) @(posedge env.vif.clk);
      env.note($sformatf("tests: %0d completions in %0d cycles", sb.cqe_writes - cqes_before,
                         env.cycle - window_start));
    end
    rate = real'(sb.cqe_writes - cqes_before) / real'(env.cycle - window_start) * 575.0e6;
    check_depth("perf_rand_read", sqs, depth);
    $display("perf_rand_read: %0.3f million completions a second (%0d in %0d cycles), target 3.5",
             rate / 1.0e6, sb.cqe_writes - cqes_before, env.cycle - window_start);
    expect_true(rate >= 3.5e6, $sformatf("perf_rand_read: %0.3f M completions a second, below 3.5 M",
                                         rate / 1.0e6));
    host.stop_depth(refill);
    env.note($sformatf("tests: %0d reads submitted, draining", refill.submitted));
    host.wait_done(TB_IOQ_PER_FUNC * depth * 200);
    host.final_check();
  endtask

  // Several functions at once, each with its admin queue and I/O queues
  static task fn_first_release();
    int fns[$] = '{0, 5, 17, 31};
    int left;
    start(fns);
    backpressure($urandom_range(10, 30));
    sb.status_pct = 5;
    left = fns.size();
    foreach (fns[i]) begin
      automatic mbo_host_driver h = hosts[fns[i]];
      fork
        begin
          mbo_ref_sq sqs[$];
          longint unsigned frame;
          longint unsigned frames[$];
          longint unsigned none[$];
          mbo_ref_cmd c;
          for (int q = 1; q <= 3; q++) begin
            mbo_ref_sq sq;
            h.create_pair(q, $urandom_range(4, 32), $urandom_range(4, 32), sq);
            sqs.push_back(sq);
          end
          h.alloc_frame(frame);
          frames.push_back(frame);
          h.admin(h.make_sqe(8'h06, 0, frame, 0, 1, 0, 0), 0, 0, c, frames, 0);
          h.admin(h.make_sqe(8'h0A, 0, 0, 0, 32'h7, 0, 0), 0,
                  {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)}, c, none, 0);
          traffic(h, sqs, 16, 60);
          left--;
        end
      join_none
    end
    while (left != 0) @(posedge env.vif.clk);
    env.note($sformatf("tests: %0d host accesses checked against their function", env.fn_map.checked));
    final_all();
  endtask

  // Random 4 KiB and 8 KiB reads and writes of one function
  static task traffic(mbo_host_driver h, mbo_ref_sq sqs[$], int unsigned per_queue,
                      int unsigned max_gap);
    int left = sqs.size();
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      fork
        begin
          for (int unsigned n = 0; n < per_queue; n++) begin
            mbo_ref_cmd c;
            int unsigned length = $urandom_range(0, 1) != 0 ? 4096 : 8192;
            int unsigned offset = length == 4096 ? 4 * $urandom_range(0, 1023) : 0;
            h.rw(sq, $urandom_range(0, 1), length, offset, c);
            repeat ($urandom_range(0, max_gap)) @(posedge env.vif.clk);
          end
          h.ring(sq);
          left--;
        end
      join_none
    end
    while (left != 0) @(posedge env.vif.clk);
  endtask

  // Final checks of every function
  static task final_all();
    bit [31:0] value;
    foreach (hosts[f]) hosts[f].wait_done();
    foreach (hosts[f])
      foreach (model.cqs[i])
        if (model.cqs[i].fn == f && model.cqs[i].db_head != model.cqs[i].host_head)
          hosts[f].ring_head(model.cqs[i]);
    host.final_check();
    foreach (hosts[f]) begin
      if (f == host.fn) continue;
      hosts[f].fwc_status(STAT_ADMIN_TAGS_FREE, value);
      if (value != (TB_FUNCS == 1 ? admin_tags_of(TB_FUNCS) : ADMIN_TAGS_PER_VF))
        env.fail($sformatf("final: function %0d has %0d free admin tags", f, value));
      hosts[f].reg_read(14'h1C, value);
      if (!value[0] || value[1]) env.fail($sformatf("final: function %0d CSTS %h", f, value));
    end
  endtask

  // Registers and MSI-X table entries of every function are their own
  static task fn_regs();
    int fns[$];
    bit [1:0] resp;
    int vectors = TB_QUEUES_PER_FUNC;
    for (int f = 0; f < TB_FUNCS; f++) begin
      env.bar.post_write32(f, 14'h24, {4'd0, 12'(f + 3), 4'd0, 12'(2 * f + 1)});
      env.bar.post_write32(f, 14'h28, 32'h1000 * (f + 1));
      env.bar.post_write32(f, 14'h2C, 32'(f) ^ 32'hA500);
      env.bar.post_write32(f, 14'h30, 32'h2000 * (f + 1));
      env.bar.post_write32(f, 14'h34, 32'(f) ^ 32'h5A00);
      env.bar.post_write32(f, 14'h0C, 32'(1 << (f % vectors)));
      for (int v = 0; v < vectors; v++) begin
        env.bar.post_write32(f, 14'h2000 + 14'(16 * v), 32'hFEE0_0000 + 32'(16 * (f * 16 + v)));
        env.bar.post_write32(f, 14'h2004 + 14'(16 * v), 32'(f));
        env.bar.post_write32(f, 14'h2008 + 14'(16 * v), {16'(f), 16'(v)});
        env.bar.post_write32(f, 14'h200C + 14'(16 * v), 32'((f + v) % 2));
      end
    end
    env.bar.wait_posted();
    env.note("tests: registers of every function written");
    for (int f = 0; f < TB_FUNCS; f++) begin
      check_reg(f, 14'h00, 32'h1E03_FFFF);
      check_reg(f, 14'h04, 32'h0040_0020);
      check_reg(f, 14'h24, {4'd0, 12'(f + 3), 4'd0, 12'(2 * f + 1)});
      check_reg(f, 14'h28, 32'h1000 * (f + 1));
      check_reg(f, 14'h2C, 32'(f) ^ 32'hA500);
      check_reg(f, 14'h30, 32'h2000 * (f + 1));
      check_reg(f, 14'h34, 32'(f) ^ 32'h5A00);
      check_reg(f, 14'h0C, 32'(1 << (f % vectors)));
      check_reg(f, 14'h10, 32'(1 << (f % vectors)));
      for (int v = 0; v < vectors; v++) begin
        check_reg(f, 14'h2000 + 14'(16 * v), 32'hFEE0_0000 + 32'(16 * (f * 16 + v)));
        check_reg(f, 14'h2004 + 14'(16 * v), 32'(f));
        check_reg(f, 14'h2008 + 14'(16 * v), {16'(f), 16'(v)});
        check_reg(f, 14'h200C + 14'(16 * v), 32'((f + v) % 2));
      end
      check_reg(f, 14'h3000, 0);
    end
    env.note("tests: registers of every function read back");

    // Clear INTMS, then run traffic on three functions with their own vectors
    for (int f = 0; f < TB_FUNCS; f++) begin
      env.bar.write32(f, 14'h10, '1, resp);
      check_reg(f, 14'h0C, 0);
    end
    fns = '{2, 9, 30};
    start(fns);
    foreach (fns[i]) begin
      mbo_ref_sq sqs[$];
      for (int q = 1; q <= TB_IOQ_PER_FUNC; q++) begin
        mbo_ref_sq sq;
        hosts[fns[i]].create_pair(q, 8, 8, sq);
        sqs.push_back(sq);
      end
      traffic(hosts[fns[i]], sqs, 3, 20);
    end
    final_all();
    foreach (fns[i])
      for (int v = 0; v < TB_QUEUES_PER_FUNC; v++)
        expect_true(sb.messages(model.gq(fns[i], v)) != 0,
                    $sformatf("fn_regs: vector %0d of function %0d sent no message", v, fns[i]));
  endtask

  static task check_reg(int fn, bit [13:0] addr, bit [31:0] expected);
    bit [31:0] value;
    bit [1:0] resp;
    env.bar.read32(fn, addr, value, resp);
    if (resp != RESP_OKAY || value != expected)
      env.fail($sformatf("function %0d register %h reads %h (resp %0d), expected %h", fn, addr,
                         value, resp, expected));
  endtask

  // I/O SQs of every listed function, interrupts off
  static task fn_queues(int fns[$], int per_fn, int unsigned depth, output mbo_ref_sq sqs[$]);
    foreach (fns[i]) begin
      for (int q = 1; q <= per_fn; q++) begin
        mbo_ref_sq sq;
        hosts[fns[i]].create_cq(q, depth, q, 0);
        hosts[fns[i]].create_sq(q, depth, q, 0, sq);
        hosts[fns[i]].db_pct = 0;
        hosts[fns[i]].head_db_pct = 10;
        sqs.push_back(sq);
      end
    end
  endtask

  // Function round robin against the weights
  static task fn_shares();
    mbo_ref_sq sqs[$];
    int fns[$] = '{0, 1, 2, 3};
    int weights[4] = '{0, 1, 3, 7};
    bit [63:0] lo;
    start(fns);
    fast_models();
    fn_queues(fns, 4, 1024, sqs);
    foreach (fns[i]) begin
      env.fw.set_fn_arb(fns[i], IO_TAGS, weights[i]);
      arb.set_fn_arb(fns[i], IO_TAGS, weights[i]);
    end

    // Keep every SQ rung well ahead of its fetches. Four rings of 1,024 entries hold more than a
    // function can have outstanding, so a function never runs out of room while it waits.
    lo = env.cycle;
    stock_all(sqs, 24000, 128);
    wait_fed();
    check_fn_shares("fn_shares", fns, weights, all_started(sqs, lo), stop_cycle);
    final_all();
  endtask

  // Function round robin with full claims
  static task fn_shares_burst();
    mbo_ref_sq sqs[$];
    int fns[$] = '{0, 1, 2, 3};
    int weights[4] = '{0, 1, 3, 7};
    bit [63:0] lo;
    bit [63:0] hi;
    int unsigned claims = 0;
    int unsigned full = 0;
    start(fns);
    fast_models();
    fn_queues(fns, 4, 1024, sqs);
    foreach (fns[i]) begin
      env.fw.set_fn_arb(fns[i], IO_TAGS, weights[i]);
      arb.set_fn_arb(fns[i], IO_TAGS, weights[i]);
    end

    // Slow the SQ reads alone. The 32 fetch slots then bring about 0.3 entries a cycle, below
    // what the parser and back end take, so tags stay free and every claim can take 8 entries.
    foreach (fns[i])
      env.mem.add_delay(hosts[fns[i]].iosq_region,
                        hosts[fns[i]].iosq_region + 64'(TB_QUEUES_PER_FUNC) * 64'h40_0000, 760);
    env.note("tests: I/O SQ reads take 800 cycles");

    lo = env.cycle;
    stock_all(sqs, 8000, 128);
    wait_fed();
    lo = all_started(sqs, lo);
    hi = stop_cycle;

    // Check the claim sizes and that tags never ran short
    foreach (arb.recs[k])
      if (arb.recs[k].qid != 0 && arb.recs[k].cycle >= lo && arb.recs[k].cycle < hi) begin
        claims++;
        if (arb.recs[k].entries == arb.burst_cap(arb.recs[k].fn)) full++;
      end
    env.note($sformatf("fn_shares_burst: %0d of %0d claims in the window took %0d entries", full,
                       claims, arb.burst_cap(0)));
    expect_true(claims != 0 && full == claims,
                $sformatf("fn_shares_burst: %0d of %0d claims were short", claims - full, claims));
    check_fn_shares("fn_shares_burst", fns, weights, lo, hi);
    final_all();
  endtask

  // Grant and command shares of saturated functions against the model
  static function void check_fn_shares(string what, int fns[$], int weights[4], bit [63:0] lo,
                                       bit [63:0] hi);
    real grant_target[int];
    real entry_target[int];
    longint unsigned grants[4];
    longint unsigned entries[4];
    longint unsigned grant_total = 0;
    longint unsigned entry_total = 0;
    arb.fn_targets(fns, grant_target, entry_target);
    env.note($sformatf("%s: window from cycle %0d to %0d", what, lo, hi));
    expect_true(hi > lo, $sformatf("%s: no window with every SQ fetched", what));

    // Check saturation at every fetch of the window
    foreach (fns[i]) begin
      int unsigned dry = arb.fn_dry_fetches(fns[i], lo, hi);
      int unsigned capped = arb.limit_fetches(fns[i], lo, hi);
      expect_true(dry == 0, $sformatf("%s: %0d fetches found function %0d without rung entries",
                                      what, dry, fns[i]));
      expect_true(capped == 0, $sformatf("%s: function %0d reached its outstanding limit at %0d fetches",
                                         what, fns[i], capped));
    end

    // Compare grants and commands with the model
    foreach (grants[i]) begin
      grants[i] = 0;
      entries[i] = 0;
    end
    foreach (arb.recs[k])
      if (arb.recs[k].qid != 0 && arb.recs[k].cycle >= lo && arb.recs[k].cycle < hi &&
          arb.recs[k].fn < 4) begin
        grants[arb.recs[k].fn]++;
        entries[arb.recs[k].fn] += 64'(arb.recs[k].entries);
      end
    foreach (grants[i]) begin
      grant_total += grants[i];
      entry_total += entries[i];
    end
    expect_true(entry_total != 0, $sformatf("%s: no I/O entries fetched inside the window", what));
    foreach (fns[i]) begin
      int f = fns[i];
      real grant_share = real'(grants[f]) / real'(grant_total == 0 ? 1 : grant_total);
      real entry_share = real'(entries[f]) / real'(entry_total == 0 ? 1 : entry_total);
      env.note($sformatf("%s: function %0d weight %0d, %0d of %0d grants (share %0.4f, target %0.4f), %0d of %0d commands (share %0.4f, target %0.4f)",
                         what, f, weights[i], grants[f], grant_total, grant_share, grant_target[f],
                         entries[f], entry_total, entry_share, entry_target[f]));
      expect_true(grant_share >= grant_target[f] * 0.95 && grant_share <= grant_target[f] * 1.05,
                  $sformatf("%s: function %0d grant share %0.4f outside 5%% of %0.4f", what, f,
                            grant_share, grant_target[f]));
      expect_true(entry_share >= entry_target[f] * 0.95 && entry_share <= entry_target[f] * 1.05,
                  $sformatf("%s: function %0d command share %0.4f outside 5%% of %0.4f", what, f,
                            entry_share, entry_target[f]));
    end
  endfunction

  // A function at its outstanding limit waits while the others run
  static task fn_limit();
    mbo_ref_sq sqs[$];
    int fns[$] = '{1, 2};
    int limit = 6;
    longint unsigned other_before;
    start(fns);
    env.mem.latency = 100;
    env.be.min_service = 1500;
    env.be.max_service = 2500;
    fn_queues(fns, 4, 32, sqs);
    env.fw.set_fn_arb(1, limit, 0);
    arb.limit[1] = limit;
    feed_all(sqs, 1600, 8);
    repeat (4000) @(posedge env.vif.clk);
    other_before = arb.fetched_io[2];
    repeat (6000) @(posedge env.vif.clk);
    env.note($sformatf("fn_limit: function 1 peak %0d outstanding, %0d grants at the limit; function 2 fetched %0d entries meanwhile",
                       arb.peak[1], arb.limit_hits[1], arb.fetched_io[2] - other_before));
    expect_true(arb.peak[1] >= longint'(limit), "fn_limit: function 1 never reached its limit");
    expect_true(arb.fetched_io[2] - other_before > 64,
                "fn_limit: function 2 stalled while function 1 sat at its limit");
    wait_fed();
    foreach (hosts[f]) hosts[f].wait_done();

    // A raised limit lets the function past the old one
    arb.limit[1] = 0;
    env.fw.set_fn_arb(1, 1024, 0);
    arb.peak[1] = 0;
    feed_all(sqs, 800, 8);
    wait_fed();
    foreach (hosts[f]) hosts[f].wait_done();
    env.note($sformatf("fn_limit: limit 1024, function 1 peak %0d outstanding", arb.peak[1]));
    expect_true(arb.peak[1] > 64'(limit + 8), "fn_limit: the raised limit was not applied");
    final_all();
  endtask

  // Four AERs held by firmware while the admin queue still takes other commands
  static task fn_aer_tags();
    int fns[$] = '{0, 3};
    mbo_host_driver h;
    mbo_ref_cmd aers[$];
    mbo_ref_cmd c;
    mbo_ref_sq sq;
    bit [31:0] value;
    longint unsigned none[$];
    start(fns);
    h = hosts[3];
    env.fw.set_opcode(1, 8'h0C, DIR_NONE, LEN_NONE);
    model.set_opcode(1, 8'h0C, DIR_NONE, LEN_NONE);
    for (int n = 0; n < 4; n++) begin
      h.admin(h.make_sqe(8'h0C, 0, 0, 0, 0, 0, 0), 0, 0, c, none, 0);
      aers.push_back(c);
    end
    repeat (2000) @(posedge env.vif.clk);

    // Fewer than four AERs in firmware leaves the admin queue blocked, so release them and stop
    if (env.fw.aer_held.size() != 4) begin
      int waited = 0;
      env.fail($sformatf("fn_aer_tags: firmware holds %0d AERs, expected 4", env.fw.aer_held.size()));
      foreach (aers[i]) begin
        while (!aers[i].consumed && waited < 50000) begin
          env.fw.release_aers(3, 0);
          repeat (100) @(posedge env.vif.clk);
          waited += 100;
        end
      end
      final_all();
      return;
    end
    h.fwc_status(STAT_ADMIN_TAGS_FREE, value);
    env.note($sformatf("tests: 4 AERs held, %0d admin tags of function 3 free", value));
    expect_true(value == ADMIN_TAGS_PER_VF - 4,
                $sformatf("fn_aer_tags: %0d admin tags free with 4 AERs held", value));

    // Create I/O CQ and SQ and a burst of five more admin commands
    h.create_pair(1, 16, 16, sq);
    for (int n = 0; n < 5; n++)
      h.admin(h.make_sqe(8'h0A, 0, 0, 0, n % 2 != 0 ? 32'h7 : 32'h1, 0, 0), 0,
              n % 2 != 0 ? {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)} :
                           env.fw.arb_feature[h.fn], c, none, 0);
    for (int n = 0; n < 12; n++) h.rw(sq, n % 2, 4096, 0, c);
    h.ring(sq);
    begin
      int waited = 0;
      while (waited < 100000) begin
        int busy = 0;
        foreach (model.history[i])
          if (model.history[i].fn == 3 && model.history[i].opcode != 8'h0C &&
              !model.history[i].consumed)
            busy++;
        if (busy == 0) break;
        repeat (16) @(posedge env.vif.clk);
        waited += 16;
      end
      expect_true(waited < 100000, "fn_aer_tags: admin or I/O commands stuck behind the AERs");
    end
    foreach (aers[i]) expect_true(!aers[i].consumed, "fn_aer_tags: an AER completed early");
    env.note("tests: admin and I/O commands done with 4 AERs held");

    // Function 0 is unaffected, then the AERs complete
    begin
      mbo_ref_sq sq0;
      hosts[0].create_pair(1, 8, 8, sq0);
      for (int n = 0; n < 4; n++) hosts[0].rw(sq0, n % 2, 4096, 0, c);
      hosts[0].ring(sq0);
    end
    env.fw.release_aers(3, 0);
    final_all();
  endtask

  // Coalescing: threshold on CQs that share and do not share a vector
  static task coal_threshold();
    mbo_ref_sq sqs[$];
    int counts[4] = '{10, 6, 12, 8};
    int vectors[4] = '{1, 1, 3, 4};
    int fns[$] = '{0};
    start(fns);
    sb.strict_msix = 0;
    for (int q = 1; q <= 4; q++) begin
      mbo_ref_sq sq;
      host.create_cq(q, 32, vectors[q-1], 1);
      host.create_sq(q, 32, q, 0, sq);
      sqs.push_back(sq);
    end
    env.fw.set_coalesce(0, 3, 255);
    intr.thr[0] = 3;
    intr.time_units[0] = 255;
    host.db_pct = 30;
    for (int round = 0; round < 3; round++) begin
      foreach (sqs[i]) begin
        for (int n = 0; n < counts[i]; n++) begin
          mbo_ref_cmd c;
          flush(sqs[i], c);
        end
        host.ring(sqs[i]);
      end
      host.wait_done();
      env.note($sformatf("tests: coalescing round %0d done", round));
    end
    host.settle();
    repeat (2000) @(posedge env.vif.clk);
    intr.check("coal_threshold");
    host.final_check();
  endtask

  // Coalescing: time, within one tick of TIME
  static task coal_time();
    mbo_ref_sq sqs[$];
    int fns[$] = '{0};
    start(fns);
    sb.strict_msix = 0;
    for (int q = 1; q <= 3; q++) begin
      mbo_ref_sq sq;
      host.create_cq(q, 32, q == 3 ? 2 : q, 1);
      host.create_sq(q, 32, q, 0, sq);
      sqs.push_back(sq);
    end
    env.fw.set_tick(2000);
    intr.tick = 2000;
    env.fw.set_coalesce(0, 255, 3);
    intr.thr[0] = 255;
    intr.time_units[0] = 3;
    host.db_pct = 100;
    for (int burst = 0; burst < 5; burst++) begin
      foreach (sqs[i]) begin
        int count = $urandom_range(1, 5);
        for (int n = 0; n < count; n++) begin
          mbo_ref_cmd c;
          flush(sqs[i], c);
        end
      end
      host.wait_done();
      repeat (4 * 2000 + 2000) @(posedge env.vif.clk);
      env.note($sformatf("tests: time burst %0d done", burst));
    end
    host.settle();
    intr.check("coal_time");
    host.final_check();
  endtask

  // Coalescing: CD bit, the admin vector, and THR and TIME both zero
  static task coal_cd_admin();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    longint unsigned none[$];
    int fns[$] = '{0};
    start(fns);
    sb.strict_msix = 0;
    for (int q = 1; q <= 2; q++) begin
      mbo_ref_sq sq;
      host.create_cq(q, 32, q + 1, 1);
      host.create_sq(q, 32, q, 0, sq);
      sqs.push_back(sq);
    end
    env.fw.set_coalesce(0, 3, 255);
    intr.thr[0] = 3;
    intr.time_units[0] = 255;
    env.fw.set_vector_cd(0, 2, 1);
    intr.cd[model.gq(0, 2)] = 1;
    host.db_pct = 50;
    for (int n = 0; n < 12; n++) begin
      flush(sqs[0], c);
      flush(sqs[1], c);
      if (n % 3 == 0) host.admin(host.make_sqe(8'h0A, 0, 0, 0, 32'h1, 0, 0), 0,
                                 env.fw.arb_feature[0], c, none, 0);
    end
    host.wait_done();
    host.settle();
    env.note("tests: CD and admin phase done");

    // THR and TIME zero make every CQE due
    env.fw.set_coalesce(0, 0, 0);
    intr.thr[0] = 0;
    intr.time_units[0] = 0;
    for (int n = 0; n < 6; n++) flush(sqs[1], c);
    host.ring(sqs[1]);
    host.wait_done();
    host.settle();
    repeat (2000) @(posedge env.vif.clk);
    intr.check("coal_cd_admin");
    host.final_check();
  endtask

  // Coalescing: due while masked by the entry, the function mask or INTMS, and MSI-X off
  static task coal_mask();
    mbo_ref_sq sqs[$];
    mbo_ref_sq sq;
    mbo_ref_cmd c;
    bit [31:0] value;
    int v;
    int fns[$] = '{0};
    start(fns);
    sb.strict_msix = 0;
    host.create_pair(1, 32, 32, sq);
    sqs.push_back(sq);
    v = model.gq(0, 1);
    env.fw.set_coalesce(0, 1, 255);
    intr.thr[0] = 1;
    intr.time_units[0] = 255;
    host.db_pct = 100;

    for (int kind = 0; kind < 3; kind++) begin
      sb.msix_hold_fn(0, 1);
      case (kind)
        0: begin
          host.reg_write(14'h201C, 1);
          intr.table_mask[v] = 1;
        end
        1: begin
          env.msix_fn_mask[0] = 1;
          repeat (4) @(posedge env.vif.clk);
        end
        default: begin
          host.reg_write(14'h0C, 32'h2);
          intr.intms[0] = 32'h2;
        end
      endcase
      for (int n = 0; n < 4; n++) flush(sqs[0], c);
      host.wait_done();
      host.settle();
      repeat (500) @(posedge env.vif.clk);
      host.reg_read(14'h3000, value);
      env.note($sformatf("tests: mask kind %0d, PBA %h", kind, value));
      expect_true(value[1], $sformatf("coal_mask: PBA bit clear while masked (kind %0d)", kind));
      case (kind)
        0: begin
          host.reg_write(14'h201C, 0);
          intr.table_mask[v] = 0;
        end
        1: begin
          env.msix_fn_mask[0] = 0;
          repeat (4) @(posedge env.vif.clk);
        end
        default: begin
          host.reg_write(14'h10, 32'h2);
          intr.intms[0] = 0;
        end
      endcase
      sb.msix_hold_fn(0, 0);
      intr.unmasked(v);
      repeat (500) @(posedge env.vif.clk);
      host.reg_read(14'h3000, value);
      expect_true(!value[1], $sformatf("coal_mask: PBA bit set after unmask (kind %0d)", kind));
    end

    // MSI-X disabled counts nothing
    env.msix_en[0] = 0;
    repeat (4) @(posedge env.vif.clk);
    for (int n = 0; n < 3; n++) flush(sqs[0], c);
    host.wait_done();
    host.settle();
    env.msix_en[0] = 1;
    repeat (4) @(posedge env.vif.clk);
    for (int n = 0; n < 2; n++) flush(sqs[0], c);
    host.wait_done();
    host.settle();
    repeat (1000) @(posedge env.vif.clk);
    intr.check("coal_mask");
    host.final_check();
  endtask

  // Coalescing under the 4 KiB random-read load
  static task coal_load();
    mbo_ref_sq sqs[$];
    longint unsigned cqes_before;
    longint unsigned msgs_before;
    bit [63:0] window_start;
    real cycles;
    int unsigned depth = 64;
    int fns[$] = '{0};
    mbo_read_refill refill = new;
    start(fns, 0, 64 * depth + 64, 9);
    sb.strict_msix = 0;
    env.mem.latency = 40;
    env.fw.set_tick(5000);
    env.fw.set_coalesce(0, 7, 1);
    for (int q = 1; q <= 64; q++) begin
      mbo_ref_sq sq;
      host.create_cq(q, depth + 1, 1 + (q - 1) % 8, 1);
      host.create_sq(q, 2 * depth, q, 0, sq);
      sqs.push_back(sq);
    end
    env.mem.latency = 460;
    env.be.max_packet_beats = 128;
    host.db_per_cmd = 1;
    host.keep_depth(sqs, depth, refill);
    repeat (20000) @(posedge env.vif.clk);
    cqes_before = sb.cqe_writes;
    msgs_before = 64'(env.msix.msgs.size());
    window_start = env.cycle;
    sample_depth(sqs);
    env.vif.probe_window = 1'b1;
    repeat (60000) @(posedge env.vif.clk);
    env.vif.probe_window = 1'b0;
    cycles = real'(env.cycle - window_start);
    check_depth("coal_load", sqs, depth);
    $display("coal_load: %0.3f million completions and %0.3f million messages a second",
             real'(sb.cqe_writes - cqes_before) / cycles * 575.0,
             real'(64'(env.msix.msgs.size()) - msgs_before) / cycles * 575.0);
    host.stop_depth(refill);
    env.note($sformatf("tests: %0d reads submitted, draining", refill.submitted));
    host.wait_done(64 * depth * 200);
    host.settle();
    repeat (3 * 5000) @(posedge env.vif.clk);
    for (int vector = 1; vector <= 8; vector++) begin
      int g = model.gq(0, vector);
      int sent = intr.messages_of(g);
      int acked = sb.acked(g);
      env.note($sformatf("coal_load: vector %0d, %0d CQEs, %0d messages", vector, acked, sent));
      expect_true(sent >= (acked + 7) / 8 && sent <= acked && sent < acked,
                  $sformatf("coal_load: vector %0d sent %0d messages for %0d CQEs with THR 7",
                            vector, sent, acked));
    end
    host.final_check();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "arb_wrr_shares": arb_wrr_shares();
      "arb_set_traffic": arb_set_traffic();
      "parse_admin_fair": parse_admin_fair();
      "arb_urgent": arb_urgent();
      "arb_burst": arb_burst();
      "arb_rr_bound": arb_rr_bound();
      "fetch_batch": fetch_batch();
      "perf_rand_read": perf_rand_read();
      "fn_first_release": fn_first_release();
      "fn_regs": fn_regs();
      "fn_shares": fn_shares();
      "fn_shares_burst": fn_shares_burst();
      "fn_limit": fn_limit();
      "fn_aer_tags": fn_aer_tags();
      "coal_threshold": coal_threshold();
      "coal_time": coal_time();
      "coal_cd_admin": coal_cd_admin();
      "coal_mask": coal_mask();
      "coal_load": coal_load();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
