// Cover point tests

class mbo_tests_cover extends mbo_tests_reset;

  // Wait for the AW handshake of a CQE write
  static task wait_cqe_aw(int unsigned limit, output bit seen);
    seen = 0;
    for (int unsigned waited = 0; waited < limit && !seen; waited++) begin
      @(posedge env.vif.clk);
      #(TB_SAMPLE_PS - 10);
      seen = env.vif.m_axi_awvalid && env.vif.m_axi_awready &&
          int'(env.vif.m_axi_awid) >= ID_CPL_BASE && int'(env.vif.m_axi_awid) < ID_INTR_BASE;
    end
  endtask

  // Poll CSTS until the masked bits match
  static task wait_csts(mbo_host_driver h, bit [31:0] mask, bit [31:0] expected,
                        output bit [31:0] value);
    int unsigned polls = 0;
    do begin
      h.reg_read(14'h1C, value);
      polls++;
    end while ((value & mask) != expected && polls < 500);
  endtask

  // One page, PRP2 a page, and lists that end early, end in their last slot or chain
  static task cover_pages(int unsigned mps);
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    int unsigned page = 4096 << mps;
    int unsigned tail = page - 512;
    mbo_tests_list::list_setup(mps, 64, 2, 16, 16, sqs);
    backpressure(10);
    env.note($sformatf("tests: %0d KiB pages", page / 1024));
    for (int write = 0; write < 2; write++) begin
      mbo_ref_sq sq = sqs[write];

      // Transfers without a list
      host.rw(sq, write, 4096, 0, c);
      expect_true(c.pages == 1, $sformatf("cover_pages: %0d pages for one page", c.pages));
      host.rw(sq, write, 1024, tail, c);
      expect_true(c.pages == 2 && !c.list, "cover_pages: no PRP2 page predicted");

      // Two entries at the start of a list page
      mbo_tests_list::list_cmd(sq, write != 0, page + 1024, tail, 0, '{},
                               mbo_tests_list::FAULT_NONE, mbo_tests_list::AT_FIRST, RESP_OKAY, c);
      expect_true(c.list && c.slot_addr.size() == 2 && !c.slot_chain[1],
                  "cover_pages: list ending early not predicted");

      // Three entries in the last three slots
      mbo_tests_list::list_cmd(sq, write != 0, 2 * page + 1024, tail, int'(page) - 24, '{},
                               mbo_tests_list::FAULT_NONE, mbo_tests_list::AT_FIRST, RESP_OKAY, c);
      expect_true(c.slot_addr.size() == 3 && !c.slot_chain[2] &&
                  c.slot_addr[2] % 64'(page) == 64'(page - 8),
                  "cover_pages: list ending in its last slot not predicted");

      // Three entries over two list pages
      mbo_tests_list::list_cmd(sq, write != 0, 2 * page + 1024, tail, int'(page) - 16, '{0},
                               mbo_tests_list::FAULT_NONE, mbo_tests_list::AT_FIRST, RESP_OKAY, c);
      expect_true(c.slot_addr.size() == 4 && c.slot_chain[1] && !c.slot_chain[3],
                  "cover_pages: chained list not predicted");
      env.note($sformatf("tests: %s shapes submitted", write != 0 ? "write" : "read"));
    end
    host.final_check();
    mbo_tests_list::report_list($sformatf("cover_pages, %0d KiB pages", page / 1024));
  endtask

  // A read error on a chain slot read alone, and a chain pointer with bits 2:0 set
  static task cover_chain_errors();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned chain;
    int unsigned length = 384 * 4096;
    int slot;
    mbo_tests_list::list_setup(0, 1600, 2, 16, 16, sqs);
    host.db_per_cmd = 1;

    // Fail the 512 bytes that end with the first list page's chain slot
    mbo_tests_list::list_cmd(sqs[0], 1, length, 0, 2048, '{0}, mbo_tests_list::FAULT_READ,
                             mbo_tests_list::AT_CHAIN, RESP_SLVERR, c);
    expect_true(c.slot_chain[255], "cover_chain_errors: chain slot not at slot 255");
    host.rw(sqs[0], 0, 8192, 0, c);

    // Break the chain pointer of the first list page before the entry is written
    host.db_per_cmd = 0;
    host.db_pct = 0;
    host.build_prps(length, 0, 2048, '{0}, prp1, prp2, frames);
    slot = 255;
    chain = prp2 + 64'(8 * slot);
    env.mem.write64(chain, env.mem.read64(chain) | 64'h4);
    env.note($sformatf("tests: chain pointer at %h given bits 2:0 of 4", chain));
    host.submit(sqs[1], host.make_sqe(8'h02, 1, prp1, prp2, $urandom, 0, 32'(length / 512 - 1)),
                c, frames);
    expect_true(c.slot_chain[slot] && c.slot_addr.size() == slot + 1,
                "cover_chain_errors: list not planned up to the broken chain slot 255");
    expect_true(c.list_fail_slot == slot && c.list_code == ERR_LIST_ENTRY && !c.list_before_release,
                $sformatf("cover_chain_errors: broken chain predicted at slot %0d with code %h",
                          c.list_fail_slot, c.list_code));
    host.ring(sqs[1]);
    for (int n = 0; n < 4; n++) begin
      host.rw(sqs[n % 2], n % 2, 4096, 0, c);
      host.ring(sqs[n % 2]);
    end
    host.wait_done();
    host.final_check();
    mbo_tests_list::report_list("cover_chain_errors");
  endtask

  // SQ and CQ of 4,097 entries, both wrapped, then the same tail rung again
  static task cover_big_queues();
    mbo_ref_sq sq;
    mbo_ref_cmd c;
    int unsigned entries = 4097;
    setup(env);
    fast_models();
    host.create_pair(1, entries, entries, sq);
    host.db_pct = 10;
    env.note($sformatf("tests: SQ and CQ of %0d entries created", entries));
    for (int unsigned n = 0; n < entries + 128; n++) begin
      flush(sq, c);
      if (n % 1024 == 1023) env.note($sformatf("tests: %0d commands submitted", n + 1));
    end
    host.ring(sq);
    host.wait_done();
    expect_true(sq.host_tail > sq.size, "cover_big_queues: SQ did not wrap");
    foreach (model.cqs[i])
      if (model.cqs[i].qid == 1)
        expect_true(!model.cqs[i].host_phase, "cover_big_queues: CQ did not wrap");

    // A doorbell with the current tail leaves nothing to fetch
    for (int n = 0; n < 4; n++) begin
      host.post_reg(14'h1008, sq.host_tail % sq.size);
      repeat (200) @(posedge env.vif.clk);
    end
    for (int n = 0; n < 8; n++) flush(sq, c);
    host.ring(sq);
    host.final_check();
  endtask

  // A vector held by its table entry while MSI-X is turned off and on again
  static task cover_msix_off();
    mbo_ref_sq sq;
    mbo_ref_cmd c;
    bit [31:0] value;
    int v;
    int fns[$] = '{0};
    start(fns);
    sb.strict_msix = 0;
    host.create_pair(1, 32, 32, sq);
    v = model.gq(0, 1);
    env.fw.set_coalesce(0, 1, 255);
    intr.thr[0] = 1;
    intr.time_units[0] = 255;
    host.db_pct = 100;

    // Make vector 1 pending behind its table mask
    sb.msix_hold_fn(0, 1);
    host.reg_write(14'h201C, 1);
    intr.table_mask[v] = 1;
    for (int n = 0; n < 4; n++) flush(sq, c);
    host.wait_done();
    host.settle();
    repeat (500) @(posedge env.vif.clk);
    host.reg_read(14'h3000, value);
    expect_true(value[1], "cover_msix_off: PBA bit clear while masked");

    // Clear the MSI-X enable, then the table mask
    env.msix_en[0] = 0;
    repeat (100) @(posedge env.vif.clk);
    host.reg_read(14'h3000, value);
    env.note($sformatf("tests: MSI-X off with vector 1 pending, PBA %h", value));
    host.reg_write(14'h201C, 0);
    intr.table_mask[v] = 0;
    repeat (200) @(posedge env.vif.clk);
    expect_true(sb.messages(v) == 0, "cover_msix_off: message sent while MSI-X was off");

    // Turn MSI-X on to send the held message
    env.msix_en[0] = 1;
    sb.msix_hold_fn(0, 0);
    intr.unmasked(v);
    repeat (500) @(posedge env.vif.clk);
    host.reg_read(14'h3000, value);
    expect_true(!value[1], "cover_msix_off: PBA bit set after MSI-X was turned on");
    expect_true(sb.messages(v) == 1,
                $sformatf("cover_msix_off: %0d messages of vector 1, expected 1", sb.messages(v)));
    for (int n = 0; n < 2; n++) flush(sq, c);
    host.wait_done();
    host.settle();
    repeat (1000) @(posedge env.vif.clk);
    intr.check("cover_msix_off");
    host.final_check();
  endtask

  // CQE write responses held past the start of a disable
  static task cover_event_stopped();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    bit seen;
    setup(env);
    pairs(1, 16, 16, sqs);
    env.be.min_service = 10;
    env.be.max_service = 20;
    env.mem.latency = 3000;
    env.note("tests: host memory answers after 3,000 cycles");
    for (int n = 0; n < 4; n++) flush(sqs[0], c);
    host.ring(sqs[0]);
    wait_cqe_aw(20000, seen);
    expect_true(seen, "cover_event_stopped: no CQE write");
    repeat (100) @(posedge env.vif.clk);
    env.note("tests: disable with CQE writes in flight");
    disable_fn(host);
    env.mem.latency = 460;
    reenable(host);
    sqs.delete();
    pairs(1, 16, 16, sqs);
    for (int n = 0; n < 4; n++) host.rw(sqs[0], n % 2, 4096, 0, c);
    host.ring(sqs[0]);
    host.final_check();
  endtask

  // Every function busy, half of them held at an outstanding limit of 2
  static task cover_fn_all();
    mbo_ref_sq sqs[$];
    int fns[$];
    int limit = 2;
    int left;
    for (int f = 0; f < TB_FUNCS; f++) fns.push_back(f);
    start(fns, 0, 64);
    env.mem.latency = 100;
    env.be.min_service = 100;
    env.be.max_service = 300;

    // Create one pair per function, all functions at once
    left = fns.size();
    foreach (fns[i]) begin
      automatic mbo_host_driver h = hosts[fns[i]];
      fork
        begin
          mbo_ref_sq sq;
          h.create_cq(1, 32, 1, 0);
          h.create_sq(1, 32, 1, 0, sq);
          h.db_pct = 0;
          h.head_db_pct = 10;
          sqs.push_back(sq);
          left--;
        end
      join_none
    end
    while (left != 0) @(posedge env.vif.clk);

    // Limit odd functions and give weights 0 to 3
    foreach (fns[i]) begin
      int f = fns[i];
      int outstanding = f % 2 != 0 ? limit : IO_TAGS;
      env.fw.set_fn_arb(f, outstanding, f % 4);
      arb.set_fn_arb(f, outstanding, f % 4);
      if (f % 2 != 0) arb.limit[f] = limit;
    end
    env.note($sformatf("tests: %0d functions with one SQ each, odd functions limited to %0d",
                       fns.size(), limit));
    feed_all(sqs, 2400, 8);
    wait_fed();
    foreach (hosts[f]) hosts[f].wait_done();
    foreach (fns[i]) begin
      int f = fns[i];
      env.note($sformatf("cover_fn_all: function %0d fetched %0d I/O entries, peak %0d outstanding, %0d grants at the limit",
                         f, arb.fetched_io[f], arb.peak[f], arb.limit_hits[f]));
      expect_true(arb.fetched_io[f] != 0,
                  $sformatf("cover_fn_all: function %0d fetched no I/O entry", f));
      if (f % 2 != 0)
        expect_true(arb.peak[f] <= longint'(limit) && arb.limit_hits[f] != 0,
                    $sformatf("cover_fn_all: function %0d peak %0d, %0d grants at limit %0d", f,
                              arb.peak[f], arb.limit_hits[f], limit));
    end
    final_all();
  endtask

  // Failed enable of one function under traffic of another, then a function-level reset idle
  static task cover_fn_states();
    int fns[$] = '{0, 2};
    mbo_host_driver h0;
    mbo_host_driver h1;
    mbo_host_driver h2;
    mbo_ref_sq sq;
    mbo_ref_cmd c;
    bit [31:0] value;
    int unsigned waited = 0;
    bit [63:0] mark;
    start(fns);
    h0 = hosts[0];
    h2 = hosts[2];
    h1 = host_for(1, 0);

    // Hold I/O commands of function 0 in the back end
    env.be.min_service = 3000;
    env.be.max_service = 4000;
    h0.create_pair(1, 16, 16, sq);
    for (int n = 0; n < 8; n++) h0.rw(sq, n % 2, 4096, 0, c);
    h0.ring(sq);
    repeat (1500) @(posedge env.vif.clk);
    h0.fwc_status(STAT_IO_TAGS_FREE, value);
    expect_true(value < IO_TAGS, "cover_fn_states: no I/O command in flight");
    env.note($sformatf("tests: %0d I/O tags free with function 0 busy", value));

    // Enable function 1 with MPS 5
    h1.reg_write(14'h24, {4'd0, 12'd7, 4'd0, 12'd7});
    void'(model.expect_record(EVT_ENABLE_FAILED, 1));
    h1.reg_write(14'h14, {8'd0, 4'd4, 4'd6, 2'd0, 3'd0, 4'd5, 3'd0, 3'd0, 1'b1});
    wait_csts(h1, 32'h2, 32'h2, value);
    expect_true(value[1] && !value[0],
                $sformatf("cover_fn_states: function 1 CSTS %h after MPS 5", value));
    h0.fwc_status(STAT_IO_TAGS_FREE, value);
    expect_true(value < IO_TAGS, "cover_fn_states: function 0 idle at the failed enable");
    void'(model.expect_record(EVT_DISABLED, 1, -1, -1, 0, 1));
    h1.reg_write(14'h14, 0);
    wait_csts(h1, 32'h3, 32'h0, value);
    expect_true(value[1:0] == 0,
                $sformatf("cover_fn_states: function 1 CSTS %h after clearing EN", value));
    env.note("tests: failed enable of function 1 cleared");

    // Function 1 enables correctly and runs
    h1.enable(0, 32, 32, TB_QUEUES_PER_FUNC);
    h1.make_frames(64);
    begin
      mbo_ref_sq sq1;
      h1.create_pair(1, 8, 8, sq1);
      for (int n = 0; n < 4; n++) h1.rw(sq1, n % 2, 4096, 0, c);
      h1.ring(sq1);
    end
    env.be.min_service = 20;
    env.be.max_service = 200;
    foreach (hosts[f]) hosts[f].wait_done();
    host.settle();
    h0.fwc_status(STAT_IO_TAGS_FREE, value);
    expect_true(value == IO_TAGS, $sformatf("cover_fn_states: %0d I/O tags free when idle", value));

    // Function-level reset of function 2 with nothing in flight
    env.note("tests: function-level reset of function 2 while idle");
    h2.halted = 1;
    void'(model.expect_record(EVT_FLR_DONE, 2));
    void'(model.expect_record(EVT_DISABLED, 2, -1, -1, 0, 1));
    expect_disable_records(2);
    env.flr_done_seen[2] = 0;
    flr_pulse(h2, mark);
    disable_started(h2, mark);
    while (!env.flr_done_seen[2] && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(env.flr_done_seen[2], "cover_fn_states: cfg_flr_done of function 2 never pulsed");
    disable_finished(h2, "function-level reset");
    check_flr_regs(h2);
    reenable(h2);
    h2.make_frames(64);
    begin
      mbo_ref_sq sq2;
      h2.create_pair(1, 8, 8, sq2);
      for (int n = 0; n < 4; n++) h2.rw(sq2, n % 2, 4096, 0, c);
      h2.ring(sq2);
    end
    final_all();
  endtask

  // Test dispatch
  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "cover_pages_8k": cover_pages(1);
      "cover_pages_16k": cover_pages(2);
      "cover_pages_32k": cover_pages(3);
      "cover_pages_64k": cover_pages(4);
      "cover_chain_errors": cover_chain_errors();
      "cover_big_queues": cover_big_queues();
      "cover_msix_off": cover_msix_off();
      "cover_event_stopped": cover_event_stopped();
      "cover_fn_all": cover_fn_all();
      "cover_fn_states": cover_fn_states();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
