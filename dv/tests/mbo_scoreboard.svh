// Scoreboard of host accesses, streams and completions

typedef class mbo_scoreboard;

class mbo_sb_write;
  mbo_ref_cmd cmd;
  mbo_ref_cq cq;
  bit is_cqe;
endclass

class mbo_sb_be_observer extends mbo_be_observer;
  mbo_scoreboard sb;

  function new(mbo_scoreboard sb);
    this.sb = sb;
  endfunction

  virtual function void command(mbo_cmd_t c);
    sb.on_command(c);
  endfunction

  virtual function void h2d_done(mbo_cmd_t c, byte unsigned data[], bit error_flag);
    sb.on_h2d(c, data, error_flag);
  endfunction

  virtual function void status_for(mbo_cmd_t c, ref bit [14:0] status, ref bit [31:0] dw0,
                                   ref bit [31:0] dw1);
    sb.on_status(c, status, dw0, dw1);
  endfunction

  virtual function void completion_sent(mbo_cpl_req_t request);
    sb.on_completion(request);
  endfunction

  virtual function void h2d_detail(mbo_h2d_data done);
    sb.h2d_last = done;
  endfunction

  virtual function void h2d_cut(mbo_cmd_t c, mbo_h2d_data done);
    sb.on_h2d_cut(c, done);
  endfunction
endclass

class mbo_scoreboard extends mbo_mem_observer;
  mbo_env env;
  mbo_ref_model model;
  mbo_sb_be_observer be_observer;

  // Knobs
  int unsigned status_pct = 0;

  // Reads of an early-completed command may still leave while the completion reaches the movers
  int unsigned early_read_window = 200;

  // Cycles within which two list errors of one command can be found in either order
  int unsigned list_slack = 16;
  bit strict_msix = 1;

  // Cycles from a vector becoming due to its message leaving, the allowance the interrupt
  // model also gives
  int unsigned msix_latency = 300;
  bit msix_trace = $test$plusargs("MSIX_TRACE");
  bit check_bme = 1;

  // Accesses of a function issued after its bus mastering cleared
  longint unsigned bme_on_offer;
  longint unsigned bme_begun;
  int unsigned bme_write_limit = 9;
  bit [63:0] bme_counted_clear[int];
  int unsigned bme_reads_after[int];
  int unsigned bme_writes_after[int];

  // Count every D2H command's data writes against the 512-byte blocks it touches
  bit check_write_bursts;
  longint unsigned bursts_checked;

  // Functions between CSTS.RDY clearing and the next enable
  bit quiet[int];

  // Cycle by which the last disable of each function had begun, and the commands of the
  // function handed over after it, by output
  bit [63:0] disable_mark[int];
  mbo_ref_cmd handed_late[int][2];

  // Set when a device reset retires this scoreboard
  bit stopped;

  // SQs that firmware is deleting, by global index
  bit sq_deleting[int];

  // Ownership and ordering state
  mbo_ref_cmd tag_owner[int];
  mbo_ref_cmd frame_owner[longint unsigned];
  mbo_ref_cmd read_fifo[64][$];
  mbo_ref_cmd list_owner[longint unsigned];
  mbo_ref_cmd early_cmds[longint unsigned];
  mbo_ref_cmd early_tag[int];
  mbo_h2d_data h2d_last;
  mbo_sb_write write_fifo[64][$];
  bit [63:0] msix_unclaimed[int][$];
  bit [63:0] msix_deadline[int][$];
  bit msix_held[int];
  longint unsigned msix_expired;
  longint unsigned msix_longest_wait;
  bit [63:0] msix_last_ack[int];
  bit [63:0] msix_last_issue[int];
  int msix_messages[int];
  int acked_cqes[int];
  mbo_ref_cmd arrivals[int][$];
  int unsigned err_seen;
  int unsigned mbx_seen;
  int unsigned vendor_seen;
  mbo_err_rec_t other_records[$];

  // Statistics
  longint unsigned data_reads;
  longint unsigned data_writes;
  longint unsigned fetch_reads;
  longint unsigned cqe_writes;
  longint unsigned full_bursts;
  longint unsigned list_reads;
  longint unsigned list_read_bytes;

  function new(mbo_env env, mbo_ref_model model);
    this.env = env;
    this.model = model;
    be_observer = new(this);
    env.be.add_observer(be_observer);
    env.mem.add_observer(this);
    void'($value$plusargs("MSIX_LATENCY=%d", msix_latency));
    void'($value$plusargs("BME_WRITE_LIMIT=%d", bme_write_limit));
  endfunction

  function void fail(string msg);
    env.fail({"scoreboard: ", msg});
  endfunction

  // Data frames and list lines of a command
  function void own_frames(mbo_ref_cmd c);
    longint unsigned lines[$];
    foreach (c.frames[i]) begin
      if (frame_owner.exists(c.frames[i]))
        fail($sformatf("frame %h given to two commands", c.frames[i]));
      frame_owner[c.frames[i]] = c;
    end
    model.list_lines(c, lines);
    foreach (lines[i]) begin
      if (list_owner.exists(lines[i]))
        fail($sformatf("list line %h given to two commands", lines[i]));
      list_owner[lines[i]] = c;
    end
  endfunction

  function void release_frames(mbo_ref_cmd c);
    longint unsigned lines[$];
    foreach (c.frames[i]) frame_owner.delete(c.frames[i]);
    model.list_lines(c, lines);
    foreach (lines[i]) list_owner.delete(lines[i]);
  endfunction

  // Early completion chosen by the test, keyed like the model's commands
  function void mark_early(mbo_ref_cmd c);
    c.early = 1;
    early_cmds[model.key(c.fn, c.sqid, c.cid)] = c;
  endfunction

  function mbo_ref_cmd cmd_at(longint unsigned addr, int unsigned page);
    longint unsigned frame = addr & ~(64'(page) - 1);
    if (!frame_owner.exists(frame)) return null;
    return frame_owner[frame];
  endfunction

  // Check an access issued while its function's bus mastering was off
  // The enable is registered, so the clear of cycle C is taken as seen from cycle C + 1. An
  // access counts as issued after the clear when its address handshake comes after cycle C and
  // before the enable is set again. The address on offer in cycle C + 1 is the one that cannot
  // be withdrawn. A later write passes only when its first W beat was on the bus by cycle C + 1
  // or before its AW was first offered, the two signs at the ports that its beats had begun.
  function void bme_check(mbo_mem_access a);
    int f = int'(a.fn);
    bit [63:0] clear = env.bme_clear_cycle[f];
    bit [63:0] set = env.bme_set_cycle[f];
    bit [63:0] taken = a.is_write ? a.aw_cycle : a.cycle;
    bit on_offer = a.issue_cycle <= clear + 1;
    bit begun;
    if (!check_bme || clear == 0 || taken <= clear || (set > clear && taken > set)) return;

    // Count from the latest clear of the function
    if (!bme_counted_clear.exists(f) || bme_counted_clear[f] != clear) begin
      bme_counted_clear[f] = clear;
      bme_reads_after[f] = 0;
      bme_writes_after[f] = 0;
    end

    if (!a.is_write) begin
      bme_reads_after[f]++;
      if (!on_offer) begin
        fail($sformatf("host read id %0d at %h first offered in cycle %0d, bus mastering of function %0d cleared in cycle %0d",
                       a.id, a.addr, a.issue_cycle, a.fn, clear));
        return;
      end
      bme_on_offer++;
      env.note($sformatf("scoreboard: host read id %0d at %h offered from cycle %0d, bus mastering cleared in cycle %0d, issued",
                         a.id, a.addr, a.issue_cycle, clear));
      if (bme_reads_after[f] > 1)
        fail($sformatf("%0d host reads of function %0d issued after the clear of cycle %0d, one allowed",
                       bme_reads_after[f], a.fn, clear));
      return;
    end

    bme_writes_after[f]++;
    begun = a.w_cycle != 0 && (a.w_cycle <= clear + 1 || a.w_cycle < a.issue_cycle);
    if (on_offer) begin
      bme_on_offer++;
      env.note($sformatf("scoreboard: host write id %0d at %h offered from cycle %0d, bus mastering cleared in cycle %0d, issued",
                         a.id, a.addr, a.issue_cycle, clear));
    end else if (begun) begin
      bme_begun++;
      env.note($sformatf("scoreboard: host write id %0d at %h with W data from cycle %0d, offered from cycle %0d, bus mastering cleared in cycle %0d, issued",
                         a.id, a.addr, a.w_cycle, a.issue_cycle, clear));
    end else begin
      fail($sformatf("host write id %0d at %h first offered in cycle %0d with W data from cycle %0d, bus mastering of function %0d cleared in cycle %0d",
                     a.id, a.addr, a.issue_cycle, a.w_cycle, a.fn, clear));
    end
    if (bme_writes_after[f] > bme_write_limit)
      fail($sformatf("%0d host writes of function %0d issued after the clear of cycle %0d, at most %0d allowed",
                     bme_writes_after[f], a.fn, clear, bme_write_limit));
  endfunction

  // Transfers not finished when a function's bus mastering clears may lose any access after it
  function void bus_master_cleared(int fn);
    int unsigned count = 0;
    foreach (model.history[i]) begin
      mbo_ref_cmd c = model.history[i];
      if (c.fn != fn || c.cqes != 0 || c.dir == DIR_NONE || (c.dir == DIR_H2D && c.h2d_checked))
        continue;
      c.bme_exposed = 1;
      count++;
    end
    env.note($sformatf("scoreboard: bus mastering of function %0d cleared with %0d transfers under way",
                       fn, count));
  endfunction

  // Host reads
  virtual function void access(mbo_mem_access a);
    bme_check(a);
    if (quiet.exists(int'(a.fn)) && quiet[int'(a.fn)])
      fail($sformatf("host %s id %0d at %h of function %0d after CSTS.RDY cleared",
                     a.is_write ? "write" : "read", a.id, a.addr, a.fn));
    if (a.is_write) write_access(a);
    else read_access(a);
  endfunction

  function void read_access(mbo_mem_access a);
    longint unsigned lo = a.addr;
    longint unsigned hi = a.addr + 64'(a.len);
    if (int'(a.id) < ID_RD_NUM) begin
      mbo_ref_cmd c = cmd_at(lo, model.page_size(int'(a.fn)));
      data_reads++;
      if (c == null || c.dir != DIR_H2D || c.check != ERR_NONE || !c.fetched || c.disable_lost) begin
        fail($sformatf("data read id %0d at %h, %0d bytes, belongs to no H2D command", a.id, lo,
                       a.len));
      end else if (!model.read_allowed(c, lo, hi)) begin
        fail($sformatf("%s: data read at %h, %0d bytes, outside its PRP pages", c.name(), lo,
                       a.len));
      end else if (int'(a.fn) != c.fn) begin
        fail($sformatf("%s: data read carries function %0d", c.name(), a.fn));
      end
      if (c != null) begin
        c.pending_reads++;
        c.read_bytes += a.len;
        c.read_lo.push_back(lo);
        c.read_hi.push_back(hi);
        if (c.early && c.cpl_cycle != 0 && a.issue_cycle > c.cpl_cycle + 64'(early_read_window))
          fail($sformatf("%s: data read at %h first offered %0d cycles after its early completion",
                         c.name(), lo, a.issue_cycle - c.cpl_cycle));
      end
      read_fifo[a.id].push_back(c);
    end else if (int'(a.id) < ID_WALK_BASE) begin
      fetch_access(a);
    end else begin
      list_access(a);
    end
  endfunction

  // List reads cover only lines with entries the transfer needs, one group at a time
  function void list_access(mbo_mem_access a);
    mbo_ref_cmd c = null;
    longint unsigned lo = a.addr;
    longint unsigned hi = a.addr + 64'(a.len);
    list_reads++;
    list_read_bytes += 64'(a.len);
    for (longint unsigned line = lo; line < hi; line += 32) begin
      mbo_ref_cmd owner = list_owner.exists(line) ? list_owner[line] : null;
      if (owner == null || (c != null && owner != c)) begin
        fail($sformatf("list read id %0d at %h, %0d bytes: line %h holds no entry %s", a.id, lo,
                       a.len, line, c == null ? "a command needs" : "of the same command"));
        c = null;
        break;
      end
      c = owner;
    end
    if ((lo & 64'h1FF) + 64'(a.len) > 64'h200)
      fail($sformatf("list read id %0d at %h, %0d bytes, crosses a 512-byte group", a.id, lo,
                     a.len));
    if (c != null) begin
      if (int'(a.fn) != c.fn) fail($sformatf("%s: list read carries function %0d", c.name(), a.fn));
      if (c.cqes != 0) fail($sformatf("%s: list read at %h after its CQE", c.name(), lo));
      if (!c.fetched) fail($sformatf("%s: list read at %h before its fetch", c.name(), lo));
      c.pending_list_reads++;
      c.list_reads++;
    end
    read_fifo[a.id].push_back(c);
  endfunction

  // Reads of one ID return in order, so the oldest entry of its queue is the read that returns
  virtual function void read_started(mbo_mem_access a);
    if (int'(a.id) >= ID_WALK_BASE && read_fifo[a.id].size() != 0 && read_fifo[a.id][0] != null)
      model.list_read_seen(read_fifo[a.id][0], a.addr, a.addr + 64'(a.len), a.resp, env.cycle, 0);
  endfunction

  virtual function void read_done(mbo_mem_access a);
    if (int'(a.id) < ID_FETCH_BASE || int'(a.id) >= ID_WALK_BASE) begin
      if (read_fifo[a.id].size() != 0) begin
        mbo_ref_cmd c = read_fifo[a.id].pop_front();
        if (c != null && int'(a.id) < ID_FETCH_BASE) c.pending_reads--;
        if (c != null && int'(a.id) >= ID_WALK_BASE) begin
          c.pending_list_reads--;
          model.list_read_seen(c, a.addr, a.addr + 64'(a.len), a.resp, env.cycle, 1);
        end
      end
    end
  endfunction

  // Fetch reads claim posted entries exactly once
  function void fetch_access(mbo_mem_access a);
    mbo_ref_sq sq = model.sq_at(a.addr);
    int unsigned slot;
    int unsigned count;
    fetch_reads++;
    if (sq == null) begin
      fail($sformatf("fetch read at %h outside every SQ", a.addr));
      return;
    end
    slot = int'((a.addr - sq.base) / 64);
    count = a.len / 64;
    sq.fetch_reads++;
    if (a.addr % 64 != 0 || a.len % 64 != 0 || count == 0 || count > FETCH_MAX_ENTRIES)
      fail($sformatf("SQ %0d fetch at %h of %0d bytes is not whole entries", sq.qid, a.addr,
                     a.len));
    if (slot + count > sq.size)
      fail($sformatf("SQ %0d fetch of %0d entries from slot %0d passes the ring end", sq.qid,
                     count, slot));
    if ((a.addr & 64'hFFF) + 64'(a.len) > 64'h1000)
      fail($sformatf("SQ %0d fetch at %h crosses 4 KiB", sq.qid, a.addr));
    if (int'(a.fn) != sq.fn) fail($sformatf("SQ %0d fetch carries function %0d", sq.qid, a.fn));
    if (sq.failed && env.cycle > sq.failed_cycle + 64'(2 * env.mem.latency + 500))
      fail($sformatf("SQ %0d fetched at slot %0d after a fetch error", sq.qid, slot));
    for (int unsigned k = 0; k < count && slot + k < sq.size; k++) begin
      int unsigned s = slot + k;
      mbo_ref_cmd c = null;
      bit [SQE_W-1:0] fetched;
      // Rung, unfetched entries span less than one ring, so the slot names at most one of them
      int unsigned i = sq.fetch_low + (s + sq.size - sq.fetch_low % sq.size) % sq.size;
      if (i < sq.db_tail && !sq.fetched.exists(i)) c = sq.by_index[i];
      if (c == null) begin
        fail($sformatf("SQ %0d slot %0d fetched but not posted (rung tail %0d)", sq.qid, s,
                       sq.db_tail % sq.size));
        continue;
      end
      sq.fetched[c.index] = 1;
      c.fetched = 1;
      while (sq.fetched.exists(sq.fetch_low)) sq.fetch_low++;
      for (int b = 0; b < 64; b++) fetched[8*b+:8] = a.data[64*k+b];
      if (fetched != c.sqe) fail($sformatf("%s: fetched entry differs from the host's", c.name()));
      if (a.resp != RESP_OKAY) c.lost = 1;
    end
    if (a.resp != RESP_OKAY) begin
      sq.failed = 1;
      sq.failed_cycle = env.cycle;
      void'(model.expect_record(ERR_FETCH_READ, sq.fn, sq.qid));
      env.note($sformatf("scoreboard: SQ %0d fetch at %h failed, %0d entries lost", sq.qid,
                         a.addr, count));
    end
  endfunction

  // Host writes
  function void write_access(mbo_mem_access a);
    mbo_sb_write w = new;
    if (int'(a.id) < ID_WR_NUM) data_write(a, w);
    else if (int'(a.id) < ID_INTR_BASE) cqe_write(a, w);
    else msix_write(a);
    if (int'(a.id) < ID_INTR_BASE) write_fifo[a.id].push_back(w);
  endfunction

  function void data_write(mbo_mem_access a, mbo_sb_write w);
    mbo_ref_cmd c = null;
    int unsigned strobed = 0;
    int unsigned wrong = 0;
    int unsigned page = model.page_size(int'(a.fn));
    longint unsigned frame = '1;
    mbo_ref_cmd owner = null;
    longint unsigned last_addr = '1;
    longint s = -1;
    data_writes++;
    if (a.len == 512) full_bursts++;
    foreach (a.strb[i]) begin
      longint unsigned addr = a.base + 64'(i);
      if (!a.strb[i]) continue;
      strobed++;

      // Look the owner up once per page and step the stream offset along a run of bytes
      if ((addr & ~(64'(page) - 1)) != frame) begin
        frame = addr & ~(64'(page) - 1);
        owner = cmd_at(addr, page);
        last_addr = '1;
      end
      if (c == null) c = owner;
      if (owner == null || owner != c || owner.dir != DIR_D2H || !owner.fetched) begin
        fail($sformatf("data write id %0d byte at %h belongs to no D2H command of the burst",
                       a.id, addr));
        c = null;
        break;
      end
      if (last_addr != '1 && addr == last_addr + 1 && s >= 0 && s + 1 < longint'(c.length) &&
          addr != c.prp1)
        s++;
      else
        s = model.stream_offset(c, addr);
      last_addr = addr;
      if (s < 0) begin
        fail($sformatf("%s: data write at %h outside its PRP bytes", c.name(), addr));
        continue;
      end
      if (s >= longint'(c.list_fail_at)) begin
        fail($sformatf("%s: data write at %h, stream byte %0d, at or after the failed list entry",
                       c.name(), addr, s));
        continue;
      end
      if (a.data[i] != model.d2h_byte(c, int'(s))) wrong++;
      if (!c.written[s]) begin
        c.written[s] = 1;
        c.written_count++;
      end
    end
    if (strobed == 0) fail($sformatf("data write id %0d at %h strobes no byte", a.id, a.addr));
    if (c != null) begin
      if (wrong != 0)
        fail($sformatf("%s: %0d bytes of the write at %h differ from the D2H data", c.name(),
                       wrong, a.addr));
      if (int'(a.fn) != c.fn) fail($sformatf("%s: write carries function %0d", c.name(), a.fn));
      if (c.cqes != 0) fail($sformatf("%s: data written after its CQE", c.name()));
      if (c.disable_lost) fail($sformatf("%s: data written after its queue was lost", c.name()));
      c.pending_writes++;
      c.write_bursts++;
      if (check_write_bursts)
        c.write_trace = {c.write_trace, $sformatf(" %h+%0d@%0d", a.addr, strobed, env.cycle)};
    end
    w.cmd = c;
  endfunction

  // D2H bytes that reach host memory: none before release, the pages ahead of a failed entry after
  function int unsigned expected_written(mbo_ref_cmd c);
    if (c.list_outcome == 1) return 0;
    if (c.list_code != ERR_NONE && c.list_fail_at < c.length) return c.list_fail_at;
    return c.length;
  endfunction

  function bit [31:0] dword_of(mbo_mem_access a, int unsigned offset);
    return {a.data[offset+3], a.data[offset+2], a.data[offset+1], a.data[offset]};
  endfunction

  // CQE content, slot and order
  function void cqe_write(mbo_mem_access a, mbo_sb_write w);
    mbo_ref_cq cq = model.cq_at(a.addr);
    int unsigned offset = int'(a.addr - a.base);
    int unsigned strobed = 0;
    bit [31:0] dw[4];
    int unsigned slot;
    mbo_ref_cmd c;
    mbo_ref_sq sq;
    bit [14:0] status;
    cqe_writes++;
    w.is_cqe = 1;
    if (cq == null) begin
      fail($sformatf("CQE write id %0d at %h outside every CQ", a.id, a.addr));
      return;
    end
    w.cq = cq;
    cq.writes++;
    cq.notify();
    foreach (a.strb[i]) if (a.strb[i]) strobed++;
    if (a.addr % 16 != 0 || a.len != 32 || strobed != 16 || !a.strb[offset] ||
        !a.strb[offset+15])
      fail($sformatf("CQ %0d CQE write at %h is not one 16-byte entry (%0d bytes strobed)",
                     cq.qid, a.addr, strobed));
    for (int i = 0; i < 4; i++) dw[i] = dword_of(a, offset + 4 * i);
    slot = int'((a.addr - cq.base) / 16);
    if (slot != cq.tail)
      fail($sformatf("CQ %0d CQE in slot %0d, expected slot %0d", cq.qid, slot, cq.tail));
    if (dw[3][16] != cq.phase)
      fail($sformatf("CQ %0d slot %0d phase %0d, expected %0d", cq.qid, slot, dw[3][16],
                     cq.phase));
    if ((cq.tail + cq.size - cq.db_head % cq.size) % cq.size >= cq.size - 1)
      fail($sformatf("CQ %0d CQE written into a full ring (tail %0d, head %0d)", cq.qid, cq.tail,
                     cq.db_head % cq.size));
    if (int'(a.fn) != cq.fn) fail($sformatf("CQ %0d CQE carries function %0d", cq.qid, a.fn));
    cq.tail = (cq.tail + 1) % cq.size;
    if (cq.tail == 0) cq.phase = !cq.phase;
    cq.posted++;

    c = model.find(cq.fn, int'(dw[2][31:16]), dw[3][15:0]);
    if (c == null || c.cqes != 0 || c.lost) begin
      fail($sformatf("CQ %0d CQE for SQ %0d CID %h matches no outstanding command", cq.qid,
                     dw[2][31:16], dw[3][15:0]));
      return;
    end
    w.cmd = c;
    c.cqes++;
    cq.post_order.push_back(c);
    if (c.cqid != cq.qid) fail($sformatf("%s: CQE posted to CQ %0d, bound to CQ %0d", c.name(),
                                        cq.qid, c.cqid));
    if (c.list_code != ERR_NONE && c.list_outcome == 0) c.list_outcome = c.dispatches != 0 ? 2 : 1;
    if (c.list_outcome == 1) begin
      c.status_known = 1;
      c.dw0 = 0;
      c.dw1 = 0;
    end
    if (!c.status_known) fail($sformatf("%s: CQE before any completion request", c.name()));
    if (c.bme_exposed && c.dir == DIR_D2H && c.list_code == ERR_NONE)
      c.write_error = c.written_count < c.length;
    status = model.expected_status(c);
    if (!model.status_allowed(c, dw[3][31:17]))
      fail($sformatf("%s: CQE status %h, expected %h", c.name(), dw[3][31:17], status));
    if (dw[0] != c.dw0 || dw[1] != c.dw1)
      fail($sformatf("%s: CQE DW0 %h DW1 %h, expected %h %h", c.name(), dw[0], dw[1], c.dw0,
                     c.dw1));
    c.cqe_sq_head = int'(dw[2][15:0]);
    sq = model.sqs.exists(model.gq(c.fn, c.sqid)) ? model.sqs[model.gq(c.fn, c.sqid)] : null;
    if (sq != null && !model.head_ok(sq, c, int'(dw[2][15:0])))
      fail($sformatf("%s: SQ head %0d not past slot %0d or past tail %0d", c.name(), dw[2][15:0],
                     c.slot, sq.db_tail % sq.size));
    if (c.pending_writes != 0)
      fail($sformatf("%s: CQE written with %0d data writes unacknowledged", c.name(),
                     c.pending_writes));
    if (c.pending_reads != 0)
      fail($sformatf("%s: CQE written with %0d data reads outstanding", c.name(),
                     c.pending_reads));
    if (c.pending_list_reads != 0)
      fail($sformatf("%s: CQE written with %0d list reads outstanding", c.name(),
                     c.pending_list_reads));
    if (c.dir == DIR_D2H && !c.bme_exposed && c.written_count != expected_written(c))
      fail($sformatf("%s: CQE after %0d of %0d data bytes", c.name(), c.written_count,
                     expected_written(c)));
    if (check_write_bursts && c.dir == DIR_D2H && !c.write_error && !c.bme_exposed &&
        c.list_code == ERR_NONE && !c.closed) begin
      bursts_checked++;
      if (c.write_bursts != model.blocks_touched(c))
        fail($sformatf("%s: %0d bytes at %h written in %0d bursts, %0d 512-byte blocks touched, writes (address+bytes@cycle)%s",
                       c.name(), c.length, c.prp1, c.write_bursts, model.blocks_touched(c),
                       c.write_trace));
    end
    if (c.dir == DIR_H2D && !c.h2d_checked && !c.early && c.list_outcome != 1)
      fail($sformatf("%s: CQE before its H2D data reached the back end", c.name()));
    if (c.dir == DIR_H2D && c.early && !c.closed && !c.h2d_checked)
      fail($sformatf("%s: CQE written while tag %0d still owes its cut H2D tlast", c.name(),
                     c.tag));
    if (c.tag >= 0) tag_owner.delete(c.tag);
  endfunction

  // MSI-X messages follow acknowledged CQEs of their vector
  function void msix_write(mbo_mem_access a);
    int first = -1;
    longint unsigned addr;
    bit [31:0] data;
    bit claimed;
    int pick;
    int v;
    foreach (a.strb[i]) if (a.strb[i] && first < 0) first = i;
    if (first < 0) begin
      fail($sformatf("MSI-X write at %h strobes no byte", a.addr));
      return;
    end
    addr = a.base + 64'(first);
    data = dword_of(a, first);
    if (!model.msix_vector_at.exists(addr)) begin
      fail($sformatf("MSI-X write to %h, which no vector uses", addr));
      return;
    end
    v = model.msix_vector_at[addr];
    if (data != model.msix_data[v])
      fail($sformatf("MSI-X vector %0d data %h, expected %h", v, data, model.msix_data[v]));

    // Retire CQEs whose window closed before this message. Each must have had a message of its
    // own or shared one before its deadline, and none of them can be claimed any more.
    if (!msix_unclaimed.exists(v)) begin
      msix_unclaimed[v] = {};
      msix_deadline[v] = {};
    end
    msix_expire(v, a.issue_cycle);

    // Claim the CQE with the earliest deadline whose B came before the first AWVALID cycle.
    // A message may also cover later CQEs, but which ones depends on when its PBA bit cleared,
    // and that cycle is not visible here.
    pick = -1;
    foreach (msix_unclaimed[v][i])
      if (msix_unclaimed[v][i] < a.issue_cycle &&
          (pick < 0 || msix_deadline[v][i] < msix_deadline[v][pick]))
        pick = i;
    claimed = pick >= 0;
    if (msix_trace || !claimed)
      env.note($sformatf("scoreboard: MSI-X vector %0d address %h data %h, AWVALID from cycle %0d, AW at %0d, W last at %0d, claims CQE B at %0d, %0d unclaimed, last CQE B at %0d, previous message issued at %0d",
                         v, addr, data, a.issue_cycle, a.aw_cycle, a.cycle,
                         claimed ? msix_unclaimed[v][pick] : 64'd0, msix_unclaimed[v].size(),
                         msix_last_ack.exists(v) ? msix_last_ack[v] : 64'd0,
                         msix_last_issue.exists(v) ? msix_last_issue[v] : 64'd0));
    if (claimed) begin
      if (a.issue_cycle - msix_unclaimed[v][pick] > msix_longest_wait)
        msix_longest_wait = a.issue_cycle - msix_unclaimed[v][pick];
      msix_unclaimed[v].delete(pick);
      msix_deadline[v].delete(pick);
    end else begin
      fail($sformatf("MSI-X vector %0d message issued at cycle %0d has no unclaimed acknowledged CQE inside its window",
                     v, a.issue_cycle));
    end
    msix_last_issue[v] = a.issue_cycle;
    msix_messages[v] = msix_messages.exists(v) ? msix_messages[v] + 1 : 1;
  endfunction

  // Write responses, in AW order per ID
  function void on_b(bit [HID_W-1:0] id, bit [1:0] resp);
    mbo_sb_write w;
    if (int'(id) >= ID_INTR_BASE) return;
    if (write_fifo[id].size() == 0) begin
      fail($sformatf("write response id %0d without a write", id));
      return;
    end
    w = write_fifo[id].pop_front();
    if (w.is_cqe) begin
      if (w.cq != null && w.cq.ien && env.msix_en[w.cq.fn]) begin
        int v = model.gq(w.cq.fn, w.cq.vector);
        msix_unclaimed[v].push_back(env.cycle);
        msix_deadline[v].push_back(msix_held.exists(v) && msix_held[v] ? '1 :
                                   env.cycle + msix_window(w.cq.fn, w.cq.vector));
        msix_last_ack[v] = env.cycle;
        acked_cqes[v] = acked_cqes.exists(v) ? acked_cqes[v] + 1 : 1;
        if (msix_trace)
          env.note($sformatf("scoreboard: CQ %0d CQE B on vector %0d, %0d unclaimed", w.cq.qid,
                             v, msix_unclaimed[v].size()));
      end
    end else if (w.cmd != null) begin
      w.cmd.pending_writes--;
    end
  endfunction

  // Command stream
  function void on_command(mbo_cmd_t cmd);
    mbo_ref_cmd c = model.find(int'(cmd.fn), int'(cmd.qid), cmd.sqe[31:16]);
    if (c == null || c.admin) begin
      fail($sformatf("command stream: fn %0d SQ %0d CID %h matches no submitted I/O command",
                     cmd.fn, cmd.qid, cmd.sqe[31:16]));
      return;
    end
    c.dispatches++;
    c.outcome_cycle = env.cycle;
    if (c.dispatches > 1) fail($sformatf("%s: dispatched %0d times", c.name(), c.dispatches));
    if (c.check != ERR_NONE)
      fail($sformatf("%s: dispatched although it fails check %h", c.name(), c.check));
    if (c.lost && !c.disable_lost)
      fail($sformatf("%s: dispatched although its fetch failed", c.name()));
    else if (after_disable(c, env.cycle)) begin
      handed_over_late(c, 0, env.be.cmd_offer.offer_cycle, env.cycle);

      // Its tag is closed for data from the hand-over, so its H2D data is cut
      c.closed = 1;
      if (c.dir == DIR_H2D && !c.h2d_checked) mark_early(c);
      env.be.close_late(int'(cmd.tag));
    end else if (c.disable_lost)
      fail($sformatf("%s: dispatched although its function was disabled", c.name()));
    if (cmd.sqe != c.sqe) fail($sformatf("%s: dispatched entry differs from the host's", c.name()));
    if (c.list_code != ERR_NONE && c.list_before_release)
      fail($sformatf("%s: released although its first list group fails", c.name()));
    if (c.list_outcome == 1) fail($sformatf("%s: released after its list error record", c.name()));
    if (early_tag.exists(int'(cmd.tag)) && !early_tag[int'(cmd.tag)].h2d_checked)
      fail($sformatf("%s: tag %0d reused before the cut H2D data of %s ended", c.name(), cmd.tag,
                     early_tag[int'(cmd.tag)].name()));
    if (c.early) early_tag[int'(cmd.tag)] = c;
    if (int'(cmd.length) != c.length)
      fail($sformatf("%s: length %0d, expected %0d", c.name(), cmd.length, c.length));
    claim_tag(c, int'(cmd.tag), 0);
    // A beat handed over after its disable began is outside the ring order, and its SQ may
    // already be deleted
    if (!c.disable_lost) model.sqs[model.gq(c.fn, c.sqid)].dispatch_order.push_back(c.index);
  endfunction

  // A command submitted before a disable and taken after the disable had begun
  function bit after_disable(mbo_ref_cmd c, bit [63:0] taken);
    return disable_mark.exists(c.fn) && c.submit_cycle < disable_mark[c.fn] &&
        taken > disable_mark[c.fn];
  endfunction

  // Only the beat already offered when the disable began may still be handed over, one on the
  // command stream and one on the mailbox
  function void handed_over_late(mbo_ref_cmd c, int output_index, bit [63:0] offered,
                                 bit [63:0] taken);
    string port = output_index == 0 ? "command stream" : "mailbox";
    mbo_ref_cmd earlier = handed_late[c.fn][output_index];
    if (offered > disable_mark[c.fn])
      fail($sformatf("%s: offered on the %s at cycle %0d and taken at %0d, after the disable of function %0d had begun by cycle %0d",
                     c.name(), port, offered, taken, c.fn, disable_mark[c.fn]));
    if (earlier != null)
      fail($sformatf("%s: handed over on the %s after %s, both after the disable of function %0d had begun",
                     c.name(), port, earlier.name(), c.fn));
    handed_late[c.fn][output_index] = c;
    env.note($sformatf("scoreboard: %s handed over on the %s at cycle %0d, offered since cycle %0d, disable begun by cycle %0d",
                       c.name(), port, taken, offered, disable_mark[c.fn]));
  endfunction

  function void claim_tag(mbo_ref_cmd c, int tag, bit admin);
    int lo = admin ? ADMIN_TAG_BASE + (TB_FUNCS == 1 ? 0 : ADMIN_TAGS_PER_VF * c.fn) : 0;
    int hi = admin ? (TB_FUNCS == 1 ? num_tags_of(TB_FUNCS) : lo + ADMIN_TAGS_PER_VF) : IO_TAGS;
    if (tag < lo || tag >= hi) fail($sformatf("%s: tag %0d outside its pool", c.name(), tag));
    if (tag_owner.exists(tag))
      fail($sformatf("%s: tag %0d still owned by %s", c.name(), tag, tag_owner[tag].name()));
    c.tag = tag;
    tag_owner[tag] = c;
  endfunction

  function mbo_ref_cmd by_tag(int tag, string what);
    if (!tag_owner.exists(tag)) begin
      fail($sformatf("%s for tag %0d, which no command owns", what, tag));
      return null;
    end
    return tag_owner[tag];
  endfunction

  // H2D data against the host buffer
  function void check_h2d(mbo_ref_cmd c, byte unsigned data[], bit error_flag);
    int unsigned wrong = 0;
    mbo_h2d_data detail = h2d_last;
    h2d_last = null;
    if (c.dir != DIR_H2D) begin
      fail($sformatf("%s: H2D data for a command without H2D data", c.name()));
      return;
    end
    if (c.h2d_checked) fail($sformatf("%s: H2D data twice", c.name()));
    c.h2d_checked = 1;

    // Data reads that bus mastering blocked fail from the first chunk not read at the port
    if (c.bme_exposed && c.list_code == ERR_NONE) begin
      c.read_fail_at = model.first_unread(c);
      c.read_error = c.read_fail_at < c.length;
    end
    if (data.size() != int'(c.length)) begin
      fail($sformatf("%s: %0d H2D bytes, expected %0d", c.name(), data.size(), c.length));
      return;
    end
    if (c.list_code != ERR_NONE && !(c.read_error && c.read_fail_at < c.list_fail_at)) begin
      check_h2d_list(c, data, error_flag, detail);
      return;
    end
    if (error_flag != c.read_error)
      fail($sformatf("%s: H2D error flag %0d, expected %0d", c.name(), error_flag, c.read_error));
    if (detail != null && !c.read_error && detail.error_beat >= 0)
      fail($sformatf("%s: TUSER on H2D beat %0d without an error", c.name(), detail.error_beat));
    if (c.read_error) begin
      check_h2d_read_error(c, data, detail);
      return;
    end
    foreach (data[i]) if (data[i] != c.h2d_data[i]) wrong++;
    if (wrong != 0) fail($sformatf("%s: %0d of %0d H2D bytes differ", c.name(), wrong, c.length));
  endfunction

  // After a failed data read the beats ahead of the one that holds the failed chunk's first byte
  // arrive intact. That beat and every later one carry TUSER and zero data, including the bytes
  // ahead of the chunk.
  function void check_h2d_read_error(mbo_ref_cmd c, byte unsigned data[], mbo_h2d_data detail);
    int unsigned first_beat = c.read_fail_at / 32;
    int unsigned beats = (c.length + 31) / 32;
    int unsigned wrong_valid = 0;
    int unsigned wrong_zero = 0;
    if (detail != null && detail.error_beat != int'(first_beat))
      fail($sformatf("%s: first TUSER beat %0d, expected %0d (failed chunk at stream byte %0d)",
                     c.name(), detail.error_beat, first_beat, c.read_fail_at));
    if (detail != null && detail.error_beats != beats - first_beat)
      fail($sformatf("%s: TUSER on %0d of the %0d beats from beat %0d to TLAST", c.name(),
                     detail.error_beats, beats - first_beat, first_beat));
    foreach (data[i]) begin
      if (i < 32 * int'(first_beat) && data[i] != c.h2d_data[i]) wrong_valid++;
      if (i >= 32 * int'(first_beat) && data[i] != 8'h00) wrong_zero++;
    end
    if (wrong_valid != 0)
      fail($sformatf("%s: %0d of the %0d H2D bytes ahead of the failed read's beat differ",
                     c.name(), wrong_valid, 32 * first_beat));
    if (wrong_zero != 0)
      fail($sformatf("%s: %0d of the %0d H2D bytes from the failed read's beat on are not zero",
                     c.name(), wrong_zero, c.length - 32 * first_beat));
  endfunction

  // After a list error the pages ahead of the failed entry arrive intact and TUSER starts at the
  // beat that holds the first byte of the failed page
  function void check_h2d_list(mbo_ref_cmd c, byte unsigned data[], bit error_flag,
                               mbo_h2d_data detail);
    int unsigned valid = 32 * (c.list_fail_at / 32);
    int unsigned wrong = 0;
    if (!error_flag) fail($sformatf("%s: H2D data without TUSER after list error %h", c.name(),
                                    c.list_code));
    if (detail != null && detail.error_beat != int'(c.list_fail_at / 32))
      fail($sformatf("%s: first TUSER beat %0d, expected %0d (failed page at stream byte %0d)",
                     c.name(), detail.error_beat, c.list_fail_at / 32, c.list_fail_at));
    if (detail != null && detail.error_beats != (c.length + 31) / 32 - c.list_fail_at / 32)
      fail($sformatf("%s: TUSER on %0d of the %0d beats from beat %0d to TLAST", c.name(),
                     detail.error_beats, (c.length + 31) / 32 - c.list_fail_at / 32,
                     c.list_fail_at / 32));
    for (int unsigned i = 0; i < valid && i < data.size(); i++)
      if (data[i] != c.h2d_data[i]) wrong++;
    if (wrong != 0)
      fail($sformatf("%s: %0d of the %0d H2D bytes ahead of the failed list entry differ",
                     c.name(), wrong, valid));
  endfunction

  // Cut H2D data of an early completion: beats already read, then one TUSER and TLAST beat
  function void on_h2d_cut(mbo_cmd_t cmd, mbo_h2d_data done);
    longint unsigned k = model.key(int'(cmd.fn), int'(cmd.qid), cmd.sqe[31:16]);
    mbo_ref_cmd c = early_cmds.exists(k) ? early_cmds[k] : null;
    int unsigned kept = 32 * (done.beats - 1);
    int unsigned wrong = 0;
    if (c == null) begin
      fail($sformatf("cut H2D data of tag %0d matches no early completion", cmd.tag));
      return;
    end

    // A tag closed by a disable may still deliver its whole data when it had been read in full,
    // and so may an early completion whose reads had all been issued before its stop
    if ((c.closed || c.read_bytes >= c.length) && done.error_beat < 0 &&
        done.data.size() == int'(c.length)) begin
      h2d_last = done;
      check_h2d(c, done.data, 0);
      return;
    end
    if (c.cut_seen || c.h2d_checked) fail($sformatf("%s: H2D data twice", c.name()));
    if (c.cqes != 0 && !c.closed)
      fail($sformatf("%s: cut H2D data ended on tag %0d at cycle %0d, after its CQE had freed the tag",
                     c.name(), cmd.tag, env.cycle));
    c.cut_seen = 1;
    c.h2d_checked = 1;
    if (done.error_beat != int'(done.beats) - 1)
      fail($sformatf("%s: cut H2D data of %0d beats with the first TUSER on beat %0d", c.name(),
                     done.beats, done.error_beat));
    if (done.beats > (c.length + 31) / 32)
      fail($sformatf("%s: cut H2D data of %0d beats, longer than the command", c.name(),
                     done.beats));
    // Reads issued after an early completion's handshake fail on their own once they pass the
    // stop window, so every byte read may precede the cut
    if (kept > c.read_bytes)
      fail($sformatf("%s: %0d H2D bytes before the cut, only %0d read", c.name(), kept,
                     c.read_bytes));
    for (int unsigned i = 0; i < kept && i < c.length && i < done.data.size(); i++)
      if (done.data[i] != c.h2d_data[i]) wrong++;
    if (wrong != 0) fail($sformatf("%s: %0d H2D bytes before the cut differ", c.name(), wrong));
    env.note($sformatf("scoreboard: %s cut after %0d of %0d beats", c.name(), done.beats - 1,
                       (c.length + 31) / 32));
  endfunction

  function void on_h2d(mbo_cmd_t cmd, byte unsigned data[], bit error_flag);
    mbo_ref_cmd c = by_tag(int'(cmd.tag), "H2D data");
    if (c != null) check_h2d(c, data, error_flag);
  endfunction

  // Back end completion content
  function void on_status(mbo_cmd_t cmd, ref bit [14:0] status, ref bit [31:0] dw0,
                          ref bit [31:0] dw1);
    mbo_ref_cmd c = by_tag(int'(cmd.tag), "back end completion");
    if (c == null) return;
    if (c.forced_status >= 0) status = 15'(c.forced_status);
    else if (mbo_chance(status_pct)) status = {7'h02, 8'(32'h80 + $urandom_range(0, 63))};
    dw0 = $urandom;
    dw1 = $urandom;
    c.status = status;
    c.dw0 = dw0;
    c.dw1 = dw1;
    c.status_known = 1;
  endfunction

  function void on_completion(mbo_cpl_req_t request);
    mbo_ref_cmd c;
    if (!tag_owner.exists(int'(request.tag))) return;
    c = tag_owner[int'(request.tag)];
    c.cpl_cycle = env.cycle;
    c.cpl_sent = 1;
    if (c.disable_lost) begin
      tag_owner.delete(int'(request.tag));
      return;
    end
    c.read_bytes_at_cpl = c.read_bytes;
    arrivals[model.gq(c.fn, c.cqid)].push_back(c);
  endfunction

  // Error stream
  function void on_record(mbo_err_rec_t r);
    bit [7:0] code = r.code;
    mbo_ref_cmd c;
    case (code)
      ERR_CMD_OPCODE, ERR_CMD_FIELD, ERR_CMD_NAMESPACE, ERR_CMD_PRP_OFFSET, ERR_CMD_LENGTH,
      ERR_CMD_SQ_DELETING: begin
        c = model.find(int'(r.fn), int'(r.qid), r.info[15:0]);
        if (c == null || c.admin) begin
          fail($sformatf("record %h for fn %0d SQ %0d CID %h matches no I/O command", code, r.fn,
                         r.qid, r.info[15:0]));
          return;
        end
        if (code == ERR_CMD_SQ_DELETING && c.check == ERR_NONE && c.dispatches == 0 &&
            sq_deleting.exists(model.gq(c.fn, c.sqid))) begin
          c.check = code;
          c.dir = DIR_NONE;
          c.length = 0;
          c.status_known = 1;
          c.status = model.reported_status(code);
        end
        c.reports++;
        c.outcome_cycle = env.cycle;
        if (!r.tag_valid) fail($sformatf("%s: record %h without a tag", c.name(), code));
        if (code != c.check) fail($sformatf("%s: reported %h, expected %h", c.name(), code,
                                            c.check));
        if (r.info[23:16] != c.opcode)
          fail($sformatf("%s: record opcode %h", c.name(), r.info[23:16]));
        if (c.reports > 1) fail($sformatf("%s: reported %0d times", c.name(), c.reports));
        claim_tag(c, int'(r.tag), 0);
      end
      ERR_LIST_READ, ERR_LIST_ENTRY: list_record(r);
      ERR_DATA_READ, ERR_DATA_WRITE: begin
        c = r.tag_valid ? by_tag(int'(r.tag), "data error record") : null;
        if (!r.tag_valid) fail($sformatf("record %h without a tag", code));
        if (c == null) return;
        c.data_reports++;
        if (c.bme_exposed ? (code == ERR_DATA_READ) != (c.dir == DIR_H2D) :
            (code == ERR_DATA_READ && !c.read_error || code == ERR_DATA_WRITE && !c.write_error))
          fail($sformatf("%s: unexpected record %h", c.name(), code));
      end
      default: other_records.push_back(r);
    endcase
  endfunction

  // A list record before release hands the tag to firmware, after release it marks the data
  function void list_record(mbo_err_rec_t r);
    mbo_ref_cmd c;
    bit released;
    if (!r.tag_valid) begin
      fail($sformatf("record %h without a tag", r.code));
      return;
    end
    released = tag_owner.exists(int'(r.tag));
    if (released) begin
      c = tag_owner[int'(r.tag)];
    end else begin
      c = model.find(int'(r.fn), int'(r.qid), r.info[15:0]);
      if (c == null || c.admin) begin
        fail($sformatf("record %h tag %0d for fn %0d SQ %0d CID %h matches no I/O command", r.code,
                       r.tag, r.fn, r.qid, r.info[15:0]));
        return;
      end
      claim_tag(c, int'(r.tag), 0);
    end
    c.reports++;
    if (c.reports > 1) fail($sformatf("%s: %0d list error records", c.name(), c.reports));
    check_list_code(c, r.code, "record");
    if (released) begin
      if (!c.admin && c.dispatches == 0)
        fail($sformatf("%s: list record on tag %0d before release", c.name(), r.tag));
      c.list_outcome = 2;
    end else begin
      if (r.info[23:16] != c.opcode)
        fail($sformatf("%s: record opcode %h", c.name(), r.info[23:16]));
      c.list_outcome = 1;
      c.status_known = 1;
      c.status = model.reported_status(r.code);
    end
    env.note($sformatf("scoreboard: %s list error %h %s release", c.name(), r.code,
                       released ? "after" : "before"));
  endfunction

  // The code of a list error must be that of an error the walker could have found first
  function void check_list_code(mbo_ref_cmd c, bit [7:0] code, string what);
    if (c.list_code == ERR_NONE)
      fail($sformatf("%s: %s %h without a list error", c.name(), what, code));
    else if (!model.list_code_allowed(c, code, env.cycle, list_slack))
      fail($sformatf("%s: %s %h is not the first list error found, list errors%s", c.name(),
                     what, code, model.list_faults_text(c)));
    else
      c.list_code = code;
  endfunction

  // Mailbox entries and admin H2D data
  function void on_mailbox(mbo_mbx_t m, bit [63:0] offered, bit [63:0] taken);
    mbo_ref_cmd c = model.find(int'(m.fn), 0, m.sqe[31:16]);
    if (c == null) begin
      fail($sformatf("mailbox: fn %0d CID %h matches no admin command", m.fn, m.sqe[31:16]));
      return;
    end
    c.dispatches++;
    if (c.dispatches > 1) fail($sformatf("%s: in the mailbox %0d times", c.name(), c.dispatches));
    if (m.sqe != c.sqe) fail($sformatf("%s: mailbox entry differs from the host's", c.name()));
    if (c.check == ERR_NONE && c.list_code != ERR_NONE &&
        (m.check == ERR_LIST_READ || m.check == ERR_LIST_ENTRY)) begin
      check_list_code(c, m.check, "mailbox check");
      c.list_outcome = 1;
      c.reports++;
    end else if (m.check != c.check) begin
      fail($sformatf("%s: mailbox check %h, expected %h", c.name(), m.check, c.check));
    end else if (c.list_before_release) begin
      fail($sformatf("%s: in the mailbox although its first list group fails", c.name()));
    end
    if (c.check == ERR_NONE && c.list_outcome != 1 && int'(m.length) != c.length)
      fail($sformatf("%s: mailbox length %0d, expected %0d", c.name(), m.length, c.length));
    if (c.lost && !c.disable_lost)
      fail($sformatf("%s: in the mailbox although its fetch failed", c.name()));
    else if (after_disable(c, taken))
      handed_over_late(c, 1, offered, taken);
    else if (c.disable_lost)
      fail($sformatf("%s: in the mailbox although its function was disabled", c.name()));
    claim_tag(c, int'(m.tag), 1);
  endfunction

  function void on_vendor(mbo_vendor_rec v);
    mbo_ref_cmd c = model.find(int'(v.fn), 0, v.cid);
    if (c == null) begin
      fail($sformatf("vendor H2D data for CID %h matches no admin command", v.cid));
      return;
    end
    h2d_last = v.detail;
    check_h2d(c, v.detail.data, v.detail.error_flag);
  endfunction

  // Per-cycle monitor of write responses and firmware logs
  task run();
    forever begin
      mbo_wait::cycle();
      #(TB_SAMPLE_PS);
      if (stopped) return;
      if (env.vif.rst_n !== 1'b1) continue;
      if (env.vif.m_axi_bvalid && env.vif.m_axi_bready) on_b(env.vif.m_axi_bid,
                                                             env.vif.m_axi_bresp);
      while (mbx_seen < env.fw.mbx_log.size()) begin
        on_mailbox(env.fw.mbx_log[mbx_seen], env.fw.mbx_offered[mbx_seen],
                   env.fw.mbx_taken[mbx_seen]);
        mbx_seen++;
      end
      while (err_seen < env.fw.err_log.size()) begin
        on_record(env.fw.err_log[err_seen]);
        err_seen++;
      end
      while (vendor_seen < env.fw.vendor_h2d.size()) begin
        on_vendor(env.fw.vendor_h2d[vendor_seen]);
        vendor_seen++;
      end
    end
  endtask

  // Disable of a function, first when it has begun by the mark cycle: released H2D data is cut
  function void close_function(int fn, bit [63:0] mark);
    disable_mark[fn] = mark;
    handed_late[fn][0] = null;
    handed_late[fn][1] = null;
    foreach (tag_owner[t]) begin
      mbo_ref_cmd c = tag_owner[t];
      if (c.fn != fn || c.cqes != 0) continue;
      c.closed = 1;
      if (c.dir == DIR_H2D && !c.h2d_checked && !c.admin && c.dispatches != 0) begin
        mark_early(c);
      end
    end
  endfunction

  // Then at CSTS.RDY clear: tags already completed without a CQE are free, pending interrupts go
  function void disabled_function(int fn);
    int freed[$];
    foreach (tag_owner[t]) if (tag_owner[t].disable_lost && tag_owner[t].cpl_sent) freed.push_back(t);
    foreach (freed[i]) tag_owner.delete(freed[i]);
    for (int q = 0; q < TB_QUEUES_PER_FUNC; q++) begin
      msix_unclaimed.delete(model.gq(fn, q));
      msix_deadline.delete(model.gq(fn, q));
      msix_last_ack.delete(model.gq(fn, q));
    end
  endfunction

  // Cycles an acknowledged CQE may wait for a message, from the coalescing firmware set
  function bit [63:0] msix_window(int fn, int vector);
    return 64'(env.fw.coal_wait(fn, vector)) + 64'(msix_latency);
  endfunction

  // Drop CQEs of a vector whose deadline passed before a cycle, failing any without a message
  function void msix_expire(int v, bit [63:0] now);
    for (int i = 0; i < msix_unclaimed[v].size(); i++) begin
      if (msix_deadline[v][i] >= now) continue;
      if (!msix_last_issue.exists(v) || msix_last_issue[v] <= msix_unclaimed[v][i])
        fail($sformatf("MSI-X vector %0d: CQE acknowledged at cycle %0d has no message by cycle %0d",
                       v, msix_unclaimed[v][i], msix_deadline[v][i]));
      msix_unclaimed[v].delete(i);
      msix_deadline[v].delete(i);
      msix_expired++;
      i--;
    end
  endfunction

  // A test masks a vector, so its CQEs wait for the unmask and then get a fresh window
  function void msix_hold(int fn, int vector, bit on);
    int v = model.gq(fn, vector);
    msix_held[v] = on;
    if (on || !msix_unclaimed.exists(v)) return;
    foreach (msix_deadline[v][i])
      if (msix_deadline[v][i] == '1) msix_deadline[v][i] = env.cycle + msix_window(fn, vector);
  endfunction

  function void msix_hold_fn(int fn, bit on);
    for (int q = 0; q < TB_QUEUES_PER_FUNC; q++) msix_hold(fn, q, on);
  endfunction

  function bit msix_followed(int v);
    return msix_last_issue.exists(v) && msix_last_issue[v] > msix_last_ack[v];
  endfunction

  // Every acknowledged CQE has a message issued after it, unless the test lets vectors hold CQEs
  function bit msix_balanced();
    if (!strict_msix) return 1;
    foreach (msix_last_ack[v]) if (!msix_followed(v)) return 0;
    return 1;
  endfunction

  function int acked(int v);
    return acked_cqes.exists(v) ? acked_cqes[v] : 0;
  endfunction

  function int messages(int v);
    return msix_messages.exists(v) ? msix_messages[v] : 0;
  endfunction

  function bit writes_settled();
    foreach (write_fifo[i]) if (write_fifo[i].size() != 0) return 0;
    return env.mem.reads_outstanding == 0 && env.mem.writes_outstanding == 0;
  endfunction

  // Records against the expectations, tagless ones may be lost only to the overflow count
  function void check_records(int unsigned overflow);
    int unsigned missing = 0;
    foreach (other_records[i]) begin
      bit matched = 0;
      foreach (model.expects[j]) begin
        if (model.record_matches(model.expects[j], other_records[i]) &&
            model.expects[j].seen < model.expects[j].max_count) begin
          model.expects[j].seen++;
          matched = 1;
          break;
        end
      end
      if (!matched)
        fail($sformatf("unexpected record code %h fn %0d qid %0d tag %0d info %h",
                       other_records[i].code, other_records[i].fn, other_records[i].qid,
                       other_records[i].tag, other_records[i].info));
    end
    foreach (model.expects[j]) begin
      if (model.expects[j].seen < model.expects[j].min_count) begin
        missing += model.expects[j].min_count - model.expects[j].seen;
        env.note($sformatf("scoreboard: record %h fn %0d qid %0d info %0h seen %0d times, %0d expected",
                           model.expects[j].code, model.expects[j].fn, model.expects[j].qid,
                           model.expects[j].info, model.expects[j].seen,
                           model.expects[j].min_count));
      end
    end
    if (missing > overflow)
      fail($sformatf("%0d expected records missing, overflow count %0d", missing, overflow));
  endfunction

  // Every command done exactly once
  function void check_commands();
    foreach (model.history[k]) begin
      mbo_ref_cmd c = model.history[k];
      if (model.abandoned(c)) begin
        if (c.cqes != 0 || (c.dispatches != 0 && !c.disable_lost))
          fail($sformatf("%s: lost entry dispatched or completed", c.name()));
        continue;
      end
      if (c.cqes != 1 || !c.consumed)
        fail($sformatf("%s: %0d CQEs, consumed %0d", c.name(), c.cqes, c.consumed));
      if (!c.admin && c.check == ERR_NONE && c.list_outcome != 1 && c.dispatches != 1)
        fail($sformatf("%s: dispatched %0d times", c.name(), c.dispatches));
      if (c.list_code != ERR_NONE && c.reports != 1)
        fail($sformatf("%s: %0d list error reports, expected one of %h", c.name(), c.reports,
                       c.list_code));
      if (c.list_code == ERR_NONE && c.check == ERR_NONE && c.reports != 0)
        fail($sformatf("%s: %0d error reports without an error", c.name(), c.reports));
      if (c.early && c.dir == DIR_H2D && !c.h2d_checked)
        fail($sformatf("%s: cut H2D data never ended", c.name()));
      if (c.admin && c.dispatches != 1)
        fail($sformatf("%s: in the mailbox %0d times", c.name(), c.dispatches));
      if (!c.admin && c.check != ERR_NONE && c.reports != 1)
        fail($sformatf("%s: reported %0d times", c.name(), c.reports));
      // Every write that bus mastering blocked may send its own record
      if (c.bme_exposed && c.write_error) begin
        if (c.data_reports == 0 || c.data_reports > int'(model.blocks_touched(c)))
          fail($sformatf("%s: %0d data error records for blocked writes", c.name(),
                         c.data_reports));
      end else if ((c.read_error || c.write_error) && c.data_reports != 1) begin
        fail($sformatf("%s: %0d data error records", c.name(), c.data_reports));
      end
      if (c.bme_exposed && !c.read_error && !c.write_error && c.data_reports != 0)
        fail($sformatf("%s: %0d data error records without a blocked access", c.name(),
                       c.data_reports));
      if (c.dir == DIR_H2D && !c.h2d_checked && c.list_outcome != 1)
        fail($sformatf("%s: H2D data never arrived", c.name()));
    end
    if (env.be.h2d_early.size() != 0)
      fail($sformatf("%0d H2D transfers of tags that no H2D command holds", env.be.h2d_early.size()));
    foreach (model.sqs[i]) begin
      mbo_ref_sq sq = model.sqs[i];
      if (!sq.failed && sq.fetch_low != sq.db_tail)
        fail($sformatf("SQ %0d: %0d posted entries never fetched", sq.qid,
                       sq.db_tail - sq.fetch_low));
    end
  endfunction

  function void check_msix();
    foreach (msix_unclaimed[v]) msix_expire(v, env.cycle);
    env.note($sformatf("scoreboard: %0d merged CQEs retired unclaimed, longest wait from a claimed CQE to its message %0d cycles",
                       msix_expired, msix_longest_wait));
    foreach (msix_last_ack[v])
      if (messages(v) != acked(v))
        env.note($sformatf("scoreboard: vector %0d sent %0d MSI-X messages for %0d acknowledged CQEs",
                           v, messages(v), acked(v)));
    if (!strict_msix) return;
    foreach (msix_last_ack[v])
      if (!msix_followed(v))
        fail($sformatf("vector %0d: CQE acknowledged at cycle %0d has no later MSI-X message (last issued at %0d)",
                       v, msix_last_ack[v], msix_last_issue.exists(v) ? msix_last_issue[v] : 64'd0));
  endfunction
endclass
