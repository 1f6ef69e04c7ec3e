// Interrupt coalescing model

class mbo_intr_due;
  bit [63:0] lo;
  bit [63:0] hi;
  bit [63:0] load_from;
  string why;
endclass

class mbo_intr_model extends mbo_mem_observer;
  mbo_env env;
  mbo_ref_model model;

  // Settings as firmware programmed them
  int thr[TB_FUNCS];
  int time_units[TB_FUNCS];
  bit cd[int];
  int unsigned tick = 57500;

  // Message bounds of the specification, in cycles with no other traffic
  int unsigned cqe_bound = 16;
  int unsigned unmask_bound = 10;

  // Load allowance per cycle, counted from a due to its message
  longint unsigned cqe_load = 4;
  longint unsigned load_sum[$];
  int msix_open;
  int msix_failed;

  // Masks as the host wrote them
  bit table_mask[int];
  bit [31:0] intms[TB_FUNCS];

  // Vector state
  int count[int];
  bit [63:0] first[int];
  bit pending[int];
  mbo_intr_due expected[int][$];
  int cqe_vector[64][$];
  int unsigned ambiguous;
  bit [63:0] load_used;
  longint unsigned acked;

  function new(mbo_env env, mbo_ref_model model);
    this.env = env;
    this.model = model;
    foreach (thr[f]) begin
      thr[f] = 0;
      time_units[f] = 0;
      intms[f] = 0;
    end
  endfunction

  function bit masked(int v);
    int fn = v / int'(model.queues_per_func);
    int vector = v % int'(model.queues_per_func);
    if (table_mask.exists(v) && table_mask[v]) return 1;
    if (env.msix_fn_mask[fn]) return 1;
    return vector < 32 && intms[fn][vector];
  endfunction

  function bit immediate(int v);
    int fn = v / int'(model.queues_per_func);
    return v % int'(model.queues_per_func) == 0 || (cd.exists(v) && cd[v]) ||
        (thr[fn] == 0 && time_units[fn] == 0);
  endfunction

  function void expect_message(int v, bit [63:0] lo, bit [63:0] hi, bit [63:0] load_from,
                              string why);
    mbo_intr_due due;
    if (masked(v)) begin
      pending[v] = 1;
      return;
    end
    due = new;
    due.lo = lo;
    due.hi = hi;
    due.load_from = load_from;
    due.why = why;
    expected[v].push_back(due);
  endfunction

  // Load allowance between two cycles
  function longint unsigned load_between(bit [63:0] from, bit [63:0] to);
    if (load_sum.size() == 0 || to <= from) return 0;
    if (to >= 64'(load_sum.size())) to = 64'(load_sum.size() - 1);
    if (from >= to) return 0;
    return load_sum[to] - load_sum[from];
  endfunction

  // Acknowledged CQE of a vector
  function void cqe_acked(int v);
    int fn = v / int'(model.queues_per_func);
    bit [63:0] now = env.cycle;
    if (!env.msix_en[fn]) return;
    acked++;
    if (immediate(v)) begin
      expect_message(v, now + 1, now + 64'(cqe_bound), now, "immediate");
      return;
    end
    if (count.exists(v) && count[v] != 0 && time_units[fn] != 0 &&
        now > first[v] + 64'(time_units[fn]) * 64'(tick))
      ambiguous++;
    if (!count.exists(v) || count[v] == 0) begin
      count[v] = 0;
      first[v] = now;
    end
    count[v]++;
    if (count[v] >= thr[fn] + 1) begin
      count[v] = 0;
      expect_message(v, now + 1, now + 64'(cqe_bound), now,
                     $sformatf("threshold %0d", thr[fn] + 1));
    end
  endfunction

  // A mask cleared by the host sends the pending message
  function void unmasked(int v);
    bit [63:0] now = env.cycle;
    if (!masked(v) && pending.exists(v) && pending[v]) begin
      pending[v] = 0;
      expect_message(v, now > 64'(unmask_bound) ? now - 64'(unmask_bound) : 64'd0,
                     now + 64'(unmask_bound), now > 64'(unmask_bound) ? now - 64'(unmask_bound) :
                     64'd0, "unmask");
    end
  endfunction

  function void drop_function(int fn);
    foreach (count[v]) if (v / int'(model.queues_per_func) == fn) count[v] = 0;
    foreach (pending[v]) if (v / int'(model.queues_per_func) == fn) pending[v] = 0;
  endfunction

  virtual function void access(mbo_mem_access a);
    mbo_ref_cq cq;
    if (!a.is_write || int'(a.id) < ID_CPL_BASE || int'(a.id) >= ID_INTR_BASE) return;
    cq = model.cq_at(a.addr);
    cqe_vector[a.id].push_back(cq == null || !cq.ien ? -1 : model.gq(cq.fn, cq.vector));
  endfunction

  // CQE write responses and the time check
  task run();
    forever begin
      longint unsigned load;
      mbo_wait::cycle();
      #(TB_SAMPLE_PS);

      // Add this cycle's load allowance
      // Every cycle with an address offered on AW, every acknowledged CQE and every cycle with
      // all eight message IDs taken can delay a message, as the specification lists.
      load = 0;
      if (env.vif.rst_n === 1'b1) begin
        if (env.vif.m_axi_awvalid) load++;
        if (env.vif.m_axi_bvalid && env.vif.m_axi_bready && int'(env.vif.m_axi_bid) >= ID_CPL_BASE
            && int'(env.vif.m_axi_bid) < ID_INTR_BASE)
          load += cqe_load;
        if (msix_open + msix_failed >= ID_INTR_NUM) load++;
        if (env.vif.m_axi_awvalid && env.vif.m_axi_awready &&
            int'(env.vif.m_axi_awid) >= ID_INTR_BASE)
          msix_open++;
        if (env.vif.m_axi_bvalid && env.vif.m_axi_bready && int'(env.vif.m_axi_bid) >= ID_INTR_BASE)
        begin
          msix_open--;
          if (env.vif.m_axi_bresp != RESP_OKAY) msix_failed++;
        end
      end
      while (64'(load_sum.size()) < env.cycle + 1)
        load_sum.push_back(load_sum.size() == 0 ? 0 : load_sum[load_sum.size()-1]);
      load_sum[load_sum.size()-1] += load;
      if (env.vif.rst_n !== 1'b1) continue;
      if (env.vif.m_axi_bvalid && env.vif.m_axi_bready && int'(env.vif.m_axi_bid) >= ID_CPL_BASE &&
          int'(env.vif.m_axi_bid) < ID_INTR_BASE && cqe_vector[env.vif.m_axi_bid].size() != 0) begin
        int v = cqe_vector[env.vif.m_axi_bid].pop_front();
        if (v >= 0) cqe_acked(v);
      end
      foreach (count[v]) begin
        int fn = v / int'(model.queues_per_func);
        bit [63:0] due_at = first[v] + 64'(time_units[fn]) * 64'(tick);
        if (count[v] == 0 || time_units[fn] == 0 || env.cycle < due_at) continue;
        count[v] = 0;
        expect_message(v, due_at, due_at + 64'(tick) + 64'(cqe_bound) +
                       64'(TB_FUNCS * int'(model.queues_per_func)), due_at, "time");
      end
    end
  endtask

  // Every due answered in its window, and every message answering a due.
  // A window closes at its bound plus the load allowance from its due to the message.
  // A due may share the message of the due before it, because a vector due again while its
  // message is pending sends one message. The next message is tried first, so a due takes a
  // message of its own whenever one falls in its window.
  function void check(string what);
    bit [63:0] cycles[int][$];
    foreach (env.msix.msgs[i]) begin
      mbo_msix_msg msg = env.msix.msgs[i];
      if (!model.msix_vector_at.exists(msg.addr)) continue;
      cycles[model.msix_vector_at[msg.addr]].push_back(msg.issue_cycle);
    end
    if (ambiguous != 0)
      env.fail($sformatf("%s: %0d CQEs arrived inside an open time window", what, ambiguous));
    foreach (expected[v]) begin
      int seen = cycles.exists(v) ? cycles[v].size() : 0;
      int next = 0;
      int shared = 0;
      foreach (expected[v][d]) begin
        mbo_intr_due due = expected[v][d];
        if (next < seen && in_window(due, cycles[v][next])) begin
          next++;
        end else if (next > 0 && in_window(due, cycles[v][next-1])) begin
          shared++;
        end else begin
          env.fail($sformatf("%s: vector %0d due %0d (%s) has no message from cycle %0d to %0d, next message %s",
                             what, v, d, due.why, due.lo, due.hi,
                             next < seen ? $sformatf("issued at %0d", cycles[v][next]) : "none"));
        end
      end
      for (int i = next; i < seen; i++)
        env.fail($sformatf("%s: vector %0d message %0d issued at cycle %0d answers no due", what,
                           v, i, cycles[v][i]));
      if (shared != 0)
        env.note($sformatf("%s: vector %0d, %0d messages for %0d dues", what, v, seen,
                           expected[v].size()));
    end
    foreach (cycles[v])
      if (!expected.exists(v))
        env.fail($sformatf("%s: vector %0d sent %0d messages, expected none", what, v,
                           cycles[v].size()));
    foreach (pending[v])
      if (pending[v]) env.note($sformatf("%s: vector %0d still pending", what, v));
    env.note($sformatf("%s: longest use of the MSI-X load allowance %0d cycles", what, load_used));
  endfunction

  function bit in_window(mbo_intr_due due, bit [63:0] at);
    bit [63:0] late;
    if (at < due.lo) return 0;
    late = due.hi + 64'(load_between(due.load_from, at - 1));
    if (at > late) return 0;
    if (at > due.hi) load_used = at - due.hi > load_used ? at - due.hi : load_used;
    return 1;
  endfunction

  function int messages_of(int v);
    int seen = 0;
    foreach (env.msix.msgs[i])
      if (model.msix_vector_at.exists(env.msix.msgs[i].addr) &&
          model.msix_vector_at[env.msix.msgs[i].addr] == v)
        seen++;
    return seen;
  endfunction

  // Issue cycles of a vector's messages, oldest first
  function void issues_of(int v, output bit [63:0] at[$]);
    at.delete();
    foreach (env.msix.msgs[i])
      if (model.msix_vector_at.exists(env.msix.msgs[i].addr) &&
          model.msix_vector_at[env.msix.msgs[i].addr] == v)
        at.push_back(env.msix.msgs[i].issue_cycle);
  endfunction

  // Dues predicted for a vector so far, each owed a message of its own unless two share one
  function int dues_of(int v);
    return expected.exists(v) ? expected[v].size() : 0;
  endfunction

  function mbo_intr_due due_of(int v, int index);
    return expected[v][index];
  endfunction

  // A due held back by a mask, owed one message at the unmask
  function bit pending_of(int v);
    return pending.exists(v) && pending[v];
  endfunction
endclass
