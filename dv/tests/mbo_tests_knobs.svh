// Knob-driven traffic test

class mbo_tests_knobs extends mbo_tests_reset;
  static int knob[string];
  static string knob_path;
  static int threads;
  static int unsigned injected[string];
  static int msg_base;
  static int disables;

  // Defaults, which also name every knob a file may set
  static function void defaults();
    knob["functions"] = 1;
    knob["mps"] = 0;
    knob["queues"] = 4;
    knob["sq_depth_min"] = 8;
    knob["sq_depth_max"] = 32;
    knob["cq_depth_min"] = 8;
    knob["cq_depth_max"] = 32;
    knob["commands"] = 12;
    knob["gap_max"] = 40;
    knob["db_pct"] = 50;
    knob["db_per_cmd"] = 0;
    knob["head_db_pct"] = 50;
    knob["wrr"] = 0;
    knob["hpw"] = 3;
    knob["mpw"] = 1;
    knob["lpw"] = 0;
    knob["burst"] = 0;
    knob["write_pct"] = 50;
    knob["blocks_max"] = 16;
    knob["offset_pct"] = 50;
    knob["list_pct"] = 20;
    knob["list_pages_max"] = 16;
    knob["list_offset_pct"] = 50;
    knob["chain_end_pct"] = 20;
    knob["last_slot_pct"] = 10;
    knob["latency"] = 460;
    knob["ar_bp_pct"] = 0;
    knob["aw_bp_pct"] = 0;
    knob["w_bp_pct"] = 0;
    knob["r_gap_pct"] = 0;
    knob["reorder"] = 0;
    knob["interleave"] = 0;
    knob["reorder_spread"] = 64;
    knob["service_min"] = 20;
    knob["service_max"] = 200;
    knob["cmd_bp_pct"] = 0;
    knob["h2d_bp_pct"] = 0;
    knob["packet_beats"] = 16;
    knob["cpl_gap_pct"] = 0;
    knob["d2h_gap_pct"] = 0;
    knob["bar_bp_pct"] = 0;
    knob["mbx_bp_pct"] = 0;
    knob["err_drain_gap"] = 0;
    knob["status_pct"] = 0;
    knob["read_err_pct"] = 0;
    knob["write_err_pct"] = 0;
    knob["list_err_pct"] = 0;
    knob["entry_err_pct"] = 0;
    knob["coal_thr"] = 0;
    knob["coal_time"] = 0;
    knob["coal_tick"] = 5000;
    knob["cd_pct"] = 0;
    knob["disable_at"] = 0;
    knob["reset_at"] = 0;
  endfunction

  static function int k(string name);
    if (!knob.exists(name)) begin
      env.fail($sformatf("knobs: no knob %s", name));
      return 0;
    end
    return knob[name];
  endfunction

  static function int unsigned pick(string lo, string hi);
    int unsigned a = k(lo);
    int unsigned b = k(hi);
    return a <= b ? $urandom_range(a, b) : $urandom_range(b, a);
  endfunction

  static function void count(string kind);
    injected[kind] = injected.exists(kind) ? injected[kind] + 1 : 1;
  endfunction

  // Read name and value pairs, one a line, with # comments
  static function bit read_knobs();
    int fd;
    string line;
    int lines = 0;
    defaults();
    if (!$value$plusargs("KNOBS=%s", knob_path)) begin
      env.fail("knobs: no +KNOBS=<file> given");
      return 0;
    end
    fd = $fopen(knob_path, "r");
    if (fd == 0) begin
      env.fail($sformatf("knobs: cannot open %s", knob_path));
      return 0;
    end
    while ($fgets(line, fd) != 0) begin
      string name;
      int value;
      lines++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%s %d", name, value) != 2) begin
        env.fail($sformatf("knobs: %s line %0d unparsed: %s", knob_path, lines, line));
        continue;
      end
      if (!knob.exists(name)) begin
        env.fail($sformatf("knobs: %s line %0d names no knob: %s", knob_path, lines, name));
        continue;
      end
      knob[name] = value;
    end
    $fclose(fd);
    env.note($sformatf("knobs: %0d knobs, read from %s", knob.size(), knob_path));
    return 1;
  endfunction

  // Clamp what the build or the specification bounds
  static function void clamp();
    if (TB_FUNCS == 1 || k("functions") < 1) knob["functions"] = 1;
    if (k("functions") > TB_FUNCS) knob["functions"] = TB_FUNCS;
    if (k("mps") > 4) knob["mps"] = 4;
    if (k("queues") < 1) knob["queues"] = 1;
    if (k("queues") > TB_IOQ_PER_FUNC) knob["queues"] = TB_IOQ_PER_FUNC;
    foreach (knob[name])
      if (name.len() > 4 && name.substr(name.len() - 4, name.len() - 1) == "_pct" &&
          knob[name] > 100)
        knob[name] = 100;
    if (k("sq_depth_min") < 2) knob["sq_depth_min"] = 2;
    if (k("cq_depth_min") < 2) knob["cq_depth_min"] = 2;
    if (k("sq_depth_max") > 256) knob["sq_depth_max"] = 256;
    if (k("cq_depth_max") > 256) knob["cq_depth_max"] = 256;
    if (k("blocks_max") < 1) knob["blocks_max"] = 1;
    if (k("list_pages_max") < 3) knob["list_pages_max"] = 3;
    if (k("list_pages_max") > (2 << 20) / (4096 << k("mps")))
      knob["list_pages_max"] = (2 << 20) / (4096 << k("mps"));
    if (k("packet_beats") < 1) knob["packet_beats"] = 1;
    if (k("latency") < 8) knob["latency"] = 8;
    if (k("coal_thr") > 255) knob["coal_thr"] = 255;
    if (k("coal_time") > 255) knob["coal_time"] = 255;
    if (k("coal_tick") < 100) knob["coal_tick"] = 100;
    if (k("coal_tick") > 5000) knob["coal_tick"] = 5000;

    // Shrink the lists, then the queues, until the frames fit the region
    while (frames_needed() > frame_limit() && k("list_pages_max") > 3) knob["list_pages_max"]--;
    while (frames_needed() > frame_limit() && k("queues") > 1) knob["queues"]--;
  endfunction

  // Host, back end and firmware settings
  static function void apply_env();
    env.mem.latency = k("latency");
    env.mem.ar_bp_pct = k("ar_bp_pct");
    env.mem.aw_bp_pct = k("aw_bp_pct");
    env.mem.w_bp_pct = k("w_bp_pct");
    env.mem.r_gap_pct = k("r_gap_pct");
    env.mem.reorder = k("reorder") != 0;
    env.mem.interleave = k("interleave") != 0;
    env.mem.reorder_spread = k("reorder_spread") < 1 ? 1 : k("reorder_spread");
    env.mem.check_frames = 1;
    env.be.min_service = k("service_min");
    env.be.max_service = k("service_max") < k("service_min") ? k("service_min") :
        k("service_max");
    env.be.cmd_bp_pct = k("cmd_bp_pct");
    env.be.h2d_bp_pct = k("h2d_bp_pct");
    env.be.max_packet_beats = k("packet_beats");
    env.cpl_port.gap_pct = k("cpl_gap_pct");
    env.d2h_port.gap_pct = k("d2h_gap_pct");
    env.bar.b_bp_pct = k("bar_bp_pct");
    env.fw.mbx_bp_pct = k("mbx_bp_pct");
    env.fw.err_drain_gap = k("err_drain_gap");
  endfunction

  static function void apply_host(mbo_host_driver h);
    h.db_pct = k("db_pct");
    h.db_per_cmd = k("db_per_cmd") != 0;
    h.head_db_pct = k("head_db_pct");
    h.ams = k("wrr") != 0 ? 1 : 0;
  endfunction

  static function bit coalescing();
    return k("coal_thr") != 0 || k("coal_time") != 0;
  endfunction

  // Models, tables and the enable of every function at the knob page size
  static task start_knobs(bit after_reset = 0);
    int fns[$];
    int left;
    for (int f = 0; f < k("functions"); f++) fns.push_back(f);
    left = fns.size();
    model = new;
    sb = new(env, model);
    if (after_reset) begin
      sb.err_seen = env.fw.err_log.size();
      sb.mbx_seen = env.fw.mbx_log.size();
      sb.vendor_seen = env.fw.vendor_h2d.size();
    end
    msg_base = env.msix.msgs.size();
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
    apply_env();
    sb.status_pct = k("status_pct");
    foreach (fns[i]) begin
      automatic mbo_host_driver h = hosts[fns[i]];
      fork
        begin
          apply_host(h);
          h.enable(k("mps"), 32, 32, vectors());
          h.make_frames(frames_needed());
          left--;
        end
      join_none
    end
    while (left != 0) @(posedge env.vif.clk);
    if (coalescing()) begin
      sb.strict_msix = 0;
      env.fw.set_tick(k("coal_tick"));
      intr.tick = k("coal_tick");
      foreach (fns[i]) begin
        env.fw.set_coalesce(fns[i], k("coal_thr"), k("coal_time"));
        intr.thr[fns[i]] = k("coal_thr");
        intr.time_units[fns[i]] = k("coal_time");
      end
    end
    env.note($sformatf("knobs: %0d functions enabled, MPS %0d", fns.size(), k("mps")));
  endtask

  static function int vectors();
    return TB_QUEUES_PER_FUNC < 33 ? TB_QUEUES_PER_FUNC : 33;
  endfunction

  // Frames for two of the longest commands per thread, so that partial allocations cannot
  // deadlock, and for the frames that errors keep out of the pool, in the traffic before and
  // after a disable
  static function int unsigned frames_needed();
    int unsigned per_cmd = k("list_pct") != 0 ? 2 * k("list_pages_max") + 4 : 2;
    int unsigned want = 2 * k("queues") * per_cmd + 64;
    int unsigned errors = 2 * k("commands") * k("queues");
    return k("disable_at") != 0 ? want + 2 * errors : want + errors;
  endfunction

  // Frames are spaced two pages apart inside the function's 256 MiB frame region
  static function int unsigned frame_limit();
    return 32'h1000_0000 / (2 * (4096 << k("mps")));
  endfunction

  // I/O pairs with random depths, in a random class when WRR is on
  static task make_queues(mbo_host_driver h, output mbo_ref_sq sqs[$]);
    if (h.ams != 0) set_arb(h, k("hpw"), k("mpw"), k("lpw"), k("burst"));
    for (int q = 1; q <= k("queues"); q++) begin
      mbo_ref_sq sq;
      bit cd = mbo_chance(k("cd_pct"));
      int vector = q % vectors();
      h.create_cq(q, pick("cq_depth_min", "cq_depth_max"), vector, 1);
      if (cd && coalescing() && vector != 0) begin
        env.fw.set_vector_cd(h.fn, vector, 1);
        intr.cd[model.gq(h.fn, vector)] = 1;
      end
      // Register the ring of a classed SQ, which create_sq_class leaves to its caller
      if (h.ams != 0) begin
        int unsigned depth = pick("sq_depth_min", "sq_depth_max");
        create_sq_class(h, q, depth, q, mbo_class_e'($urandom_range(0, 3)), sq);
        env.mem.register_frames(sq.base, 64'(64 * depth));
      end else h.create_sq(q, pick("sq_depth_min", "sq_depth_max"), q, 0, sq);
      sqs.push_back(sq);
    end
    env.note($sformatf("knobs: function %0d, %0d I/O queue pairs created", h.fn, sqs.size()));
  endtask

  // Data error of one kind on a 32-byte aligned span inside the transfer, its frame kept
  static function void data_error(bit on_write, longint unsigned prp1, longint unsigned prp2,
                                  int unsigned page, int unsigned offset, int unsigned length,
                                  ref longint unsigned frames[$]);
    int unsigned first = page - offset;
    int unsigned at = 32 * $urandom_range(0, (length - 1) / 32);
    longint unsigned addr = at < first ? prp1 + 64'(at) : prp2 + 64'(at - first);
    longint unsigned lo = addr & ~64'h1F;
    longint unsigned frame = lo & ~(64'(page) - 1);
    model.add_error(lo, lo + 32, on_write);
    env.mem.add_error(lo, lo + 32, on_write);
    for (int i = frames.size() - 1; i >= 0; i--) if (frames[i] == frame) frames.delete(i);
    count(on_write ? "data write" : "data read");
  endfunction

  // Give the scoreboard the frames that a fault keeps out of the pool
  // A faulted frame stays out of the pool because its error range stays in the models, but its
  // bytes still belong to the command. Its owner is left in place after the command retires,
  // which is harmless because nothing allocates the frame again.
  static function void own_kept(mbo_ref_cmd c, longint unsigned all[$],
                                longint unsigned pooled[$]);
    if (c == null) return;
    foreach (all[i]) begin
      bit found = 0;
      foreach (pooled[j]) if (pooled[j] == all[i]) found = 1;
      if (!found) sb.frame_owner[all[i]] = c;
    end
  endfunction

  // Block command through PRP1 and PRP2 as a page
  static task block_cmd(mbo_host_driver h, mbo_ref_sq sq, bit write);
    int unsigned page = model.page_size(h.fn);
    int unsigned length = 512 * $urandom_range(1, k("blocks_max"));
    int unsigned offset = 0;
    longint unsigned frames[$];
    longint unsigned all[$];
    longint unsigned frame;
    longint unsigned prp1;
    longint unsigned prp2;
    bit [31:0] nsid;
    int unsigned blocks;
    mbo_ref_cmd c;
    if (length > 2 * page) length = 2 * page;
    if (mbo_chance(k("offset_pct"))) begin
      int unsigned top = 2 * page - length;
      if (top > page - 4) top = page - 4;
      offset = 4 * $urandom_range(0, top / 4);
    end
    nsid = length % 4096 == 0 && $urandom_range(0, 1) != 0 ? 2 : 1;
    blocks = nsid == 2 ? length / 4096 : length / 512;
    h.alloc_frame(frame);
    frames.push_back(frame);
    prp1 = frame + 64'(offset);
    prp2 = {$urandom, $urandom} & ~64'h3;
    if (offset + length > page) begin
      h.alloc_frame(frame);
      frames.push_back(frame);
      prp2 = frame;
    end
    if (h.halted) return;
    if (write) h.fill_random(prp1, prp2, offset, length);
    all = frames;
    if (write && mbo_chance(k("read_err_pct")))
      data_error(0, prp1, prp2, page, offset, length, frames);
    if (!write && mbo_chance(k("write_err_pct")))
      data_error(1, prp1, prp2, page, offset, length, frames);
    h.submit(sq, h.make_sqe(write ? 8'h01 : 8'h02, nsid, prp1, prp2, $urandom, 0,
                            32'(blocks - 1)), c, frames);
    own_kept(c, all, frames);
  endtask

  // List command with a PRP1 offset, list offset, chain position and last-slot choice
  static task list_cmd_knobs(mbo_host_driver h, mbo_ref_sq sq, bit write);
    int unsigned page = model.page_size(h.fn);
    int unsigned pages = $urandom_range(3, k("list_pages_max"));
    int unsigned offset = 0;
    int unsigned length;
    int list_offset = 0;
    int chains[$];
    longint unsigned frames[$];
    longint unsigned all[$];
    longint unsigned prp1;
    longint unsigned prp2;
    bit [31:0] nsid;
    int unsigned blocks;
    mbo_ref_cmd c;
    if (mbo_chance(k("offset_pct"))) offset = 4 * $urandom_range(0, page / 4 - 1);
    length = (pages * page - offset) & ~32'h1FF;
    if (length > 2 * 1024 * 1024) length = 2 * 1024 * 1024;
    if (length <= 2 * page) length = 2 * page + 512;
    pages = (offset + length + page - 1) / page;
    if (mbo_chance(k("last_slot_pct")) && pages - 1 <= page / 8) begin
      list_offset = int'(page) - 8 * int'(pages - 1);
      count("last-slot data");
    end else if (mbo_chance(k("list_offset_pct"))) begin
      list_offset = -1;
    end

    // Only the first chained page starts near its end, because a chain-only page at every
    // step would never finish the list
    if (mbo_chance(k("chain_end_pct"))) begin
      chains.push_back(int'(page) - 8 * $urandom_range(1, 4));
      chains.push_back(0);
    end
    nsid = length % 4096 == 0 && $urandom_range(0, 1) != 0 ? 2 : 1;
    blocks = nsid == 2 ? length / 4096 : length / 512;
    h.build_prps(length, offset, list_offset, chains, prp1, prp2, frames);
    if (h.halted) return;
    all = frames;
    list_fault(prp1, prp2, length, frames);
    h.submit(sq, h.make_sqe(write ? 8'h01 : 8'h02, nsid, prp1, prp2, $urandom, 0,
                            32'(blocks - 1)), c, frames);
    own_kept(c, all, frames);
  endtask

  // List read error or bad entry at a random slot
  static function void list_fault(longint unsigned prp1, longint unsigned prp2,
                                  int unsigned length, ref longint unsigned frames[$]);
    mbo_ref_cmd plan;
    int slot;
    longint unsigned addr;
    bit read_fault = mbo_chance(k("list_err_pct"));
    bit entry_fault = !read_fault && mbo_chance(k("entry_err_pct"));
    if (!read_fault && !entry_fault) return;
    plan = mbo_tests_list::plan_of(length, prp1, prp2);
    if (plan.slot_addr.size() == 0) return;
    slot = mbo_tests_list::pick_slot(plan, mbo_tests_list::where_e'($urandom_range(0, 3)));
    if (read_fault) begin
      longint unsigned block = plan.slot_addr[slot] & ~64'h1FF;
      longint unsigned frame = plan.slot_addr[slot] & ~(64'(plan.page) - 1);
      model.add_error(block, block + 512, 0);
      env.mem.add_error(block, block + 512, 0, -1, $urandom_range(0, 1) != 0 ? RESP_DECERR :
                        RESP_SLVERR);
      for (int i = frames.size() - 1; i >= 0; i--) if (frames[i] == frame) frames.delete(i);
      count("list read");
    end else begin
      if (plan.slot_chain[slot] && slot > 0) slot--;
      if (plan.slot_chain[slot]) return;
      addr = plan.slot_addr[slot];
      env.mem.write64(addr, env.mem.read64(addr) + 64'h200);
      count("list entry");
    end
  endfunction

  // One traffic thread per SQ, stopped by the count or a halted host
  static task traffic_knobs(mbo_host_driver h, mbo_ref_sq sqs[$]);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      threads++;
      fork
        begin
          for (int n = 0; n < k("commands") && !h.halted; n++) begin
            bit write = mbo_chance(k("write_pct"));
            if (mbo_chance(k("list_pct"))) list_cmd_knobs(h, sq, write);
            else block_cmd(h, sq, write);
            repeat ($urandom_range(0, k("gap_max"))) @(posedge env.vif.clk);
          end
          h.ring(sq);
          threads--;
        end
      join_none
    end
  endtask

  static task wait_threads();
    int unsigned waited = 0;
    while (threads != 0 && waited < 2000000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (threads != 0) env.fail($sformatf("knobs: %0d traffic threads still running", threads));
  endtask

  static task all_traffic();
    foreach (hosts[f]) begin
      mbo_ref_sq sqs[$];
      make_queues(hosts[f], sqs);
      traffic_knobs(hosts[f], sqs);
    end
  endtask

  // Disable of function 0 under traffic, then new queues
  static task disable_point();
    int unsigned waited = 0;
    while (waited < k("disable_at") && threads != 0) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("knobs: disable after %0d cycles", waited));
    disable_fn(host);
    wait_threads();
    if (hosts.size() == 1) tags_return(host, "knobs");
    disables++;
    reenable(host, k("mps"));
    apply_host(host);
    if (coalescing()) env.fw.set_coalesce(host.fn, k("coal_thr"), k("coal_time"));
    begin
      mbo_ref_sq sqs[$];
      make_queues(host, sqs);
      traffic_knobs(host, sqs);
    end
  endtask

  // Drop the arbitration and interrupt models of the traffic before a reset
  static function void detach_models();
    mbo_mem_observer kept[$];
    foreach (env.mem.observers[i])
      if (env.mem.observers[i] != arb && env.mem.observers[i] != intr)
        kept.push_back(env.mem.observers[i]);
    env.mem.observers = kept;
  endfunction

  // Reset under traffic, then a fresh start
  static task reset_point();
    int unsigned waited = 0;
    while (waited < k("reset_at") && threads != 0) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("knobs: rst_n asserted after %0d cycles with %0d commands submitted",
                       waited, model.history.size()));
    foreach (hosts[f]) begin
      hosts[f].halted = 1;
      hosts[f].forget_queues();
    end
    sb.stopped = 1;
    detach(sb);
    detach_models();
    env.reset($urandom_range(2, 40));
    wait_threads();
    repeat (5) @(posedge env.vif.clk);

    // Drop the error ranges with the model that predicted them
    env.mem.clear_errors();
    disables = 0;
    start_knobs(1);
    all_traffic();
  endtask

  // Message counts and order of every vector since the last start
  // A vector that becomes due while its message is pending shares that message, so the count
  // of messages has no floor beyond one. Where every CQE makes its vector due at once or by
  // time, the last CQE must be followed by a message. With THR 1 or more and no TIME, at least
  // one message must follow once THR + 1 CQEs are counted beyond the THR that each disable can
  // drop.
  static function void check_coalescing();
    int sent[int];
    for (int i = msg_base; i < env.msix.msgs.size(); i++)
      if (model.msix_vector_at.exists(env.msix.msgs[i].addr)) begin
        int v = model.msix_vector_at[env.msix.msgs[i].addr];
        sent[v] = sent.exists(v) ? sent[v] + 1 : 1;
      end
    foreach (sent[v])
      expect_true(sent[v] <= sb.acked(v), $sformatf("knobs: vector %0d sent %0d messages for %0d CQEs",
                                                  v, sent[v], sb.acked(v)));
    foreach (sb.acked_cqes[v]) begin
      int fn = v / int'(model.queues_per_func);
      int got = sent.exists(v) ? sent[v] : 0;
      int counted = sb.acked_cqes[v] - disables * intr.thr[fn];
      if (intr.immediate(v) || intr.thr[fn] == 0 || intr.time_units[fn] != 0)
        expect_true(sb.msix_followed(v), $sformatf("knobs: vector %0d CQE acknowledged at cycle %0d has no later message",
                                                   v, sb.msix_last_ack[v]));
      else if (counted >= intr.thr[fn] + 1)
        expect_true(got >= 1, $sformatf("knobs: vector %0d sent no message for %0d CQEs with THR %0d",
                                        v, sb.acked_cqes[v], intr.thr[fn]));
    end
    env.note($sformatf("knobs: message counts of %0d vectors checked", sent.size()));
  endfunction

  static task knobs();
    if (!read_knobs()) return;
    clamp();
    foreach (knob[name]) env.note($sformatf("knobs: %s %0d", name, knob[name]));
    start_knobs();
    all_traffic();
    if (k("disable_at") != 0) disable_point();
    if (k("reset_at") != 0) reset_point();
    wait_threads();
    final_all();
    if (coalescing()) begin
      repeat ((k("coal_time") + 1) * k("coal_tick") + 1000) @(posedge env.vif.clk);
      check_coalescing();
    end
    foreach (injected[kind]) env.note($sformatf("knobs: %0d %s faults injected", injected[kind],
                                               kind));
    env.note($sformatf("knobs: %0d commands, %0d consumed", model.history.size(),
                       host.consumed));
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "knobs": knobs();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
