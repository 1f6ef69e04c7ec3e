// Early stop, write channel and write context cases

// Data reads and completion of one early-failed write
class mbo_stop_record;
  mbo_ref_cmd cmd;
  bit data_seen;
  bit armed;
  bit released;
  bit [63:0] armed_cycle;
  bit completed;
  bit [63:0] cpl_cycle;
  bit ar_low_at_cpl;
  bit [63:0] low_since;
  int unsigned blocks_read_at_cpl;
  bit [63:0] offered[$];
  bit [63:0] taken[$];
  int unsigned lengths[$];
  longint unsigned addrs[$];

  function new(mbo_ref_cmd cmd);
    this.cmd = cmd;
  endfunction

  // Distinct 512-byte host blocks read before a cycle
  function int unsigned blocks_read(bit [63:0] end_cycle);
    bit seen[longint unsigned];
    foreach (addrs[i]) if (taken[i] < end_cycle) seen[addrs[i] >> 9] = 1;
    return seen.num();
  endfunction
endclass

// Host side of the early stop: reads of the tracked writes, and the AR hold
class mbo_stop_reads extends mbo_mem_observer;
  mbo_stop_record records[longint unsigned];
  bit [63:0] hold_until;
  bit holding;
  bit [63:0] hold_from;

  // Cycles after the completion that ARREADY stays low, and the longest wait for a completion
  int unsigned hold_after = 260;
  int unsigned arm_limit = 400;
  int unsigned arm_timeouts;

  // Keep ARREADY low in this share of the cycles outside a hold
  // Left high, it lets the read mover issue up to 40 reads of a write before the write's first
  // read data comes back and its hold begins, nearly every read of a 16 KiB write.
  int unsigned free_bp_pct = 0;

  function mbo_stop_record record_of(longint unsigned addr, bit [FN_W-1:0] fn);
    mbo_ref_cmd c = mbo_tests::sb.cmd_at(addr, mbo_tests::model.page_size(int'(fn)));
    longint unsigned key;
    if (c == null) return null;
    key = mbo_tests::model.key(c.fn, c.sqid, c.cid);
    return records.exists(key) ? records[key] : null;
  endfunction

  virtual function void access(mbo_mem_access a);
    mbo_stop_record r;
    if (a.is_write || int'(a.id) >= ID_RD_NUM) return;
    r = record_of(a.addr, a.fn);
    if (r == null) return;
    r.offered.push_back(a.issue_cycle);
    r.taken.push_back(a.cycle);
    r.lengths.push_back(a.len);
    r.addrs.push_back(a.addr);
  endfunction

  // Note the first read data of a write, which comes a few cycles ahead of its completion
  virtual function void read_started(mbo_mem_access a);
    mbo_stop_record r;
    if (int'(a.id) >= ID_RD_NUM) return;
    r = record_of(a.addr, a.fn);
    if (r == null || r.data_seen) return;
    r.data_seen = 1;
    update();
  endfunction

  function void completed(mbo_stop_record r);
    r.completed = 1;
    r.cpl_cycle = mbo_tests::env.cycle;
    r.ar_low_at_cpl = mbo_tests::env.vif.m_axi_arready !== 1'b1;
    r.low_since = hold_from;
    r.blocks_read_at_cpl = r.blocks_read(r.cpl_cycle + 1);
    if (r.cpl_cycle + 64'(hold_after) > hold_until) hold_until = r.cpl_cycle + 64'(hold_after);
    update();
  endfunction

  // Hold while a write waits for its completion, and for the set time after each completion.
  // A write is armed only once no earlier write still owes its cut tlast, because its first
  // H2D beat waits for that tlast, which can wait for a read behind the held AR.
  function void update();
    bit hold = mbo_tests::env.cycle < hold_until;
    bit cut_owed = 0;
    foreach (records[k])
      if (records[k].completed && !records[k].cmd.h2d_checked) cut_owed = 1;
    foreach (records[k]) begin
      if (records[k].data_seen && !records[k].armed && !records[k].released &&
          !records[k].completed && !cut_owed) begin
        records[k].armed = 1;
        records[k].armed_cycle = mbo_tests::env.cycle;
      end
    end
    foreach (records[k]) begin
      mbo_stop_record r = records[k];
      if (!r.armed || r.completed) continue;
      if (mbo_tests::env.cycle - r.armed_cycle > 64'(arm_limit)) begin
        r.armed = 0;
        r.released = 1;
        arm_timeouts++;
        mbo_tests::env.note($sformatf("tests: %s got no completion within %0d cycles of its first read data, ARREADY released",
                                      r.cmd.name(), arm_limit));
        continue;
      end
      hold = 1;
    end
    if (hold && !holding) hold_from = mbo_tests::env.cycle + 1;
    holding = hold;
    mbo_tests::env.mem.ar_bp_pct = hold ? 100 : free_bp_pct;
  endfunction
endclass

// Completion handshakes of the tracked writes
class mbo_stop_cpls extends mbo_be_observer;
  mbo_stop_reads reads;

  function new(mbo_stop_reads reads);
    this.reads = reads;
  endfunction

  virtual function void completion_sent(mbo_cpl_req_t request);
    mbo_ref_cmd c;
    longint unsigned key;
    if (!mbo_tests::sb.tag_owner.exists(int'(request.tag))) return;
    c = mbo_tests::sb.tag_owner[int'(request.tag)];
    key = mbo_tests::model.key(c.fn, c.sqid, c.cid);
    if (reads.records.exists(key) && !reads.records[key].completed)
      reads.completed(reads.records[key]);
  endfunction
endclass

typedef class mbo_tests_stop;

// Reads that keep an SQ at its depth
class mbo_stop_refill extends mbo_refill;
  virtual task submit_one(mbo_host_driver host, mbo_ref_sq sq);
    mbo_ref_cmd c;
    if (stop) return;
    mbo_tests_stop::random_read(sq, c);
    submitted++;
  endtask
endclass

class mbo_tests_stop extends mbo_tests_repair_a;
  // Cycles the host takes to answer a write, from its AW handshake
  static int unsigned b_low = 455;
  static int unsigned b_high = 465;
  static longint unsigned b_moved;
  static bit b_after_w;

  // Eight writes of 16 to 64 KiB, each failed right after its first H2D beat, with ARREADY held
  // low from the first read data of each write until 260 cycles after its completion
  // The long form rings the eight together with ARREADY high outside the holds. The serial form
  // rings them one at a time with ARREADY high in 10% of the other cycles, so that every write
  // still has reads left at its completion at every seed.
  static task early_cpl_stop_ar_long(bit serial);
    mbo_ref_sq sq;
    mbo_stop_reads reads = new;
    mbo_stop_cpls cpls = new(reads);
    mbo_stop_record records[$];
    int unsigned shown = 0;
    int unsigned held = 0;
    int unsigned stopped = 0;
    int unsigned write_limit = 20000;
    string name = serial ? "early_cpl_stop_ar_serial" : "early_cpl_stop_ar_long";
    setup(env, 0, 1024);
    load_dword_write();
    env.mem.latency = 20;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 80;
    env.mem.ar_bp_pct = 0;
    sb.early_read_window = early_stop_bound;
    reads.free_bp_pct = serial ? 90 : 0;
    env.mem.add_observer(reads);
    env.be.add_observer(cpls);
    host.create_pair(1, 16, 16, sq);
    host.db_pct = 0;

    // Re-evaluate the hold every cycle, ahead of the host model
    fork
      forever begin
        @(posedge env.vif.clk);
        #(TB_SAMPLE_PS - 10);
        reads.update();
      end
    join_none

    // Submit the writes, each failed after its first beat
    // The serial form rings the next write only once the one before has ended its cut H2D data.
    // Rung together, the read mover can fill its 48 slots with a later write's reads while the
    // cut tlast of the write ahead is still owed and no hold can begin, so at some seeds a write
    // of up to 24 KiB is read in full before its completion.
    env.note($sformatf("tests: 8 writes of 16 to 64 KiB rung %s, host reads answered after %0d to %0d cycles, ARREADY held until %0d cycles after each completion and high in %0d%% of other cycles",
                       serial ? "one at a time" : "together", env.mem.latency,
                       env.mem.latency + env.mem.reorder_spread, reads.hold_after,
                       100 - reads.free_bp_pct));
    for (int n = 0; n < 8; n++) begin
      mbo_ref_cmd c;
      mbo_stop_record r;
      int unsigned waited = 0;
      early_write(sq, 4 * $urandom_range(4096, 16384), 1, c);
      r = new(c);
      reads.records[model.key(c.fn, c.sqid, c.cid)] = r;
      records.push_back(r);
      if (!serial) continue;
      host.ring(sq);

      // Wait for its completion and the end of its H2D data
      while (!(r.completed && c.h2d_checked) && waited < write_limit) begin
        @(posedge env.vif.clk);
        waited++;
      end
      env.note($sformatf("tests: write %0d, %s of %0d bytes, completion %s, H2D data %s, %0d cycles from its doorbell",
                         n, c.name(), c.length, r.completed ? "taken" : "missing",
                         c.h2d_checked ? "ended" : "not ended", waited));
      expect_true(r.completed && c.h2d_checked,
                  $sformatf("%s: %s has no completion and end of H2D data within %0d cycles of its doorbell",
                            name, c.name(), write_limit));
    end
    if (!serial) host.ring(sq);
    host.final_check();

    // Check each write against the stop rule
    foreach (records[i]) begin
      mbo_stop_record r = records[i];
      mbo_ref_cmd c = r.cmd;
      bit [63:0] claim = r.cpl_cycle + 64'(early_stop_bound);
      int unsigned blocks = model.blocks_touched(c);
      int unsigned after_claim = 0;
      int unsigned longest = 0;
      int latest = -1;
      string level = "high";
      string late = "";
      if (!r.completed) begin
        env.fail($sformatf("%s: %s has no completion handshake", name, c.name()));
        continue;
      end
      foreach (r.offered[k]) begin
        if (r.offered[k] > r.cpl_cycle && int'(r.offered[k] - r.cpl_cycle) > latest)
          latest = int'(r.offered[k] - r.cpl_cycle);
        if (r.taken[k] > claim) begin
          late = {late, $sformatf(" %h+%0d@%0d-%0d", r.addrs[k], r.lengths[k], r.offered[k],
                                  r.taken[k])};
          after_claim++;
          if (r.lengths[k] > longest) longest = r.lengths[k];
        end
      end
      if (r.ar_low_at_cpl) level = $sformatf("low since cycle %0d", r.low_since);
      env.note($sformatf("tests: %s of %0d bytes on tag %0d, completion taken at cycle %0d with ARREADY %s, %0d of %0d blocks read, %0d reads issued after the claim, latest read first offered %0d cycles after the completion",
                         c.name(), c.length, c.tag, r.cpl_cycle, level,
                         r.blocks_read_at_cpl, blocks, after_claim, latest));
      if (after_claim != 0) begin
        env.note($sformatf("tests: %s reads after the claim (address+bytes@offered-taken)%s",
                           c.name(), late));
        stopped++;
      end

      // Rule of the stop
      expect_true(latest <= int'(early_stop_bound),
                  $sformatf("%s: %s read first offered %0d cycles after its completion at cycle %0d, bound %0d",
                            name, c.name(), latest, r.cpl_cycle, early_stop_bound));
      expect_true(after_claim <= 1 && longest <= 512,
                  $sformatf("%s: %s has %0d reads (largest %0d bytes) issued after the claim, at most one of up to 512 bytes allowed",
                            name, c.name(), after_claim, longest));

      // Floor of the case
      // A write whose hold was released after the arming limit keeps the stop checks above but
      // is not held at its completion, so it is left out of the floor.
      if (!r.released) begin
        expect_true(r.ar_low_at_cpl,
                    $sformatf("%s: ARREADY high at the completion of %s", name, c.name()));
        expect_true(blocks >= r.blocks_read_at_cpl + 2,
                    $sformatf("%s: %s had %0d of %0d blocks read at its completion, fewer than two reads left",
                              name, c.name(), r.blocks_read_at_cpl, blocks));
        held++;
      end
      shown++;
    end
    expect_true(held >= 6,
                $sformatf("%s: only %0d of %0d writes completed with ARREADY held, at least 6 needed",
                          name, held, records.size()));
    env.note($sformatf("tests: %0d of %0d writes checked, %0d with a read issued after the claim, %0d holds released without a completion",
                       shown, records.size(), stopped, reads.arm_timeouts));
  endtask

  // AW handshakes by what the W channel showed
  static longint unsigned aw_with_w;
  static longint unsigned aw_after_beat;
  static longint unsigned aw_beats_ahead;
  static longint unsigned aw_without_w;

  static task watch_aw();
    bit w_before = 0;
    forever begin
      @(posedge env.vif.clk);
      #(TB_SAMPLE_PS - 10);
      if (env.vif.m_axi_awvalid === 1'b1 && env.vif.m_axi_awready === 1'b1) begin
        if (env.vif.m_axi_wvalid === 1'b1) aw_with_w++;
        else if (env.mem.w_early_data.size() != 0) aw_beats_ahead++;
        else if (w_before) aw_after_beat++;
        else aw_without_w++;
      end
      w_before = env.vif.m_axi_wvalid === 1'b1;
    end
  endtask

  // Eight 4 KiB reads on one SQ while the host raises AWREADY only for a valid W beat, or for
  // one it already holds ahead of its address, to the end of the test
  static task aw_only_with_w();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd cmds[$];
    int unsigned window = 20000;
    int unsigned waited = 0;
    int unsigned done = 0;
    int messages = 0;
    longint unsigned writes_before;
    setup(env);
    pairs(1, 16, 16, sqs);
    env.mem.aw_after_w = 1;
    writes_before = env.mem.write_count;
    host.poll_limit = window;
    fork
      watch_aw();
    join_none

    // Submit the reads
    for (int n = 0; n < 8; n++) begin
      mbo_ref_cmd c;
      host.rw(sqs[0], 0, 4096, 0, c);
      cmds.push_back(c);
    end
    host.ring(sqs[0]);
    env.note("tests: 8 reads of 4 KiB rung with AWREADY waiting for WVALID");

    // Wait for the completions, reporting as they come
    while (done < cmds.size() && waited < window) begin
      int unsigned count = 0;
      @(posedge env.vif.clk);
      waited++;
      foreach (cmds[i]) if (cmds[i].consumed) count++;
      if (count != done)
        env.note($sformatf("tests: %0d of %0d reads completed, %0d data writes", count,
                           cmds.size(), sb.data_writes));
      done = count;
    end
    env.note($sformatf("tests: %0d of %0d reads completed in %0d cycles, %0d host writes accepted since AWREADY began to wait, AWVALID %b WVALID %b now",
                       done, cmds.size(), waited, env.mem.write_count - writes_before,
                       env.vif.m_axi_awvalid, env.vif.m_axi_wvalid));
    expect_true(done == cmds.size(),
                $sformatf("aw_only_with_w: %0d of %0d reads completed in %0d cycles while AWREADY waits for WVALID",
                          done, cmds.size(), window));
    host.final_check();

    // Floor of the case
    foreach (sb.msix_messages[v]) messages += sb.msix_messages[v];
    env.note($sformatf("tests: AW handshakes with WVALID high %0d, the cycle after a W beat %0d, with W beats held ahead %0d, other %0d. %0d data writes, %0d MSI-X messages",
                       aw_with_w, aw_after_beat, aw_beats_ahead, aw_without_w, sb.data_writes,
                       messages));
    expect_true(aw_without_w == 0,
                $sformatf("aw_only_with_w: %0d AW handshakes without a W beat valid or held", aw_without_w));
    expect_true(aw_with_w + aw_after_beat + aw_beats_ahead != 0, "aw_only_with_w: no AW handshake");
    expect_true(sb.data_writes >= 64,
                $sformatf("aw_only_with_w: %0d data writes, at least 64 expected", sb.data_writes));
    expect_true(messages != 0, "aw_only_with_w: no MSI-X message");
  endtask

  // Answer every host write after b_low to b_high cycles from its AW handshake, or from its
  // last W beat with +B_AFTER_W. The host model has one latency for reads and writes, so the
  // B wheel entries it makes are moved.
  static task slow_b();
    forever begin
      longint unsigned keys[$];
      @(posedge env.vif.clk);
      #(TB_SAMPLE_PS - 10);
      foreach (env.mem.b_wheel[k]) begin
        if (k > env.cycle + 64'(b_low)) break;
        keys.push_back(k);
      end
      foreach (keys[i]) begin
        mbo_mem_write entries[$] = env.mem.b_wheel[keys[i]];
        mbo_mem_write kept[$];
        foreach (entries[j]) begin
          mbo_mem_write moved[$];
          longint unsigned due;
          longint unsigned start = b_after_w ? entries[j].access.cycle : entries[j].aw_cycle;
          if (keys[i] >= start + 64'(b_low)) begin
            kept.push_back(entries[j]);
            continue;
          end
          due = start + 64'($urandom_range(b_low, b_high));
          if (due <= env.cycle) due = env.cycle + 1;
          if (env.mem.b_wheel.exists(due)) moved = env.mem.b_wheel[due];
          moved.push_back(entries[j]);
          env.mem.b_wheel[due] = moved;
          b_moved++;
        end
        if (kept.size() == 0) env.mem.b_wheel.delete(keys[i]);
        else env.mem.b_wheel[keys[i]] = kept;
      end
    end
  endtask

  // Tags with data under way, and the cycles in which 32 of them were while a finished
  // command still had bytes to write
  static int unsigned open_peak;
  static longint unsigned crowded_cycles;
  static int unsigned ids_peak;
  static longint unsigned ids_full_cycles;
  static bit [63:0] crowded_first;
  static string crowded_text;

  static function int unsigned open_tags();
    int unsigned open = env.d2h_port.current != null ? 1 : 0;
    foreach (env.d2h_port.active[i]) if (env.d2h_port.active[i].beat != 0) open++;
    return open;
  endfunction

  static task watch_open(int unsigned limit);
    forever begin
      int unsigned open;
      @(posedge env.vif.clk);
      #(TB_SAMPLE_PS - 10);
      open = open_tags();
      if (open > open_peak) open_peak = open;

      // Count the write IDs waiting for a response
      begin
        int unsigned ids = 0;
        for (int id = 0; id < ID_WR_NUM; id++) if (env.mem.b_queue[id].size() != 0) ids++;
        if (ids > ids_peak) ids_peak = ids;
        if (ids == ID_WR_NUM) ids_full_cycles++;
      end
      if (open < limit) continue;

      // Look for a command whose data has all been sent and is not yet written
      foreach (sb.tag_owner[t]) begin
        mbo_ref_cmd c = sb.tag_owner[t];
        if (c.dir != DIR_D2H || c.admin || env.be.in_flight.exists(t) ||
            c.written_count >= c.length)
          continue;
        if (crowded_cycles == 0) begin
          crowded_first = env.cycle;
          crowded_text = $sformatf("%s on tag %0d, %0d of %0d bytes written", c.name(), t,
                                   c.written_count, c.length);
        end
        crowded_cycles++;
        break;
      end
    end
  endtask

  // D2H read of any dword length through PRP1, PRP2 or a list
  static task d2h_read(mbo_ref_sq sq, int unsigned length, int unsigned offset,
                       output mbo_ref_cmd c);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    if (length % 512 == 0) begin
      host.list_rw(sq, 0, length, offset, -1, '{}, c);
      return;
    end
    host.build_prps(length, offset, -1, '{}, prp1, prp2, frames);
    host.submit(sq, host.make_sqe(8'h82, 1, prp1, prp2, 32'(length / 4 - 1), $urandom, 0), c,
                frames);
  endtask

  // Read of low_kib to high_kib KiB, a third with a dword remainder and every other one at a
  // PRP1 offset
  static int unsigned low_kib = 1;
  static int unsigned high_kib = 12;
  static int unsigned remainders;
  static int unsigned offsets;
  static bit offset_next;

  static task random_read(mbo_ref_sq sq, output mbo_ref_cmd c);
    int unsigned length = $urandom_range(0, 2) == 0 ?
        4 * $urandom_range(256 * low_kib, 256 * high_kib - 1) :
        512 * $urandom_range(2 * low_kib, 2 * high_kib);
    int unsigned offset = offset_next ? 4 * $urandom_range(1, 1023) : 0;
    offset_next = !offset_next;
    if (length % 512 != 0) remainders++;
    if (offset != 0) offsets++;
    d2h_read(sq, length, offset, c);
  endtask

  // Rounds of 36 reads of 1 to 12 KiB on eight SQs, then 36 kept outstanding, with D2H packets
  // of 1 to 4 beats across at most 32 tags and host writes answered after 455 to 465 cycles
  static task d2h_interleave_32_tags_slow_b();
    mbo_ref_sq sqs[$];
    int unsigned rounds = 6;
    int unsigned open_limit = 32;
    int unsigned steady = 300;
    int queues = TB_IOQ_PER_FUNC < 8 ? TB_IOQ_PER_FUNC : 8;
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("OPEN_TAGS=%d", open_limit));
    void'($value$plusargs("LOW_KIB=%d", low_kib));
    void'($value$plusargs("HIGH_KIB=%d", high_kib));
    b_after_w = $test$plusargs("B_AFTER_W");
    void'($value$plusargs("STEADY=%d", steady));
    setup(env, 0, 1024);
    env.fw.set_opcode(0, 8'h82, DIR_D2H, LEN_DWORDS);
    model.set_opcode(0, 8'h82, DIR_D2H, LEN_DWORDS);
    for (int q = 1; q <= queues; q++) begin
      mbo_ref_sq sq;
      int unsigned size = $urandom_range(32, 64);
      host.create_pair(q, size, size, sq);
      sqs.push_back(sq);
    end
    env.note($sformatf("tests: %0d I/O queue pairs of 32 to 64 entries created", queues));
    host.db_pct = 0;
    env.mem.latency = 5;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 35;
    env.be.max_packet_beats = 4;
    env.be.min_service = 1;
    env.be.max_service = 40;
    env.d2h_port.max_open_tags = open_limit;
    sb.check_write_bursts = 1;
    fork
      slow_b();
      watch_open(open_limit);
    join_none

    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned checked = sb.bursts_checked;
      int unsigned errors = env.errors;
      longint unsigned crowded = crowded_cycles;
      remainders = 0;
      offsets = 0;

      // Submit 36 reads
      for (int n = 0; n < 36; n++) begin
        mbo_ref_cmd c;
        random_read(sqs[n % queues], c);
      end
      foreach (sqs[i]) host.ring(sqs[i]);
      host.wait_done();
      env.note($sformatf("tests: round %0d, 36 reads (%0d with a dword remainder, %0d at a PRP1 offset), %0d checked for whole bursts, %0d errors, %0d cycles with %0d tags open behind a finished command",
                         round, remainders, offsets, sb.bursts_checked - checked,
                         env.errors - errors, crowded_cycles - crowded, open_limit));
      expect_true(sb.bursts_checked - checked == 36,
                  $sformatf("d2h_interleave_32_tags_slow_b: round %0d, %0d of 36 commands checked for whole bursts",
                            round, sb.bursts_checked - checked));
    end

    // Keep 36 reads outstanding
    if (steady != 0) begin
      mbo_stop_refill refill = new;
      int unsigned consumed_at = host.consumed;
      longint unsigned checked = sb.bursts_checked;
      host.db_per_cmd = 1;
      host.keep_depth(sqs, 4, refill);
      for (int i = 0; i < 4; i++) host.keep_at(sqs[i], 5, refill);
      while (host.consumed < consumed_at + steady) @(posedge env.vif.clk);
      host.stop_depth(refill);
      host.wait_done();
      env.note($sformatf("tests: %0d more reads with 36 kept outstanding, %0d checked for whole bursts, %0d cycles with %0d tags open behind a finished command so far",
                         refill.submitted, sb.bursts_checked - checked, crowded_cycles,
                         open_limit));
      expect_true(sb.bursts_checked - checked == longint'(refill.submitted),
                  $sformatf("d2h_interleave_32_tags_slow_b: %0d of %0d reads kept outstanding checked for whole bursts",
                            sb.bursts_checked - checked, refill.submitted));
    end
    host.final_check();

    // Floor of the case
    if (crowded_cycles != 0)
      env.note($sformatf("tests: %0d tags open behind a finished command first at cycle %0d (%s), %0d such cycles",
                         open_limit, crowded_first, crowded_text, crowded_cycles));
    env.note($sformatf("tests: at most %0d tags open, %0d full bursts of %0d data writes, %0d of %0d write responses moved to %0d to %0d cycles",
                       open_peak, sb.full_bursts, sb.data_writes, b_moved, env.mem.write_count,
                       b_low, b_high));
    env.note($sformatf("tests: at most %0d of %0d write IDs waiting for a response, all of them in %0d cycles",
                       ids_peak, ID_WR_NUM, ids_full_cycles));
    expect_true(open_peak == open_limit,
                $sformatf("d2h_interleave_32_tags_slow_b: at most %0d tags open at once, %0d expected",
                          open_peak, open_limit));
    expect_true(crowded_cycles != 0,
                $sformatf("d2h_interleave_32_tags_slow_b: no cycle with %0d tags open while a finished command still had bytes to write",
                          open_limit));
  endtask

  // Test dispatch
  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "early_cpl_stop_ar_long": early_cpl_stop_ar_long(0);
      "early_cpl_stop_ar_serial": early_cpl_stop_ar_long(1);
      "aw_only_with_w": aw_only_with_w();
      "d2h_interleave_32_tags_slow_b": d2h_interleave_32_tags_slow_b();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
