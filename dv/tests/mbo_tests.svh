// Top-level tests

typedef class mbo_tests_more;
typedef class mbo_tests_list;
typedef class mbo_tests_ctrl;
typedef class mbo_tests_msix;
typedef class mbo_tests_reset;
typedef class mbo_tests_knobs;
typedef class mbo_tests_cover;
typedef class mbo_tests_load;
typedef class mbo_tests_repair_b;
typedef class mbo_tests_repair_a;
typedef class mbo_tests_hold;
typedef class mbo_tests_held_list;
typedef class mbo_tests_class;
typedef class mbo_tests_stop;
typedef class mbo_tests_parse_held;
typedef class mbo_tests_fetch_held;
typedef class mbo_tests_datarec;
typedef class mbo_tests_late_write;
typedef class mbo_tests_fetch32;
typedef class mbo_tests_admin_wait;
typedef class mbo_tests_write_port;
typedef class mbo_tests_evict;

class mbo_tests;
  static mbo_env env;
  static mbo_ref_model model;
  static mbo_scoreboard sb;
  static mbo_host_driver host;
  static int active;
  // Response of the host memory's injected errors outside the list tests
  static bit [1:0] error_resp = RESP_SLVERR;

  // Common start: tables, enable, frames
  static task setup(mbo_env e, int unsigned mps = 0, int unsigned frames = 512);
    env = e;
    model = new;
    sb = new(env, model);
    host = new(env, model, sb);
    fork
      sb.run();
      host.monitor();
    join_none
    host.load_tables();
    host.enable(mps);
    host.make_frames(frames);
  endtask

  static function void backpressure(int unsigned pct);
    env.mem.ar_bp_pct = pct;
    env.mem.aw_bp_pct = pct;
    env.mem.w_bp_pct = pct;
    env.mem.r_gap_pct = pct / 2;
    env.mem.reorder = 1;
    env.mem.interleave = 1;
    env.be.cmd_bp_pct = pct;
    env.be.h2d_bp_pct = pct;
    env.fw.err_drain_gap = 3;
    env.fw.mbx_bp_pct = pct;
    env.cpl_port.gap_pct = pct / 2;
    env.d2h_port.gap_pct = pct / 2;
    env.bar.b_bp_pct = pct / 2;
  endfunction

  static function void expect_true(bit condition, string what);
    if (!condition) env.fail(what);
  endfunction

  static task pairs(int count, int unsigned sq_size, int unsigned cq_size,
                    output mbo_ref_sq sqs[$]);
    for (int q = 1; q <= count; q++) begin
      mbo_ref_sq sq;
      host.create_pair(q, sq_size, cq_size, sq);
      sqs.push_back(sq);
    end
    env.note($sformatf("tests: %0d I/O queue pairs created", count));
  endtask

  // Outstanding commands of each SQ while sampling is on, lowest and highest seen
  static int unsigned depth_low[$];
  static int unsigned depth_high[$];
  static bit depth_on;
  static mbo_ref_sq depth_sqs[$];

  // Depth is the host's count of commands submitted and not yet reaped
  static function int unsigned depth_of(mbo_ref_sq sq);
    return host.outstanding_of(sq);
  endfunction

  // Sample the depth of every SQ just before each edge, after the host has refilled its queues
  static task sample_depth(mbo_ref_sq sqs[$]);
    depth_low.delete();
    depth_high.delete();
    foreach (sqs[i]) begin
      depth_low.push_back(depth_of(sqs[i]));
      depth_high.push_back(depth_of(sqs[i]));
    end
    depth_sqs = sqs;
    depth_on = 1;
    fork
      while (depth_on) begin
        @(posedge env.vif.clk);
        #(TB_SAMPLE_PS - 10);
        foreach (depth_sqs[i]) begin
          int unsigned depth = depth_of(depth_sqs[i]);
          if (depth < depth_low[i]) depth_low[i] = depth;
          if (depth > depth_high[i]) depth_high[i] = depth;
        end
      end
    join_none
  endtask

  // Print the depth range of every SQ and fail any that fell below the target
  static function void check_depth(string what, mbo_ref_sq sqs[$], int unsigned target);
    int unsigned lowest = '1;
    int unsigned highest = 0;
    string line = "";
    depth_on = 0;
    foreach (sqs[i]) begin
      if (depth_low[i] < lowest) lowest = depth_low[i];
      if (depth_high[i] > highest) highest = depth_high[i];
      line = {line, $sformatf(" %0d:%0d-%0d", sqs[i].qid, depth_low[i], depth_high[i])};
      if (i % 16 == 15 || i == sqs.size() - 1) begin
        env.note($sformatf("%s: depth over the window, SQ:lowest-highest%s", what, line));
        line = "";
      end
      if (depth_low[i] < target)
        env.fail($sformatf("%s: SQ %0d fell to %0d outstanding commands in the window, target %0d",
                           what, sqs[i].qid, depth_low[i], target));
    end
    env.note($sformatf("%s: every SQ held %0d to %0d outstanding commands over the window (target %0d)",
                       what, lowest, highest, target));
  endfunction

  // PRP1 dword offset that keeps a transfer within two pages
  static function int unsigned two_page_offset(int unsigned length);
    int unsigned page = model.page_size(host.fn);
    int unsigned top = 2 * page - length;
    if (top > page - 4) top = page - 4;
    case ($urandom_range(0, 3))
      0: return 0;
      1: return top & ~32'h3;
      default: return $urandom_range(0, top) & ~32'h3;
    endcase
  endfunction

  static task flush(mbo_ref_sq sq, output mbo_ref_cmd c);
    host.submit(sq, host.make_sqe(8'h00, 1, 0, 0, 0, 0, 0), c);
  endtask

  // Random 4 KiB and 8 KiB reads and writes on every SQ
  static task rw_traffic(mbo_ref_sq sqs[$], int unsigned per_queue, int unsigned max_gap);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int unsigned n = 0; n < per_queue; n++) begin
            mbo_ref_cmd c;
            int unsigned length = $urandom_range(0, 1) != 0 ? 4096 : 8192;
            host.rw(sq, $urandom_range(0, 1), length, two_page_offset(length), c);
            repeat ($urandom_range(0, max_gap)) @(posedge env.vif.clk);
          end
          host.ring(sq);
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    env.note($sformatf("tests: %0d commands submitted", model.history.size()));
  endtask

  static task first_release_rw(int unsigned mps);
    mbo_ref_sq sqs[$];
    setup(env, mps, 256);
    backpressure($urandom_range(10, 40));
    sb.status_pct = 5;
    for (int q = 1; q <= 16; q++) begin
      mbo_ref_sq sq;
      int unsigned sq_size = q == 1 ? 2 : $urandom_range(3, 40);
      int unsigned cq_size = q == 2 ? 2 : $urandom_range(2, 40);
      host.create_pair(q, sq_size, cq_size, sq);
      sqs.push_back(sq);
    end
    env.note("tests: 16 I/O queue pairs created");
    rw_traffic(sqs, 20, 60);
    host.final_check();
  endtask

  static task prp2_page();
    mbo_ref_sq sqs[$];
    setup(env);
    backpressure(20);
    pairs(4, 16, 16, sqs);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int n = 0; n < 24; n++) begin
            mbo_ref_cmd c;
            int unsigned length = 512 * $urandom_range(1, 8);
            int unsigned offset = 4096 - 4 * $urandom_range(1, 16);
            if (n % 4 == 3 && length > 512) offset = 4096 - 512 * $urandom_range(1, length / 512 - 1);
            host.rw(sq, n % 2, length, offset, c);
            expect_true(c.prp2 % 4096 == 0, "prp2_page: transfer without a second page");
          end
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    host.final_check();
  endtask

  // Vendor DWORDS commands and 512-byte blocks at every dword offset
  static task dword_offsets();
    mbo_ref_sq sqs[$];
    setup(env);
    backpressure(15);
    pairs(2, 32, 32, sqs);
    for (int d = 0; d < 8; d++) begin
      for (int edge_case = 0; edge_case < 2; edge_case++) begin
        for (int write = 0; write < 2; write++) begin
          mbo_ref_cmd c;
          longint unsigned frames[$];
          longint unsigned frame;
          longint unsigned frame2;
          int unsigned dwords = $urandom_range(1, 80);
          int unsigned offset;
          longint unsigned prp1;
          longint unsigned prp2 = 0;
          offset = edge_case != 0 ? 4096 - 64 + 4 * d : 64 * $urandom_range(0, 40) + 4 * d;
          host.alloc_frame(frame);
          frames.push_back(frame);
          prp1 = frame + 64'(offset);
          if (offset + 4 * dwords > 4096) begin
            host.alloc_frame(frame2);
            frames.push_back(frame2);
            prp2 = frame2;
          end
          if (write != 0) host.fill_random(prp1, prp2, offset, 4 * dwords);
          host.admin(host.make_sqe(write != 0 ? 8'hC1 : 8'hC2, 0, prp1, prp2, 32'(dwords - 1), 0,
                                   $urandom), 0, 0, c, frames, 0);
          if (write == 0) begin
            mbo_ref_cmd r;
            host.rw(sqs[d % 2], 0, 512 * $urandom_range(1, 3), offset, r);
          end else begin
            mbo_ref_cmd w;
            host.rw(sqs[d % 2], 1, 512 * $urandom_range(1, 3), offset, w);
          end
          host.ring(sqs[d % 2]);
        end
      end
      env.note($sformatf("tests: dword offset %0d submitted", d));
    end
    host.final_check();
  endtask

  static task db_merge();
    mbo_ref_sq sqs[$];
    int unsigned doorbells = 0;
    setup(env);
    pairs(1, 64, 64, sqs);
    host.db_pct = 0;
    for (int round = 0; round < 3; round++) begin
      int unsigned reads_before = sqs[0].fetch_reads;
      int unsigned first = sqs[0].host_tail;
      for (int n = 0; n < 16; n++) begin
        mbo_ref_cmd c;
        host.rw(sqs[0], n % 2, 512, 0, c);
      end
      for (int unsigned t = first + 1; t <= first + 16; t++) begin
        sqs[0].db_tail = t;
        host.post_reg(14'h1008, t % sqs[0].size);
        doorbells++;
      end
      host.wait_done();
      env.note($sformatf("tests: round %0d, 16 doorbells, %0d fetch reads", round,
                         sqs[0].fetch_reads - reads_before));
      expect_true(sqs[0].fetch_reads - reads_before < 16,
                  $sformatf("db_merge: %0d fetch reads for 16 doorbells",
                            sqs[0].fetch_reads - reads_before));
    end
    host.final_check();
  endtask

  static task db_overrun();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    setup(env);
    pairs(1, 8, 8, sqs);
    host.db_pct = 0;

    // Hold the fetch in flight so the consumed head stays behind
    env.mem.latency = 3000;
    for (int n = 0; n < 4; n++) flush(sqs[0], c);
    host.ring(sqs[0]);
    repeat (100) @(posedge env.vif.clk);
    void'(model.expect_record(ERR_DB_SQ_OVERRUN, host.fn, 1, 2));
    host.post_reg(14'h1008, 2);
    env.note("tests: overrunning doorbell written");
    host.wait_done();
    env.mem.latency = 200;

    for (int n = 0; n < 6; n++) begin
      host.rw(sqs[0], n % 2, 4096, 0, c);
      host.ring(sqs[0]);
    end
    host.final_check();
  endtask

  static task db_deleted();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    setup(env);
    pairs(2, 8, 8, sqs);
    host.delete_sq(2);
    host.delete_cq(2);
    env.note("tests: queue pair 2 deleted");

    void'(model.expect_record(ERR_DB_DELETED, host.fn, 2, 1));
    host.post_reg(14'h1010, 1);
    void'(model.expect_record(ERR_DB_DELETED, host.fn, 2, 64'h8000_0001));
    host.post_reg(14'h1014, 1);
    void'(model.expect_record(ERR_DB_RANGE, host.fn, 129, 1));
    host.post_reg(14'h1000 + 14'(8 * 129), 1);
    void'(model.expect_record(ERR_DB_RANGE, host.fn, 200, 64'h8000_0001));
    host.post_reg(14'h1004 + 14'(8 * 200), 1);
    void'(model.expect_record(ERR_DB_VALUE, host.fn, 1, 8));
    host.post_reg(14'h1008, 8);
    void'(model.expect_record(ERR_DB_VALUE, host.fn, 1, 64'h0001_0001));
    host.post_reg(14'h1008, 32'h0001_0001);
    void'(model.expect_record(ERR_DB_CQ_OVERRUN, host.fn, 1, 64'h8000_0003));
    host.post_reg(14'h100C, 3);
    env.bar.wait_posted();
    repeat (2000) @(posedge env.vif.clk);
    env.note("tests: bad doorbells written");

    for (int n = 0; n < 12; n++) host.rw(sqs[0], n % 2, 4096, 0, c);
    host.ring(sqs[0]);
    host.final_check();
  endtask

  static task db_drain_race();
    mbo_ref_sq sqs[$];
    setup(env);
    pairs(1, 64, 64, sqs);
    host.db_pct = 0;
    env.be.min_service = 300;
    env.be.max_service = 900;
    for (int round = 0; round < 3; round++) begin
      int unsigned first = sqs[0].host_tail;
      for (int n = 0; n < 20; n++) begin
        mbo_ref_cmd c;
        host.rw(sqs[0], n % 2, 512 * $urandom_range(1, 4), 0, c);
      end
      host.ring(sqs[0]);
      for (int n = 0; n < 20; n++) begin
        mbo_ref_cmd c;
        flush(sqs[0], c);
      end
      for (int unsigned t = first + 21; t <= first + 40; t++) begin
        sqs[0].db_tail = t;
        host.post_reg(14'h1008, t % sqs[0].size);
      end
      host.wait_done();
      env.note($sformatf("tests: round %0d, tail %0d reached", round, sqs[0].db_tail % 64));
    end
    host.final_check();
  endtask

  static task fetch_wrap_4k();
    mbo_ref_sq sqs[$];
    int unsigned sizes[3] = '{100, 70, 130};
    setup(env);
    backpressure(20);
    for (int q = 1; q <= 3; q++) begin
      mbo_ref_sq sq;
      host.create_cq(q, 64);
      host.create_sq(q, sizes[q-1], q, 64'h0000_0001_4000_0000 + 64'(q) * 64'h40_0000 +
                     64'h1000 * 64'($urandom_range(0, 15)), sq);
      sqs.push_back(sq);
    end
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int n = 0; n < 260; n++) begin
            mbo_ref_cmd c;
            if (n % 5 == 0) host.rw(sq, n % 2, 512, 0, c);
            else flush(sq, c);
            if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 300)) @(posedge env.vif.clk);
          end
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.wait_done();
    foreach (sqs[i]) begin
      for (int k = 1; k < sqs[i].dispatch_order.size(); k++)
        expect_true(sqs[i].dispatch_order[k] > sqs[i].dispatch_order[k-1],
                    $sformatf("SQ %0d: entry %0d dispatched after entry %0d", sqs[i].qid,
                              sqs[i].dispatch_order[k], sqs[i].dispatch_order[k-1]));
      env.note($sformatf("tests: SQ %0d of %0d entries, %0d fetch reads", sqs[i].qid,
                         sqs[i].size, sqs[i].fetch_reads));
    end
    host.final_check();
  endtask

  static task fetch_error();
    mbo_ref_sq sqs[$];
    setup(env);
    backpressure(10);
    pairs(4, 32, 32, sqs);
    env.mem.add_error(sqs[1].base + 64 * 5, sqs[1].base + 64 * 6, 0, 1, error_resp);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int n = 0; n < (sq.qid == 2 ? 16 : 30); n++) begin
            mbo_ref_cmd c;
            host.rw(sq, n % 2, 4096, 4 * $urandom_range(0, 1023), c);
            repeat ($urandom_range(0, 40)) @(posedge env.vif.clk);
          end
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.wait_done();
    expect_true(sqs[1].failed, "fetch_error: the fetch of SQ 2 slot 5 never failed");
    host.final_check();
  endtask

  static task parser_checks();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    longint unsigned f1;
    longint unsigned f2;
    setup(env);
    pairs(1, 64, 64, sqs);
    host.db_pct = 100;
    host.alloc_frame(f1);
    host.alloc_frame(f2);

    // One entry per check, with valid commands between them
    host.submit(sqs[0], host.make_sqe(8'h05, 1, f1, 0, 0, 0, 7), c);
    host.submit(sqs[0], host.make_sqe(8'h02, 1, f1, 0, 0, 0, 7, 16'h0001), c);
    host.submit(sqs[0], host.make_sqe(8'h02, 1, f1, 0, 0, 0, 7, 16'h0040), c);
    host.submit(sqs[0], host.make_sqe(8'h05, 1, f1, 0, 0, 0, 7, 16'h0001), c);
    host.submit(sqs[0], host.make_sqe(8'h02, 0, f1, 0, 0, 0, 7), c);
    host.submit(sqs[0], host.make_sqe(8'h01, 17, f1, 0, 0, 0, 7), c);
    host.submit(sqs[0], host.make_sqe(8'h02, 3, f1, 0, 0, 0, 7), c);
    host.submit(sqs[0], host.make_sqe(8'h02, 0, f1, 0, 0, 0, 7, 16'h0002), c);
    host.submit(sqs[0], host.make_sqe(8'h02, 2, f1, f2, 0, 0, 512), c);
    host.submit(sqs[0], host.make_sqe(8'h01, 2, f1 + 2, 0, 0, 0, 0), c);
    host.submit(sqs[0], host.make_sqe(8'h02, 1, f1 + 1, f2, 0, 0, 15), c);
    host.submit(sqs[0], host.make_sqe(8'h02, 1, f1 + 256, f2 + 16, 0, 0, 7), c);
    parser_list(sqs[0], 8'h01, 1, 256, 0, 15);
    parser_list(sqs[0], 8'h02, 2, 0, 8, 2);
    host.submit(sqs[0], host.make_sqe(8'h02, 2, f1, f2 + 4, 0, 0, 2), c);
    parser_list(sqs[0], 8'h01, 1, 4092, 8, 15);
    for (int n = 0; n < 4; n++) begin
      mbo_ref_cmd ok;
      host.rw(sqs[0], n % 2, 4096, 4 * $urandom_range(0, 1023), ok);
    end
    host.admin(host.make_sqe(8'h7F, 0, 0, 0, 0, 0, 0), 0, 0, c);
    host.admin(host.make_sqe(8'h06, 0, f1 + 2, 0, 1, 0, 0), 0, 0, c);
    host.admin(host.make_sqe(8'h0A, 0, 0, 0, 7, 0, 0, 16'h0001), 0, 0, c);
    host.wait_done();
    foreach (model.history[i])
      if (model.history[i].check != ERR_NONE)
        env.note($sformatf("tests: %s check %h status %h", model.history[i].name(),
                           model.history[i].check, model.expected_status(model.history[i])));
    host.final_check();
  endtask

  // List transfers pass the parser and are walked
  static task parser_list(mbo_ref_sq sq, bit [7:0] opcode, bit [31:0] nsid, int unsigned offset,
                          int list_offset, bit [15:0] blocks);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    mbo_ref_cmd c;
    int unsigned length = (int'(blocks) + 1) * (nsid == 2 ? 4096 : 512);
    host.build_prps(length, offset, list_offset, '{}, prp1, prp2, frames);
    host.submit(sq, host.make_sqe(opcode, nsid, prp1, prp2, 0, 0, 32'(blocks)), c, frames);
    expect_true(c.check == ERR_NONE && c.list, $sformatf("parser_checks: %s not a list transfer",
                                                         c.name()));
  endtask

  static task err_burst_slow_fw();
    mbo_ref_sq sqs[$];
    setup(env);
    env.fw.err_drain_gap = 60;
    pairs(8, 32, 32, sqs);
    host.db_pct = 0;
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int burst = 0; burst < 3; burst++) begin
            for (int n = 0; n < 10; n++) begin
              mbo_ref_cmd c;
              if (n == 4) host.rw(sq, burst % 2, 4096, 0, c);
              else host.submit(sq, host.make_sqe(8'h05, 1, 0, 0, 0, 0, 0), c);
            end
            host.ring(sq);
            repeat ($urandom_range(100, 2000)) @(posedge env.vif.clk);
          end
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    host.wait_done(1500000);
    host.final_check();
  endtask

  static task all_tags();
    mbo_ref_sq sqs[$];
    int unsigned peak = 0;
    bit [31:0] free_tags = 0;
    bit full_seen = 0;
    mbo_ref_cmd identify;
    mbo_ref_cmd features;
    setup(env);
    pairs(17, 65, 65, sqs);
    env.be.min_service = 25000;
    env.be.max_service = 25000;
    host.db_pct = 0;
    foreach (sqs[i]) begin
      for (int n = 0; n < 64; n++) begin
        mbo_ref_cmd c;
        flush(sqs[i], c);
      end
      host.ring(sqs[i]);
    end
    env.note("tests: 1088 flushes submitted");
    for (int t = 0; t < 20000 && !full_seen; t++) begin
      @(posedge env.vif.clk);
      if (env.be.in_flight.size() > peak) peak = env.be.in_flight.size();
      if (peak == IO_TAGS) full_seen = 1;
    end
    env.note($sformatf("tests: %0d I/O commands in the back end", peak));
    expect_true(full_seen, $sformatf("all_tags: at most %0d I/O commands outstanding", peak));
    host.fwc_status(STAT_IO_TAGS_FREE, free_tags);
    expect_true(free_tags == 0, $sformatf("all_tags: %0d free I/O tags with 1024 out", free_tags));
    begin
      longint unsigned frame;
      host.alloc_frame(frame);
      host.admin(host.make_sqe(8'h06, 0, frame, 0, 1, 0, 0), 0, 0, identify, '{frame}, 0);
      host.admin(host.make_sqe(8'h0A, 0, 0, 0, 7, 0, 0), 0,
                 {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)}, features);
      for (int t = 0; t < 20000 && !identify.consumed; t++) @(posedge env.vif.clk);
    end
    expect_true(identify.consumed && features.consumed && env.be.in_flight.size() == IO_TAGS,
                "all_tags: admin commands did not complete while every I/O tag was out");
    env.note("tests: admin commands completed with every I/O tag out");
    host.wait_done(200000);
    expect_true(peak <= IO_TAGS, "all_tags: more than 1024 commands in the back end");
    host.final_check();
  endtask

  static task admin_data();
    mbo_ref_cmd c;
    int unsigned offsets[4] = '{0, 256, 4092, 2048};
    setup(env);
    backpressure(20);
    foreach (offsets[i]) begin
      longint unsigned frames[$];
      longint unsigned f1;
      longint unsigned f2 = 0;
      host.alloc_frame(f1);
      frames.push_back(f1);
      if (offsets[i] != 0) begin
        host.alloc_frame(f2);
        frames.push_back(f2);
      end
      host.admin(host.make_sqe(8'h06, 0, f1 + 64'(offsets[i]), f2, 32'(i), 0, 0), 0, 0, c,
                 frames);
    end
    env.note("tests: identify data checked");
    // Transfers of three pages go through a PRP list
    for (int n = 0; n < 12; n++) begin
      longint unsigned frames[$];
      longint unsigned prp1;
      longint unsigned prp2;
      int unsigned dwords = $urandom_range(1, 2048);
      int unsigned offset = 4 * $urandom_range(0, 1023);
      host.build_prps(4 * dwords, offset, -1, '{}, prp1, prp2, frames);
      if (n % 2 == 0 && offset + 4 * dwords <= 8192)
        host.fill_random(prp1, prp2, offset, 4 * dwords);
      host.admin(host.make_sqe(n % 2 == 0 ? 8'hC1 : 8'hC2, 0, prp1, prp2, 32'(dwords - 1), 0,
                               $urandom), 0, 0, c, frames);
    end
    host.admin(host.make_sqe(8'h0A, 0, 0, 0, 7, 0, 0), 0,
               {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)}, c);
    env.note("tests: vendor data checked");
    host.final_check();
  endtask

  static task d2h_interleave();
    mbo_ref_sq sqs[$];
    setup(env);
    env.be.max_packet_beats = 3;
    env.be.min_service = 1;
    env.be.max_service = 100;
    env.mem.aw_bp_pct = 20;
    env.mem.w_bp_pct = 20;
    env.d2h_port.gap_pct = 10;
    pairs(8, 32, 32, sqs);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int n = 0; n < 14; n++) begin
            mbo_ref_cmd c;
            int unsigned length = 512 * $urandom_range(1, 16);
            host.rw(sq, 0, length, two_page_offset(length), c);
          end
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.final_check();
  endtask

  static task cpl_after_last_beat();
    mbo_ref_sq sqs[$];
    setup(env);
    env.be.min_service = 1;
    env.be.max_service = 1;
    env.mem.aw_bp_pct = 60;
    env.mem.w_bp_pct = 60;
    env.mem.reorder = 1;
    pairs(4, 16, 16, sqs);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int n = 0; n < 16; n++) begin
            mbo_ref_cmd c;
            host.rw(sq, 0, 8192, 0, c);
          end
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.final_check();
  endtask

  static task data_errors();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    setup(env);
    pairs(2, 16, 16, sqs);
    host.db_pct = 100;

    // Read error on the second page of a write
    host.rw(sqs[0], 1, 8192, 0, c);
    host.wait_done();
    begin
      mbo_ref_cmd bad;
      longint unsigned f1;
      longint unsigned f2;
      host.alloc_frame(f1);
      host.alloc_frame(f2);
      model.add_error(f2 + 1024, f2 + 1536, 0);
      env.mem.add_error(f2 + 1024, f2 + 1536, 0, -1, error_resp);
      host.fill_random(f1, f2, 0, 8192);
      host.submit(sqs[0], host.make_sqe(8'h01, 1, f1, f2, 5, 0, 15), bad, '{f1, f2});
      expect_true(bad.read_error && bad.read_fail_at == 4096 + 1024,
                  "data_errors: read error not predicted");

      // Write error in the middle of a read, status kept when the back end fails it too
      host.alloc_frame(f1);
      model.add_error(f1 + 512, f1 + 544, 1);
      env.mem.add_error(f1 + 512, f1 + 544, 1, -1, error_resp);
      host.submit(sqs[1], host.make_sqe(8'h02, 1, f1, 0, 6, 0, 7), bad, '{f1});
      expect_true(bad.write_error, "data_errors: write error not predicted");
      host.alloc_frame(f1);
      model.add_error(f1 + 2048, f1 + 2080, 1);
      env.mem.add_error(f1 + 2048, f1 + 2080, 1, -1, error_resp);
      host.submit(sqs[1], host.make_sqe(8'h02, 1, f1, 0, 7, 0, 7), bad, '{f1});
      bad.forced_status = 32'h0281;
      host.alloc_frame(f1);
      host.alloc_frame(f2);
      model.add_error(f1 + 4064, f1 + 4096, 0);
      env.mem.add_error(f1 + 4064, f1 + 4096, 0, -1, error_resp);
      host.fill_random(f1 + 3072, f2, 3072, 4096);
      host.submit(sqs[0], host.make_sqe(8'h01, 1, f1 + 3072, f2, 8, 0, 7), bad, '{f1, f2});
      bad.forced_status = 32'h0286;
    end
    for (int n = 0; n < 8; n++) host.rw(sqs[n % 2], n % 2, 4096, 0, c);
    host.final_check();
  endtask

  static task cq_full();
    mbo_ref_sq sqs[$];
    mbo_ref_sq s1;
    mbo_ref_sq s2;
    mbo_ref_sq s3;
    mbo_ref_cq cq1;
    mbo_ref_cmd parked[$];
    int g1;
    int unsigned k = 0;
    setup(env);
    host.create_cq(1, 8);
    host.create_sq(1, 32, 1, 0, s1);
    host.create_sq(2, 32, 1, 0, s2);
    host.create_pair(3, 32, 32, s3);
    g1 = model.gq(host.fn, 1);
    cq1 = model.cqs[g1];
    host.set_consuming(g1, 0);
    host.db_pct = 100;
    for (int n = 0; n < 10; n++) begin
      mbo_ref_cmd c;
      flush(s1, c);
      flush(s2, c);
    end
    for (int n = 0; n < 20; n++) begin
      mbo_ref_cmd c;
      host.rw(s3, n % 2, 4096, 0, c);
    end
    while (sb.arrivals[g1].size() < 20) @(posedge env.vif.clk);
    foreach (model.history[i])
      if (model.history[i].sqid == 3 && !model.history[i].consumed) begin
        while (!model.history[i].consumed) @(posedge env.vif.clk);
      end
    repeat (500) @(posedge env.vif.clk);
    env.note($sformatf("tests: CQ 1 holds %0d CQEs with 20 completions requested", cq1.posted));
    expect_true(cq1.posted == 7, $sformatf("cq_full: %0d CQEs in a CQ of 8 entries", cq1.posted));
    host.start_consumer(cq1);
    host.wait_done();

    // Posts after the ring filled follow the order of arrival
    foreach (sb.arrivals[g1][i]) begin
      bit early = 0;
      for (int j = 0; j < 7; j++) if (cq1.post_order[j] == sb.arrivals[g1][i]) early = 1;
      if (!early) parked.push_back(sb.arrivals[g1][i]);
    end
    for (int j = 7; j < cq1.post_order.size(); j++) begin
      if (k < parked.size() && cq1.post_order[j] != parked[k])
        env.fail($sformatf("cq_full: CQE %0d is %s, expected %s", j, cq1.post_order[j].name(),
                           parked[k].name()));
      k++;
    end
    host.final_check();
  endtask

  static task msix_mask();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    bit [31:0] value;
    int base_count;
    setup(env);
    sb.strict_msix = 0;
    pairs(3, 8, 8, sqs);

    // Table entry mask
    sb.msix_hold(host.fn, 1, 1);
    host.reg_write(14'h201C, 1);
    masked_case(sqs[0], 1, "table mask");
    host.reg_write(14'h201C, 0);
    sb.msix_hold(host.fn, 1, 0);
    unmasked_after(1, "table mask");

    // Function mask
    sb.msix_hold_fn(host.fn, 1);
    env.msix_fn_mask[host.fn] = 1;
    repeat (10) @(posedge env.vif.clk);
    masked_case(sqs[1], 2, "function mask");
    env.msix_fn_mask[host.fn] = 0;
    sb.msix_hold_fn(host.fn, 0);
    unmasked_after(2, "function mask");

    // INTMS and INTMC
    sb.msix_hold(host.fn, 3, 1);
    host.reg_write(14'h0C, 32'h8);
    host.reg_read(14'h0C, value);
    expect_true(value[3], $sformatf("msix_mask: INTMS reads %h", value));
    masked_case(sqs[2], 3, "INTMS");
    host.reg_write(14'h10, 32'h8);
    sb.msix_hold(host.fn, 3, 0);
    host.reg_read(14'h10, value);
    expect_true(!value[3], $sformatf("msix_mask: INTMC reads %h", value));
    unmasked_after(3, "INTMS");

    // Unmasked traffic on every vector
    base_count = sb.messages(model.gq(host.fn, 1));
    for (int n = 0; n < 6; n++) host.rw(sqs[n % 3], n % 2, 4096, 0, c);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.wait_done();
    sb.strict_msix = 1;
    host.settle();

    // Allow one message for both CQEs when the second is acknowledged while the first is pending
    expect_true(sb.messages(model.gq(host.fn, 1)) - base_count inside {[1:2]},
                $sformatf("msix_mask: vector 1 sent %0d messages for 2 CQEs",
                          sb.messages(model.gq(host.fn, 1)) - base_count));
    host.final_check();
  endtask

  static int masked_count;

  static task masked_case(mbo_ref_sq sq, int vector, string what);
    mbo_ref_cmd c;
    bit [31:0] pba;
    int acked_before = sb.acked(model.gq(host.fn, vector));
    int waited = 0;
    masked_count = sb.messages(model.gq(host.fn, vector));
    flush(sq, c);
    host.ring(sq);
    host.wait_done();
    while (sb.acked(model.gq(host.fn, vector)) == acked_before && waited < 5000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(waited < 5000, $sformatf("msix_mask: CQE of vector %0d never acknowledged", vector));
    repeat (300) @(posedge env.vif.clk);
    expect_true(sb.messages(model.gq(host.fn, vector)) == masked_count,
                $sformatf("msix_mask: vector %0d sent a message while masked by %s", vector,
                          what));
    host.reg_read(14'h3000, pba);
    expect_true(pba[vector], $sformatf("msix_mask: PBA %h without bit %0d under %s", pba, vector,
                                       what));
  endtask

  static task unmasked_after(int vector, string what);
    bit [31:0] pba;
    int waited = 0;
    while (sb.messages(model.gq(host.fn, vector)) == masked_count && waited < 2000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(waited < 2000, $sformatf("msix_mask: no message for vector %0d after clearing %s",
                                         vector, what));
    host.reg_read(14'h3000, pba);
    expect_true(!pba[vector], $sformatf("msix_mask: PBA %h keeps bit %0d after clearing %s", pba,
                                        vector, what));
    env.note($sformatf("tests: vector %0d pending message sent after clearing %s", vector, what));
  endtask

  static task bme_clear();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    int waited = 0;
    bit failed = 0;
    setup(env);
    pairs(2, 8, 8, sqs);
    for (int n = 0; n < 4; n++) host.rw(sqs[n % 2], n % 2, 4096, 0, c);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.wait_done();

    // Blocked fetch completes inside the block with an error
    host.settle();
    env.bus_master_en[host.fn] = 0;
    repeat (10) @(posedge env.vif.clk);
    void'(model.expect_record(ERR_BME_BLOCKED, host.fn, -1, -1, 1, 64));
    void'(model.expect_record(ERR_FETCH_READ, host.fn, 1));
    flush(sqs[0], c);
    flush(sqs[0], c);
    host.ring(sqs[0]);
    while (!failed && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
      foreach (env.fw.err_log[i])
        if (env.fw.err_log[i].code == ERR_FETCH_READ && env.fw.err_log[i].qid == 1) failed = 1;
    end
    expect_true(failed, "bme_clear: no ERR_FETCH_READ for the blocked fetch");
    sqs[0].failed = 1;
    repeat (500) @(posedge env.vif.clk);
    env.note("tests: blocked fetch reported");

    env.bus_master_en[host.fn] = 1;
    repeat (10) @(posedge env.vif.clk);
    for (int n = 0; n < 4; n++) host.rw(sqs[1], n % 2, 4096, 0, c);
    host.ring(sqs[1]);
    host.final_check();
  endtask

  static function int find_record(bit [7:0] code, int fn, int from);
    for (int i = from; i < env.fw.err_log.size(); i++)
      if (env.fw.err_log[i].code == code && int'(env.fw.err_log[i].fn) == fn) return i;
    return -1;
  endfunction

  static task shutdown_idle();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    mbo_fwc_req_t req = '0;
    mbo_fwc_rsp_t rsp;
    bit [31:0] value;
    int request;
    int acked_at;
    int polls = 0;
    setup(env);
    pairs(1, 8, 8, sqs);
    for (int n = 0; n < 4; n++) host.rw(sqs[0], n % 2, 4096, 0, c);
    host.ring(sqs[0]);
    host.wait_done();

    // Hold the acknowledgement back to see SHST 1
    env.fw.shutdown_ack = 0;
    void'(model.expect_record(EVT_SHUTDOWN_REQ, host.fn));
    void'(model.expect_record(EVT_SHUTDOWN_DONE, host.fn));
    host.reg_write(14'h14, {8'd0, 4'd4, 4'd6, 2'd1, 3'd0, 4'd0, 3'd0, 3'd0, 1'b1});
    for (int waited = 0; waited < 5000; waited += 16) begin
      if (find_record(EVT_SHUTDOWN_REQ, host.fn, 0) >= 0) break;
      repeat (16) @(posedge env.vif.clk);
    end
    request = find_record(EVT_SHUTDOWN_REQ, host.fn, 0);
    expect_true(request >= 0, "shutdown_idle: no EVT_SHUTDOWN_REQ after SHN");
    if (request >= 0) begin
      value = env.fw.err_log[request].info;
      expect_true(value[1:0] == 2'd1, $sformatf("shutdown_idle: EVT_SHUTDOWN_REQ info %h", value));
    end
    for (int n = 0; n < 8; n++) begin
      host.reg_read(14'h1C, value);
      expect_true(value[3:2] == 2'd1,
                  $sformatf("shutdown_idle: SHST %0d before the acknowledgement", value[3:2]));
      repeat (100) @(posedge env.vif.clk);
    end
    expect_true(find_record(EVT_SHUTDOWN_DONE, host.fn, 0) < 0,
                "shutdown_idle: EVT_SHUTDOWN_DONE before the acknowledgement");
    env.note("tests: SHST 1 held until the acknowledgement");

    // Acknowledge and wait for SHST 2
    acked_at = env.fw.err_log.size();
    req.op = FWC_SHUTDOWN_ACK;
    req.fn = FN_W'(host.fn);
    env.fw.fwc(req, rsp);
    expect_true(rsp.status == FWS_OK,
                $sformatf("shutdown_idle: FWC_SHUTDOWN_ACK answered %0d", rsp.status));
    env.fw.shutdown_ack = 1;
    do begin
      host.reg_read(14'h1C, value);
      polls++;
    end while (value[3:2] != 2'd2 && polls < 1000);
    expect_true(value[3:2] == 2'd2, $sformatf("shutdown_idle: CSTS %h", value));
    repeat (100) @(posedge env.vif.clk);
    expect_true(find_record(EVT_SHUTDOWN_DONE, host.fn, acked_at) >= 0,
                "shutdown_idle: no EVT_SHUTDOWN_DONE after the acknowledgement");
    env.note($sformatf("tests: shutdown complete %0d polls after the acknowledgement", polls));
    host.final_check();
  endtask

  static task enable_fail();
    bit [31:0] value;
    int polls = 0;
    env.note("tests: enable with MPS 5");
    model = new;
    sb = new(env, model);
    host = new(env, model, sb);
    fork
      sb.run();
      host.monitor();
    join_none
    host.load_tables();
    host.reg_write(14'h24, {4'd0, 12'd7, 4'd0, 12'd7});
    void'(model.expect_record(EVT_ENABLE_FAILED, host.fn));
    host.reg_write(14'h14, {8'd0, 4'd4, 4'd6, 2'd0, 3'd0, 4'd5, 3'd0, 3'd0, 1'b1});
    do begin
      host.reg_read(14'h1C, value);
      polls++;
    end while (!value[1] && polls < 500);
    expect_true(value[1] && !value[0], $sformatf("enable_fail: CSTS %h after MPS 5", value));
    void'(model.expect_record(EVT_DISABLED, host.fn, -1, -1, 0, 1));
    host.reg_write(14'h14, 0);
    polls = 0;
    do begin
      host.reg_read(14'h1C, value);
      polls++;
    end while (value[1:0] != 0 && polls < 500);
    expect_true(value[1:0] == 0, $sformatf("enable_fail: CSTS %h after clearing EN", value));

    // A correct enable still works
    begin
      mbo_ref_sq sq;
      mbo_ref_cmd c;
      host.enable(0);
      host.make_frames(64);
      host.create_pair(1, 8, 8, sq);
      for (int n = 0; n < 4; n++) host.rw(sq, n % 2, 4096, 0, c);
      host.ring(sq);
    end
    host.final_check();
  endtask

  // Test dispatch
  static task run(string name, mbo_env e);
    env = e;
    env.note($sformatf("tests: %s", name));
    case (name)
      "first_release_rw": first_release_rw(0);
      "first_release_rw_64k": first_release_rw(4);
      "prp2_page": prp2_page();
      "dword_offsets": dword_offsets();
      "db_merge": db_merge();
      "db_overrun": db_overrun();
      "db_deleted": db_deleted();
      "db_drain_race": db_drain_race();
      "fetch_wrap_4k": fetch_wrap_4k();
      "fetch_error": fetch_error();
      "fetch_error_decerr": begin
        error_resp = RESP_DECERR;
        fetch_error();
      end
      "parser_checks": parser_checks();
      "err_burst_slow_fw": err_burst_slow_fw();
      "all_tags": all_tags();
      "admin_data": admin_data();
      "d2h_interleave": d2h_interleave();
      "cpl_after_last_beat": cpl_after_last_beat();
      "data_errors": data_errors();
      "data_errors_decerr": begin
        error_resp = RESP_DECERR;
        data_errors();
      end
      "cq_full": cq_full();
      "msix_mask": msix_mask();
      "msix_merge_mask", "msix_merge_threshold": mbo_tests_msix::run(name, env);
      "bme_clear": bme_clear();
      "shutdown_idle": shutdown_idle();
      "enable_fail": enable_fail();
      "regs_reset": mbo_tests_more::regs_reset();
      "bar_access_errors": mbo_tests_more::bar_access_errors();
      "fwc_create_errors": mbo_tests_more::fwc_create_errors();
      "d2h_bad_data": mbo_tests_more::d2h_bad_data();
      "cpl_bad_tag": mbo_tests_more::cpl_bad_tag();
      "cqe_msix_write_errors": mbo_tests_more::cqe_msix_write_errors();
      "cqe_msix_write_errors_decerr": begin
        error_resp = RESP_DECERR;
        mbo_tests_more::cqe_msix_write_errors();
      end
      "rr_fairness": mbo_tests_more::rr_fairness();
      "list_write_bw", "list_write_bw_group1", "list_read_bw", "list_read_bw_offset",
          "list_read_bw_interleave", "list_last_slot", "list_read_errors_h2d",
          "list_read_errors_d2h", "list_bad_entry", "list_line_errors", "list_error_order",
          "list_report_held", "list_offsets_4k",
          "list_offsets_8k", "list_offsets_16k", "list_offsets_64k", "list_sizes",
          "list_stale_prefetch", "early_cpl_cut", "early_cpl_cut_pages":
      mbo_tests_list::run(name);
      "arb_wrr_shares", "arb_urgent", "arb_burst", "arb_rr_bound", "fetch_batch", "perf_rand_read",
          "arb_set_traffic", "parse_admin_fair",
      "fn_first_release", "fn_regs", "fn_shares", "fn_shares_burst", "fn_limit", "fn_aer_tags",
          "coal_threshold", "coal_time", "coal_cd_admin", "coal_mask", "coal_load":
      mbo_tests_ctrl::run(name, env);
      "disable_traffic", "reset_traffic", "disable_fetch_race", "disable_list_leak",
          "shutdown_normal", "shutdown_abrupt", "shutdown_aer", "park_race", "delete_outstanding",
          "disable_err_tag", "err_overflow", "nssr", "fetched_before_reset", "flr_traffic", "disable_held_stream":
      mbo_tests_reset::run(name, env);
      "knobs": mbo_tests_knobs::run(name, env);
      "cover_pages_8k", "cover_pages_16k", "cover_pages_32k", "cover_pages_64k",
          "cover_chain_errors", "cover_big_queues", "cover_msix_off", "cover_event_stopped",
          "cover_fn_all", "cover_fn_states":
      mbo_tests_cover::run(name, env);
      "disable_inflight", "disable_list_inflight", "cpl_drain_tail", "cq_full_isolation",
          "cq_full_isolation_fn", "err_fifo_full", "list_group1_stall",
          "list_write_bw_interleave":
      mbo_tests_load::run(name, env);
      "bme_clear_queued", "class_cmd_held", "class_mbx_held", "class_list_slots",
          "d2h_interleave_32_tags", "fn_limit_lowered", "delete_sq_doorbell_race":
      mbo_tests_repair_b::run(name, env);
      "early_cpl_held_release", "disable_held_list_release", "cpl_sq_deleted", "cpl_cq_recreated",
          "delete_sq_claims_in_flight", "early_cpl_stop_bound":
      mbo_tests_repair_a::run(name, env);
      "early_cpl_stop_ar_held", "aw_after_w": mbo_tests_hold::run(name, env);
      "class_list_mbx_held", "class_list_cmd_held", "disable_list_behind_fn",
          "delete_sq_after_disable":
      mbo_tests_held_list::run(name, env);
      "class_fetch_io_held", "class_fetch_list_wait", "class_list_admin_list":
      mbo_tests_class::run(name, env);
      "early_cpl_stop_ar_long", "early_cpl_stop_ar_serial", "aw_only_with_w", "d2h_interleave_32_tags_slow_b":
      mbo_tests_stop::run(name, env);
      "parse_mbx_disable", "parse_flr_held", "parse_mixed_disable":
      mbo_tests_parse_held::run(name, env);
      "fetch_admin_io_held": mbo_tests_fetch_held::run(name, env);
      "data_record_held": mbo_tests_datarec::run(name, env);
      "disable_queued_write", "excess_before_cpl": mbo_tests_late_write::run(name, env);
      "fetch_io_outstanding": mbo_tests_fetch32::run(name, env);
      "sriov_admin_wait", "sriov_admin_wait_flood", "sriov_admin_held_io":
        mbo_tests_admin_wait::run(name, env);
      "aw_wait_for_w", "d2h_many_tags_rate": mbo_tests_write_port::run(name, env);
      "d2h_evict_stress": mbo_tests_evict::run(name, env);
      default: env.fail($sformatf("unknown test %s", name));
    endcase
    env.note($sformatf("tests: %s done", name));
  endtask
endclass
