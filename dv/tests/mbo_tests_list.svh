// PRP list, bandwidth and early completion tests

class mbo_bw_meter extends mbo_mem_observer;
  mbo_env env;
  mbo_scoreboard sb;

  // Reads in flight at the host port
  int data_reads_out;
  mbo_ref_cmd list_fifo[64][$];
  int list_out[mbo_ref_cmd];

  // H2D progress of each command
  int unsigned h2d_beats_of[mbo_ref_cmd];
  bit first_page_done[mbo_ref_cmd];
  bit any_first_page;

  // Beat cycles and stall counts
  longint unsigned h2d_cycles[$];
  longint unsigned w_cycles[$];
  longint unsigned data_cycles;
  longint unsigned stall_cycles;

  function new(mbo_env env, mbo_scoreboard sb);
    this.env = env;
    this.sb = sb;
  endfunction

  virtual function void access(mbo_mem_access a);
    mbo_ref_cmd c;
    if (a.is_write) return;
    if (int'(a.id) < ID_RD_NUM) begin
      data_reads_out++;
    end else if (int'(a.id) >= ID_WALK_BASE) begin
      c = sb.list_owner.exists(a.addr) ? sb.list_owner[a.addr] : null;
      list_fifo[a.id].push_back(c);
      if (c != null) list_out[c] = list_out.exists(c) ? list_out[c] + 1 : 1;
    end
  endfunction

  virtual function void read_done(mbo_mem_access a);
    if (int'(a.id) < ID_RD_NUM) begin
      data_reads_out--;
    end else if (int'(a.id) >= ID_WALK_BASE && list_fifo[a.id].size() != 0) begin
      mbo_ref_cmd c = list_fifo[a.id].pop_front();
      if (c != null && list_out.exists(c)) begin
        list_out[c]--;
        if (list_out[c] <= 0) list_out.delete(c);
      end
    end
  endfunction

  // A list-entry stall is a cycle after a command's first page in which a list read of that
  // command is outstanding, no data read is, and the H2D stream moves nothing.
  function bit list_waiting();
    foreach (list_out[c]) if (list_out[c] > 0 && first_page_done.exists(c)) return 1;
    return 0;
  endfunction

  task run();
    forever begin
      bit h2d_fire;
      mbo_wait::cycle();
      #(TB_SAMPLE_PS - 10);
      if (env.vif.rst_n !== 1'b1) continue;
      h2d_fire = env.vif.h2d_tvalid && env.vif.h2d_tready;
      if (env.vif.m_axi_wvalid && env.vif.m_axi_wready) w_cycles.push_back(env.cycle);
      if (h2d_fire) begin
        int tag = int'(env.vif.h2d_tid);
        h2d_cycles.push_back(env.cycle);
        if (any_first_page) data_cycles++;
        if (sb.tag_owner.exists(tag)) begin
          mbo_ref_cmd c = sb.tag_owner[tag];
          h2d_beats_of[c] = h2d_beats_of.exists(c) ? h2d_beats_of[c] + 1 : 1;
          if (32 * h2d_beats_of[c] >= c.first_bytes) begin
            first_page_done[c] = 1;
            any_first_page = 1;
          end
        end
      end
      if (!h2d_fire && data_reads_out == 0 && list_waiting()) stall_cycles++;
    end
  endtask

  // Busy share between the beats at 5 % and 95 % of the run, the steady state
  function real busy(ref longint unsigned cycles[$]);
    int unsigned lo;
    int unsigned hi;
    if (cycles.size() < 100) return 0.0;
    lo = cycles.size() / 20;
    hi = cycles.size() - 1 - cycles.size() / 20;
    return real'(hi - lo) / real'(cycles[hi] - cycles[lo]);
  endfunction
endclass

// 128 KiB list read that replaces a reaped one until the refill stops
class mbo_list_refill extends mbo_refill;
  int unsigned offset;

  function new(int unsigned offset);
    this.offset = offset;
  endfunction

  virtual task submit_one(mbo_host_driver host, mbo_ref_sq sq);
    mbo_ref_cmd c;
    if (stop) return;
    mbo_tests_list::list_cmd(sq, 0, 128 * 1024, offset, 0, '{}, mbo_tests_list::FAULT_NONE,
                             mbo_tests_list::AT_FIRST, RESP_OKAY, c);
    submitted++;
  endtask
endclass

// Completion requests, list records and CQEs of watched list commands, by cycle
class mbo_report_probe;
  mbo_env env;
  mbo_ref_cmd watched[$];
  bit [63:0] cpl_cycle[mbo_ref_cmd];
  bit [63:0] record_cycle[mbo_ref_cmd];
  bit [63:0] cqe_cycle[mbo_ref_cmd];
  bit stopped;

  function new(mbo_env env);
    this.env = env;
  endfunction

  // Find the oldest dispatched command on a tag that has not yet shown the event
  function mbo_ref_cmd on_tag(int tag, ref bit [63:0] seen[mbo_ref_cmd]);
    foreach (watched[i])
      if (watched[i].dispatches != 0 && watched[i].tag == tag && !seen.exists(watched[i]))
        return watched[i];
    return null;
  endfunction

  // Count the commands whose completion request was taken before their list record
  function int unsigned early_completions();
    int unsigned count = 0;
    foreach (watched[i]) begin
      mbo_ref_cmd c = watched[i];
      if (cpl_cycle.exists(c) && (!record_cycle.exists(c) || record_cycle[c] > cpl_cycle[c]))
        count++;
    end
    return count;
  endfunction

  function bit all_completed();
    foreach (watched[i]) if (!cpl_cycle.exists(watched[i])) return 0;
    return 1;
  endfunction

  task run();
    forever begin
      mbo_ref_cmd c;
      mbo_wait::cycle();
      #(TB_SAMPLE_PS);
      if (stopped) return;
      if (env.vif.rst_n !== 1'b1) continue;

      // Record completion requests and list records of watched tags
      if (env.vif.cpl_req_valid && env.vif.cpl_req_ready) begin
        c = on_tag(int'(env.vif.cpl_req.tag), cpl_cycle);
        if (c != null) cpl_cycle[c] = env.cycle;
      end
      if (env.vif.err_valid && env.vif.err_ready && env.vif.err_record.tag_valid &&
          (env.vif.err_record.code == ERR_LIST_READ || env.vif.err_record.code == ERR_LIST_ENTRY))
      begin
        c = on_tag(int'(env.vif.err_record.tag), record_cycle);
        if (c != null) record_cycle[c] = env.cycle;
      end

      // Record the first CQE of each watched command
      foreach (watched[i])
        if (watched[i].cqes != 0 && !cqe_cycle.exists(watched[i])) cqe_cycle[watched[i]] = env.cycle;
    end
  endtask
endclass

class mbo_tests_list extends mbo_tests;
  typedef enum int {
    FAULT_NONE,
    FAULT_READ,
    FAULT_ENTRY
  } fault_e;

  typedef enum int {
    AT_FIRST,
    AT_LATER,
    AT_CHAIN,
    AT_LAST
  } where_e;

  static mbo_bw_meter meter;

  // Checked start with page registration and the I/O pairs
  static task list_setup(int unsigned mps, int unsigned frames, int count, int unsigned sq_size,
                         int unsigned cq_size, output mbo_ref_sq sqs[$]);
    setup(env, mps, frames);
    env.mem.check_frames = 1;
    pairs(count, sq_size, cq_size, sqs);
  endtask

  static function mbo_ref_cmd plan_of(int unsigned length, longint unsigned prp1,
                                      longint unsigned prp2);
    mbo_ref_cmd scratch = new;
    scratch.length = length;
    scratch.prp1 = prp1;
    scratch.prp2 = prp2;
    scratch.page = model.page_size(host.fn);
    scratch.first_bytes = scratch.page - int'(prp1 % 64'(scratch.page));
    model.plan_prps(scratch, env.mem);
    return scratch;
  endfunction

  // Slot to break: the first one, one in a later group, the chain of the second list page
  // or else the first chain, or the last one
  static function int pick_slot(mbo_ref_cmd plan, where_e where);
    int chains[$];
    foreach (plan.slot_chain[k]) if (plan.slot_chain[k]) chains.push_back(k);
    case (where)
      AT_FIRST: return 0;
      AT_LATER: begin
        for (int k = int'(plan.first_group) + 10; k < plan.slot_addr.size(); k++)
          if (!plan.slot_chain[k]) return k;
        return plan.slot_addr.size() - 1;
      end
      AT_CHAIN: return chains.size() > 1 ? chains[1] : chains.size() != 0 ? chains[0] : 0;
      default: return plan.slot_addr.size() - 1;
    endcase
  endfunction

  // List transfer with one broken slot. A read error covers the whole 512-byte group of the
  // slot, so every read of that group fails whatever the walker's split, and the group's frame
  // is kept out of the pool.
  static task list_prps(int unsigned length, int unsigned offset, int list_offset,
                        int chain_offsets[$], fault_e fault, where_e where, bit [1:0] resp,
                        output longint unsigned prp1, output longint unsigned prp2,
                        ref longint unsigned frames[$]);
    mbo_ref_cmd plan;
    int slot;
    longint unsigned addr;
    host.build_prps(length, offset, list_offset, chain_offsets, prp1, prp2, frames);
    if (fault == FAULT_NONE) return;
    plan = plan_of(length, prp1, prp2);
    slot = pick_slot(plan, where);
    addr = plan.slot_addr[slot];
    if (fault == FAULT_READ) begin
      longint unsigned block = addr & ~64'h1FF;
      longint unsigned frame = addr & ~(64'(plan.page) - 1);
      model.add_error(block, block + 512, 0);
      env.mem.add_error(block, block + 512, 0, -1, resp);
      for (int i = frames.size() - 1; i >= 0; i--) if (frames[i] == frame) frames.delete(i);
    end else begin
      if (plan.slot_chain[slot]) slot--;
      addr = plan.slot_addr[slot];
      env.mem.write64(addr, env.mem.read64(addr) + 64'h200);
    end
    env.note($sformatf("tests: %s on list slot %0d of %0d at %h", fault_name(fault, resp), slot,
                       plan.slot_addr.size(), addr));
  endtask

  static function string fault_name(fault_e fault, bit [1:0] resp);
    if (fault == FAULT_ENTRY) return "bad entry";
    if (resp == RESP_DECERR) return "DECERR";
    return "SLVERR";
  endfunction

  static task list_cmd(mbo_ref_sq sq, bit write, int unsigned length, int unsigned offset,
                       int list_offset, int chain_offsets[$], fault_e fault, where_e where,
                       bit [1:0] resp, output mbo_ref_cmd c);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    bit [31:0] nsid = length % 4096 == 0 && $urandom_range(0, 1) != 0 ? 2 : 1;
    int unsigned blocks = nsid == 2 ? length / 4096 : length / 512;
    list_prps(length, offset, list_offset, chain_offsets, fault, where, resp, prp1, prp2, frames);
    host.submit(sq, host.make_sqe(write ? 8'h01 : 8'h02, nsid, prp1, prp2, $urandom, 0,
                                  32'(blocks - 1)), c, frames);
    expect_true(fault == FAULT_NONE || c.list_code == (fault == FAULT_READ ? ERR_LIST_READ :
                                                       ERR_LIST_ENTRY),
                $sformatf("%s: list fault not predicted", c.name()));
  endtask

  static task admin_list_cmd(bit write, int unsigned length, int unsigned offset,
                             int list_offset, fault_e fault, where_e where,
                             output mbo_ref_cmd c);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    list_prps(length, offset, list_offset, '{}, fault, where, RESP_SLVERR, prp1, prp2, frames);
    host.admin(host.make_sqe(write ? 8'hC1 : 8'hC2, 0, prp1, prp2, 32'(length / 4 - 1), 0,
                             $urandom), 0, 0, c, frames, 0);
  endtask

  static function void report_list(string what);
    int unsigned pre_release = 0;
    int unsigned post_release = 0;
    foreach (model.history[i]) begin
      if (model.history[i].list_outcome == 1) pre_release++;
      if (model.history[i].list_outcome == 2) post_release++;
    end
    env.note($sformatf("tests: %s: %0d list reads (%0d bytes), %0d list errors before release, %0d after",
                       what, sb.list_reads, sb.list_read_bytes, pre_release, post_release));
  endfunction

  // 2 MiB writes through chained lists at 4 KiB pages
  static task list_write_bw(int list_offset, int unsigned count);
    mbo_ref_sq sqs[$];
    real h2d_busy;
    real stall_pct;
    list_setup(0, 4 * 520, 2, 8, 8, sqs);
    env.mem.latency = 460;
    env.be.min_service = 20;
    env.be.max_service = 20;
    host.db_per_cmd = 1;
    meter = new(env, sb);
    env.mem.add_observer(meter);
    fork
      meter.run();
    join_none
    env.note($sformatf("tests: host latency %0d cycles, back end service %0d cycles, list at offset %0d, chains at 2048",
                       env.mem.latency, env.be.min_service, list_offset));
    for (int unsigned n = 0; n < count; n++) begin
      mbo_ref_cmd c;
      list_cmd(sqs[n % 2], 1, 2 * 1024 * 1024, 0, list_offset, '{2048}, FAULT_NONE, AT_FIRST,
               RESP_OKAY, c);
      env.note($sformatf("tests: write %0d of %0d submitted, %0d list slots, first group %0d", n + 1,
                         count, c.slot_addr.size(), c.first_group));
    end
    host.wait_done();
    h2d_busy = meter.busy(meter.h2d_cycles);
    stall_pct = meter.data_cycles == 0 ? 100.0 :
        100.0 * real'(meter.stall_cycles) / real'(meter.data_cycles);
    env.note($sformatf("tests: H2D busy %0.1f %% over %0d beats (target 88 %%), list-entry stalls %0d in %0d data cycles, %0.2f %% (target under 1 %%)",
                       100.0 * h2d_busy, meter.h2d_cycles.size(), meter.stall_cycles,
                       meter.data_cycles, stall_pct));
    report_list("list_write_bw");
    expect_true(h2d_busy >= 0.88, $sformatf("list_write_bw: H2D busy %0.1f %%", 100.0 * h2d_busy));
    expect_true(stall_pct < 1.0, $sformatf("list_write_bw: list-entry stalls %0.2f %%", stall_pct));
    host.final_check();
  endtask

  // 128 KiB reads on 8 queues, each kept at 32 outstanding commands through the window
  static task list_read_bw(int unsigned offset, bit interleave);
    mbo_ref_sq sqs[$];
    real w_busy;
    real window_busy;
    string packets = "";
    int unsigned chunks = 0;
    int unsigned depth = 32;
    int unsigned warm = 8;
    int unsigned window_cmds = 64;
    int unsigned commands = 0;
    int unsigned consumed_at;
    bit [63:0] window_start;
    bit [63:0] window_end;
    longint unsigned window_beats = 0;
    mbo_list_refill refill = new(offset);
    list_setup(0, 8 * depth * 34 + 64, 8, 2 * depth, 64, sqs);
    env.mem.latency = 460;
    env.be.min_service = 20;
    env.be.max_service = 200;
    env.be.max_packet_beats = interleave ? 4 : 16;
    env.d2h_port.interleave = interleave;
    host.db_per_cmd = 1;
    meter = new(env, sb);
    env.mem.add_observer(meter);
    fork
      meter.run();
    join_none
    if (interleave) packets = " interleaved across tags";
    env.note($sformatf("tests: host latency %0d cycles, back end service %0d to %0d cycles, D2H packets up to %0d beats%s, PRP1 offset %0d, %0d reads outstanding per SQ",
                       env.mem.latency, env.be.min_service, env.be.max_service,
                       env.be.max_packet_beats, packets, offset, depth));

    // Keep every SQ at 32 outstanding reads, each replaced in the step that reaps its CQE
    host.keep_depth(sqs, depth, refill);

    // Open the window once the first reads have completed, close it after 64 more
    consumed_at = host.consumed;
    while (host.consumed < consumed_at + warm) @(posedge env.vif.clk);
    window_start = env.cycle;
    sample_depth(sqs);
    env.note($sformatf("tests: window opens after %0d completions", warm));
    while (host.consumed < consumed_at + warm + window_cmds) @(posedge env.vif.clk);
    window_end = env.cycle;
    check_depth("list_read_bw", sqs, depth);
    host.stop_depth(refill);
    commands = refill.submitted;
    env.note($sformatf("tests: window closed after %0d completions in %0d cycles, %0d reads submitted",
                       window_cmds, window_end - window_start, commands));
    host.wait_done(depth * 8 * 4096 * 2);

    // Busy share inside the window and over the run between the beats at 5 % and 95 %
    foreach (meter.w_cycles[i])
      if (meter.w_cycles[i] >= window_start && meter.w_cycles[i] < window_end) window_beats++;
    window_busy = real'(window_beats) / real'(window_end - window_start);

    // 512-byte host chunks the bytes of one command cover
    for (longint unsigned a = 64'(offset) & ~64'h1FF; a < 64'(offset) + 64'(128 * 1024); a += 512)
      chunks++;
    w_busy = meter.busy(meter.w_cycles);
    env.note($sformatf("tests: host W busy %0.1f %% in the window (%0d beats in %0d cycles, target 90 %%), %0.1f %% over %0d beats of the run",
                       100.0 * window_busy, window_beats, window_end - window_start,
                       100.0 * w_busy, meter.w_cycles.size()));
    env.note($sformatf("tests: %0.2f data writes per command (%0d chunks), %0d full bursts",
                       real'(sb.data_writes) / real'(commands), chunks, sb.full_bursts));
    report_list("list_read_bw");
    expect_true(window_busy >= 0.90, $sformatf("list_read_bw: host W busy %0.1f %% in the window",
                                                100.0 * window_busy));
    expect_true(w_busy >= 0.90, $sformatf("list_read_bw: host W busy %0.1f %%", 100.0 * w_busy));
    if (!interleave)
      expect_true(sb.data_writes <= longint'(commands) * longint'(chunks) * 101 / 100,
                  $sformatf("list_read_bw: %0d data writes for %0d commands of %0d chunks",
                            sb.data_writes, commands, chunks));
    host.final_check();
  endtask

  // Last slot of a list page holds data when the transfer ends there
  static task list_last_slot();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    list_setup(0, 1300, 2, 16, 16, sqs);
    backpressure(10);
    for (int write = 0; write < 2; write++) begin
      list_cmd(sqs[write], write != 0, 11 * 4096, 0, 4096 - 80, '{}, FAULT_NONE, AT_FIRST,
               RESP_OKAY, c);
      expect_true(c.slot_addr.size() == 10 && !c.slot_chain[9] && c.slot_addr[9] % 4096 == 4088,
                  "list_last_slot: single list page not ending in data");
      list_cmd(sqs[write], write != 0, 24 * 4096 - 512, 512, 4096 - 64, '{4096 - 128},
               FAULT_NONE, AT_FIRST, RESP_OKAY, c);
      expect_true(c.slot_addr.size() == 24 && c.slot_chain[7] && !c.slot_chain[23],
                  "list_last_slot: chained list not ending in data");
      list_cmd(sqs[write], write != 0, 2 * 1024 * 1024, 4, 0, '{}, FAULT_NONE, AT_FIRST,
               RESP_OKAY, c);
      expect_true(c.slot_addr.size() == 512 && !c.slot_chain[511],
                  "list_last_slot: full list page not ending in data");
      env.note($sformatf("tests: %s lists ending on the last slot submitted", write != 0 ?
                         "write" : "read"));
    end
    host.final_check();
    report_list("list_last_slot");
  endtask

  // List read errors in the first group, a later group and a chain slot
  static task list_read_errors(bit write);
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    mbo_ref_cmd cmds[$];
    list_setup(0, 1200, 2, 16, 16, sqs);
    host.db_per_cmd = 1;
    list_cmd(sqs[0], write, 64 * 1024, 0, 0, '{}, FAULT_READ, AT_FIRST, RESP_SLVERR, c);
    cmds.push_back(c);
    list_cmd(sqs[1], write, 384 * 1024, 4 * $urandom_range(0, 1023), 0, '{}, FAULT_READ,
             AT_LATER, RESP_DECERR, c);
    cmds.push_back(c);
    list_cmd(sqs[0], write, 64 * 1024, 0, 4088, '{0}, FAULT_READ, AT_CHAIN, RESP_SLVERR, c);
    cmds.push_back(c);
    list_cmd(sqs[1], write, 640 * 1024, 0, 3072, '{4088, 0}, FAULT_READ, AT_CHAIN, RESP_DECERR,
             c);
    cmds.push_back(c);
    for (int n = 0; n < 6; n++) begin
      list_cmd(sqs[n % 2], write, 4096 * $urandom_range(3, 40), 4 * $urandom_range(0, 1023), -1,
               '{}, FAULT_NONE, AT_FIRST, RESP_OKAY, c);
      host.rw(sqs[n % 2], n % 2, 8192, 0, c);
    end
    begin
      mbo_ref_cmd admin_cmd;
      admin_list_cmd(write, 32 * 1024, 0, 0, FAULT_READ, AT_FIRST, admin_cmd);
      cmds.push_back(admin_cmd);
      admin_list_cmd(write, 384 * 1024, 0, 0, FAULT_READ, AT_LATER, admin_cmd);
      cmds.push_back(admin_cmd);
    end
    host.wait_done();
    foreach (cmds[i])
      env.note($sformatf("tests: %s failed at slot %0d, stream byte %0d, outcome %0d, status %h",
                         cmds[i].name(), cmds[i].list_fail_slot, cmds[i].list_fail_at,
                         cmds[i].list_outcome, model.expected_status(cmds[i])));
    host.final_check();
    report_list(write ? "list_read_errors_h2d" : "list_read_errors_d2h");
  endtask

  // List command with a read error on the 32-byte line of one slot only
  static task line_fault_cmd(mbo_ref_sq sq, bit write, int unsigned length, int list_offset,
                             int chain_offsets[$], int unsigned slot, output mbo_ref_cmd c);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned line;
    longint unsigned frame;
    mbo_ref_cmd plan;
    int unsigned line_slot;
    host.build_prps(length, 0, list_offset, chain_offsets, prp1, prp2, frames);
    plan = plan_of(length, prp1, prp2);
    line = plan.slot_addr[slot] & ~64'h1F;
    frame = line & ~(64'(plan.page) - 1);
    model.add_error(line, line + 32, 0);
    env.mem.add_error(line, line + 32, 0, -1, RESP_SLVERR);
    for (int i = frames.size() - 1; i >= 0; i--) if (frames[i] == frame) frames.delete(i);
    host.submit(sq, host.make_sqe(write ? 8'h01 : 8'h02, 1, prp1, prp2, $urandom, 0,
                                  32'(length / 512 - 1)), c, frames);

    // Keep the case only where the group's first entry lies ahead of the faulted line
    line_slot = slot;
    while (line_slot > 0 && plan.slot_addr[line_slot-1] == plan.slot_addr[line_slot] - 8 &&
           (plan.slot_addr[line_slot-1] & ~64'h1F) == line)
      line_slot--;
    expect_true(c.list_code == ERR_LIST_READ && c.list_fail_slot >= 0 &&
                c.list_fail_slot < int'(line_slot),
                $sformatf("%s: line fault on slot %0d predicted at slot %0d, code %h", c.name(),
                          slot, c.list_fail_slot, c.list_code));
    env.note($sformatf("tests: %s, SLVERR on the list line %h of slot %0d, group failed from slot %0d, stream byte %0d",
                       c.name(), line, slot, c.list_fail_slot, c.list_fail_at));
  endtask

  // Read errors on one 32-byte line inside a later group: mid group, in a group after a short
  // first group, and on the line of a chain slot
  static task list_line_errors();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    mbo_ref_cmd cmds[$];
    list_setup(0, 1600, 2, 16, 16, sqs);
    host.db_per_cmd = 1;
    for (int write = 0; write < 2; write++) begin
      line_fault_cmd(sqs[write], write != 0, 384 * 1024, 0, '{}, 72, c);
      cmds.push_back(c);
      line_fault_cmd(sqs[write], write != 0, 384 * 1024, 256, '{}, 50, c);
      cmds.push_back(c);
      line_fault_cmd(sqs[write], write != 0, 640 * 1024, 3072, '{0}, 127, c);
      cmds.push_back(c);
      host.rw(sqs[write], write, 8192, 0, c);
    end
    host.wait_done();
    foreach (cmds[i])
      env.note($sformatf("tests: %s outcome %0d, status %h", cmds[i].name(),
                         cmds[i].list_outcome, model.expected_status(cmds[i])));
    host.final_check();
    report_list("list_line_errors");
  endtask

  // List entries that are not page aligned, before and after release
  static task list_bad_entry();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    list_setup(0, 1200, 2, 16, 16, sqs);
    host.db_per_cmd = 1;
    for (int write = 0; write < 2; write++) begin
      list_cmd(sqs[write], write != 0, 32 * 1024, 0, 0, '{}, FAULT_ENTRY, AT_FIRST, RESP_OKAY, c);
      list_cmd(sqs[write], write != 0, 384 * 1024, 0, 0, '{}, FAULT_ENTRY, AT_LATER, RESP_OKAY,
               c);
      list_cmd(sqs[write], write != 0, 384 * 1024, 2048, 1024, '{}, FAULT_ENTRY, AT_LATER,
               RESP_OKAY, c);
      c.forced_status = 32'h0281;
      list_cmd(sqs[write], write != 0, 40 * 4096, 4, 2048, '{}, FAULT_ENTRY, AT_LAST, RESP_OKAY,
               c);
      host.rw(sqs[write], write, 8192, 0, c);
    end
    host.wait_done();
    host.final_check();
    report_list("list_bad_entry");
  endtask

  // Break a list with a read error on a 32-byte line range, its frame kept out of the pool
  static function void fail_lines(longint unsigned lo, longint unsigned hi, int unsigned page,
                                  ref longint unsigned frames[$]);
    longint unsigned frame = lo & ~(64'(page) - 1);
    model.add_error(lo, hi, 0);
    env.mem.add_error(lo, hi, 0, -1, RESP_SLVERR);
    for (int i = frames.size() - 1; i >= 0; i--) if (frames[i] == frame) frames.delete(i);
  endfunction

  // Check that the error of one code was found more than the slack before the other
  static function bit faults_apart(mbo_ref_cmd c, bit [7:0] first_code);
    mbo_ref_list_fault first = null;
    mbo_ref_list_fault later = null;
    foreach (c.list_faults[i]) begin
      if (c.list_faults[i].code == first_code && first == null) first = c.list_faults[i];
      if (c.list_faults[i].code != first_code && later == null) later = c.list_faults[i];
    end
    return first != null && later != null && first.done && later.seen &&
        first.last_cycle + 64'(sb.list_slack) < later.first_cycle;
  endfunction

  // Two list errors in one 2 MiB transfer, found in the opposite order to their slots. The list
  // starts 1,024 bytes into its page, so its chain pointer sits in slot 383, which the walker
  // reads as it enters the page, and group 4 (slots 256 to 319) is held 3,000 cycles.
  static task list_error_order();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd cmds[$];
    int unsigned page = 4096;
    int unsigned length = 2 * 1024 * 1024;
    list_setup(0, 2300, 2, 16, 16, sqs);
    host.db_per_cmd = 1;
    for (int write = 0; write < 2; write++) begin
      for (int order = 0; order < 2; order++) begin
        mbo_ref_cmd c;
        longint unsigned frames[$];
        longint unsigned prp1;
        longint unsigned prp2;
        longint unsigned chain;
        longint unsigned group4;
        host.build_prps(length, 0, 1024, '{0}, prp1, prp2, frames);
        chain = prp2 + 64'(8 * 383);
        group4 = prp2 + 64'(8 * 256);
        env.mem.add_delay(group4, group4 + 512, 3000);
        if (order == 0) begin
          // Chain pointer not qword aligned, then a read error on group 4
          env.mem.write64(chain, env.mem.read64(chain) | 64'h4);
          fail_lines(group4, group4 + 512, page, frames);
        end else begin
          // Read error on the chain line, then a data entry of group 4 not page aligned
          fail_lines(chain & ~64'h1F, (chain & ~64'h1F) + 32, page, frames);
          env.mem.write64(group4 + 64'(8 * 24), env.mem.read64(group4 + 64'(8 * 24)) + 64'h200);
        end
        host.submit(sqs[write], host.make_sqe(write != 0 ? 8'h01 : 8'h02, 1, prp1, prp2,
                                              $urandom, 0, 32'(length / 512 - 1)), c, frames);
        expect_true(c.list_faults.size() == 2 && c.list_fail_slot == (order == 0 ? 256 : 280) &&
                    c.list_fail_code == (order == 0 ? ERR_LIST_READ : ERR_LIST_ENTRY),
                    $sformatf("list_error_order: %s planned with faults%s", c.name(),
                              model.list_faults_text(c)));
        env.note($sformatf("tests: %s %s, faults%s", c.name(), order == 0 ?
                           "broken chain and read error on group 4" :
                           "read error on the chain line and bad entry in group 4",
                           model.list_faults_text(c)));
        cmds.push_back(c);
        host.rw(sqs[write], write, 8192, 0, c);
      end
    end
    host.wait_done(2000000);

    // Check that the stimulus kept the two finds apart
    foreach (cmds[i]) begin
      bit [7:0] first_code = i % 2 == 0 ? ERR_LIST_ENTRY : ERR_LIST_READ;
      env.note($sformatf("tests: %s record %h, outcome %0d, status %h, faults%s", cmds[i].name(),
                         cmds[i].list_code, cmds[i].list_outcome, model.expected_status(cmds[i]),
                         model.list_faults_text(cmds[i])));
      expect_true(faults_apart(cmds[i], first_code),
                  $sformatf("list_error_order: %s did not find error %h first", cmds[i].name(),
                            first_code));
    end
    host.final_check();
    report_list("list_error_order");
  endtask

  // List command of 96 pages whose fault lies in its second group, which host memory holds
  static task held_list_cmd(mbo_ref_sq sq, bit write, fault_e fault, bit [1:0] resp,
                            int unsigned hold, output mbo_ref_cmd c);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned block;
    mbo_ref_cmd plan;
    int unsigned length = 384 * 1024;
    list_prps(length, 0, 0, '{}, fault, AT_LATER, resp, prp1, prp2, frames);
    plan = plan_of(length, prp1, prp2);
    if (plan.list_fail_slot >= 0) begin
      block = plan.slot_addr[plan.list_fail_slot] & ~64'h1FF;
      env.mem.add_delay(block, block + 512, hold);
    end
    host.submit(sq, host.make_sqe(write ? 8'h01 : 8'h02, 1, prp1, prp2, $urandom, 0,
                                  32'(length / 512 - 1)), c, frames);
    expect_true(c.list_code == (fault == FAULT_READ ? ERR_LIST_READ : ERR_LIST_ENTRY) &&
                !c.list_before_release,
                $sformatf("list_report_held: %s planned with faults%s", c.name(),
                          model.list_faults_text(c)));
  endtask

  // List errors found after release while the error stream is full. The error port is held,
  // the list commands are released, and then failing commands fill the stream before the held
  // group with the fault returns. The back end completes at once, so each completion request
  // can reach the block while the walker still waits to send its record.
  static task list_report_held();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd cmds[$];
    mbo_report_probe probe;
    fault_e faults[2] = '{FAULT_READ, FAULT_ENTRY};
    int unsigned hold = 4000;
    int unsigned fillers = 96;
    int unsigned bad = 16;
    int unsigned waited = 0;
    int unsigned early;
    bit [31:0] first_count;
    bit [31:0] count;
    bit [63:0] released_at;
    list_setup(0, 1600, 3, 128, 128, sqs);
    host.db_per_cmd = 1;
    env.be.min_service = 1;
    env.be.max_service = 1;
    probe = new(env);
    fork
      probe.run();
    join_none

    // Hold the error port
    host.fwc_status(STAT_ERR_OVERFLOW, first_count);
    env.fw.err_gap_left = 1_000_000;
    env.note("tests: error port held");

    // Submit reads and writes with a read error or a bad entry in the held group
    for (int round = 0; round < 2; round++) begin
      for (int write = 0; write < 2; write++) begin
        foreach (faults[f]) begin
          mbo_ref_cmd c;
          held_list_cmd(sqs[write], write != 0, faults[f], round == 0 ? RESP_SLVERR : RESP_DECERR,
                        hold, c);
          cmds.push_back(c);
          probe.watched.push_back(c);
        end
      end
    end
    env.note($sformatf("tests: %0d list commands submitted, fault groups held %0d cycles",
                       cmds.size(), hold));

    // Wait for every list command to be released
    foreach (cmds[i]) begin
      while (cmds[i].dispatches == 0 && waited < 20000) begin
        @(posedge env.vif.clk);
        waited++;
      end
    end
    expect_true(waited < 20000, "list_report_held: list commands not released");
    env.note($sformatf("tests: list commands released after %0d cycles", waited));

    // Fill the error stream with failing commands, then offer tagless doorbell errors to it
    for (int unsigned n = 0; n < fillers; n++) begin
      mbo_ref_cmd c;
      host.submit(sqs[2], host.make_sqe(8'h05, 1, 0, 0, 0, 0, 0), c);
    end
    repeat (2000) @(posedge env.vif.clk);
    void'(model.expect_record(ERR_DB_RANGE, host.fn, -1, -1, 0, int'(bad)));
    for (int unsigned n = 0; n < bad; n++) host.post_reg(14'h1000 + 14'(8 * 200), 32'(n % 4));
    env.bar.wait_posted();
    env.note($sformatf("tests: %0d failing commands and %0d bad doorbells sent to the held stream",
                       fillers, bad));

    // Hold the port until every list command has its completion request taken
    waited = 0;
    while (!probe.all_completed() && waited < 40000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    released_at = env.cycle;
    env.fw.err_gap_left = 0;
    env.note($sformatf("tests: error port released after %0d more cycles", waited));
    host.wait_done();

    // Report each command and check that the stream filled and the window was reached
    foreach (cmds[i]) begin
      mbo_ref_cmd c = cmds[i];
      env.note($sformatf("tests: %s record %h, tag %0d, completion request %0d, record taken %0d, CQE %0d, status %h",
                         c.name(), c.list_code, c.tag,
                         probe.cpl_cycle.exists(c) ? longint'(probe.cpl_cycle[c]) : -1,
                         probe.record_cycle.exists(c) ? longint'(probe.record_cycle[c]) : -1,
                         probe.cqe_cycle.exists(c) ? longint'(probe.cqe_cycle[c]) : -1,
                         model.expected_status(c)));
    end
    host.fwc_status(STAT_ERR_OVERFLOW, count);
    early = probe.early_completions();
    env.note($sformatf("tests: overflow count %0d to %0d, %0d of %0d list commands had their completion request taken before their list record (port released at cycle %0d)",
                       first_count, count, early, cmds.size(), released_at));
    expect_true(count > first_count,
                "list_report_held: no tagless record dropped, so the error stream never filled");
    expect_true(early >= 1,
                "list_report_held: no completion request arrived ahead of its list record");
    probe.stopped = 1;
    host.final_check();
    report_list("list_report_held");
  endtask

  // PRP1 and list offsets at one page size, 3 pages to 2 MiB, both directions
  static task list_offsets(int unsigned mps, int unsigned count);
    mbo_ref_sq sqs[$];
    int unsigned page = 4096 << mps;
    int unsigned max_pages = (2 * 1024 * 1024) / page;
    list_setup(mps, 4 * (max_pages + 8) + 4 * 40, 2, 8, 8, sqs);
    backpressure(10);
    for (int unsigned n = 0; n < count; n++) begin
      mbo_ref_cmd c;
      int unsigned pages = n == 0 ? 3 : n == 1 ? max_pages : $urandom_range(3, max_pages / 8 + 3);
      int unsigned offset = 4 * $urandom_range(0, page / 4 - 1);
      int unsigned length = pages * page - offset;
      if (length > 2 * 1024 * 1024) length = 2 * 1024 * 1024;
      length &= ~32'h1FF;
      list_cmd(sqs[n % 2], n % 2 != 0, length, offset, -1, '{}, FAULT_NONE, AT_FIRST, RESP_OKAY,
               c);
      env.note($sformatf("tests: %s of %0d bytes at PRP1 offset %0d, list at %h, %0d list slots",
                         n % 2 != 0 ? "write" : "read", length, offset, c.prp2,
                         c.slot_addr.size()));
    end
    host.final_check();
    report_list($sformatf("list_offsets, %0d KiB pages", page / 1024));
  endtask

  // Lengths from 3 pages to 2 MiB, two-page transfers, admin lists, a long chain
  static task list_sizes();
    mbo_ref_sq sqs[$];
    int unsigned sizes[7] = '{3, 4, 64, 65, 66, 130, 512};
    mbo_ref_cmd c;
    list_setup(0, 1200, 2, 16, 16, sqs);
    backpressure(10);
    foreach (sizes[i]) begin
      for (int write = 0; write < 2; write++) begin
        if (sizes[i] > 4 && write != i % 2) continue;
        list_cmd(sqs[write], write != 0, sizes[i] * 4096, 0, 8 * $urandom_range(0, 511), '{},
                 FAULT_NONE, AT_FIRST, RESP_OKAY, c);
        host.rw(sqs[write], write, 4096, 4 * $urandom_range(1, 1023), c);
        expect_true(c.pages == 2 && !c.list, "list_sizes: two-page transfer not predicted");
      end
      env.note($sformatf("tests: %0d-page transfers submitted", sizes[i]));
    end

    // First group of one entry, and a chain of about nine list pages
    list_cmd(sqs[0], 1, 40 * 4096, 0, 504, '{}, FAULT_NONE, AT_FIRST, RESP_OKAY, c);
    expect_true(c.first_group == 1, $sformatf("list_sizes: first group of %0d", c.first_group));
    list_cmd(sqs[1], 0, 60 * 4096, 0, 4096 - 64, '{4096 - 64}, FAULT_NONE, AT_FIRST, RESP_OKAY,
             c);
    begin
      int chains = 0;
      foreach (c.slot_chain[k]) if (c.slot_chain[k]) chains++;
      expect_true(chains >= 3, $sformatf("list_sizes: %0d chain slots", chains));
      env.note($sformatf("tests: list of %0d slots over %0d list pages", c.slot_addr.size(),
                         chains + 1));
    end
    for (int write = 0; write < 2; write++) begin
      mbo_ref_cmd admin_cmd;
      admin_list_cmd(write != 0, 4 * (4096 + $urandom_range(1, 8000)), 4 * $urandom_range(0, 1023),
                     -1, FAULT_NONE, AT_FIRST, admin_cmd);
    end
    host.final_check();
    report_list("list_sizes");
  endtask

  // Early error completions of list writes while their list reads are held in flight. The list
  // starts one slot before a group boundary, so the first group is one entry and the second
  // group, with the chain, is read after release.
  static task list_stale_prefetch();
    mbo_ref_sq sqs[$];
    list_setup(0, 1200, 4, 16, 16, sqs);
    host.db_per_cmd = 1;
    env.be.min_service = 50;
    env.be.max_service = 400;
    for (int round = 0; round < 3; round++) begin
      for (int q = 0; q < 4; q++) begin
        mbo_ref_cmd c;
        longint unsigned frames[$];
        longint unsigned prp1;
        longint unsigned prp2;
        mbo_ref_cmd plan;
        bit early = q < 2;
        host.build_prps(80 * 4096, 0, 3576, '{2048}, prp1, prp2, frames);
        plan = plan_of(80 * 4096, prp1, prp2);

        // Hold every list group after the first far behind the data
        if (early)
          for (int k = int'(plan.first_group); k < plan.slot_addr.size(); k++)
            if (k == int'(plan.first_group) || plan.slot_addr[k] % 512 == 0)
              env.mem.add_delay(plan.slot_addr[k] & ~64'h1FF,
                                (plan.slot_addr[k] & ~64'h1FF) + 512, 4000);
        host.submit(sqs[q], host.make_sqe(q != 3 ? 8'h01 : 8'h02, 1, prp1, prp2, $urandom, 0,
                                          32'(80 * 8 - 1)), c, frames);
        if (early) begin
          sb.mark_early(c);
          c.forced_status = 32'h0286;
          env.be.complete_early(c.fn, c.sqid, c.cid);
        end
      end
      host.wait_done();
      env.mem.delays.delete();
      env.note($sformatf("tests: round %0d, %0d list reads so far", round, sb.list_reads));
    end
    host.final_check();
    report_list("list_stale_prefetch");
  endtask

  // Write W waits behind a 2 MiB list write, or behind an 8 KiB write whose reads are held, the
  // back end fails it at once, and its tag is reused
  static task early_cpl_cut(bit use_list);
    mbo_ref_sq sqs[$];
    mbo_ref_cmd big;
    mbo_ref_cmd w;
    mbo_ref_cmd r;
    int unsigned waited = 0;
    int w_tag;
    list_setup(0, 1200, 18, 65, 65, sqs);
    host.db_pct = 0;
    env.be.min_service = 20;
    env.be.max_service = 20;

    if (use_list) begin
      list_cmd(sqs[0], 1, 2 * 1024 * 1024, 0, 0, '{}, FAULT_NONE, AT_FIRST, RESP_OKAY, big);
    end else begin
      host.rw(sqs[0], 1, 8192, 0, big);
      foreach (big.frames[i]) env.mem.add_delay(big.frames[i], big.frames[i] + 4096, 30000);
    end
    host.ring(sqs[0]);
    while (big.dispatches == 0 && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    host.rw(sqs[1], 1, 8192, 0, w);
    sb.mark_early(w);
    w.forced_status = 32'h0286;
    env.be.complete_early(w.fn, w.sqid, w.cid);
    host.ring(sqs[1]);
    while (w.dispatches == 0 && waited < 40000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    w_tag = w.tag;
    env.note($sformatf("tests: W dispatched with tag %0d behind the %0d-byte write on tag %0d",
                       w_tag, big.length, big.tag));

    // Hold every other tag so W's tag is the only one left for R. The host sees no completion
    // for longer than its usual stall limit meanwhile.
    host.stall_limit = 200000;
    env.be.min_service = 90000;
    env.be.max_service = 90000;
    for (int n = 0; n < IO_TAGS - 2; n++) begin
      mbo_ref_cmd c;
      flush(sqs[2 + n % 16], c);
    end
    foreach (sqs[q]) host.ring(sqs[q]);
    while (env.be.in_flight.size() < IO_TAGS - 1 && waited < 100000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: %0d commands in the back end", env.be.in_flight.size()));
    env.be.min_service = 20;
    env.be.max_service = 20;
    host.rw(sqs[1], 0, 8192, 0, r);
    host.ring(sqs[1]);
    while (r.dispatches == 0 && waited < 400000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.mem.delays.delete();
    env.note($sformatf("tests: R dispatched with tag %0d, W cut %0d", r.tag, w.cut_seen));
    expect_true(r.tag == w_tag, $sformatf("early_cpl_cut: R took tag %0d, W had %0d", r.tag,
                                          w_tag));
    expect_true(w.cut_seen, "early_cpl_cut: W's tag reused before its cut H2D data ended");
    host.wait_done(600000);
    host.final_check();
  endtask

  // Test dispatch
  static task run(string name);
    case (name)
      "list_write_bw": list_write_bw(3072, 3);
      "list_write_bw_group1": list_write_bw(504, 3);
      "list_read_bw": list_read_bw(0, 0);
      "list_read_bw_offset": list_read_bw(1000, 0);
      "list_read_bw_interleave": list_read_bw(0, 1);
      "list_last_slot": list_last_slot();
      "list_read_errors_h2d": list_read_errors(1);
      "list_read_errors_d2h": list_read_errors(0);
      "list_bad_entry": list_bad_entry();
      "list_line_errors": list_line_errors();
      "list_error_order": list_error_order();
      "list_report_held": list_report_held();
      "list_offsets_4k": list_offsets(0, 10);
      "list_offsets_8k": list_offsets(1, 10);
      "list_offsets_16k": list_offsets(2, 10);
      "list_offsets_64k": list_offsets(4, 8);
      "list_sizes": list_sizes();
      "list_stale_prefetch": list_stale_prefetch();
      "early_cpl_cut": early_cpl_cut(1);
      "early_cpl_cut_pages": early_cpl_cut(0);
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
