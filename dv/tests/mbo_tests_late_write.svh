// Queued writes at a disable and excess D2H beats

class mbo_port_event;
  bit [63:0] cycle;
  bit [HID_W-1:0] id;
  int fn;
  longint unsigned addr;
  string owner;
endclass

// Host writes around a disable, seen at the ports and in the host memory write log
class mbo_write_watch extends mbo_mem_observer;
  mbo_env env;
  mbo_scoreboard sb;
  mbo_ref_model model;
  int fn;
  bit stopped;

  // D2H bytes taken and data write bytes put on AW, by open command of the function
  int unsigned accepted[mbo_ref_cmd];
  int unsigned covered[mbo_ref_cmd];

  // Port state by cycle while armed, and port events while logging
  bit armed;
  bit logging;
  int unsigned waiting_at[bit [63:0]];
  int unsigned ids_at[bit [63:0]];
  int unsigned other_ids_at[bit [63:0]];
  mbo_port_event aw_log[$];
  mbo_port_event w_log[$];
  mbo_port_event b_log[$];
  mbo_port_event write_log[$];

  function new(mbo_env env, mbo_scoreboard sb, mbo_ref_model model, int fn);
    this.env = env;
    this.sb = sb;
    this.model = model;
    this.fn = fn;
  endfunction

  function string owner_of(longint unsigned addr, bit [HID_W-1:0] id);
    mbo_ref_cmd c;
    if (int'(id) >= ID_WALK_BASE) return "MSI-X";
    if (int'(id) >= ID_WR_NUM) return "CQE";
    c = sb.cmd_at(addr, model.page_size(fn));
    if (c == null) return "no live command";
    return $sformatf("%s tag %0d", c.name(), c.tag);
  endfunction

  function mbo_port_event make_event(bit [HID_W-1:0] id, int owner_fn, longint unsigned addr);
    mbo_port_event e = new;
    e.cycle = env.cycle;
    e.id = id;
    e.fn = owner_fn;
    e.addr = addr;
    return e;
  endfunction

  function void clear();
    accepted.delete();
    covered.delete();
    waiting_at.delete();
    ids_at.delete();
    other_ids_at.delete();
    aw_log.delete();
    w_log.delete();
    b_log.delete();
    write_log.delete();
  endfunction

  // Bytes of whole 512-byte blocks taken on D2H and not yet put on AW. The reads start at a
  // page, so stream blocks are host blocks, and an AW counts as many bytes as its beats can hold.
  function int unsigned waiting_bytes();
    int unsigned total = 0;
    foreach (accepted[c]) begin
      int unsigned taken = accepted[c] < c.length ? accepted[c] : c.length;
      int unsigned whole = taken == c.length ? taken : taken & ~32'h1FF;
      int unsigned issued = covered.exists(c) ? covered[c] : 0;
      if (whole > issued) total += whole - issued;
    end
    return total;
  endfunction

  // Data write IDs with an AW taken and no B yet, all of them or those held by other functions
  function int unsigned ids_busy(bit others_only = 0);
    int unsigned count = 0;
    for (int id = 0; id < ID_WR_NUM; id++) begin
      bit held = 0;
      foreach (env.mem.b_queue[id][k])
        if (!others_only || int'(env.mem.b_queue[id][k].access.fn) != fn) held = 1;
      if (held) count++;
    end
    return count;
  endfunction

  virtual function void access(mbo_mem_access a);
    if (!logging || !a.is_write) return;
    write_log.push_back(make_event(a.id, int'(a.fn), a.addr));
    write_log[$].cycle = a.cycle;
  endfunction

  // Open commands of the function, which the disable has not closed
  function bit counted(mbo_ref_cmd c);
    return c != null && c.fn == fn && !c.closed && !c.disable_lost;
  endfunction

  function void sample();
    bit aw_taken = env.vif.m_axi_awvalid === 1'b1 && env.vif.m_axi_awready === 1'b1;

    // Count D2H bytes taken by each open command
    if (env.vif.d2h_tvalid === 1'b1 && env.vif.d2h_tready === 1'b1 &&
        sb.tag_owner.exists(int'(env.vif.d2h_tid))) begin
      mbo_ref_cmd c = sb.tag_owner[int'(env.vif.d2h_tid)];
      if (counted(c)) begin
        int unsigned previous = accepted.exists(c) ? accepted[c] : 0;
        accepted[c] = previous + 32;
      end
    end

    // Count data write bytes on AW
    if (aw_taken) begin
      longint unsigned addr = env.vif.m_axi_awaddr;
      bit [HID_W-1:0] id = env.vif.m_axi_awid;
      if (int'(id) < ID_WR_NUM) begin
        mbo_ref_cmd c = sb.cmd_at(addr, model.page_size(fn));
        if (counted(c)) begin
          int unsigned previous = covered.exists(c) ? covered[c] : 0;
          covered[c] = previous + 32 * (int'(env.vif.m_axi_awlen) + 1) - int'(addr[4:0]);
        end
      end
      if (logging) begin
        aw_log.push_back(make_event(id, int'(env.vif.m_axi_awuser), addr));
        aw_log[$].owner = owner_of(addr, id);
      end
    end

    // Log W beats by the burst they belong to, which is unknown for a beat ahead of its AW
    if (logging && env.vif.m_axi_wvalid === 1'b1 && env.vif.m_axi_wready === 1'b1) begin
      if (env.mem.w_early_data.size() == 0 && env.mem.aw_queue.size() != 0)
        w_log.push_back(make_event(env.mem.aw_queue[0].id, int'(env.mem.aw_queue[0].access.fn),
                                   env.mem.aw_queue[0].access.addr));
      else if (env.mem.w_early_data.size() == 0 && aw_taken)
        w_log.push_back(make_event(env.vif.m_axi_awid, int'(env.vif.m_axi_awuser),
                                   env.vif.m_axi_awaddr));
    end

    // Log write responses
    if (logging && env.vif.m_axi_bvalid === 1'b1 && env.vif.m_axi_bready === 1'b1 &&
        env.mem.b_current != null)
      b_log.push_back(make_event(env.mem.b_current.id, int'(env.mem.b_current.access.fn),
                                 env.mem.b_current.access.addr));

    // Keep the state of every cycle around the CC.EN write
    if (armed) begin
      waiting_at[env.cycle] = waiting_bytes();
      ids_at[env.cycle] = ids_busy();
      other_ids_at[env.cycle] = ids_busy(1);
    end
  endfunction

  task run();
    forever begin
      mbo_wait::cycle();
      #(TB_SAMPLE_PS - 10);
      if (stopped) return;
      if (env.vif.rst_n === 1'b1) sample();
    end
  endtask

  function int unsigned count_between(mbo_port_event log[$], bit [63:0] from, bit [63:0] to);
    int unsigned count = 0;
    foreach (log[i]) if (log[i].fn == fn && log[i].cycle > from && log[i].cycle < to) count++;
    return count;
  endfunction

  // Fail every event of the function after the line and before the new enable
  function int unsigned check_after(string kind, mbo_port_event log[$], bit [63:0] line,
                                    bit [63:0] reopen);
    int unsigned count = 0;
    foreach (log[i]) begin
      mbo_port_event e = log[i];
      if (e.fn != fn || e.cycle <= line || e.cycle >= reopen) continue;
      count++;
      if (count <= 8)
        env.fail($sformatf("disable_queued_write: %s id %0d at %h (%s) of function %0d at cycle %0d, %0d cycles after CSTS.RDY read 0 at cycle %0d",
                           kind, e.id, e.addr, e.owner == "" ? owner_of(e.addr, e.id) : e.owner,
                           fn, e.cycle, e.cycle - line, line));
    end
    if (count > 8)
      env.note($sformatf("tests: %0d more %s events after CSTS.RDY cleared", count - 8, kind));
    return count;
  endfunction

  function int unsigned check_quiet(bit [63:0] line, bit [63:0] reopen);
    int unsigned count = 0;
    count += check_after("AW handshake", aw_log, line, reopen);
    count += check_after("W beat", w_log, line, reopen);
    count += check_after("write committed in host memory", write_log, line, reopen);
    count += check_after("write response", b_log, line, reopen);
    return count;
  endfunction
endclass

// D2H jobs stretched past their length, their ERR_D2H_EXCESS records and CQEs
class mbo_excess_watch extends mbo_mem_observer;
  mbo_env env;
  mbo_scoreboard sb;
  bit stopped;

  // Extra beats of each stretched command and what the ports showed for it
  int unsigned extra[mbo_ref_cmd];
  mbo_d2h_job job_of[mbo_ref_cmd];
  int unsigned beats_taken[mbo_ref_cmd];
  int unsigned excess_taken[mbo_ref_cmd];
  bit [63:0] last_excess[mbo_ref_cmd];
  bit split[mbo_ref_cmd];
  bit [63:0] record_cycle[mbo_ref_cmd];
  int unsigned records[mbo_ref_cmd];
  bit [63:0] cqe_issue[mbo_ref_cmd];
  bit [63:0] last_write_b[mbo_ref_cmd];
  int unsigned records_seen;

  function new(mbo_env env, mbo_scoreboard sb);
    this.env = env;
    this.sb = sb;
  endfunction

  function mbo_ref_cmd stretched(int fn, int sqid, bit [15:0] cid);
    foreach (extra[c]) if (c.fn == fn && c.sqid == sqid && c.cid == cid) return c;
    return null;
  endfunction

  // Add the extra beats to each job as soon as the back end starts it
  function void stretch_jobs();
    foreach (extra[c]) begin
      mbo_d2h_job job = null;
      if (job_of.exists(c) || c.tag < 0) continue;
      if (env.d2h_port.current != null && int'(env.d2h_port.current.tag) == c.tag)
        job = env.d2h_port.current;
      foreach (env.d2h_port.active[i])
        if (int'(env.d2h_port.active[i].tag) == c.tag) job = env.d2h_port.active[i];
      if (job == null || job.done || job.length != c.length || job.beat >= job.beats) continue;
      job.beats += extra[c];
      job_of[c] = job;
    end
  endfunction

  // The CQE write must be first offered after the record of its command was taken
  virtual function void access(mbo_mem_access a);
    int unsigned offset;
    bit [31:0] dw2;
    bit [31:0] dw3;
    mbo_ref_cmd c;
    if (!a.is_write || int'(a.id) < ID_WR_NUM || int'(a.id) >= ID_WALK_BASE) return;
    offset = int'(a.addr - a.base);
    for (int k = 0; k < 4; k++) begin
      dw2[8*k+:8] = a.data[offset+8+k];
      dw3[8*k+:8] = a.data[offset+12+k];
    end
    c = stretched(int'(a.fn), int'(dw2[31:16]), dw3[15:0]);
    if (c == null || cqe_issue.exists(c)) return;
    cqe_issue[c] = a.issue_cycle;
    if (!record_cycle.exists(c))
      env.fail($sformatf("excess_before_cpl: CQE of %s first offered on AW at cycle %0d, and no ERR_D2H_EXCESS record of it was taken by its last W beat at cycle %0d",
                         c.name(), a.issue_cycle, a.cycle));
    else if (record_cycle[c] >= a.issue_cycle)
      env.fail($sformatf("excess_before_cpl: CQE of %s first offered on AW at cycle %0d, its ERR_D2H_EXCESS record taken at cycle %0d",
                         c.name(), a.issue_cycle, record_cycle[c]));
  endfunction

  function void sample();
    // Count beats in and past the length of each stretched command
    if (env.vif.d2h_tvalid === 1'b1 && env.vif.d2h_tready === 1'b1 &&
        sb.tag_owner.exists(int'(env.vif.d2h_tid))) begin
      mbo_ref_cmd c = sb.tag_owner[int'(env.vif.d2h_tid)];
      if (extra.exists(c)) begin
        int unsigned in_length = (c.length + 31) / 32;
        int unsigned index = beats_taken.exists(c) ? beats_taken[c] : 0;
        beats_taken[c] = index + 1;
        if (index + 1 == in_length && env.vif.d2h_tlast === 1'b1) split[c] = 1;
        if (index >= in_length) begin
          int unsigned previous = excess_taken.exists(c) ? excess_taken[c] : 0;
          excess_taken[c] = previous + 1;
          last_excess[c] = env.cycle;
        end
      end
    end

    // Note the last data write response of each stretched command
    if (env.vif.m_axi_bvalid === 1'b1 && env.vif.m_axi_bready === 1'b1 &&
        env.mem.b_current != null && int'(env.mem.b_current.id) < ID_WR_NUM) begin
      mbo_mem_access a = env.mem.b_current.access;
      mbo_ref_cmd c = sb.cmd_at(a.addr, sb.model.page_size(int'(a.fn)));
      if (c != null && extra.exists(c)) last_write_b[c] = env.cycle;
    end

    // Check each record against the owner of its tag
    if (env.vif.err_valid === 1'b1 && env.vif.err_ready === 1'b1 &&
        env.vif.err_record.code == ERR_D2H_EXCESS) begin
      mbo_err_rec_t r = env.vif.err_record;
      records_seen++;
      if (!r.tag_valid) begin
        env.fail($sformatf("excess_before_cpl: ERR_D2H_EXCESS record without a tag (tag field %0d)",
                           r.tag));
      end else if (!sb.tag_owner.exists(int'(r.tag))) begin
        env.fail($sformatf("excess_before_cpl: ERR_D2H_EXCESS record names tag %0d, which no command holds",
                           r.tag));
      end else if (!extra.exists(sb.tag_owner[int'(r.tag)])) begin
        env.fail($sformatf("excess_before_cpl: ERR_D2H_EXCESS record for %s, which sent no beat past its length",
                           sb.tag_owner[int'(r.tag)].name()));
      end else begin
        mbo_ref_cmd c = sb.tag_owner[int'(r.tag)];
        int unsigned previous = records.exists(c) ? records[c] : 0;
        records[c] = previous + 1;
        if (!record_cycle.exists(c)) record_cycle[c] = env.cycle;
      end
    end

    stretch_jobs();
  endfunction

  task run();
    forever begin
      mbo_wait::cycle();
      #(TB_SAMPLE_PS - 10);
      if (stopped) return;
      if (env.vif.rst_n === 1'b1) sample();
    end
  endtask
endclass

class mbo_tests_late_write extends mbo_tests_stop;
  // Function whose write responses come later, and by how many cycles
  static int late_fn = -1;
  static int unsigned late_cycles;

  // Push every write response due within the next cycles past them
  static function void hold_b(int unsigned cycles);
    longint unsigned keys[$];
    longint unsigned due = env.cycle + 64'(cycles);
    mbo_mem_write moved[$];
    foreach (env.mem.b_wheel[k]) begin
      if (k > due) break;
      keys.push_back(k);
    end
    foreach (keys[i]) begin
      foreach (env.mem.b_wheel[keys[i]][j]) moved.push_back(env.mem.b_wheel[keys[i]][j]);
      env.mem.b_wheel.delete(keys[i]);
    end
    if (moved.size() == 0) return;
    if (env.mem.b_wheel.exists(due + 1))
      foreach (env.mem.b_wheel[due + 1][j]) moved.push_back(env.mem.b_wheel[due + 1][j]);
    env.mem.b_wheel[due + 1] = moved;
  endfunction

  // Move each write response of late_fn once by late_cycles, after slow_b has placed it
  static task delay_late_fn();
    bit moved[mbo_mem_write];
    forever begin
      longint unsigned keys[$];
      @(posedge env.vif.clk);
      #(TB_SAMPLE_PS - 5);
      if (late_fn < 0) continue;
      foreach (env.mem.b_wheel[k]) keys.push_back(k);
      foreach (keys[i]) begin
        mbo_mem_write entries[$] = env.mem.b_wheel[keys[i]];
        mbo_mem_write kept[$];
        foreach (entries[j]) begin
          mbo_mem_write w = entries[j];
          longint unsigned due = keys[i] + 64'(late_cycles);
          mbo_mem_write later[$];
          if (int'(w.access.fn) != late_fn || moved.exists(w) ||
              keys[i] < w.aw_cycle + 64'(b_low)) begin
            kept.push_back(w);
            continue;
          end
          moved[w] = 1;
          if (env.mem.b_wheel.exists(due)) later = env.mem.b_wheel[due];
          later.push_back(w);
          env.mem.b_wheel[due] = later;
        end
        if (kept.size() == 0) env.mem.b_wheel.delete(keys[i]);
        else env.mem.b_wheel[keys[i]] = kept;
      end
    end
  endtask

  // Reads of 8 KiB at page offset 0 on every SQ of one function, rung at the end
  static task queue_reads(mbo_host_driver h, mbo_ref_sq sqs[$], int unsigned reads,
                          ref mbo_ref_cmd cmds[$]);
    for (int unsigned n = 0; n < reads; n++) begin
      mbo_ref_cmd c;
      h.rw(sqs[n % sqs.size()], 0, 8192, 0, c);
      cmds.push_back(c);
    end
    foreach (sqs[i]) h.ring(sqs[i]);
  endtask

  // Create the I/O queue pairs of one function
  static task make_queues(mbo_host_driver h, int count, output mbo_ref_sq sqs[$]);
    for (int q = 1; q <= count; q++) begin
      mbo_ref_sq sq;
      h.create_pair(q, 64, 64, sq);
      sqs.push_back(sq);
    end
    h.db_pct = 0;
  endtask

  // One disable of function 0 in disable_queued_write. With a busy function, that function
  // keeps reads of its own running, and its write responses come later than those of function 0,
  // so most write IDs are held by its writes when CC.EN clears.
  static task queued_write_round(mbo_write_watch watch, int round, mbo_host_driver h,
                                 mbo_host_driver busy_host);
    mbo_ref_sq sqs[$];
    mbo_ref_sq busy_sqs[$];
    mbo_ref_cmd cmds[$];
    mbo_ref_cmd busy_cmds[$];
    int queues = TB_IOQ_PER_FUNC < 8 ? TB_IOQ_PER_FUNC : 8;
    int unsigned floor_bytes = 4096;
    int unsigned trigger_bytes = 6144;
    int unsigned hold_cycles = 60;
    int unsigned quiet_window = 4000;
    int unsigned other_floor = ID_WR_NUM / 2;
    int unsigned delay = $urandom_range(0, 400);
    int unsigned peak = 0;
    int unsigned waited = 0;
    int unsigned polls = 0;
    int unsigned lost = 0;
    int unsigned unwritten = 0;
    int unsigned violations;
    int unsigned waiting;
    int unsigned busy;
    int unsigned others;
    bit ready;
    bit [63:0] mark;
    bit [63:0] line;
    bit [63:0] reopen;
    bit [31:0] value;
    watch.clear();
    make_queues(h, queues, sqs);

    // Start the other function first, so that its writes fill the IDs
    if (busy_host != null) begin
      make_queues(busy_host, queues, busy_sqs);
      b_low = 460;
      b_high = 690;
      late_fn = busy_host.fn;
      late_cycles = 460;
      queue_reads(busy_host, busy_sqs, 128, busy_cmds);
      while (watch.ids_busy(1) < ID_WR_NUM && waited < 20000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      env.note($sformatf("tests: round %0d, function %0d holds %0d of %0d data write IDs with writes answered after %0d to %0d cycles",
                         round, busy_host.fn, watch.ids_busy(1), ID_WR_NUM, b_low + late_cycles,
                         b_high + late_cycles));
    end

    // Submit the reads
    queue_reads(h, sqs, 128, cmds);
    env.note($sformatf("tests: round %0d, %0d reads of 8 KiB rung on %0d SQs of function %0d, its host writes answered after %0d to %0d cycles",
                       round, cmds.size(), queues, h.fn, b_low, b_high));

    // Wait for every data write ID to be held with whole blocks queued behind them, with no
    // write response on its way to the port
    waited = 0;
    do begin
      @(posedge env.vif.clk);
      waited++;
      waiting = watch.waiting_bytes();
      if (waiting > peak) peak = waiting;
      ready = watch.ids_busy() == ID_WR_NUM && waiting >= trigger_bytes &&
          env.mem.b_ready_ids.size() == 0 && env.mem.b_current == null &&
          (busy_host == null || watch.ids_busy(1) >= other_floor);
      if (ready && delay != 0) begin
        delay--;
        ready = 0;
      end
    end while (!ready && waited < 60000);
    env.note($sformatf("tests: round %0d, %0d of %0d data write IDs held (%0d by other functions) and %0d bytes of whole blocks waiting for AW after %0d cycles (at most %0d seen)",
                       round, watch.ids_busy(), ID_WR_NUM, watch.ids_busy(1), waiting, waited,
                       peak));

    // Hold the write responses across the CC.EN clear
    hold_b(hold_cycles);
    h.halted = 1;
    void'(model.expect_record(EVT_DISABLED, h.fn));
    expect_disable_records(h.fn);
    watch.armed = 1;
    watch.logging = 1;
    h.reg_write(14'h14, cc_value(h, 0, 0));
    mark = h.last_response;
    watch.armed = 0;
    disable_started(h, mark);
    waiting = watch.waiting_at.exists(mark) ? watch.waiting_at[mark] : 0;
    busy = watch.ids_at.exists(mark) ? watch.ids_at[mark] : 0;
    others = watch.other_ids_at.exists(mark) ? watch.other_ids_at[mark] : 0;
    env.note($sformatf("tests: round %0d, CC.EN clear answered at cycle %0d with %0d of %0d data write IDs held (%0d by other functions) and %0d bytes of whole blocks taken on D2H and not yet on AW",
                       round, mark, busy, ID_WR_NUM, others, waiting));

    // Poll CSTS until RDY reads clear
    do begin
      h.reg_read(14'h1C, value);
      polls++;
    end while (value[0] && polls < 20000);
    line = h.last_response;
    expect_true(!value[0],
                $sformatf("disable_queued_write: CSTS.RDY still set after %0d reads", polls));
    disable_finished(h, "disable");
    env.note($sformatf("tests: round %0d, CSTS.RDY read 0 at cycle %0d, %0d cycles after the CC.EN clear, %0d data writes of function %0d put on AW in between",
                       round, line, line - mark, watch.count_between(watch.aw_log, mark, line + 1),
                       h.fn));

    // Keep the function disabled while the back end and the other function finish
    repeat (quiet_window) @(posedge env.vif.clk);
    if (busy_host != null) begin
      busy_host.wait_done();
      busy_host.settle();
    end
    tags_return(h, "disable_queued_write");
    reopen = env.cycle;
    watch.logging = 0;
    violations = watch.check_quiet(line, reopen);
    env.note($sformatf("tests: round %0d, %0d AW handshakes, %0d W beats, %0d committed writes and %0d write responses of function %0d logged from the CC.EN clear to cycle %0d, %0d after CSTS.RDY cleared",
                       round, watch.count_between(watch.aw_log, mark - 1, reopen),
                       watch.count_between(watch.w_log, mark - 1, reopen),
                       watch.count_between(watch.write_log, mark - 1, reopen),
                       watch.count_between(watch.b_log, mark - 1, reopen), h.fn, reopen,
                       violations));

    // Floor of the case
    foreach (cmds[i]) begin
      if (!cmds[i].disable_lost) continue;
      lost++;
      if (cmds[i].written_count < cmds[i].length) unwritten++;
    end
    env.note($sformatf("tests: round %0d, %0d of %0d reads lost with the queues, %0d of them not fully written",
                       round, lost, cmds.size(), unwritten));
    expect_true(busy == ID_WR_NUM,
                $sformatf("disable_queued_write: round %0d, %0d of %0d data write IDs held at the CC.EN clear",
                          round, busy, ID_WR_NUM));
    expect_true(busy_host == null || others >= other_floor,
                $sformatf("disable_queued_write: round %0d, %0d data write IDs held by other functions at the CC.EN clear, at least %0d needed",
                          round, others, other_floor));
    expect_true(waiting >= floor_bytes,
                $sformatf("disable_queued_write: round %0d, %0d bytes of whole blocks waiting for AW at the CC.EN clear, at least %0d needed",
                          round, waiting, floor_bytes));
    expect_true(unwritten != 0,
                $sformatf("disable_queued_write: round %0d, every read was written before the disable finished",
                          round));

    // Restore the write responses and enable again
    late_fn = -1;
    b_low = 800;
    b_high = 1150;
    reenable(h);
  endtask

  // Reads of 8 KiB on eight SQs with host writes answered 800 to 1,150 cycles (1.4 to 2 us)
  // after their AW, so every data write ID is held and whole blocks queue behind them. CC.EN of
  // function 0 is cleared while they wait, in two rounds, and in the SR-IOV build in a third
  // round in which function 1 holds most write IDs with writes of its own. No AW, W beat or
  // committed write of function 0 may follow the CSTS read that returns RDY clear, and no
  // write of it may be answered after that read, until the host sets CC.EN again.
  static task disable_queued_write();
    int fns[$] = '{0};
    mbo_write_watch watch;
    mbo_ref_sq sqs[$];
    if (TB_FUNCS > 1) fns.push_back(1);
    start(fns, 0, 1024);
    env.mem.latency = 40;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 40;
    b_low = 800;
    b_high = 1150;
    env.be.min_service = 1;
    env.be.max_service = 20;
    env.be.max_packet_beats = 16;
    env.d2h_port.max_open_tags = 32;
    watch = new(env, sb, model, 0);
    env.mem.add_observer(watch);
    fork
      slow_b();
      delay_late_fn();
      watch.run();
    join_none
    for (int round = 0; round < 2; round++) queued_write_round(watch, round, hosts[0], null);
    if (TB_FUNCS > 1) queued_write_round(watch, 2, hosts[0], hosts[1]);

    // Traffic resumes on new queues
    host = hosts[0];
    pairs(2, 16, 16, sqs);
    rw_traffic(sqs, 4, 20);
    watch.stopped = 1;
    final_all();
  endtask

  // D2H reads of 4 bytes to 12 KiB on two SQs, two thirds of them sent with 1 to 40 beats past
  // their length. The back end sends the completion right after the last beat, so the excess
  // beats always come before it. Every such command must give an ERR_D2H_EXCESS record with its
  // tag, taken on the error port before its CQE write is first offered, and no other command
  // may give one.
  static task excess_before_cpl();
    mbo_ref_sq sqs[$];
    mbo_excess_watch probe;
    mbo_ref_cmd cmds[$];
    int unsigned choices[8] = '{1, 2, 3, 5, 8, 16, 17, 40};
    int unsigned total_extra = 0;
    int unsigned tight = 0;
    int unsigned behind = 0;
    int unsigned split = 0;
    int unsigned joined = 0;
    int unsigned held = 0;
    int unsigned shown = 0;
    setup(env, 0, 512);
    env.fw.set_opcode(0, 8'h82, DIR_D2H, LEN_DWORDS);
    model.set_opcode(0, 8'h82, DIR_D2H, LEN_DWORDS);
    pairs(2, 32, 32, sqs);
    host.db_pct = 0;
    env.be.min_service = 1;
    env.be.max_service = 30;
    env.be.max_packet_beats = 4;
    env.mem.latency = 20;
    env.fw.err_drain_gap = 40;
    probe = new(env, sb);
    env.mem.add_observer(probe);
    fork
      probe.run();
    join_none

    // Submit the reads and choose the stretched ones
    for (int n = 0; n < 40; n++) begin
      mbo_ref_cmd c;
      int unsigned length = 4 * $urandom_range(1, 3072);
      d2h_read(sqs[n % 2], length, $urandom_range(0, 1) != 0 ? 4 * $urandom_range(1, 1023) : 0,
               c);
      cmds.push_back(c);
      if (n % 3 != 2) begin
        probe.extra[c] = choices[$urandom_range(0, 7)];
        total_extra += probe.extra[c];
      end
    end
    // The specification gives no count of ERR_D2H_EXCESS records per command, so only the
    // lower bound is checked here and the probe checks that each stretched command has one
    void'(model.expect_record(ERR_D2H_EXCESS, host.fn, -1, -1, probe.extra.num(), 1 << 20));
    foreach (sqs[i]) host.ring(sqs[i]);
    env.note($sformatf("tests: %0d D2H reads rung, %0d of them with %0d beats past their length in all",
                       cmds.size(), probe.extra.num(), total_extra));
    host.final_check();
    probe.stopped = 1;
    env.note($sformatf("tests: %0d ERR_D2H_EXCESS records taken", probe.records_seen));

    // Check each stretched command
    foreach (cmds[i]) begin
      mbo_ref_cmd c = cmds[i];
      int unsigned taken;
      bit [63:0] last;
      string packets = "";
      if (!probe.extra.exists(c)) continue;
      taken = probe.excess_taken.exists(c) ? probe.excess_taken[c] : 0;
      last = probe.last_excess.exists(c) ? probe.last_excess[c] : 0;
      if (probe.split.exists(c)) packets = " in packets of their own";
      if (shown < 12 || !probe.record_cycle.exists(c) || !probe.cqe_issue.exists(c)) begin
        env.note($sformatf("tests: %s tag %0d, %0d bytes, %0d of %0d extra beats taken by cycle %0d%s, completion %0d, last data write response %0d, %0d records, first taken %0d, CQE offered %0d",
                           c.name(), c.tag, c.length, taken, probe.extra[c], last, packets,
                           c.cpl_cycle,
                           probe.last_write_b.exists(c) ? longint'(probe.last_write_b[c]) : -1,
                           probe.records.exists(c) ? probe.records[c] : 0,
                           probe.record_cycle.exists(c) ? longint'(probe.record_cycle[c]) : -1,
                           probe.cqe_issue.exists(c) ? longint'(probe.cqe_issue[c]) : -1));
        shown++;
      end
      expect_true(probe.record_cycle.exists(c),
                  $sformatf("excess_before_cpl: no ERR_D2H_EXCESS record for %s", c.name()));
      expect_true(probe.cqe_issue.exists(c),
                  $sformatf("excess_before_cpl: no CQE seen for %s", c.name()));

      // Floor of the case
      expect_true(probe.job_of.exists(c) && taken == probe.extra[c] && c.cpl_sent &&
                  last < c.cpl_cycle,
                  $sformatf("excess_before_cpl: %s did not take all %0d extra beats before its completion (%0d taken)",
                            c.name(), probe.extra[c], taken));
      if (c.cpl_sent && taken != 0 && c.cpl_cycle - last <= 4) tight++;
      if (probe.record_cycle.exists(c) && probe.record_cycle[c] > c.cpl_cycle) behind++;
      if (probe.record_cycle.exists(c) && probe.last_write_b.exists(c) &&
          probe.record_cycle[c] > probe.last_write_b[c])
        held++;
      if (probe.split.exists(c)) split++;
      else joined++;
    end
    env.note($sformatf("tests: %0d stretched commands, %0d completed within 4 cycles of their last extra beat, %0d with the record taken after the completion and %0d after the last data write response, %0d with the extra beats in packets of their own and %0d inside the last packet",
                       probe.extra.num(), tight, behind, held, split, joined));
    expect_true(2 * tight >= probe.extra.num(),
                $sformatf("excess_before_cpl: only %0d of %0d completions came within 4 cycles of their last extra beat",
                          tight, probe.extra.num()));
    expect_true(held != 0,
                "excess_before_cpl: every record was taken before the last data write response of its command, so no CQE waited for its record alone");
    expect_true(split != 0 && joined != 0,
                $sformatf("excess_before_cpl: %0d commands with extra beats in packets of their own and %0d inside the last packet, both needed",
                          split, joined));
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "disable_queued_write": disable_queued_write();
      "excess_before_cpl": excess_before_cpl();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
