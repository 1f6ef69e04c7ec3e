// Arbitration and fetch model

class mbo_fetch_rec;
  int fn;
  int gq;
  int qid;
  int cls;
  int unsigned entries;
  int unsigned slot;
  bit [63:0] cycle;
  bit [63:0] done_cycle;
  bit dry;
  bit [MAX_FUNCS-1:0] dry_fns;
  bit at_limit;
  bit grace;
  longint unsigned start;
  int unsigned room;
  int unsigned rung_low;
  int unsigned tags_low;
endclass

// Arbitration settings of one function from the cycle they were programmed
class mbo_arb_epoch;
  bit [63:0] cycle;
  int weight[4];
  int ab;
endclass

class mbo_arb_model extends mbo_mem_observer;
  mbo_env env;
  mbo_ref_model model;
  mbo_fetch_rec recs[$];
  mbo_fetch_rec reading[int][$];

  // Settings as firmware programmed them
  int cls_of[int];
  bit ams[TB_FUNCS];
  int weight[TB_FUNCS][4];
  int ab[TB_FUNCS];
  int fn_weight[MAX_FUNCS];
  int fn_limit[MAX_FUNCS];
  mbo_arb_epoch epochs[TB_FUNCS][$];

  // I/O claims after a change that may still follow the previous settings, and the cycle of the
  // first claim after them
  int unsigned grace_left[TB_FUNCS];
  int prev_weight[TB_FUNCS][4];
  int prev_ab[TB_FUNCS];
  bit [63:0] settled_cycle[TB_FUNCS];

  // Outstanding I/O commands per function
  int limit[MAX_FUNCS];
  longint unsigned fetched_io[MAX_FUNCS];
  longint unsigned acked_io[MAX_FUNCS];
  longint unsigned peak[MAX_FUNCS];
  longint unsigned limit_hits[MAX_FUNCS];
  int cqe_fn[64][$];

  // Round-robin bound under CC.AMS = 0
  int rr_fn = -1;
  // A doorbell drains into the queue context some time after its write response, and nothing
  // bounds that time under load, so a waiting SQ counts only after this many cycles.
  int unsigned rr_slack = 1000;
  mbo_host_driver rr_host;
  int unsigned rr_scanned;
  int rr_tail[int];
  bit [63:0] ready_since[int];
  int seen_since[int][int];
  longint unsigned rr_checked;
  int unsigned rr_errors;

  // Lower bounds of the claim limits. A doorbell counts once its write response is claim_slack
  // cycles old, and a tag once the write response of its CQE is tag_slack cycles old, which also
  // covers the delay from a grant to its read.
  mbo_host_driver claim_host;
  int unsigned claim_slack = 1000;
  int unsigned tag_slack = 200;
  int unsigned claim_scanned;
  longint unsigned rung_tail[int];
  longint unsigned settled_tail[int];
  mbo_bar_op rung_ops[$];
  longint unsigned rung_abs[$];
  bit [63:0] ack_cycles[$];
  longint unsigned acked_settled;

  // CQE writes and write responses seen, for the tag report
  longint unsigned cqe_writes_io;
  longint unsigned cqe_writes_admin;
  longint unsigned cqe_writes_unknown;
  longint unsigned cqe_responses;
  longint unsigned cqe_responses_unmatched;

  // Entries whose fetch reads have returned, admin and I/O
  longint unsigned returned_admin;
  longint unsigned returned_io;

  function new(mbo_env env, mbo_ref_model model);
    this.env = env;
    this.model = model;
    foreach (limit[f]) limit[f] = 0;
    foreach (fn_weight[f]) begin
      fn_weight[f] = 0;
      fn_limit[f] = IO_TAGS;
    end
    foreach (ab[f]) begin
      ab[f] = 3;
      ams[f] = 0;
      for (int c = 0; c < 4; c++) weight[f][c] = 1;
    end
  endfunction

  function void set_arb(int fn, bit wrr, int hpw, int mpw, int lpw, int burst,
                        int unsigned grace = 0);
    mbo_arb_epoch epoch = new;
    prev_weight[fn] = weight[fn];
    prev_ab[fn] = ab[fn];
    grace_left[fn] = grace;
    settled_cycle[fn] = 0;
    ams[fn] = wrr;
    weight[fn][CLASS_HIGH] = hpw + 1;
    weight[fn][CLASS_MEDIUM] = mpw + 1;
    weight[fn][CLASS_LOW] = lpw + 1;
    ab[fn] = burst;
    epoch.cycle = env.cycle;
    epoch.weight = weight[fn];
    epoch.ab = burst;
    epochs[fn].push_back(epoch);
  endfunction

  // Claims of one round of the previous settings plus every claim already granted, which the
  // fetch slots of both classes bound, may follow a change
  function int unsigned change_grace(int fn);
    int unsigned entries[4];
    int unsigned claims[4];
    round_entries(fn, entries, claims);
    return FETCH_SLOTS + claims[CLASS_HIGH] + claims[CLASS_MEDIUM] + claims[CLASS_LOW];
  endfunction

  function void set_fn_arb(int fn, int outstanding, int weight_value);
    fn_limit[fn] = outstanding;
    fn_weight[fn] = weight_value;
  endfunction

  function int unsigned burst_cap(int fn);
    int unsigned cap = ab[fn] >= 3 ? 8 : 1 << ab[fn];
    return cap;
  endfunction

  // Claim sizes an idle SQ gets from one tail update
  function void predict_claims(mbo_ref_sq sq, int unsigned from, int unsigned upto,
                               int unsigned cap, ref int unsigned sizes[$]);
    int unsigned index = from;
    sizes.delete();
    while (index < upto) begin
      int unsigned slot = index % sq.size;
      int unsigned count = upto - index;
      int unsigned to_end = sq.size - slot;
      int unsigned to_page = (4096 - int'((sq.base + 64'(64 * slot)) & 64'hFFF)) / 64;
      if (count > cap) count = cap;
      if (count > FETCH_MAX_ENTRIES) count = FETCH_MAX_ENTRIES;
      if (count > to_end) count = to_end;
      if (count > to_page) count = to_page;
      sizes.push_back(count);
      index += count;
    end
  endfunction

  // Fetch reads and CQE writes at the host port
  virtual function void access(mbo_mem_access a);
    if (a.is_write) begin
      if (int'(a.id) >= ID_CPL_BASE && int'(a.id) < ID_INTR_BASE) begin
        mbo_ref_cq cq = model.cq_at(a.addr);
        cqe_fn[a.id].push_back(cq == null || cq.qid == 0 ? -1 : cq.fn);
        if (cq == null) cqe_writes_unknown++;
        else if (cq.qid == 0) cqe_writes_admin++;
        else cqe_writes_io++;
      end
      return;
    end
    if (int'(a.id) >= ID_FETCH_BASE && int'(a.id) < ID_WALK_BASE) fetch(a);
  endfunction

  function void fetch(mbo_mem_access a);
    mbo_ref_sq sq = model.sq_at(a.addr);
    mbo_fetch_rec rec;
    int unsigned cap;
    int class_weight;
    if (sq == null) return;
    rec = new;
    rec.fn = sq.fn;
    rec.qid = sq.qid;
    rec.gq = model.gq(sq.fn, sq.qid);
    rec.cls = sq.qid == 0 ? -1 : (cls_of.exists(rec.gq) ? cls_of[rec.gq] : int'(CLASS_URGENT));
    rec.entries = a.len / 64;
    rec.slot = int'((a.addr - sq.base) / 64);
    rec.cycle = a.cycle;
    rec.dry = class_dry(sq.fn);
    rec.dry_fns = fn_dry();
    claim_bounds(sq, rec);
    recs.push_back(rec);
    reading[int'(a.id)].push_back(rec);
    if (sq.qid == 0) return;

    // Burst and class credit bounds, those of the previous settings too while a change settles
    cap = burst_cap(sq.fn);
    class_weight = ams[sq.fn] && rec.cls != int'(CLASS_URGENT) ? weight[sq.fn][rec.cls] : 0;
    if (grace_left[sq.fn] != 0) begin
      int unsigned prev_cap = prev_ab[sq.fn] >= 3 ? 8 : 1 << prev_ab[sq.fn];
      if (prev_cap > cap) cap = prev_cap;
      if (class_weight != 0 && prev_weight[sq.fn][rec.cls] > class_weight)
        class_weight = prev_weight[sq.fn][rec.cls];
      rec.grace = 1;
      grace_left[sq.fn]--;
    end else if (settled_cycle[sq.fn] == 0) begin
      settled_cycle[sq.fn] = rec.cycle;
    end
    if (rec.entries > cap)
      env.fail($sformatf("arb: SQ %0d of function %0d claimed %0d entries with AB %0d", sq.qid,
                         sq.fn, rec.entries, ab[sq.fn]));
    if (class_weight != 0 && rec.entries > class_weight)
      env.fail($sformatf("arb: SQ %0d of class %0d claimed %0d entries, class weight %0d",
                         sq.qid, rec.cls, rec.entries, class_weight));

    // A function at its outstanding limit gets no grant
    if (limit[sq.fn] > 0) begin
      longint unsigned outstanding = fetched_io[sq.fn] - acked_io[sq.fn];
      if (outstanding >= longint'(limit[sq.fn]))
        env.fail($sformatf("arb: function %0d granted with %0d commands outstanding, limit %0d",
                           sq.fn, outstanding, limit[sq.fn]));
    end
    fetched_io[sq.fn] += 64'(rec.entries);
    if (fetched_io[sq.fn] - acked_io[sq.fn] > peak[sq.fn])
      peak[sq.fn] = fetched_io[sq.fn] - acked_io[sq.fn];
    if (limit[sq.fn] > 0 && fetched_io[sq.fn] - acked_io[sq.fn] >= longint'(limit[sq.fn]))
      limit_hits[sq.fn]++;
    rec.at_limit = fetched_io[sq.fn] - acked_io[sq.fn] >= longint'(fn_limit[sq.fn]);
    if (sq.fn == rr_fn) rr_grant(sq, rec);
  endfunction

  // Reads of one ID return in order
  virtual function void read_done(mbo_mem_access a);
    if (int'(a.id) < ID_FETCH_BASE || int'(a.id) >= ID_WALK_BASE) return;
    if (!reading.exists(int'(a.id)) || reading[int'(a.id)].size() == 0) return;
    begin
      mbo_fetch_rec rec = reading[int'(a.id)].pop_front();
      rec.done_cycle = env.cycle;
      if (rec.qid == 0) returned_admin += 64'(rec.entries);
      else returned_io += 64'(rec.entries);
    end
  endfunction

  // An SQ whose fetch read is outstanding may be passed over, because its claim may not have been
  // applied yet. The read must have been issued before the cycle and returned no earlier than
  // slack cycles before it, the slack covering the delay from a grant to its read.
  function mbo_fetch_rec in_flight(int gq, bit [63:0] at, int unsigned slack);
    for (int i = recs.size() - 1; i >= 0; i--) begin
      if (recs[i].cycle + 64'(100000) < at) break;
      if (recs[i].gq != gq || recs[i].cycle >= at) continue;
      if (recs[i].done_cycle == 0 || recs[i].done_cycle + 64'(slack) >= at) return recs[i];
    end
    return null;
  endfunction

  // Latest fetch read of an SQ issued before a cycle
  function mbo_fetch_rec last_read(int gq, bit [63:0] at);
    for (int i = recs.size() - 1; i >= 0; i--)
      if (recs[i].gq == gq && recs[i].cycle < at) return recs[i];
    return null;
  endfunction

  // A weighted class of the function with SQs but no rung entry left to fetch
  function bit class_dry(int fn);
    int left[4];
    bit used[4];
    foreach (left[c]) begin
      left[c] = 0;
      used[c] = 0;
    end
    if (!ams[fn]) return 0;
    foreach (model.sqs[g]) begin
      mbo_ref_sq sq = model.sqs[g];
      if (sq.fn != fn || sq.qid == 0 || !cls_of.exists(g)) continue;
      used[cls_of[g]] = 1;
      left[cls_of[g]] += int'(sq.db_tail - sq.fetch_low);
    end
    for (int c = int'(CLASS_HIGH); c <= int'(CLASS_LOW); c++) if (used[c] && left[c] == 0) return 1;
    return 0;
  endfunction

  // Functions with I/O SQs but no rung entry left to fetch
  function bit [MAX_FUNCS-1:0] fn_dry();
    bit [MAX_FUNCS-1:0] used = '0;
    bit [MAX_FUNCS-1:0] stocked = '0;
    foreach (model.sqs[g]) begin
      mbo_ref_sq sq = model.sqs[g];
      if (sq.qid == 0) continue;
      used[sq.fn] = 1'b1;
      if (sq.db_tail != sq.fetch_low) stocked[sq.fn] = 1'b1;
    end
    return used & ~stocked;
  endfunction

  function int unsigned dry_fetches(int fn, bit [63:0] lo, bit [63:0] hi);
    int unsigned count = 0;
    foreach (recs[i])
      if (recs[i].fn == fn && recs[i].dry && recs[i].cycle >= lo && recs[i].cycle < hi) count++;
    return count;
  endfunction

  // Entries the block has been told about and not yet fetched
  function int unsigned known_left(mbo_ref_sq sq, int g);
    if (!rr_tail.exists(g)) return 0;
    return (int'(rr_tail[g]) + int'(sq.size) - int'(sq.fetch_low % sq.size)) % sq.size;
  endfunction

  // No other SQ is granted twice while a ready SQ waits
  function void rr_grant(mbo_ref_sq sq, mbo_fetch_rec rec);
    int q = rec.gq;
    foreach (ready_since[p]) begin
      if (p == q || rec.cycle <= ready_since[p] + 64'(rr_slack)) continue;
      rr_checked++;
      seen_since[p][q] = seen_since[p].exists(q) ? seen_since[p][q] + 1 : 1;
      if (seen_since[p][q] == 2) begin
        rr_errors++;
        env.fail($sformatf("arb: SQ %0d granted twice while SQ %0d waited since cycle %0d",
                           rec.qid, p % int'(model.queues_per_func), ready_since[p]));
      end
    end
    seen_since.delete(q);
    if (known_left(sq, q) != 0) ready_since[q] = rec.cycle;
    else ready_since.delete(q);
  endfunction

  // Tail doorbells count once their write response is back
  function void rr_scan();
    while (rr_host != null && rr_scanned < rr_host.bar_ops.size() &&
           rr_host.bar_ops[rr_scanned].done) begin
      mbo_bar_op op = rr_host.bar_ops[rr_scanned];
      int qid;
      int g;
      // Step the index in a statement of its own, as in claim_scan
      rr_scanned++;
      if (op.addr < 14'h1008 || op.addr >= 14'h2000 || op.addr[2]) continue;
      qid = (int'(op.addr) - 32'h1000) / 8;
      g = model.gq(rr_fn, qid);
      if (!model.sqs.exists(g)) continue;
      rr_tail[g] = int'(op.data[15:0]);
      if (known_left(model.sqs[g], g) != 0 && !ready_since.exists(g)) ready_since[g] = op.done_cycle;
    end
  endfunction

  // Doorbells of the claim host by absolute tail, and CQE responses old enough to count
  function void claim_scan();
    while (claim_host != null && claim_scanned < claim_host.bar_ops.size() &&
           claim_host.bar_ops[claim_scanned].done) begin
      mbo_bar_op op = claim_host.bar_ops[claim_scanned];
      int qid;
      int g;
      longint unsigned last;
      int unsigned size;
      int step;
      // Step the index in a statement of its own. Verilator 5.052 compiles an increment inside
      // this declaration so that the response loop below runs once in the whole test, and the
      // free-tag bound then never sees a freed tag.
      claim_scanned++;
      if (op.addr < 14'h1008 || op.addr >= 14'h2000 || op.addr[2]) continue;
      qid = (int'(op.addr) - 32'h1000) / 8;
      g = model.gq(claim_host.fn, qid);
      if (!model.sqs.exists(g)) continue;
      size = model.sqs[g].size;
      last = rung_tail.exists(g) ? rung_tail[g] : 0;
      step = (int'(op.data[15:0]) + int'(size) - int'(last % 64'(size))) % int'(size);
      rung_tail[g] = last + 64'(step);
      rung_ops.push_back(op);
      rung_abs.push_back(rung_tail[g]);
    end
    while (rung_ops.size() != 0 && rung_ops[0].done_cycle + 64'(claim_slack) <= env.cycle) begin
      mbo_bar_op op = rung_ops.pop_front();
      longint unsigned tail = rung_abs.pop_front();
      int g = model.gq(claim_host.fn, (int'(op.addr) - 32'h1000) / 8);
      settled_tail[g] = tail;
    end
    while (ack_cycles.size() != 0 && ack_cycles[0] + 64'(tag_slack) <= env.cycle) begin
      void'(ack_cycles.pop_front());
      acked_settled += 1;
    end
  endfunction

  // Ring end, 4 KiB, rung and free-tag bounds of one I/O claim as its read is issued
  function void claim_bounds(mbo_ref_sq sq, mbo_fetch_rec rec);
    longint unsigned fetched = 0;
    longint unsigned held;
    int unsigned behind;
    int unsigned to_page = (4096 - int'((sq.base + 64'(64 * rec.slot)) & 64'hFFF)) / 64;
    rec.room = sq.size - rec.slot;
    if (to_page < rec.room) rec.room = to_page;
    behind = (sq.fetch_low + sq.size - rec.slot) % sq.size;
    rec.start = 64'(sq.fetch_low) - 64'(behind);
    rec.rung_low = 0;
    if (settled_tail.exists(rec.gq) && settled_tail[rec.gq] > rec.start)
      rec.rung_low = int'(settled_tail[rec.gq] - rec.start);
    foreach (fetched_io[f]) fetched += fetched_io[f];
    held = fetched > acked_settled ? fetched - acked_settled : 0;
    rec.tags_low = held >= 64'(IO_TAGS) ? 0 : IO_TAGS - int'(held);
  endfunction

  // Counts behind the free-tag bound
  function string tag_report();
    longint unsigned fetched = 0;
    longint unsigned acked = 0;
    foreach (fetched_io[f]) fetched += fetched_io[f];
    foreach (acked_io[f]) acked += acked_io[f];
    return $sformatf("arb: %0d I/O entries claimed, %0d I/O CQEs acknowledged (%0d settled), CQE writes %0d I/O, %0d admin, %0d to no CQ, %0d CQE responses (%0d without a write)",
                     fetched, acked, acked_settled, cqe_writes_io, cqe_writes_admin,
                     cqe_writes_unknown, cqe_responses, cqe_responses_unmatched);
  endfunction

  // Least class credit a weighted claim can have found. The round of a claim starts after the
  // latest earlier claim that would take some class past its weight in one round, so the credit
  // is at least the weight less the class's entries claimed since then.
  function int unsigned credit_low(int index, int weights[4]);
    int sums[4];
    mbo_fetch_rec rec = recs[index];
    foreach (sums[c]) sums[c] = 0;
    for (int k = index - 1; k >= 0 && k >= index - 256; k--) begin
      mbo_fetch_rec prev = recs[k];
      if (prev.fn != rec.fn || prev.cls < int'(CLASS_HIGH) || prev.cls > int'(CLASS_LOW)) continue;
      if (sums[prev.cls] + int'(prev.entries) + (prev.cls == rec.cls ? int'(rec.entries) : 0) >
          weights[prev.cls])
        break;
      sums[prev.cls] += int'(prev.entries);
    end
    return weights[rec.cls] > sums[rec.cls] ? weights[rec.cls] - sums[rec.cls] : 0;
  endfunction

  // Smallest claim the limits allow: burst, class credit, rung entries, ring end, 4 KiB and tags
  function int unsigned claim_floor(int index, int weights[4], int burst, output string limit);
    mbo_fetch_rec rec = recs[index];
    int unsigned floor = burst >= 3 ? 8 : 1 << burst;
    int unsigned credit = credit_low(index, weights);
    limit = "burst";
    if (credit < floor) begin
      floor = credit;
      limit = "credit";
    end
    if (rec.rung_low < floor) begin
      floor = rec.rung_low;
      limit = "rung";
    end
    if (rec.room < floor) begin
      floor = rec.room;
      limit = "room";
    end
    if (rec.tags_low < floor) begin
      floor = rec.tags_low;
      limit = "tags";
    end
    return floor;
  endfunction

  // Write responses of CQEs
  task run();
    forever begin
      mbo_wait::cycle();
      #(TB_SAMPLE_PS);
      if (env.vif.rst_n !== 1'b1) continue;
      if (env.vif.m_axi_bvalid && env.vif.m_axi_bready && int'(env.vif.m_axi_bid) >= ID_CPL_BASE &&
          int'(env.vif.m_axi_bid) < ID_INTR_BASE) begin
        cqe_responses++;
        if (cqe_fn[env.vif.m_axi_bid].size() == 0) cqe_responses_unmatched++;
      end
      if (env.vif.m_axi_bvalid && env.vif.m_axi_bready && int'(env.vif.m_axi_bid) >= ID_CPL_BASE &&
          int'(env.vif.m_axi_bid) < ID_INTR_BASE && cqe_fn[env.vif.m_axi_bid].size() != 0) begin
        int fn = cqe_fn[env.vif.m_axi_bid].pop_front();
        if (fn >= 0) begin
          acked_io[fn]++;
          ack_cycles.push_back(env.cycle);
        end
      end
      rr_scan();
      claim_scan();
    end
  endtask

  // Entries fetched per class of one function inside a window
  function void class_entries(int fn, bit [63:0] lo, bit [63:0] hi, output longint unsigned by_class[4]);
    foreach (by_class[c]) by_class[c] = 0;
    foreach (recs[i])
      if (recs[i].fn == fn && recs[i].cls >= 0 && recs[i].cycle >= lo && recs[i].cycle < hi)
        by_class[recs[i].cls] += 64'(recs[i].entries);
  endfunction

  // I/O fetches inside a window that found the function without rung entries
  function int unsigned fn_dry_fetches(int fn, bit [63:0] lo, bit [63:0] hi);
    int unsigned count = 0;
    foreach (recs[i])
      if (recs[i].qid != 0 && recs[i].dry_fns[fn] && recs[i].cycle >= lo && recs[i].cycle < hi)
        count++;
    return count;
  endfunction

  function int unsigned limit_fetches(int fn, bit [63:0] lo, bit [63:0] hi);
    int unsigned count = 0;
    foreach (recs[i])
      if (recs[i].fn == fn && recs[i].at_limit && recs[i].cycle >= lo && recs[i].cycle < hi)
        count++;
    return count;
  endfunction

  // Entries and claims of each weighted class in one round with every class saturated. A class
  // takes claims of the burst size until its credit is left below it, then one claim of the rest.
  function void round_entries(int fn, output int unsigned entries[4], output int unsigned claims[4]);
    round_entries_of(weight[fn], ab[fn], entries, claims);
  endfunction

  function void round_entries_of(int weights[4], int burst, output int unsigned entries[4],
                                 output int unsigned claims[4]);
    int unsigned cap = burst >= 3 ? 8 : 1 << burst;
    foreach (entries[c]) begin
      entries[c] = 0;
      claims[c] = 0;
    end
    for (int c = int'(CLASS_HIGH); c <= int'(CLASS_LOW); c++) begin
      int unsigned credit = int'(weights[c]);
      while (credit != 0) begin
        int unsigned take = credit < cap ? credit : cap;
        entries[c] += take;
        claims[c]++;
        credit -= take;
      end
    end
  endfunction

  // Expected share of fetched entries of each weighted class, under the latest settings or under
  // those of one epoch
  function void class_targets(int fn, output real target[4], input int epoch = -1);
    int unsigned entries[4];
    int unsigned claims[4];
    int unsigned total = 0;
    if (epoch < 0) round_entries(fn, entries, claims);
    else round_entries_of(epochs[fn][epoch].weight, epochs[fn][epoch].ab, entries, claims);
    for (int c = int'(CLASS_HIGH); c <= int'(CLASS_LOW); c++) total += entries[c];
    foreach (target[c]) target[c] = total == 0 ? 0.0 : real'(entries[c]) / real'(total);
  endfunction

  // Expected shares of grants and entries of saturated functions below their limits. Each
  // function gets its weight plus one grants a round. Entries scale the grants by the burst size,
  // which assumes that a shortage of free tags cuts every function's claims alike.
  function void fn_targets(int fns[$], output real grant_share[int], output real entry_share[int]);
    real grant_total = 0.0;
    real entry_total = 0.0;
    grant_share.delete();
    entry_share.delete();
    foreach (fns[i]) begin
      grant_share[fns[i]] = real'(fn_weight[fns[i]] + 1);
      entry_share[fns[i]] = real'(fn_weight[fns[i]] + 1) * real'(burst_cap(fns[i]));
      grant_total += grant_share[fns[i]];
      entry_total += entry_share[fns[i]];
    end
    foreach (fns[i]) begin
      grant_share[fns[i]] = grant_share[fns[i]] / grant_total;
      entry_share[fns[i]] = entry_share[fns[i]] / entry_total;
    end
  endfunction

  function int unsigned max_claim(int fn, bit [63:0] lo, bit [63:0] hi);
    int unsigned best = 0;
    foreach (recs[i])
      if (recs[i].fn == fn && recs[i].cls >= 0 && recs[i].cycle >= lo && recs[i].cycle < hi &&
          recs[i].entries > best)
        best = recs[i].entries;
    return best;
  endfunction
endclass
