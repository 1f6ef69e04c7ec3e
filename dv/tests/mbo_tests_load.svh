// Disables, full CQs and list stalls under load

// Pin-level counts of what the block has in flight, sampled like the scoreboard
class mbo_access_probe;
  mbo_env env;

  // Host accesses outstanding by kind
  int fetch_out;
  int list_out;
  int data_read_out;
  int data_write_out;
  int cqe_out;
  int msix_out;

  // Counts at every CC.EN clear that the BAR accepts
  int snap_fetch[$];
  int snap_list[$];
  int snap_data_read[$];
  int snap_data_write[$];
  int snap_cqe[$];
  int snap_msix[$];
  bit [63:0] snap_cycle[$];

  // CQE and MSI-X writes first presented more than 32 cycles after a CC.EN clear, while the
  // host waits for the disable
  int unsigned late_cqe;
  int unsigned late_msix;
  int unsigned late_cmd;
  bit aw_presented;
  bit cmd_presented;

  // BAR writes seen on AW and W, paired in order
  bit [BAR_ADDR_W-1:0] bar_addr[$];
  bit [BAR_DATA_W-1:0] bar_data[$];

  // Completions of D2H commands, and those whose bytes were not all written and acknowledged
  int unsigned d2h_cpls[2];
  int unsigned d2h_buffered[2];
  int unsigned most_missing[2];

  // R beats, and those that follow a beat of another ID whose burst had not ended
  longint unsigned r_beats;
  longint unsigned r_interleaved;
  int last_rid = -1;
  bit last_rlast = 1;

  // H2D beats of each tag, first and last cycle
  bit [63:0] h2d_first[int];
  bit [63:0] h2d_last[int];

  bit stopped;

  function new(mbo_env env);
    this.env = env;
  endfunction

  function bit all_busy();
    return fetch_out > 0 && list_out > 0 && data_read_out > 0 && data_write_out > 0 &&
        cqe_out > 0;
  endfunction

  // Record the counts when a CC write with EN clear is accepted
  function void bar_pair();
    while (bar_addr.size() != 0 && bar_data.size() != 0) begin
      bit [BAR_ADDR_W-1:0] addr = bar_addr.pop_front();
      bit [BAR_DATA_W-1:0] data = bar_data.pop_front();
      if (addr != 14'h14 || data[0]) continue;
      snap_fetch.push_back(fetch_out);
      snap_list.push_back(list_out);
      snap_data_read.push_back(data_read_out);
      snap_data_write.push_back(data_write_out);
      snap_cqe.push_back(cqe_out);
      snap_msix.push_back(msix_out);
      snap_cycle.push_back(env.cycle);
    end
  endfunction

  // Completion of a D2H I/O command, looked up through the scoreboard's tag owners
  function void completion(int tag);
    mbo_ref_cmd c;
    int unsigned missing;
    int kind;
    if (!mbo_tests::sb.tag_owner.exists(tag)) return;
    c = mbo_tests::sb.tag_owner[tag];
    if (c.dir != DIR_D2H || c.admin || c.length == 0) return;
    kind = c.list ? 1 : 0;
    d2h_cpls[kind]++;
    missing = c.length - c.written_count;
    if (missing != 0 || c.pending_writes != 0) d2h_buffered[kind]++;
    if (missing > most_missing[kind]) most_missing[kind] = missing;
  endfunction

  task run();
    forever begin
      mbo_wait::cycle();
      #(TB_SAMPLE_PS);
      if (stopped) return;
      if (env.vif.rst_n !== 1'b1) continue;

      // Reads by ID range
      if (env.vif.m_axi_arvalid && env.vif.m_axi_arready) begin
        int id = int'(env.vif.m_axi_arid);
        if (id < ID_RD_NUM) data_read_out++;
        else if (id < ID_WALK_BASE) fetch_out++;
        else list_out++;
      end
      if (env.vif.m_axi_rvalid && env.vif.m_axi_rready) begin
        int id = int'(env.vif.m_axi_rid);
        r_beats++;
        if (last_rid >= 0 && id != last_rid && !last_rlast) r_interleaved++;
        last_rid = id;
        last_rlast = env.vif.m_axi_rlast;
      end
      if (env.vif.m_axi_rvalid && env.vif.m_axi_rready && env.vif.m_axi_rlast) begin
        int id = int'(env.vif.m_axi_rid);
        if (id < ID_RD_NUM) data_read_out--;
        else if (id < ID_WALK_BASE) fetch_out--;
        else list_out--;
      end

      // Writes by ID range, and writes started late after a disable
      if (env.vif.m_axi_awvalid && !aw_presented) begin
        int id = int'(env.vif.m_axi_awid);
        if (snap_cycle.size() != 0 && env.cycle > snap_cycle[$] + 32 && mbo_tests::host.halted)
        begin
          if (id >= ID_INTR_BASE) late_msix++;
          else if (id >= ID_CPL_BASE) late_cqe++;
        end
      end
      aw_presented = env.vif.m_axi_awvalid && !env.vif.m_axi_awready;
      if (env.vif.cmd_valid && !cmd_presented && snap_cycle.size() != 0 &&
          env.cycle > snap_cycle[$] + 32 && mbo_tests::host.halted)
        late_cmd++;
      cmd_presented = env.vif.cmd_valid && !env.vif.cmd_ready;
      if (env.vif.m_axi_awvalid && env.vif.m_axi_awready) begin
        int id = int'(env.vif.m_axi_awid);
        if (id < ID_WR_NUM) data_write_out++;
        else if (id < ID_INTR_BASE) cqe_out++;
        else msix_out++;
      end
      if (env.vif.m_axi_bvalid && env.vif.m_axi_bready) begin
        int id = int'(env.vif.m_axi_bid);
        if (id < ID_WR_NUM) data_write_out--;
        else if (id < ID_INTR_BASE) cqe_out--;
        else msix_out--;
      end

      // CC writes
      if (env.vif.s_axil_awvalid && env.vif.s_axil_awready)
        bar_addr.push_back(env.vif.s_axil_awaddr);
      if (env.vif.s_axil_wvalid && env.vif.s_axil_wready) bar_data.push_back(env.vif.s_axil_wdata);
      bar_pair();

      // Completion requests and H2D beats
      if (env.vif.cpl_req_valid && env.vif.cpl_req_ready) completion(int'(env.vif.cpl_req.tag));
      if (env.vif.h2d_tvalid && env.vif.h2d_tready) begin
        int tag = int'(env.vif.h2d_tid);
        if (!h2d_first.exists(tag)) h2d_first[tag] = env.cycle;
        h2d_last[tag] = env.cycle;
      end
    end
  endtask
endclass

class mbo_tests_load extends mbo_tests_reset;
  static mbo_access_probe probe;

  static function void start_probe();
    probe = new(env);
    fork
      probe.run();
    join_none
  endfunction

  static function string snapshot(int i);
    return $sformatf("fetch %0d, list %0d, data reads %0d, data writes %0d, CQE writes %0d, MSI-X writes %0d",
                     probe.snap_fetch[i], probe.snap_list[i], probe.snap_data_read[i],
                     probe.snap_data_write[i], probe.snap_cqe[i], probe.snap_msix[i]);
  endfunction

  // Reads and writes through PRP1 and PRP2 or a list, until the count or the halt
  static task mixed_background(mbo_host_driver h, mbo_ref_sq sqs[$], int unsigned per_queue,
                               int unsigned max_gap);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      running++;
      fork
        begin
          for (int unsigned n = 0; n < per_queue && !h.halted; n++) begin
            mbo_ref_cmd c;
            int write = $urandom_range(0, 1);
            if ($urandom_range(0, 2) == 0) begin
              int chain[$];
              h.list_rw(sq, write, 4096 * $urandom_range(3, 8), 4 * $urandom_range(0, 1023), -1,
                        chain, c);
            end else begin
              int unsigned length = $urandom_range(0, 1) != 0 ? 4096 : 8192;
              h.rw(sq, write, length, two_page_offset(length), c);
            end
            repeat ($urandom_range(0, max_gap)) @(posedge env.vif.clk);
          end
          h.ring(sq);
          running--;
        end
      join_none
    end
  endtask

  // Disables that land while fetches, list reads, data reads, data writes and CQE writes are
  // all outstanding, with a CQ left full so that completions park and vector 2 masked
  static task disable_inflight();
    mbo_ref_sq sqs[$];
    int unsigned rounds = 6;
    int unsigned reached[5] = '{0, 0, 0, 0, 0};
    setup(env, 0, 8192);
    start_probe();
    backpressure(20);
    sb.status_pct = 5;
    for (int round = 0; round < int'(rounds); round++) begin
      int unsigned waited = 0;
      int unsigned least = $urandom_range(500, 6000);
      sqs.delete();
      disable_queues(sqs);
      mixed_background(host, sqs, 40, 30);
      while ((waited < least || !probe.all_busy()) && waited < least + 30000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      disable_fn(host);
      if (probe.snap_cycle.size() != round + 1) begin
        env.fail($sformatf("disable_inflight: %0d CC.EN clears seen in %0d rounds",
                           probe.snap_cycle.size(), round + 1));
        return;
      end
      env.note($sformatf("tests: round %0d, disable after %0d cycles with %s outstanding", round,
                         waited, snapshot(round)));
      if (probe.snap_fetch[round] > 0) reached[0]++;
      if (probe.snap_list[round] > 0) reached[1]++;
      if (probe.snap_data_read[round] > 0) reached[2]++;
      if (probe.snap_data_write[round] > 0) reached[3]++;
      if (probe.snap_cqe[round] > 0) reached[4]++;
      wait_background();
      tags_return(host, "disable_inflight");
      reenable(host);
    end
    env.note($sformatf("tests: of %0d disables, %0d with a fetch, %0d with a list read, %0d with a data read, %0d with a data write and %0d with a CQE write outstanding",
                       rounds, reached[0], reached[1], reached[2], reached[3], reached[4]));
    env.note($sformatf("tests: %0d commands, %0d CQE writes and %0d MSI-X writes first presented more than 32 cycles after a CC.EN clear",
                       probe.late_cmd, probe.late_cqe, probe.late_msix));
    foreach (reached[i])
      expect_true(reached[i] >= rounds - 2,
                  $sformatf("disable_inflight: access kind %0d outstanding at only %0d of %0d disables",
                            i, reached[i], rounds));

    // Traffic resumes on new queues
    sqs.delete();
    pairs(8, 16, 16, sqs);
    rw_traffic(sqs, 10, 40);
    host.final_check();
  endtask

  // The forty disables of disable_list_leak, each checked to land with a list read outstanding
  static task disable_list_inflight();
    int unsigned with_list = 0;
    start_probe();
    disable_list_leak();
    foreach (probe.snap_list[i]) begin
      if (probe.snap_list[i] > 0) with_list++;
      else env.note($sformatf("tests: disable %0d with %s outstanding", i + 1, snapshot(i)));
    end
    env.note($sformatf("tests: %0d of %0d disables landed with a list read outstanding", with_list,
                       probe.snap_list.size()));
    expect_true(probe.snap_list.size() == 40 && with_list == 40,
                $sformatf("disable_list_inflight: %0d of %0d disables with a list read outstanding",
                          with_list, probe.snap_list.size()));
  endtask

  // 8 KiB and 128 KiB reads under AW and W backpressure, each completed in the cycle after its
  // last D2H beat, so that its tail is still in the write mover when the completion arrives
  static task cpl_drain_tail();
    mbo_ref_sq sqs[$];
    setup(env, 0, 1400);
    start_probe();
    env.be.min_service = 1;
    env.be.max_service = 1;
    env.mem.aw_bp_pct = 60;
    env.mem.w_bp_pct = 60;
    env.mem.reorder = 1;
    pairs(4, 8, 8, sqs);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int n = 0; n < 12; n++) begin
            mbo_ref_cmd c;
            int chain[$];
            if (n % 2 == 0) host.rw(sq, 0, 8192, two_page_offset(8192), c);
            else host.list_rw(sq, 0, 128 * 1024, 4 * $urandom_range(0, 1023), -1, chain, c);
          end
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.final_check();
    for (int kind = 0; kind < 2; kind++) begin
      string what = kind != 0 ? "128 KiB" : "8 KiB";
      env.note($sformatf("tests: %0d of %0d %s completions arrived with bytes of their tag not yet written, at most %0d bytes",
                         probe.d2h_buffered[kind], probe.d2h_cpls[kind], what,
                         probe.most_missing[kind]));
      expect_true(probe.d2h_cpls[kind] == 24 && 4 * probe.d2h_buffered[kind] >= probe.d2h_cpls[kind],
                  $sformatf("cpl_drain_tail: %0d of %0d %s completions found data still buffered",
                            probe.d2h_buffered[kind], probe.d2h_cpls[kind], what));
    end
  endtask

  // Two SQs of 64 fill a CQ of 64 that the host leaves unread, so 63 completions park, while
  // eight other queue pairs keep completing
  static task cq_full_isolation();
    mbo_ref_sq s1;
    mbo_ref_sq s2;
    mbo_ref_sq others[$];
    mbo_ref_cq cq1;
    int g1;
    int unsigned waited = 0;
    int unsigned done_before;
    int unsigned done_after;
    int unsigned other_count = 0;
    bit [63:0] started;
    setup(env, 0, 1024);
    host.create_cq(1, 64);
    host.create_sq(1, 64, 1, 0, s1);
    host.create_sq(2, 64, 1, 0, s2);
    for (int q = 3; q <= 10; q++) begin
      mbo_ref_sq sq;
      host.create_pair(q, 16, 16, sq);
      others.push_back(sq);
    end
    g1 = model.gq(host.fn, 1);
    cq1 = model.cqs[g1];
    host.set_consuming(g1, 0);
    host.db_pct = 0;
    for (int n = 0; n < 63; n++) begin
      mbo_ref_cmd c;
      flush(s1, c);
      flush(s2, c);
    end
    host.ring(s1);
    host.ring(s2);
    while ((sb.arrivals[g1].size() < 126 || cq1.posted < 63) && waited < 40000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    repeat (500) @(posedge env.vif.clk);
    env.note($sformatf("tests: CQ 1 holds %0d CQEs with %0d of 126 completions accepted",
                       cq1.posted, sb.arrivals[g1].size()));
    expect_true(sb.arrivals[g1].size() == 126,
                $sformatf("cq_full_isolation: %0d of 126 completions to CQ 1 accepted",
                          sb.arrivals[g1].size()));
    expect_true(cq1.posted == 63, $sformatf("cq_full_isolation: %0d CQEs in a CQ of 64 entries",
                                            cq1.posted));

    // Other queues complete while CQ 1 stays full
    host.db_pct = 50;
    done_before = host.consumed;
    started = env.cycle;
    rw_traffic(others, 16, 10);
    foreach (model.history[i]) begin
      if (model.history[i].sqid < 3) continue;
      other_count++;
      while (!model.history[i].consumed && env.cycle < started + 200000) @(posedge env.vif.clk);
    end
    done_after = host.consumed;
    env.note($sformatf("tests: %0d commands of 8 other SQs completed in %0d cycles while CQ 1 held %0d CQEs",
                       done_after - done_before, env.cycle - started, cq1.posted));
    expect_true(done_after - done_before == other_count,
                $sformatf("cq_full_isolation: %0d of %0d commands of the other SQs completed while CQ 1 was full",
                          done_after - done_before, other_count));
    expect_true(cq1.posted == 63, $sformatf("cq_full_isolation: CQ 1 holds %0d CQEs", cq1.posted));
    host.start_consumer(cq1);
    host.wait_done();
    check_parked_order("cq_full_isolation", cq1, g1, 63);
    host.final_check();
  endtask

  // Posts after the ring filled follow the order of arrival
  static function void check_parked_order(string what, mbo_ref_cq cq, int g, int unsigned held);
    mbo_ref_cmd parked[$];
    int unsigned k = 0;
    foreach (sb.arrivals[g][i]) begin
      bit early = 0;
      for (int j = 0; j < int'(held); j++) if (cq.post_order[j] == sb.arrivals[g][i]) early = 1;
      if (!early) parked.push_back(sb.arrivals[g][i]);
    end
    env.note($sformatf("tests: %0d completions parked on CQ %0d of function %0d", parked.size(),
                       cq.qid, cq.fn));
    expect_true(parked.size() + held == sb.arrivals[g].size() &&
                cq.post_order.size() == sb.arrivals[g].size(),
                $sformatf("%s: %0d CQEs posted for %0d completions", what, cq.post_order.size(),
                          sb.arrivals[g].size()));
    for (int j = int'(held); j < cq.post_order.size(); j++) begin
      if (k < parked.size() && cq.post_order[j] != parked[k])
        env.fail($sformatf("%s: CQE %0d is %s, expected %s", what, j, cq.post_order[j].name(),
                           parked[k].name()));
      k++;
    end
  endfunction

  // In the SR-IOV build, one function's CQ of 64 is held full with 63 completions parked while
  // two other functions keep completing
  static task cq_full_isolation_fn();
    int fns[$] = '{3, 12, 27};
    mbo_host_driver held;
    mbo_ref_sq s1;
    mbo_ref_sq s2;
    mbo_ref_cq cq1;
    int g1;
    int left;
    int unsigned waited = 0;
    int unsigned other_count = 0;
    int unsigned other_done = 0;
    bit [63:0] started;
    start(fns);
    held = hosts[3];
    held.create_cq(1, 64);
    held.create_sq(1, 64, 1, 0, s1);
    held.create_sq(2, 64, 1, 0, s2);
    g1 = model.gq(3, 1);
    cq1 = model.cqs[g1];
    held.set_consuming(g1, 0);
    held.db_pct = 0;
    for (int n = 0; n < 63; n++) begin
      mbo_ref_cmd c;
      held.submit(s1, held.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
      held.submit(s2, held.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
    end
    held.ring(s1);
    held.ring(s2);
    while ((sb.arrivals[g1].size() < 126 || cq1.posted < 63) && waited < 40000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    repeat (500) @(posedge env.vif.clk);
    env.note($sformatf("tests: CQ 1 of function 3 holds %0d CQEs with %0d of 126 completions accepted",
                       cq1.posted, sb.arrivals[g1].size()));
    expect_true(sb.arrivals[g1].size() == 126 && cq1.posted == 63,
                $sformatf("cq_full_isolation_fn: %0d of 126 completions accepted, %0d CQEs posted",
                          sb.arrivals[g1].size(), cq1.posted));

    // The other functions complete while CQ 1 of function 3 stays full
    started = env.cycle;
    left = 2;
    for (int i = 1; i < 3; i++) begin
      automatic mbo_host_driver h = hosts[fns[i]];
      fork
        begin
          mbo_ref_sq sqs[$];
          for (int q = 1; q <= 4; q++) begin
            mbo_ref_sq sq;
            h.create_pair(q, 16, 16, sq);
            sqs.push_back(sq);
          end
          traffic(h, sqs, 16, 10);
          left--;
        end
      join_none
    end
    while (left != 0) @(posedge env.vif.clk);
    foreach (model.history[i]) begin
      if (model.history[i].fn == 3 || model.history[i].admin) continue;
      other_count++;
      while (!model.history[i].consumed && env.cycle < started + 300000) @(posedge env.vif.clk);
      if (model.history[i].consumed) other_done++;
    end
    env.note($sformatf("tests: %0d of %0d commands of functions 12 and 27 completed in %0d cycles while CQ 1 of function 3 held %0d CQEs",
                       other_done, other_count, env.cycle - started, cq1.posted));
    expect_true(other_count == 128 && other_done == other_count,
                $sformatf("cq_full_isolation_fn: %0d of %0d commands of the other functions completed while CQ 1 was full",
                          other_done, other_count));
    expect_true(cq1.posted == 63, $sformatf("cq_full_isolation_fn: CQ 1 holds %0d CQEs",
                                            cq1.posted));
    held.start_consumer(cq1);
    held.wait_done();
    check_parked_order("cq_full_isolation_fn", cq1, g1, 63);
    final_all();
  endtask

  // Failing commands on eight queues fill the error stream while firmware takes nothing, then
  // drain slowly. Tagless doorbell records sent meanwhile are dropped and counted, which shows
  // that the stream was full while tagged records waited.
  static task err_fifo_full();
    mbo_ref_sq sqs[$];
    bit [31:0] first_count;
    bit [31:0] count;
    int start_index;
    int unsigned delivered = 0;
    int unsigned bad = 64;
    setup(env);
    host.stall_limit = 400000;
    pairs(8, 65, 65, sqs);
    host.db_pct = 0;
    host.fwc_status(STAT_ERR_OVERFLOW, first_count);
    env.fw.err_gap_left = 1_000_000;
    env.note("tests: error stream stalled");
    foreach (sqs[i]) begin
      for (int n = 0; n < 64; n++) begin
        mbo_ref_cmd c;
        if (n % 16 == 7) host.rw(sqs[i], n % 2, 4096, 0, c);
        else host.submit(sqs[i], host.make_sqe(8'h05, 1, 0, 0, 0, 0, 0), c);
      end
      host.ring(sqs[i]);
    end
    repeat (6000) @(posedge env.vif.clk);
    start_index = env.fw.err_log.size();
    void'(model.expect_record(ERR_DB_RANGE, host.fn, -1, -1, 0, int'(bad)));
    for (int n = 0; n < int'(bad); n++) host.post_reg(14'h1000 + 14'(8 * 200), 32'(n % 4));
    env.bar.wait_posted();
    repeat (2000) @(posedge env.vif.clk);
    env.note($sformatf("tests: %0d records delivered while stalled", env.fw.err_log.size()));
    env.fw.err_drain_gap = 60;
    env.fw.err_gap_left = 0;
    env.note("tests: error stream drains one record every 61 cycles");
    host.wait_done(2000000);
    for (int i = start_index; i < env.fw.err_log.size(); i++)
      if (env.fw.err_log[i].code == ERR_DB_RANGE) delivered++;
    host.fwc_status(STAT_ERR_OVERFLOW, count);
    env.note($sformatf("tests: %0d of %0d range records delivered, overflow count %0d to %0d",
                       delivered, bad, first_count, count));
    expect_true(count > first_count,
                "err_fifo_full: no tagless record dropped, so the stream never filled");
    expect_true(delivered + (count - first_count) == bad,
                $sformatf("err_fifo_full: %0d delivered and %0d counted of %0d records",
                          delivered, count - first_count, bad));
    host.final_check();
  endtask

  // One write at a time, so no other command hides a wait for the second list group. The
  // H2D span of a list whose first group holds one entry is compared with that of the same
  // write whose list starts a group.
  static task list_group1_stall();
    mbo_ref_sq sqs[$];
    real span_sum[2] = '{0.0, 0.0};
    int unsigned spans[2] = '{0, 0};
    int unsigned lengths[2] = '{16 * 1024, 64 * 1024};
    real extra;
    mbo_tests_list::list_setup(0, 256, 1, 8, 8, sqs);
    start_probe();
    env.mem.latency = 460;
    env.be.min_service = 20;
    env.be.max_service = 20;
    host.db_per_cmd = 1;
    for (int rep = 0; rep < 6; rep++) begin
      for (int layout = 0; layout < 2; layout++) begin
        mbo_ref_cmd c;
        int chain[$];
        int unsigned length = lengths[rep % 2];
        int list_offset = layout != 0 ? 504 : 0;
        bit [63:0] span;
        host.list_rw(sqs[0], 1, length, 0, list_offset, chain, c);
        host.wait_done();
        expect_true(c.first_group == (layout != 0 ? 1 : c.slot_addr.size()),
                    $sformatf("list_group1_stall: first group of %0d entries at list offset %0d",
                              c.first_group, list_offset));
        if (!probe.h2d_first.exists(c.tag)) begin
          env.fail($sformatf("list_group1_stall: no H2D beat for %s", c.name()));
          continue;
        end
        span = probe.h2d_last[c.tag] - probe.h2d_first[c.tag];
        probe.h2d_first.delete(c.tag);
        probe.h2d_last.delete(c.tag);
        env.note($sformatf("tests: %0d KiB write, list at offset %0d, first group %0d entries, H2D from first to last beat %0d cycles",
                           length / 1024, list_offset, c.first_group, span));
        span_sum[layout] += real'(span);
        spans[layout]++;
      end
    end
    extra = span_sum[1] / real'(spans[1]) - span_sum[0] / real'(spans[0]);
    env.note($sformatf("tests: a one-entry first group adds %0.1f cycles to the H2D span on average (limit 100, a second group read one host latency later adds about 357)",
                       extra));
    expect_true(extra < 100.0,
                $sformatf("list_group1_stall: one-entry first group adds %0.1f cycles", extra));
    host.final_check();
  endtask

  // The 2 MiB write target with read data of different IDs returned beat by beat in turn
  static task list_write_bw_interleave();
    start_probe();
    env.mem.interleave = 1;
    env.note("tests: host memory returns read data of different IDs beat by beat in turn");
    mbo_tests_list::list_write_bw(3072, 3);
    env.note($sformatf("tests: %0d of %0d R beats followed a beat of another ID inside its burst",
                       probe.r_interleaved, probe.r_beats));
    expect_true(2 * probe.r_interleaved >= probe.r_beats,
                $sformatf("list_write_bw_interleave: only %0d of %0d R beats interleaved",
                          probe.r_interleaved, probe.r_beats));
  endtask

  // Test dispatch
  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "disable_inflight": disable_inflight();
      "disable_list_inflight": disable_list_inflight();
      "cpl_drain_tail": cpl_drain_tail();
      "cq_full_isolation": cq_full_isolation();
      "cq_full_isolation_fn": cq_full_isolation_fn();
      "err_fifo_full": err_fifo_full();
      "list_group1_stall": list_group1_stall();
      "list_write_bw_interleave": list_write_bw_interleave();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
