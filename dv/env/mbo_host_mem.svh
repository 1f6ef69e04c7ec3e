// Host memory model

class mbo_mem_page;
  byte unsigned bytes[4096];

  function new(longint unsigned page_addr);
    foreach (bytes[i]) bytes[i] = mbo_mem_pattern(page_addr + longint'(i));
  endfunction
endclass

class mbo_mem_error;
  longint unsigned lo;
  longint unsigned hi;
  bit on_write;
  int count;
  bit [1:0] resp;
endclass

class mbo_mem_delay;
  longint unsigned lo;
  longint unsigned hi;
  int unsigned cycles;
endclass

class mbo_mem_read;
  mbo_mem_access access;
  bit [HID_W-1:0] id;
  int unsigned beats;
  int unsigned beat;
  bit [1:0] resp;
  logic [HDATA_W-1:0] data[];
  bit arrived;
endclass

class mbo_mem_write;
  mbo_mem_access access;
  bit [HID_W-1:0] id;
  int unsigned beats;
  int unsigned beat;
  bit [63:0] aw_cycle;
  bit [1:0] resp;
  bit due;
endclass

class mbo_host_mem;
  mbo_env env;
  virtual mbo_tb_if vif;

  // Knobs
  int unsigned latency = 460;
  int unsigned ar_bp_pct = 0;
  int unsigned aw_bp_pct = 0;
  int unsigned w_bp_pct = 0;
  int unsigned r_gap_pct = 0;
  bit reorder = 0;
  bit interleave = 0;
  int unsigned reorder_spread = 64;
  int unsigned max_reads = 256;
  int unsigned max_writes = 256;
  // AWREADY only once a W beat is valid or held ahead of its address, as AXI allows
  bit aw_after_w = 0;

  // W bursts allowed on the bus ahead of the AW offers
  int unsigned w_lead_limit = 8;

  // Read latency range of single IDs, in place of the latency and spread above
  int unsigned id_latency_min[int];
  int unsigned id_latency_max[int];

  // Storage
  mbo_mem_page pages[longint unsigned];
  mbo_mem_error errors[$];
  mbo_mem_delay delays[$];
  mbo_mem_observer observers[$];

  // Registered 4 KiB frames, checked on every access when enabled
  bit check_frames = 0;
  bit frame_ok[longint unsigned];
  longint unsigned stray_accesses;

  // Read state
  bit ar_waiting;
  bit [63:0] ar_valid_since;
  mbo_mem_read read_queue[64][$];
  mbo_mem_read read_wheel[longint unsigned][$];
  int unsigned read_ready_ids[$];
  mbo_mem_read read_current;
  int unsigned reads_outstanding;

  // Write state
  bit aw_waiting;
  bit [63:0] aw_valid_since;
  mbo_mem_write aw_queue[$];
  logic [HDATA_W-1:0] w_early_data[$];
  logic [HSTRB_W-1:0] w_early_strb[$];
  bit w_early_last[$];
  bit [63:0] w_lead_cycles[$];
  bit w_started;
  mbo_mem_write b_queue[64][$];
  mbo_mem_write b_wheel[longint unsigned][$];
  int unsigned b_ready_ids[$];
  mbo_mem_write b_current;
  int unsigned writes_outstanding;

  // Next outputs
  bit ar_ready;
  bit aw_ready;
  bit w_ready;

  // Statistics
  longint unsigned read_count;
  longint unsigned write_count;
  longint unsigned r_beats;
  longint unsigned w_beats;
  int unsigned w_lead_max;

  function new(mbo_env env, virtual mbo_tb_if vif);
    this.env = env;
    this.vif = vif;
    void'($value$plusargs("W_LEAD_LIMIT=%d", w_lead_limit));
  endfunction

  // Backdoor access
  function mbo_mem_page page_for_write(longint unsigned addr);
    longint unsigned page_addr = addr & ~64'hFFF;
    if (!pages.exists(page_addr)) pages[page_addr] = new(page_addr);
    return pages[page_addr];
  endfunction

  function byte unsigned read_byte(longint unsigned addr);
    longint unsigned page_addr = addr & ~64'hFFF;
    if (pages.exists(page_addr)) return pages[page_addr].bytes[addr[11:0]];
    return mbo_mem_pattern(addr);
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned value);
    mbo_mem_page page = page_for_write(addr);
    page.bytes[addr[11:0]] = value;
  endfunction

  function void write(longint unsigned addr, byte unsigned data[]);
    foreach (data[i]) write_byte(addr + longint'(i), data[i]);
  endfunction

  function void read(longint unsigned addr, int unsigned len, output byte unsigned data[]);
    data = new[len];
    foreach (data[i]) data[i] = read_byte(addr + longint'(i));
  endfunction

  function void fill(longint unsigned addr, int unsigned len, byte unsigned value);
    for (int unsigned i = 0; i < len; i++) write_byte(addr + longint'(i), value);
  endfunction

  function void write32(longint unsigned addr, int unsigned value);
    for (int i = 0; i < 4; i++) write_byte(addr + longint'(i), value[8*i+:8]);
  endfunction

  function int unsigned read32(longint unsigned addr);
    int unsigned value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + longint'(i));
    return value;
  endfunction

  function void write64(longint unsigned addr, longint unsigned value);
    for (int i = 0; i < 8; i++) write_byte(addr + longint'(i), value[8*i+:8]);
  endfunction

  function longint unsigned read64(longint unsigned addr);
    longint unsigned value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = read_byte(addr + longint'(i));
    return value;
  endfunction

  // Error injection and observers
  function void add_error(longint unsigned lo, longint unsigned hi, bit on_write, int count = -1,
                          bit [1:0] resp = RESP_SLVERR);
    mbo_mem_error error = new;
    error.lo = lo;
    error.hi = hi;
    error.on_write = on_write;
    error.count = count;
    error.resp = resp;
    errors.push_back(error);
  endfunction

  // Extra read latency for a range, to hold chosen reads in flight
  function void add_delay(longint unsigned lo, longint unsigned hi, int unsigned cycles);
    mbo_mem_delay delay = new;
    delay.lo = lo;
    delay.hi = hi;
    delay.cycles = cycles;
    delays.push_back(delay);
  endfunction

  function void set_id_latency(int id, int unsigned lo, int unsigned hi);
    id_latency_min[id] = lo;
    id_latency_max[id] = hi;
  endfunction

  function int unsigned extra_latency(longint unsigned lo, longint unsigned hi);
    foreach (delays[i]) if (lo < delays[i].hi && hi > delays[i].lo) return delays[i].cycles;
    return 0;
  endfunction

  function void register_frames(longint unsigned lo, longint unsigned len);
    for (longint unsigned frame = lo & ~64'hFFF; frame < lo + len; frame += 64'h1000)
      frame_ok[frame] = 1;
  endfunction

  function void unregister_frames(longint unsigned lo, longint unsigned len);
    for (longint unsigned frame = lo & ~64'hFFF; frame < lo + len; frame += 64'h1000)
      frame_ok.delete(frame);
  endfunction

  function void check_frame(string kind, bit [HID_W-1:0] id, longint unsigned lo,
                            longint unsigned hi);
    if (!check_frames) return;
    for (longint unsigned frame = lo & ~64'hFFF; frame < hi; frame += 64'h1000) begin
      if (!frame_ok.exists(frame)) begin
        stray_accesses++;
        env.fail($sformatf("host %s id %0d at %h, %0d bytes, outside every registered page", kind,
                           id, lo, hi - lo));
        return;
      end
    end
  endfunction

  function void clear_errors();
    errors.delete();
  endfunction

  function void add_observer(mbo_mem_observer observer);
    observers.push_back(observer);
  endfunction

  function bit [1:0] error_response(longint unsigned lo, longint unsigned hi, bit is_write);
    foreach (errors[i]) begin
      if (errors[i].on_write == is_write && errors[i].count != 0 && lo < errors[i].hi &&
          hi > errors[i].lo) begin
        if (errors[i].count > 0) errors[i].count--;
        return errors[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  // Burst rule checks
  function void check_burst(string kind, bit [HID_W-1:0] id, longint unsigned addr,
                            int unsigned beats, bit [2:0] size, bit [1:0] burst);
    if (size != 3'(HSIZE_BEAT))
      env.fail($sformatf("host %s id %0d addr %h: size %0d, expected 5", kind, id, addr, size));
    if (burst != 2'b01)
      env.fail($sformatf("host %s id %0d addr %h: burst type %0d, expected INCR", kind, id, addr,
                         burst));
    if ((addr & 64'hFFF & ~64'h1F) + 64'(32 * beats) > 64'h1000)
      env.fail($sformatf("host %s id %0d addr %h, %0d beats, crosses a 4 KiB boundary", kind, id,
                         addr, beats));

    // Data movers keep every burst inside one 512-byte block
    if (int'(id) < ID_RD_NUM && (addr & 64'h1E0) + 64'(32 * beats) > 64'h200)
      env.fail($sformatf("host %s id %0d addr %h, %0d beats, crosses a 512-byte block", kind, id,
                         addr, beats));
  endfunction

  // AR handshake
  function void accept_read();
    mbo_mem_read burst = new;
    mbo_mem_access access = new;
    longint unsigned addr = vif.m_axi_araddr;
    mbo_mem_page page;
    longint unsigned ready_cycle;

    burst.id = vif.m_axi_arid;
    burst.beats = int'(vif.m_axi_arlen) + 1;
    check_burst("read", burst.id, addr, burst.beats, vif.m_axi_arsize, vif.m_axi_arburst);
    if (addr[4:0] != 0) env.fail($sformatf("host read id %0d addr %h not 32-byte aligned", burst.id,
                                           addr));

    access.is_write = 0;
    access.id = burst.id;
    access.fn = vif.m_axi_aruser;
    access.addr = addr;
    access.base = addr;
    access.len = 32 * burst.beats;
    access.cycle = env.cycle;
    access.issue_cycle = ar_valid_since;
    ar_waiting = 0;
    check_frame("read", burst.id, addr, addr + 64'(access.len));
    burst.resp = error_response(addr, addr + 64'(access.len), 0);
    access.resp = burst.resp;
    burst.access = access;

    // Take the data now, so the observer and the R beats agree.
    burst.data = new[burst.beats];
    page = pages.exists(addr & ~64'hFFF) ? pages[addr & ~64'hFFF] : null;
    if (observers.size() != 0) access.data = new[access.len];
    for (int unsigned beat = 0; beat < burst.beats; beat++) begin
      logic [HDATA_W-1:0] line;
      for (int unsigned k = 0; k < 32; k++) begin
        longint unsigned byte_addr = addr + 64'(32 * beat + k);
        byte unsigned value;
        value = page != null ? page.bytes[byte_addr[11:0]] : mbo_mem_pattern(byte_addr);
        line[8*k+:8] = value;
        if (observers.size() != 0) access.data[32*beat+k] = value;
      end
      burst.data[beat] = burst.resp == RESP_OKAY ? line : '0;
    end

    read_queue[burst.id].push_back(burst);
    reads_outstanding++;
    read_count++;
    if (id_latency_min.exists(int'(burst.id)))
      ready_cycle = env.cycle + 64'($urandom_range(id_latency_min[int'(burst.id)],
                                                   id_latency_max[int'(burst.id)])) +
          64'(extra_latency(addr, addr + 64'(access.len)));
    else
      ready_cycle = env.cycle + 64'(latency) + 64'(reorder ? $urandom_range(0, reorder_spread) : 0) +
          64'(extra_latency(addr, addr + 64'(access.len)));
    read_wheel[ready_cycle].push_back(burst);
    foreach (observers[i]) observers[i].access(access);
  endfunction

  // AW handshake
  function void accept_aw();
    mbo_mem_write burst = new;
    mbo_mem_access access = new;
    longint unsigned addr = vif.m_axi_awaddr;

    burst.id = vif.m_axi_awid;
    burst.beats = int'(vif.m_axi_awlen) + 1;
    burst.aw_cycle = env.cycle;
    check_burst("write", burst.id, addr, burst.beats, vif.m_axi_awsize, vif.m_axi_awburst);

    access.is_write = 1;
    access.id = burst.id;
    access.fn = vif.m_axi_awuser;
    access.addr = addr;
    access.base = addr & ~64'h1F;
    access.issue_cycle = aw_valid_since;
    access.aw_cycle = env.cycle;
    if (w_lead_cycles.size() != 0) access.w_cycle = w_lead_cycles.pop_front();
    aw_waiting = 0;
    access.len = 32 * burst.beats;
    access.data = new[access.len];
    access.strb = new[access.len];
    burst.access = access;
    check_frame("write", burst.id, access.base, access.base + 64'(access.len));

    aw_queue.push_back(burst);
    b_queue[burst.id].push_back(burst);
    writes_outstanding++;
    write_count++;

    // Assign W beats that arrived ahead of their address
    while (w_early_data.size() != 0 && aw_queue.size() != 0) begin
      void'(take_w_beat(w_early_data.pop_front(), w_early_strb.pop_front(),
                        w_early_last.pop_front()));
    end
  endfunction

  // First W beat of a burst on the bus, which can come before its AW
  function void w_burst_start();
    int unsigned lead;
    w_started = 1;
    if (aw_queue.size() != 0) begin
      aw_queue[0].access.w_cycle = env.cycle;
      return;
    end
    w_lead_cycles.push_back(env.cycle);
    lead = w_lead_cycles.size() - int'(vif.m_axi_awvalid === 1'b1);
    if (lead > w_lead_max) w_lead_max = lead;
    if (lead > w_lead_limit)
      env.fail($sformatf("host W burst %0d ahead of the AW offers, at most %0d allowed", lead,
                         w_lead_limit));
  endfunction

  // W handshake
  function void accept_w();
    w_beats++;
    if (vif.m_axi_wlast) w_started = 0;
    if (aw_queue.size() == 0) begin
      w_early_data.push_back(vif.m_axi_wdata);
      w_early_strb.push_back(vif.m_axi_wstrb);
      w_early_last.push_back(vif.m_axi_wlast);
      return;
    end
    void'(take_w_beat(vif.m_axi_wdata, vif.m_axi_wstrb, vif.m_axi_wlast));
  endfunction

  function bit take_w_beat(logic [HDATA_W-1:0] data, logic [HSTRB_W-1:0] strb, bit last);
    mbo_mem_write burst = aw_queue[0];
    mbo_mem_access access = burst.access;
    bit expect_last = burst.beat == burst.beats - 1;

    if (last != expect_last)
      env.fail($sformatf("host write id %0d addr %h: WLAST %0d on beat %0d of %0d", burst.id,
                         access.addr, last, burst.beat, burst.beats));
    if (burst.beat == 0) begin
      int unsigned offset = int'(access.addr[4:0]);
      if ((strb & ((32'd1 << offset) - 1)) != 0 || !strb[offset])
        env.fail($sformatf("host write id %0d addr %h: first beat strobes %h", burst.id,
                           access.addr, strb));
    end
    for (int unsigned k = 0; k < 32; k++) begin
      access.data[32*burst.beat+k] = data[8*k+:8];
      access.strb[32*burst.beat+k] = strb[k];
    end
    burst.beat++;
    if (burst.beat == burst.beats) begin
      void'(aw_queue.pop_front());
      commit_write(burst);
      return 1;
    end
    return 0;
  endfunction

  // Last W beat of a burst
  function void commit_write(mbo_mem_write burst);
    mbo_mem_access access = burst.access;
    longint unsigned first = 0;
    longint unsigned last = 0;
    bit any = 0;
    longint unsigned ready_cycle;

    foreach (access.strb[i]) begin
      if (access.strb[i]) begin
        if (!any) first = access.base + 64'(i);
        last = access.base + 64'(i);
        any = 1;
      end
    end
    burst.resp = any ? error_response(first, last + 1, 1) : RESP_OKAY;
    access.resp = burst.resp;
    access.cycle = env.cycle;
    if (burst.resp == RESP_OKAY) begin
      mbo_mem_page page = null;
      longint unsigned page_addr = '1;
      foreach (access.strb[i]) begin
        longint unsigned addr = access.base + 64'(i);
        if (!access.strb[i]) continue;
        if ((addr & ~64'hFFF) != page_addr) begin
          page_addr = addr & ~64'hFFF;
          page = page_for_write(addr);
        end
        page.bytes[addr[11:0]] = access.data[i];
      end
    end
    foreach (observers[i]) observers[i].access(access);

    ready_cycle = burst.aw_cycle + 64'(latency) +
        64'(reorder ? $urandom_range(0, reorder_spread) : 0);
    if (ready_cycle <= env.cycle) ready_cycle = env.cycle + 1;
    b_wheel[ready_cycle].push_back(burst);
  endfunction

  // R channel
  function void read_beat_done();
    mbo_mem_read burst = read_current;
    burst.beat++;
    r_beats++;
    read_current = null;
    if (burst.beat == 1) foreach (observers[i]) observers[i].read_started(burst.access);
    if (burst.beat == burst.beats) begin
      void'(read_queue[burst.id].pop_front());
      reads_outstanding--;
      foreach (observers[i]) observers[i].read_done(burst.access);
      if (read_queue[burst.id].size() != 0 && read_queue[burst.id][0].arrived)
        read_ready_ids.push_back(int'(burst.id));
    end else if (interleave) begin
      read_ready_ids.push_back(int'(burst.id));
    end else begin
      read_current = burst;
    end
  endfunction

  function void read_pick();
    int unsigned index;
    if (read_current != null || read_ready_ids.size() == 0 || mbo_chance(r_gap_pct)) return;
    index = reorder ? $urandom_range(0, read_ready_ids.size() - 1) : 0;
    read_current = read_queue[read_ready_ids[index]][0];
    read_ready_ids.delete(index);
  endfunction

  // B channel
  function void b_done();
    mbo_mem_write burst = b_current;
    void'(b_queue[burst.id].pop_front());
    writes_outstanding--;
    b_current = null;
    if (b_queue[burst.id].size() != 0 && b_queue[burst.id][0].due)
      b_ready_ids.push_back(int'(burst.id));
  endfunction

  function void b_pick();
    int unsigned index;
    if (b_current != null || b_ready_ids.size() == 0) return;
    index = reorder ? $urandom_range(0, b_ready_ids.size() - 1) : 0;
    b_current = b_queue[b_ready_ids[index]][0];
    b_ready_ids.delete(index);
  endfunction

  // Per-cycle update before the edge
  function void sample();
    // Note the first cycle of each AR and AW request, its issue cycle
    if (vif.m_axi_arvalid && !ar_waiting) begin
      ar_waiting = 1;
      ar_valid_since = env.cycle;
    end
    if (vif.m_axi_awvalid && !aw_waiting) begin
      aw_waiting = 1;
      aw_valid_since = env.cycle;
    end
    if (vif.m_axi_wvalid && !w_started) w_burst_start();

    if (vif.m_axi_arvalid && ar_ready) accept_read();
    if (vif.m_axi_awvalid && aw_ready) accept_aw();
    if (vif.m_axi_wvalid && w_ready) accept_w();
    if (read_current != null && vif.m_axi_rready) read_beat_done();
    if (b_current != null && vif.m_axi_bready) b_done();

    if (read_wheel.exists(env.cycle)) begin
      foreach (read_wheel[env.cycle][i]) begin
        mbo_mem_read burst = read_wheel[env.cycle][i];
        burst.arrived = 1;
        if (read_queue[burst.id][0] == burst) read_ready_ids.push_back(int'(burst.id));
      end
      read_wheel.delete(env.cycle);
    end
    if (b_wheel.exists(env.cycle)) begin
      foreach (b_wheel[env.cycle][i]) begin
        mbo_mem_write burst = b_wheel[env.cycle][i];
        burst.due = 1;
        if (b_queue[burst.id][0] == burst) b_ready_ids.push_back(int'(burst.id));
      end
      b_wheel.delete(env.cycle);
    end

    read_pick();
    b_pick();
    ar_ready = !mbo_chance(ar_bp_pct) && reads_outstanding < max_reads;
    aw_ready = !mbo_chance(aw_bp_pct) && writes_outstanding < max_writes &&
        (!aw_after_w || vif.m_axi_wvalid || w_early_data.size() != 0);
    w_ready = !mbo_chance(w_bp_pct);
  endfunction

  // AWREADY only in a cycle whose WVALID is high, drawn at this percentage of them (0 for off).
  // It is drawn after the edge from the WVALID the block drives in that cycle.
  int unsigned aw_in_w_pct = 0;

  // Outputs after the edge
  function void drive();
    if (aw_in_w_pct != 0)
      aw_ready = vif.m_axi_wvalid === 1'b1 && writes_outstanding < max_writes &&
          mbo_chance(aw_in_w_pct);
    vif.m_axi_arready <= ar_ready;
    vif.m_axi_awready <= aw_ready;
    vif.m_axi_wready <= w_ready;
    if (read_current != null) begin
      vif.m_axi_rvalid <= 1'b1;
      vif.m_axi_rid <= read_current.id;
      vif.m_axi_rdata <= read_current.data[read_current.beat];
      vif.m_axi_rresp <= read_current.resp;
      vif.m_axi_rlast <= read_current.beat == read_current.beats - 1;
    end else begin
      vif.m_axi_rvalid <= 1'b0;
      vif.m_axi_rlast <= 1'b0;
    end
    if (b_current != null) begin
      vif.m_axi_bvalid <= 1'b1;
      vif.m_axi_bid <= b_current.id;
      vif.m_axi_bresp <= b_current.resp;
    end else begin
      vif.m_axi_bvalid <= 1'b0;
    end
  endfunction

  // Device reset keeps the memory content and drops everything in flight
  function void reset();
    foreach (read_queue[i]) read_queue[i].delete();
    foreach (b_queue[i]) b_queue[i].delete();
    read_wheel.delete();
    b_wheel.delete();
    read_ready_ids.delete();
    b_ready_ids.delete();
    aw_queue.delete();
    w_early_data.delete();
    w_early_strb.delete();
    w_early_last.delete();
    w_lead_cycles.delete();
    w_started = 0;
    read_current = null;
    b_current = null;
    ar_waiting = 0;
    aw_waiting = 0;
    reads_outstanding = 0;
    writes_outstanding = 0;
    ar_ready = 0;
    aw_ready = 0;
    w_ready = 0;
  endfunction
endclass
