// Submission fetcher testbench

`timescale 1ps / 1ps

module tb_mbo_sq_fetch;
  import mbo_pkg::*;

  localparam int CLOCK_PERIOD = 1739;
  localparam int QUEUES = 6;
  localparam int RING_ENTRIES = 64;
  localparam int RANDOM_CLAIMS = 10000;
  localparam int BURST_CLAIMS = 16;
  localparam int DRAIN_TIMEOUT = 20000;
  localparam int CLAIM_TIMEOUT = RANDOM_CLAIMS * 60;
  localparam int WORDS_PER_BEAT = HDATA_W / 32;
  localparam int BEATS_PER_ENTRY = SQE_BYTES / HBEAT_BYTES;
  localparam int DISABLE_CLAIMS = 4000;
  localparam int MARK_WINDOW = 5;
  localparam int HELD_CLAIMS = 24;
  localparam int EARLY_RETIRE_WINDOW = 16;
  localparam int CLASS_IO = 0;
  localparam int CLASS_ADMIN = 1;
  localparam int CLASSES = 2;
  localparam int PASS_WINDOW = 2000;
  localparam int CREDIT_WAIT = 4000;
  localparam int IO_SLOTS = 32;
  localparam int ADMIN_SLOTS = 4;
  localparam int ADMIN_READ_ID = 7;
  localparam int ADMIN_BASE = 32;

  typedef struct {
    logic [GQ_W-1:0]  gq;
    logic [FN_W-1:0]  fn;
    logic [QID_W-1:0] qid;
    longint unsigned  base;
    int unsigned      pointer;
    int unsigned      next_index;
  } queue_t;

  typedef struct {
    int unsigned        queue;
    longint unsigned    addr;
    int unsigned        index;
    int unsigned        count;
    int unsigned        slot;
    bit                 failed;
    bit                 read_done;
    int unsigned        received;
    longint unsigned    claim_cycle;
    bit                 claim_drop;
    logic [EPOCH_W-1:0] epoch;
    bit                 retired;
    bit                 issued;
    longint unsigned    issue_cycle;
    longint unsigned    retire_cycle;
  } fetch_t;

  typedef struct {
    int unsigned     fetch;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned ready_cycle;
    bit              failed;
    int unsigned     fail_beat;
  } read_t;

  logic                          clk;
  logic                          rst_n;

  logic                          qctx_fetch_claim_valid;
  mbo_claim_t                    qctx_fetch_claim;
  logic          [  CLASSES-1:0] fetch_arb_slot_free;
  logic                          fetch_qctx_retire_valid;
  logic                          qctx_fetch_retire_ready;
  mbo_retire_t                   fetch_qctx_retire;
  logic                          fetch_hport_ar_valid;
  logic                          hport_fetch_ar_ready;
  logic                          host_ar_ready;
  int unsigned                   id_limit;
  int unsigned                   id_reads             [ID_FETCH_NUM];
  mbo_ax_t                       fetch_hport_ar;
  logic                          hport_fetch_r_valid;
  mbo_r_t                        hport_fetch_r;
  logic                          fetch_parse_sqe_valid;
  logic                          parse_fetch_sqe_ready;
  logic          [  CLASSES-1:0] parse_class_ready;
  mbo_sqe_t                      fetch_parse_sqe;
  logic                          fetch_err_valid;
  logic                          err_fetch_ready;
  mbo_err_rec_t                  fetch_err_record;

  mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state;

  /* verilator lint_off PINCONNECTEMPTY */
  mbo_sq_fetch u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_fn_state      (ctrl_all_fn_state),
      .qctx_fetch_claim_valid (qctx_fetch_claim_valid),
      .qctx_fetch_claim       (qctx_fetch_claim),
      .fetch_arb_slot_free    (fetch_arb_slot_free),
      .fetch_arb_admin_held   (),
      .fetch_qctx_retire_valid(fetch_qctx_retire_valid),
      .qctx_fetch_retire_ready(qctx_fetch_retire_ready),
      .fetch_qctx_retire      (fetch_qctx_retire),
      .fetch_hport_ar_valid   (fetch_hport_ar_valid),
      .hport_fetch_ar_ready   (hport_fetch_ar_ready),
      .fetch_hport_ar         (fetch_hport_ar),
      .hport_fetch_r_valid    (hport_fetch_r_valid),
      .hport_fetch_r          (hport_fetch_r),
      .fetch_parse_sqe_valid  (fetch_parse_sqe_valid),
      .parse_fetch_sqe_ready  (parse_fetch_sqe_ready),
      .parse_fetch_io_ready   (parse_class_ready[CLASS_IO]),
      .parse_fetch_admin_ready(parse_class_ready[CLASS_ADMIN]),
      .fetch_parse_sqe        (fetch_parse_sqe),
      .fetch_err_valid        (fetch_err_valid),
      .err_fetch_ready        (err_fetch_ready),
      .fetch_err_record       (fetch_err_record)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Hold an AR whose ID already has id_limit reads out, as the host port does
  assign hport_fetch_ar_ready = host_ar_ready && (id_limit == 0
      || id_reads[fetch_hport_ar.id[$clog2(ID_FETCH_NUM)-1:0]] < id_limit);

  // Test state
  queue_t          queues               [      QUEUES];
  fetch_t          fetches              [           $];
  read_t           reads                [ID_FETCH_NUM] [$];
  int unsigned     expect_fetch         [     CLASSES] [$];
  int unsigned     expect_entry         [     CLASSES] [$];
  int unsigned     class_entries        [     CLASSES];
  int unsigned     failed_fetches       [           $];
  int unsigned     failed_by_class      [     CLASSES] [$];
  longint unsigned cycle;
  int unsigned     claims_issued;
  int unsigned     zero_claims;
  int unsigned     slots_done;
  int unsigned     free_pulses;
  int unsigned     ar_count;
  int unsigned     ar_next_by_id        [ID_FETCH_NUM];
  int unsigned     ar_next_admin;
  int unsigned     entry_count;
  int unsigned     drop_count;
  int unsigned     retire_count;
  int unsigned     early_count;
  int unsigned     err_count;
  int unsigned     error_count;
  int unsigned     next_place           [     CLASSES];
  int unsigned     class_claims         [     CLASSES];
  int unsigned     class_zero_claims    [     CLASSES];
  int unsigned     class_slots_done     [     CLASSES];
  int unsigned     class_frees          [     CLASSES];
  int unsigned     retire_fetch;
  int unsigned     err_fetch            [     CLASSES];
  longint unsigned disable_starts       [   MAX_FUNCS] [$];
  int unsigned     stale_count;
  int unsigned     either_count;
  int unsigned     disable_count;
  bit              directed_claim;
  int unsigned     claims_to_note       [           $];
  bit              offer_open;
  longint unsigned offer_cycle;

  // Knobs of the running phase
  bit              claims_on;
  int unsigned     claim_target;
  int unsigned     claim_pct;
  int unsigned     claim_min;
  int unsigned     claim_max;
  int unsigned     ar_ready_pct;
  int unsigned     beat_pct;
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     fail_pct;
  int unsigned     parse_ready_pct;
  bit              class_held           [     CLASSES];
  int unsigned     retire_ready_pct;
  int unsigned     err_ready_pct;

  // Shared ID order
  bit              admin_first_check;
  int unsigned     shared_io_passes;
  int              shared_io_first_passer;
  longint unsigned shared_io_due_cycle;
  int              shared_io_head;
  longint unsigned shared_io_head_cycle;
  int unsigned     max_shared_io_passes;
  int unsigned     max_shared_io_wait;
  longint unsigned shared_answers       [           $];

  // Burst measurements
  longint unsigned id_full_cycle        [ID_FETCH_NUM];
  int unsigned     ar_gaps;
  longint unsigned last_beat_cycle;
  longint unsigned last_entry_cycle;
  int unsigned     entries_at_last_beat;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  function automatic logic [31:0] host_word(input longint unsigned addr);
    logic [63:0] mixed;
    mixed = addr * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:32] ^ mixed[31:0] ^ 32'h5A17_C3E1;
  endfunction

  function automatic logic [HDATA_W-1:0] host_beat(input longint unsigned addr);
    logic [HDATA_W-1:0] beat;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      beat[32*w+:32] = host_word(addr + longint'(4 * w));
    end
    return beat;
  endfunction

  function automatic logic [SQE_W-1:0] host_entry(input longint unsigned addr);
    logic [SQE_W-1:0] entry;
    for (int b = 0; b < BEATS_PER_ENTRY; b++) begin
      entry[HDATA_W*b+:HDATA_W] = host_beat(addr + longint'(HBEAT_BYTES * b));
    end
    return entry;
  endfunction

  function automatic int unsigned queue_class(input int unsigned q);
    return (queues[q].qid == '0) ? CLASS_ADMIN : CLASS_IO;
  endfunction

  // Take an entry when the parser queue of its class has room
  assign parse_fetch_sqe_ready = parse_class_ready[(fetch_parse_sqe.qid == '0)?CLASS_ADMIN:CLASS_IO];

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Keep the failed reads of a class in claim order
  // A read may leave after those of later claims, but its record still comes first, because the
  // entries of a class reach the parser in claim order.
  function automatic void note_failed(input int unsigned c, input int unsigned n);
    int unsigned place;
    place = failed_by_class[c].size();
    while (place > err_fetch[c] && failed_by_class[c][place-1] > n) begin
      place--;
    end
    failed_by_class[c].insert(place, n);
  endfunction

  task automatic fail(input string message);
    error_count++;
    $display("FAIL tb_mbo_sq_fetch: cycle %0d: %s", cycle, message);
    $fatal(1, "FAIL tb_mbo_sq_fetch: %s", message);
  endtask

  // Drive and check every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      check_outputs();
      drive_inputs();
    end
  end

  task automatic check_outputs();
    bit shared_free;
    bit admin_due;
    bit admin_ar;
    bit shared_io_due;
    int unsigned admin_next;
    int unsigned shared_io_next;

    // Note the function state each claim met
    // The state and a claim driven in one step reach the fetcher in the same cycle, so the
    // state is read one step later, once both have settled.
    while (claims_to_note.size() != 0 && fetches[claims_to_note[0]].claim_cycle < cycle) begin
      int unsigned n;
      logic [FN_W-1:0] fn;
      n = claims_to_note.pop_front();
      fn = queues[fetches[n].queue].fn;
      fetches[n].claim_drop = !ctrl_all_fn_state[fn].ready || ctrl_all_fn_state[fn].disabling;
      fetches[n].epoch = ctrl_all_fn_state[fn].epoch;
    end

    // Count the cycles without a read while one could leave
    // A read can leave two cycles after its claim, and on the third cycle after its ID last had
    // every place at the host in use, because the fetcher counts a read on the shared ID until
    // its last beat is registered.
    for (int id = 0; id < ID_FETCH_NUM; id++) begin
      if (id_reads[id] >= HID_READS) begin
        id_full_cycle[id] = cycle;
      end
    end
    if (!(fetch_hport_ar_valid && hport_fetch_ar_ready) && host_ar_ready) begin
      int unsigned first;
      first = ar_next_admin;
      for (int id = 0; id < ID_FETCH_NUM; id++) begin
        if (ar_next_by_id[id] < first) first = ar_next_by_id[id];
      end
      for (int n = first; n < fetches.size(); n++) begin
        int unsigned id;
        id = slot_read_id(fetches[n].slot);
        if (fetches[n].count != 0 && !fetches[n].issued && fetches[n].claim_cycle + 2 <= cycle
            && cycle > id_full_cycle[id] + 2) begin
          ar_gaps++;
          break;
        end
      end
    end

    // Note whether the fetcher has a free place of the shared ID
    // It counts a read until its last beat is registered and frees the place a cycle later, so
    // an answer is still counted in the two cycles after its last beat.
    while (shared_answers.size() != 0 && shared_answers[0] + 2 < cycle) begin
      void'(shared_answers.pop_front());
    end
    shared_free = id_reads[ADMIN_READ_ID] + shared_answers.size() < HID_READS;
    admin_next = next_read(ADMIN_READ_ID, CLASS_ADMIN);
    admin_due = admin_next < fetches.size() && fetches[admin_next].claim_cycle + 2 <= cycle;
    shared_io_next = next_read(ADMIN_READ_ID, CLASS_IO);
    shared_io_due = shared_io_next < fetches.size()
        && fetches[shared_io_next].claim_cycle + 2 <= cycle;
    admin_ar = 1'b0;

    // AR against the next fetch with entries on its ID
    // Reads of one ID and class leave in claim order. Reads of different IDs may pass each other,
    // and on the shared ID admin reads may pass I/O reads.
    if (fetch_hport_ar_valid && hport_fetch_ar_ready) begin
      read_t read;
      fetch_t fetch;
      int unsigned id;
      int unsigned latency;
      int unsigned n;
      id = 32'(fetch_hport_ar.id[$clog2(ID_FETCH_NUM)-1:0]);
      n = next_read(id, CLASS_IO);
      if (id == ADMIN_READ_ID && admin_next < fetches.size()
          && fetch_hport_ar.addr == fetches[admin_next].addr) begin
        n = admin_next;
        admin_ar = 1'b1;
      end
      if (n >= fetches.size()) begin
        fail($sformatf("read issued on ARID %0d with no claim of that ID outstanding", fetch_hport_ar.id));
      end
      if (admin_ar) begin
        ar_next_admin = n + 1;
      end else begin
        ar_next_by_id[id] = n + 1;
      end
      fetches[n].issued = 1'b1;
      fetches[n].issue_cycle = cycle;
      fetch = fetches[n];
      if (fetch_hport_ar.id != HID_W'(ID_FETCH_BASE + slot_read_id(fetch.slot))) begin
        fail($sformatf("ARID %0d for slot %0d", fetch_hport_ar.id, fetch.slot));
      end
      if (fetch_hport_ar.addr != fetch.addr) begin
        fail($sformatf("ARADDR %h expected %h", fetch_hport_ar.addr, fetch.addr));
      end
      if (fetch_hport_ar.len != HLEN_W'(BEATS_PER_ENTRY * fetch.count - 1)) begin
        fail($sformatf("ARLEN %0d for %0d entries", fetch_hport_ar.len, fetch.count));
      end
      if (fetch_hport_ar.fn != queues[fetch.queue].fn) begin
        fail("AxUSER is not the function");
      end
      read.fetch = n;
      read.id = id;
      read.addr = fetch_hport_ar.addr;
      read.beats = 32'(fetch_hport_ar.len) + 1;
      read.sent = 0;
      latency = latency_min + ($urandom % (latency_max - latency_min + 1));
      read.ready_cycle = cycle + longint'(latency);
      read.failed = chance(fail_pct);
      read.fail_beat = $urandom % read.beats;
      fetches[n].failed = read.failed;
      if (read.failed) begin
        failed_fetches.push_back(n);
        note_failed(queue_class(fetch.queue), n);
      end
      reads[id].push_back(read);
      id_reads[id]++;
      ar_count++;
      if (id == ADMIN_READ_ID && !admin_ar && admin_first_check && admin_due) begin
        fail($sformatf("I/O read of fetch %0d issued on the shared ID while admin fetch %0d waits",
                       n, admin_next));
      end
    end

    // Admin reads take the first free place of the shared ID
    if (admin_first_check && shared_free && admin_due && !admin_ar) begin
      fail($sformatf("admin fetch %0d not offered at a free place of the shared ID", admin_next));
    end

    // Count the admin reads that pass the oldest waiting I/O read of the shared ID
    // It leaves at the latest when the first of them is answered, so at most one passes per
    // admin slot.
    if (shared_io_due && shared_io_head != int'(shared_io_next)) begin
      shared_io_head = shared_io_next;
      shared_io_head_cycle = cycle;
    end
    if (shared_io_due && admin_ar) begin
      if (shared_io_passes == 0) begin
        shared_io_first_passer = admin_next;
      end
      shared_io_passes++;
      if (shared_io_passes > ADMIN_SLOTS) begin
        fail($sformatf("%0d admin reads passed I/O fetch %0d on the shared ID", shared_io_passes,
                       shared_io_next));
      end
    end
    if (shared_io_due && !fetches[shared_io_next].issued && shared_io_passes != 0
        && fetches[shared_io_first_passer].read_done) begin
      if (shared_io_due_cycle == 0) begin
        shared_io_due_cycle = cycle;
      end
      if (admin_first_check && cycle > shared_io_due_cycle + 2) begin
        fail($sformatf("I/O fetch %0d still waits on the shared ID after the answer to admin fetch %0d",
                       shared_io_next, shared_io_first_passer));
      end
    end
    if (shared_io_due && fetches[shared_io_next].issued) begin
      if (shared_io_passes > max_shared_io_passes) begin
        max_shared_io_passes = shared_io_passes;
      end
      if (cycle - shared_io_head_cycle > longint'(max_shared_io_wait)) begin
        max_shared_io_wait = 32'(cycle - shared_io_head_cycle);
      end
      shared_io_passes = 0;
      shared_io_due_cycle = 0;
    end

    // Entries in claim order within each class
    if (fetch_parse_sqe_valid && !offer_open) begin
      offer_open  = 1'b1;
      offer_cycle = cycle;
    end
    if (fetch_parse_sqe_valid && parse_fetch_sqe_ready) begin
      int unsigned f;
      int unsigned e;
      int unsigned c;
      fetch_t fetch;
      queue_t queue;
      c = (fetch_parse_sqe.qid == '0) ? CLASS_ADMIN : CLASS_IO;
      if (expect_fetch[c].size() == 0) begin
        fail($sformatf("entry of class %0d delivered that was never claimed", c));
      end
      offer_open = 1'b0;
      f = expect_fetch[c].pop_front();
      e = expect_entry[c].pop_front();
      class_entries[c]++;
      fetch = fetches[f];
      queue = queues[fetch.queue];
      if (fetch_parse_sqe.gq != queue.gq || fetch_parse_sqe.fn != queue.fn
          || fetch_parse_sqe.qid != queue.qid) begin
        fail($sformatf(
             "entry of gq %0d delivered where gq %0d was due", fetch_parse_sqe.gq, queue.gq));
      end
      if ((fetch.index + e) % RING_ENTRIES != queue.next_index) begin
        fail($sformatf(
             "queue %0d entry %0d out of ring order, expected %0d",
             fetch.queue,
             fetch.index + e,
             queue.next_index
             ));
      end
      queues[fetch.queue].next_index = (queue.next_index + 1) % RING_ENTRIES;
      if (fetch_parse_sqe.failed != fetch.failed) begin
        fail($sformatf(
             "failed %0d for fetch %0d read failed %0d", fetch_parse_sqe.failed, f, fetch.failed));
      end
      if (fetch_parse_sqe.epoch != fetch.epoch) begin
        fail($sformatf(
             "epoch %0d for fetch %0d claimed in epoch %0d", fetch_parse_sqe.epoch, f, fetch.epoch
             ));
      end
      check_drop(fetch, f);
      if (!fetch.failed && fetch_parse_sqe.sqe != host_entry(
              fetch.addr + longint'(SQE_BYTES * e)
          )) begin
        fail($sformatf("entry content wrong at %h", fetch.addr + longint'(SQE_BYTES * e)));
      end
      if (fetch_parse_sqe.failed) begin
        drop_count++;
      end
      entry_count++;
      fetches[f].received++;
      if (fetches[f].received == fetch.count) begin
        slots_done++;
        class_slots_done[c]++;
      end
      last_entry_cycle = cycle;
    end

    // Retire once the read of each fetch is complete
    // A live claim retires with its first entry, in claim order. A claim of a function that
    // began a disable after it, or that was not live at the claim, can retire ahead of older
    // claims once its read is back. Claims with the same queue, count and result are
    // interchangeable, so the oldest match is taken.
    if (fetch_qctx_retire_valid && qctx_fetch_retire_ready) begin
      int unsigned match;
      bit found;
      bit older[CLASSES];
      bit match_oldest;
      while (retire_fetch < fetches.size()
             && (fetches[retire_fetch].count == 0 || fetches[retire_fetch].retired)) begin
        retire_fetch++;
      end
      if (retire_fetch >= fetches.size()) begin
        fail("retire without a fetch");
      end
      found = 1'b0;
      match_oldest = 1'b0;
      older = '{default: 1'b0};
      for (int f = retire_fetch; f < fetches.size() && !found; f++) begin
        int unsigned c;
        c = queue_class(fetches[f].queue);
        if (fetches[f].count != 0 && !fetches[f].retired && fetches[f].read_done
            && fetch_qctx_retire.gq == queues[fetches[f].queue].gq
            && fetch_qctx_retire.count == CLAIM_W'(fetches[f].count)
            && fetch_qctx_retire.failed == fetches[f].failed
            && (!older[c] || may_retire_early(
                fetches[f]
            ))) begin
          match = f;
          found = 1'b1;
          match_oldest = !older[c];
        end
        if (fetches[f].count != 0 && !fetches[f].retired) begin
          older[c] = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf(
             "retire gq %0d count %0d failed %0d matches no claim, oldest is gq %0d count %0d failed %0d read %0d",
             fetch_qctx_retire.gq,
             fetch_qctx_retire.count,
             fetch_qctx_retire.failed,
             queues[fetches[retire_fetch].queue].gq,
             fetches[retire_fetch].count,
             fetches[retire_fetch].failed,
             fetches[retire_fetch].read_done
             ));
      end
      if (!match_oldest || fetches[match].received == 0) begin
        early_count++;
      end
      fetches[match].retired = 1'b1;
      fetches[match].retire_cycle = cycle;
      retire_count++;
    end

    // One record per failed read, in claim order within each class
    if (fetch_err_valid && err_fetch_ready) begin
      fetch_t fetch;
      int unsigned c;
      c = (fetch_err_record.qid == '0) ? CLASS_ADMIN : CLASS_IO;
      if (err_fetch[c] >= failed_by_class[c].size()) begin
        fail($sformatf("error record of class %0d without a failed read", c));
      end
      fetch = fetches[failed_by_class[c][err_fetch[c]]];
      if (!fetch.read_done) begin
        fail("error record ahead of the failed read");
      end
      if (fetch_err_record.code != ERR_FETCH_READ || fetch_err_record.tag_valid
          || fetch_err_record.fn != queues[fetch.queue].fn
          || fetch_err_record.qid != queues[fetch.queue].qid
          || fetch_err_record.info != 32'(fetch.index)) begin
        fail($sformatf(
             "error record code %h fn %0d qid %0d info %0d",
             fetch_err_record.code,
             fetch_err_record.fn,
             fetch_err_record.qid,
             fetch_err_record.info
             ));
      end
      err_fetch[c]++;
      err_count++;
    end

    // Slot credits never run ahead of freed slots of their class
    for (int c = 0; c < CLASSES; c++) begin
      if (fetch_arb_slot_free[c]) begin
        free_pulses++;
        class_frees[c]++;
        if (class_frees[c] > class_zero_claims[c] + class_slots_done[c]) begin
          fail($sformatf(
               "%0d slot frees of class %0d for %0d freed slots",
               class_frees[c],
               c,
               class_zero_claims[c] + class_slots_done[c]
               ));
        end
      end
    end
  endtask

  // Slot of the next claim of a class
  // I/O claims take slots 0 to 31 in ring order, admin claims slots 32 to 35.
  function automatic int unsigned class_slot(input int unsigned c, input int unsigned place);
    if (c == CLASS_ADMIN) begin
      return ADMIN_BASE + place;
    end
    return place;
  endfunction

  // Read ID of a slot, the low bits of an I/O slot and ID 7 for every admin slot
  function automatic int unsigned slot_read_id(input int unsigned slot);
    return (slot >= ADMIN_BASE) ? ADMIN_READ_ID : slot % ID_FETCH_NUM;
  endfunction

  // Next read of an ID and class not yet issued, or the number of fetches if none
  // The pointer of the ID and class moves past the fetches that can no longer match.
  function automatic int unsigned next_read(input int unsigned id, input int unsigned c);
    int unsigned n;
    n = (c == CLASS_ADMIN) ? ar_next_admin : ar_next_by_id[id];
    while (n < fetches.size() && (fetches[n].count == 0 || fetches[n].issued
           || slot_read_id(fetches[n].slot) != id || queue_class(fetches[n].queue) != c)) begin
      n++;
    end
    if (c == CLASS_ADMIN) begin
      ar_next_admin = n;
    end else begin
      ar_next_by_id[id] = n;
    end
    return n;
  endfunction

  // A claim is dropped if its function was not live at the claim or began a disable after it.
  // A disable start shortly before the entry was first offered may not have reached it, and
  // an entry on offer is not changed, because the parser checks the epoch itself.
  task automatic check_drop(input fetch_t fetch, input int unsigned f);
    bit must_drop;
    bit may_drop;
    must_drop = fetch.claim_drop;
    may_drop  = fetch.claim_drop;
    foreach (disable_starts[queues[fetch.queue].fn][i]) begin
      longint unsigned start;
      start = disable_starts[queues[fetch.queue].fn][i];
      if (start > fetch.claim_cycle && start + MARK_WINDOW <= offer_cycle) begin
        must_drop = 1'b1;
      end
      if (start > fetch.claim_cycle) begin
        may_drop = 1'b1;
      end
    end
    if (must_drop && !fetch_parse_sqe.drop) begin
      fail($sformatf(
           "entry of fetch %0d not dropped after a disable of function %0d",
           f,
           queues[fetch.queue].fn
           ));
    end
    if (!may_drop && fetch_parse_sqe.drop) begin
      fail($sformatf("entry of fetch %0d dropped without a disable", f));
    end
    if (fetch_parse_sqe.drop) begin
      stale_count++;
    end
    if (may_drop && !must_drop) begin
      either_count++;
    end
  endtask

  function automatic bit may_retire_early(input fetch_t fetch);
    if (fetch.claim_drop) begin
      return 1'b1;
    end
    foreach (disable_starts[queues[fetch.queue].fn][i]) begin
      if (disable_starts[queues[fetch.queue].fn][i] > fetch.claim_cycle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Start and finish a disable of one function
  task automatic disable_function(input int unsigned fn, input int unsigned hold_cycles);
    ctrl_all_fn_state[fn].disabling <= 1'b1;
    ctrl_all_fn_state[fn].epoch <= ctrl_all_fn_state[fn].epoch + 1'b1;
    disable_starts[fn].push_back(cycle);
    disable_count++;
    repeat (hold_cycles) @(posedge clk);
    ctrl_all_fn_state[fn].disabling <= 1'b0;
    ctrl_all_fn_state[fn].ready <= 1'b0;
    repeat (10) @(posedge clk);
    ctrl_all_fn_state[fn].ready <= 1'b1;
    @(posedge clk);
  endtask

  task automatic make_claim(input int unsigned q, input int unsigned count);
    fetch_t fetch;
    mbo_claim_t claim;
    int unsigned room;
    room = RING_ENTRIES - queues[q].pointer;
    fetch.queue = q;
    fetch.count = count;
    if (fetch.count > room) begin
      fetch.count = room;
    end
    fetch.index = queues[q].pointer;
    fetch.addr = queues[q].base + longint'(SQE_BYTES * queues[q].pointer);
    fetch.failed = 1'b0;
    fetch.read_done = 1'b0;
    fetch.received = 0;
    fetch.retired = 1'b0;
    fetch.issued = 1'b0;
    fetch.issue_cycle = 0;
    fetch.retire_cycle = 0;
    fetch.slot = class_slot(queue_class(q), next_place[queue_class(q)]);
    fetch.claim_cycle = cycle;
    claims_to_note.push_back(fetches.size());
    class_claims[queue_class(q)]++;
    if (fetch.count == 0) begin
      zero_claims++;
      class_zero_claims[queue_class(q)]++;
    end else begin
      next_place[queue_class(q)] = (next_place[queue_class(q)] + 1)
          % ((queue_class(q) == CLASS_ADMIN) ? ADMIN_SLOTS : IO_SLOTS);
      for (int e = 0; e < fetch.count; e++) begin
        expect_fetch[queue_class(q)].push_back(fetches.size());
        expect_entry[queue_class(q)].push_back(e);
      end
    end
    queues[q].pointer = (queues[q].pointer + fetch.count) % RING_ENTRIES;
    fetches.push_back(fetch);
    claim = '0;
    claim.gq = queues[q].gq;
    claim.fn = queues[q].fn;
    claim.qid = queues[q].qid;
    claim.addr = fetch.addr;
    claim.index = QPTR_W'(fetch.index);
    claim.count = CLAIM_W'(fetch.count);
    qctx_fetch_claim_valid <= 1'b1;
    qctx_fetch_claim <= claim;
    claims_issued++;
  endtask

  // Claim from the test sequence, in the next cycle
  task automatic issue_claim(input int unsigned q, input int unsigned count);
    make_claim(q, count);
    directed_claim = 1'b1;
    @(posedge clk);
  endtask

  task automatic drive_inputs();
    int unsigned ready_ids[$];
    int unsigned q;

    // Claims within the slot credit of their class
    if (!directed_claim) begin
      qctx_fetch_claim_valid <= 1'b0;
    end
    directed_claim = 1'b0;
    q = $urandom % QUEUES;
    if (claims_on && claims_issued < claim_target && class_has_credit(queue_class(q))
        && chance(
            claim_pct
        )) begin
      make_claim(q, claim_min + $urandom % (claim_max - claim_min + 1));
    end


    // Host memory answers one beat a cycle from any ready ID
    hport_fetch_r_valid <= 1'b0;
    for (int id = 0; id < ID_FETCH_NUM; id++) begin
      if (reads[id].size() != 0 && reads[id][0].ready_cycle <= cycle) begin
        ready_ids.push_back(id);
      end
    end
    if (ready_ids.size() != 0 && chance(beat_pct)) begin
      int unsigned id;
      read_t read;
      mbo_r_t beat;
      id = ready_ids[$urandom%ready_ids.size()];
      read = reads[id][0];
      beat = '0;
      beat.id = HID_W'(ID_FETCH_BASE + id);
      beat.data = host_beat(read.addr + longint'(HBEAT_BYTES * read.sent));
      beat.resp = (read.failed && read.sent == read.fail_beat) ?
          (chance(50) ? RESP_SLVERR : RESP_DECERR) : RESP_OKAY;
      beat.last = read.sent == read.beats - 1;
      hport_fetch_r_valid <= 1'b1;
      hport_fetch_r <= beat;
      reads[id][0].sent++;
      if (beat.last) begin
        if (id == ADMIN_READ_ID) begin
          shared_answers.push_back(cycle);
        end
        fetches[read.fetch].read_done = 1'b1;
        void'(reads[id].pop_front());
        id_reads[id]--;
      end
      last_beat_cycle = cycle;
      entries_at_last_beat = entry_count;
    end

    host_ar_ready <= chance(ar_ready_pct);
    for (int c = 0; c < CLASSES; c++) begin
      parse_class_ready[c] <= !class_held[c] && chance(parse_ready_pct);
    end
    qctx_fetch_retire_ready <= chance(retire_ready_pct);
    err_fetch_ready <= chance(err_ready_pct);
  endtask

  function automatic bit all_done();
    int unsigned nonzero;
    nonzero = 0;
    foreach (fetches[f]) begin
      if (fetches[f].count != 0) begin
        nonzero++;
      end
    end
    return claims_issued == claim_target && expect_fetch[CLASS_IO].size() == 0
        && expect_fetch[CLASS_ADMIN].size() == 0 && retire_count == nonzero
        && err_count == failed_fetches.size() && free_pulses == claims_issued;
  endfunction

  task automatic wait_drained(input string phase);
    int unsigned waited;
    waited = 0;
    while (!all_done()) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_TIMEOUT + claim_target * 40) begin
        fail($sformatf(
             "%s did not drain: %0d entries due, %0d retires, %0d of %0d frees",
             phase,
             expect_fetch[CLASS_IO].size() + expect_fetch[CLASS_ADMIN].size(),
             retire_count,
             free_pulses,
             claims_issued
             ));
      end
    end
  endtask

  // Slot credit of a class as the arbiter counts it
  function automatic bit class_has_credit(input int unsigned c);
    return (class_claims[c] - class_frees[c]) < ((c == CLASS_ADMIN) ? ADMIN_SLOTS : IO_SLOTS);
  endfunction

  // Claim one queue once its class has a slot credit
  task automatic claim_with_credit(input int unsigned q, input int unsigned count);
    int unsigned waited;
    waited = 0;
    while (!class_has_credit(queue_class(q))) begin
      @(posedge clk);
      waited++;
      if (waited > CREDIT_WAIT) begin
        fail($sformatf("class %0d found no slot credit in %0d cycles", queue_class(q), CREDIT_WAIT));
      end
    end
    issue_claim(q, count);
  endtask

  // Hold one class at the parser and claim the other
  // Stop the random claims and open every sink, with no read failing
  task automatic quiet_start();
    claims_on = 1'b0;
    repeat (2) @(posedge clk);
    parse_ready_pct = 100;
    retire_ready_pct = 100;
    err_ready_pct = 100;
    fail_pct = 0;
  endtask

  task automatic held_class_case(input int unsigned held, input int unsigned held_queue,
                                 input int unsigned held_entries, input int unsigned pass_queue,
                                 input int unsigned pass_entries, input int unsigned pass_size);
    int unsigned other;
    int unsigned left;
    int unsigned held_first;
    int unsigned waited;
    other = (held == CLASS_IO) ? CLASS_ADMIN : CLASS_IO;
    $display(
        "tb_mbo_sq_fetch: held class case, %0d entries of class %0d held, %0d of class %0d claimed",
        held_entries, held, pass_entries, other);
    quiet_start();
    latency_min = 4;
    latency_max = 40;
    class_held[held] = 1'b1;
    held_first = class_entries[held];

    // Fill the fetcher with the held class
    left = held_entries;
    while (left != 0) begin
      int unsigned count;
      count = (left > FETCH_MAX_ENTRIES) ? FETCH_MAX_ENTRIES : left;
      claim_with_credit(held_queue, count);
      left -= fetches[fetches.size()-1].count;
    end
    waited = 0;
    while (!fetches[fetches.size()-1].read_done) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_TIMEOUT) begin
        fail("held class reads did not return");
      end
    end
    repeat (50) @(posedge clk);

    // Claim the other class and wait for all of its entries
    left = pass_entries;
    while (left != 0) begin
      int unsigned count;
      count = (left > pass_size) ? pass_size : left;
      claim_with_credit(pass_queue, count);
      left -= fetches[fetches.size()-1].count;
    end
    waited = 0;
    while (expect_fetch[other].size() != 0 && waited < PASS_WINDOW) begin
      @(posedge clk);
      waited++;
    end
    if (expect_fetch[other].size() != 0) begin
      fail($sformatf(
           "%0d of %0d entries of class %0d wait behind held class %0d after %0d cycles",
           expect_fetch[other].size(),
           pass_entries,
           other,
           held,
           PASS_WINDOW
           ));
    end
    if (class_entries[held] != held_first) begin
      fail($sformatf(
           "%0d entries of held class %0d delivered", class_entries[held] - held_first, held));
    end
    $display("tb_mbo_sq_fetch: class %0d delivered in %0d cycles while class %0d was held", other,
             waited, held);

    // Release the held class
    class_held[held] = 1'b0;
    claim_target = claims_issued;
    wait_drained("held class case");
    if (class_entries[held] - held_first != held_entries) begin
      fail($sformatf(
           "held class %0d delivered %0d entries, expected %0d",
           held,
           class_entries[held] - held_first,
           held_entries
           ));
    end
  endtask

  // Hold one class with its queues kept claimed, then pass the other
  // The held class claims until the arbiter would grant it no more slots, and the other class
  // then makes more claims than it has slots, so they pass only if its slots are freed.
  task automatic class_slots_case(input int unsigned held, input int unsigned pass_claims,
                                  input int unsigned pass_size);
    int unsigned other;
    int unsigned held_first;
    int unsigned held_slots;
    int unsigned held_queues[$];
    int unsigned pass_queues[$];
    int unsigned pass_entries;
    int unsigned waited;
    other = (held == CLASS_IO) ? CLASS_ADMIN : CLASS_IO;
    for (int q = 0; q < QUEUES; q++) begin
      if (queue_class(q) == held) begin
        held_queues.push_back(q);
      end else begin
        pass_queues.push_back(q);
      end
    end
    $display("tb_mbo_sq_fetch: class slots case, class %0d held with its queues kept claimed",
             held);
    quiet_start();
    latency_min = 4;
    latency_max = 40;
    class_held[held] = 1'b1;
    held_first = class_entries[held];

    // Claim the held class while it has credit
    held_slots = 0;
    waited = 0;
    while (waited < 200) begin
      if (class_has_credit(held)) begin
        issue_claim(held_queues[held_slots%held_queues.size()], 1 + $urandom % FETCH_MAX_ENTRIES);
        held_slots++;
        waited = 0;
      end else begin
        @(posedge clk);
        waited++;
      end
    end
    if (class_has_credit(held) || held_slots == 0) begin
      fail($sformatf("held class %0d still has slot credit after %0d claims", held, held_slots));
    end
    $display("tb_mbo_sq_fetch: held class %0d took %0d slots", held, held_slots);

    // Claim the other class past its slots
    pass_entries = 0;
    for (int n = 0; n < pass_claims; n++) begin
      claim_with_credit(pass_queues[n%pass_queues.size()], pass_size);
      pass_entries += fetches[fetches.size()-1].count;
    end
    waited = 0;
    while (expect_fetch[other].size() != 0 && waited < PASS_WINDOW) begin
      @(posedge clk);
      waited++;
    end
    if (expect_fetch[other].size() != 0) begin
      fail($sformatf(
           "%0d of %0d entries of class %0d wait while class %0d holds %0d slots",
           expect_fetch[other].size(),
           pass_entries,
           other,
           held,
           held_slots
           ));
    end
    if (class_entries[held] != held_first) begin
      fail($sformatf(
           "%0d entries of held class %0d delivered", class_entries[held] - held_first, held));
    end
    $display("tb_mbo_sq_fetch: %0d claims of class %0d passed while class %0d held %0d slots",
             pass_claims, other, held, held_slots);

    // Release the held class
    class_held[held] = 1'b0;
    claim_target = claims_issued;
    wait_drained("class slots case");
  endtask


  // Count the reads of a class out at the host
  function automatic int unsigned class_reads_out(input int unsigned c);
    int unsigned n;
    n = 0;
    for (int id = 0; id < ID_FETCH_NUM; id++) begin
      foreach (reads[id][i]) begin
        if (queue_class(fetches[reads[id][i].fetch].queue) == c) n++;
      end
    end
    return n;
  endfunction

  // Claim 32 I/O slots behind some admin claims, with four reads an ID at the host
  task automatic shared_id_case(input int unsigned admin_claims);
    int unsigned waited;
    int unsigned peak;
    int unsigned cycles_to_peak;
    int unsigned shared_io;
    int unsigned io_at_once;
    quiet_start();
    ar_ready_pct = 100;
    beat_pct = 100;
    latency_min = 460;
    latency_max = 460;
    id_limit = 4;

    // Expect every I/O read out at once but those that find the shared ID full
    shared_io = IO_SLOTS / ID_FETCH_NUM;
    io_at_once = IO_SLOTS;
    if (admin_claims + shared_io > id_limit) begin
      io_at_once = IO_SLOTS - (admin_claims + shared_io - id_limit);
    end

    for (int n = 0; n < admin_claims; n++) begin
      claim_with_credit(0, 1);
    end
    for (int n = 0; n < IO_SLOTS; n++) begin
      claim_with_credit(1 + n % (QUEUES - 1), 1);
    end
    peak = 0;
    cycles_to_peak = 0;
    waited = 0;
    while (waited < 1500) begin
      @(posedge clk);
      waited++;
      if (class_reads_out(CLASS_IO) > peak) begin
        peak = class_reads_out(CLASS_IO);
        cycles_to_peak = waited;
      end
      if (waited == 100) begin
        $display("tb_mbo_sq_fetch: shared ID case, %0d admin claims, %0d I/O reads out 100 cycles after the claims",
                 admin_claims, class_reads_out(CLASS_IO));
        if (class_reads_out(CLASS_ADMIN) != admin_claims) begin
          fail($sformatf("shared ID case, %0d of %0d admin reads out", class_reads_out(CLASS_ADMIN),
                         admin_claims));
        end
        if (class_reads_out(CLASS_IO) != io_at_once) begin
          fail($sformatf("shared ID case, %0d I/O reads out behind %0d admin reads, %0d expected",
                         class_reads_out(CLASS_IO), admin_claims, io_at_once));
        end
      end
    end
    $display("tb_mbo_sq_fetch: shared ID case, %0d admin claims, at most %0d I/O reads out, reached after %0d cycles",
             admin_claims, peak, cycles_to_peak);
    claim_target = claims_issued;
    wait_drained("shared ID case");
    id_limit = $test$plusargs("ID_LIMIT") ? 4 : 0;
  endtask

  // Count the I/O reads of the shared ID that wait for the host
  function automatic int unsigned shared_io_queued();
    int unsigned n;
    n = 0;
    for (int f = ar_next_by_id[ADMIN_READ_ID]; f < fetches.size(); f++) begin
      if (fetches[f].count != 0 && !fetches[f].issued && queue_class(fetches[f].queue) == CLASS_IO
          && slot_read_id(fetches[f].slot) == ADMIN_READ_ID) begin
        n++;
      end
    end
    return n;
  endfunction

  // Claim admin reads while the shared ID is full and I/O reads of it wait
  // Two admin reads and every I/O slot are claimed first, so the shared ID carries the admin
  // reads and I/O slots 7 and 15 while slots 23 and 31 wait. Each admin read claimed then must
  // take the next free place of the shared ID ahead of the waiting I/O reads.
  task automatic admin_first_case(input int unsigned admin_claims);
    int unsigned first_admin;
    int unsigned queued;
    int unsigned waited;
    bit all_issued;
    $display("tb_mbo_sq_fetch: admin first case, %0d admin claims behind a full shared ID",
             admin_claims);
    quiet_start();
    ar_ready_pct = 100;
    beat_pct = 100;
    latency_min = 460;
    latency_max = 460;
    id_limit = 4;

    // Fill the shared ID and queue I/O reads behind it
    for (int n = 0; n < 2; n++) begin
      claim_with_credit(0, 1);
    end
    for (int n = 0; n < IO_SLOTS; n++) begin
      claim_with_credit(1 + n % (QUEUES - 1), 1);
    end
    repeat (20) @(posedge clk);
    queued = shared_io_queued();
    if (id_reads[ADMIN_READ_ID] != HID_READS || queued != 2) begin
      fail($sformatf(
           "admin first case, %0d reads out on the shared ID and %0d I/O reads waiting, 4 and 2 expected",
           id_reads[ADMIN_READ_ID],
           queued
           ));
    end

    // Claim the admin reads and wait for them
    admin_first_check = 1'b1;
    first_admin = fetches.size();
    for (int n = 0; n < admin_claims; n++) begin
      claim_with_credit(0, 1);
    end
    waited = 0;
    all_issued = 1'b0;
    while (!all_issued) begin
      @(posedge clk);
      waited++;
      all_issued = 1'b1;
      for (int f = first_admin; f < first_admin + admin_claims; f++) begin
        all_issued = all_issued && fetches[f].issued;
      end
      if (waited > 2000) begin
        fail("admin first case, admin reads not issued in 2000 cycles");
      end
    end
    for (int f = first_admin; f < first_admin + admin_claims; f++) begin
      $display(
          "tb_mbo_sq_fetch: admin first case, admin fetch %0d issued %0d cycles after its claim, %0d I/O reads of the shared ID still waiting",
          f, fetches[f].issue_cycle - fetches[f].claim_cycle, shared_io_queued());
    end
    claim_target = claims_issued;
    wait_drained("admin first case");
    admin_first_check = 1'b0;
    id_limit = $test$plusargs("ID_LIMIT") ? 4 : 0;
  endtask

  // Keep every admin slot claimed under an I/O load
  // An admin claim is made whenever an admin slot is free, so admin reads pass the I/O reads of
  // the shared ID as often as they can. Each waiting I/O read must still leave once the first
  // admin read that passed it is answered.
  task automatic admin_load_case(input int unsigned cycles);
    longint unsigned start;
    int unsigned admin_first;
    int unsigned io_first;
    $display("tb_mbo_sq_fetch: admin load case, %0d cycles", cycles);
    quiet_start();
    ar_ready_pct = 100;
    beat_pct = 100;
    latency_min = 455;
    latency_max = 465;
    id_limit = 4;
    max_shared_io_passes = 0;
    max_shared_io_wait = 0;
    admin_first = class_claims[CLASS_ADMIN];
    io_first = class_claims[CLASS_IO];
    admin_first_check = 1'b1;
    start = cycle;
    while (cycle < start + longint'(cycles)) begin
      if (class_has_credit(CLASS_ADMIN)) begin
        issue_claim(0, 1);
      end else if (class_has_credit(CLASS_IO)) begin
        issue_claim(1 + $urandom % (QUEUES - 1), 1);
      end else begin
        @(posedge clk);
      end
    end
    claim_target = claims_issued;
    wait_drained("admin load case");
    admin_first_check = 1'b0;
    $display(
        "tb_mbo_sq_fetch: admin load case, %0d admin and %0d I/O claims, at most %0d admin reads passed an I/O read of the shared ID, which waited at most %0d cycles at the head of its queue",
        class_claims[CLASS_ADMIN] - admin_first, class_claims[CLASS_IO] - io_first,
        max_shared_io_passes, max_shared_io_wait);
    if (max_shared_io_passes == 0) begin
      fail("admin load case, no admin read passed an I/O read of the shared ID");
    end
    id_limit = $test$plusargs("ID_LIMIT") ? 4 : 0;
  endtask

  initial begin
    int unsigned seed;
    int unsigned burst_entries;
    int unsigned burst_first_entry;
    int unsigned drain_budget;

    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_mbo_sq_fetch: seed %0d", seed);

    for (int q = 0; q < QUEUES; q++) begin
      queues[q].gq = GQ_W'(q * 23 + 1);
      queues[q].fn = FN_W'(q * 5);
      // Queue 0 is an admin queue
      queues[q].qid = QID_W'(q);
      queues[q].base = 64'h0000_0012_3400_0000 + longint'(q) * 64'h10_0000 + 64'h3000;
      queues[q].pointer = $urandom % RING_ENTRIES;
      queues[q].next_index = queues[q].pointer;
    end

    rst_n = 1'b0;
    qctx_fetch_claim_valid = 1'b0;
    qctx_fetch_claim = '0;
    host_ar_ready = 1'b0;
    id_limit = 0;
    id_reads = '{default: 0};
    shared_io_head = -1;
    hport_fetch_r_valid = 1'b0;
    hport_fetch_r = '0;
    parse_class_ready = '0;
    class_held = '{default: 1'b0};
    qctx_fetch_retire_ready = 1'b0;
    err_fetch_ready = 1'b0;
    claims_on = 1'b0;
    claim_target = 0;
    for (int f = 0; f < MAX_FUNCS; f++) begin
      ctrl_all_fn_state[f] = '{
          resetting: 1'b0,
          ready: 1'b1,
          disabling: 1'b0,
          quiesce: 1'b0,
          epoch: EPOCH_W'(f)
      };
    end
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    early_count = 0;
    if ($test$plusargs("ID_LIMIT")) id_limit = 4;

    // Random traffic with reordering, interleaving, errors and back-pressure
    $display("tb_mbo_sq_fetch: random phase, %0d claims", RANDOM_CLAIMS);
    claim_pct = 70;
    claim_min = 0;
    claim_max = FETCH_MAX_ENTRIES;
    ar_ready_pct = 75;
    beat_pct = 85;
    latency_min = 4;
    latency_max = 120;
    fail_pct = 8;
    parse_ready_pct = 70;
    retire_ready_pct = 70;
    err_ready_pct = 50;
    claim_target = RANDOM_CLAIMS;
    claims_on = 1'b1;
    while (claims_issued < claim_target) begin
      @(posedge clk);
      if (cycle > longint'(CLAIM_TIMEOUT)) begin
        fail(
            $sformatf(
            "claims stalled at %0d of %0d, %0d slot frees", claims_issued, claim_target, free_pulses
            ));
      end
      if (claims_issued % 2000 == 0 && qctx_fetch_claim_valid) begin
        $display("tb_mbo_sq_fetch: %0d claims, %0d entries, %0d retires, %0d read errors",
                 claims_issued, entry_count, retire_count, failed_fetches.size());
      end
    end
    wait_drained("random phase");
    $display(
        "tb_mbo_sq_fetch: random phase drained, %0d entries (%0d from failed reads), %0d retires, %0d records, %0d empty claims",
        entry_count, drop_count, retire_count, err_count, zero_claims);
    if (failed_fetches.size() == 0 || zero_claims == 0 || drop_count == 0) begin
      fail("random phase did not exercise read errors and empty claims");
    end
    if (early_count != 0) begin
      fail($sformatf("%0d claims retired out of order without a disable", early_count));
    end

    // Back-to-back reads and drain rate
    $display("tb_mbo_sq_fetch: burst phase, %0d claims of %0d", BURST_CLAIMS, FETCH_MAX_ENTRIES);
    claims_on = 1'b0;
    repeat (2) @(posedge clk);
    claim_pct = 100;
    claim_min = FETCH_MAX_ENTRIES;
    claim_max = FETCH_MAX_ENTRIES;
    ar_ready_pct = 100;
    beat_pct = 100;
    latency_min = 30;
    latency_max = 30;
    fail_pct = 0;
    parse_ready_pct = 100;
    retire_ready_pct = 100;
    err_ready_pct = 100;
    for (int q = 0; q < QUEUES; q++) begin
      queues[q].pointer = 0;
      queues[q].next_index = 0;
    end
    burst_first_entry = entry_count;
    ar_gaps = 0;
    claim_target = claims_issued + BURST_CLAIMS;
    claims_on = 1'b1;
    wait_drained("burst phase");
    burst_entries = entry_count - burst_first_entry;
    if (burst_entries != BURST_CLAIMS * FETCH_MAX_ENTRIES) begin
      fail($sformatf("burst phase claimed %0d entries, expected full claims", burst_entries));
    end
    if (ar_gaps != 0) begin
      fail($sformatf("burst reads not back to back, %0d cycles without a read that could leave", ar_gaps));
    end
    $display(
        "tb_mbo_sq_fetch: burst reads back to back, %0d entries in %0d cycles after the last beat",
        entry_count - entries_at_last_beat, last_entry_cycle - last_beat_cycle);
    drain_budget = 2 * (entry_count - entries_at_last_beat) + 8;
    if (last_entry_cycle - last_beat_cycle > longint'(drain_budget)) begin
      fail("drain slower than one entry every two cycles");
    end

    // Random traffic with disables of random functions
    $display("tb_mbo_sq_fetch: disable phase, %0d claims", DISABLE_CLAIMS);
    claims_on = 1'b0;
    repeat (2) @(posedge clk);
    claim_pct = 60;
    claim_min = 0;
    claim_max = FETCH_MAX_ENTRIES;
    ar_ready_pct = 80;
    beat_pct = 80;
    latency_min = 4;
    latency_max = 200;
    fail_pct = 4;
    parse_ready_pct = 50;
    retire_ready_pct = 80;
    err_ready_pct = 60;
    stale_count = 0;
    early_count = 0;
    claim_target = claims_issued + DISABLE_CLAIMS;
    claims_on = 1'b1;
    while (claims_issued < claim_target) begin
      repeat ($urandom_range(50, 400)) @(posedge clk);
      disable_function(queues[$urandom%QUEUES].fn, $urandom_range(1, 80));
    end
    wait_drained("disable phase");
    $display(
        "tb_mbo_sq_fetch: disable phase drained, %0d disables, %0d entries dropped, %0d in the mark window, %0d claims retired ahead of the parser",
        disable_count, stale_count, either_count, early_count);
    if (stale_count == 0 || early_count == 0) begin
      fail("disable phase dropped no entry or retired no claim ahead of the parser");
    end

    // Held entry overtaken by a disable and a new enable of its function
    // Entries of two functions wait behind a stalled parser while the second function is
    // disabled, enabled again and claims anew. The claim of the disabled function must retire
    // while the parser is still stalled, and the held claims ahead of it must not.
    $display("tb_mbo_sq_fetch: stalled disable case, %0d claims held ahead", HELD_CLAIMS);
    claims_on = 1'b0;
    repeat (2) @(posedge clk);
    parse_ready_pct = 0;
    retire_ready_pct = 100;
    fail_pct = 0;
    latency_min = 4;
    latency_max = 10;
    stale_count = 0;
    early_count = 0;
    begin
      int unsigned first;
      int unsigned waited;
      int unsigned held_entries;
      int unsigned victim;
      longint unsigned start;
      first = entry_count;
      held_entries = 0;
      for (int n = 0; n < HELD_CLAIMS; n++) begin
        issue_claim(1, FETCH_MAX_ENTRIES);
        held_entries += fetches[fetches.size()-1].count;
      end
      issue_claim(2, 2);
      victim = fetches.size() - 1;
      waited = 0;
      while (!(fetches[victim].read_done && fetches[victim-1].read_done)) begin
        @(posedge clk);
        waited++;
        if (waited > DRAIN_TIMEOUT) begin
          fail("stalled case reads did not return");
        end
      end
      repeat (20) @(posedge clk);
      start = cycle;
      disable_function(queues[2].fn, 40);
      if (!fetches[victim].retired
          || fetches[victim].retire_cycle > start + longint'(EARLY_RETIRE_WINDOW)) begin
        fail($sformatf(
             "claim of the disabled function not retired %0d cycles after the disable",
             EARLY_RETIRE_WINDOW
             ));
      end
      if (entry_count != first) begin
        fail($sformatf("parser took %0d entries while stalled", entry_count - first));
      end
      for (int n = victim - HELD_CLAIMS; n < victim; n++) begin
        if (fetches[n].retired) begin
          fail($sformatf("held claim %0d of a live function retired ahead of its entries", n));
        end
      end
      $display(
          "tb_mbo_sq_fetch: claim of the disabled function retired %0d cycles after the disable",
          fetches[victim].retire_cycle - start);
      issue_claim(2, 1);
      repeat (200) @(posedge clk);
      parse_ready_pct = 100;
      claim_target = claims_issued;
      wait_drained("stalled disable case");
      if (entry_count - first != held_entries + fetches[victim].count + 1
          || stale_count != fetches[victim].count || early_count != 1) begin
        fail($sformatf(
             "stalled case delivered %0d entries with %0d dropped and %0d early retires, expected %0d, %0d and 1",
             entry_count - first,
             stale_count,
             early_count,
             held_entries + fetches[victim].count + 1,
             fetches[victim].count
             ));
      end
      $display(
          "tb_mbo_sq_fetch: stalled case dropped the old entries and kept the held and new ones");
    end

    // One class held while the other is claimed
    // The entries of the held class wait in the fetcher, and every entry of the other class
    // must still reach the parser.
    held_class_case(CLASS_IO, 1, 60, 0, 10, 1);
    held_class_case(CLASS_ADMIN, 0, 10, 1, 60, FETCH_MAX_ENTRIES);

    // One class held with every slot it may take
    class_slots_case(CLASS_IO, 3 * FETCH_SLOTS, 1);
    class_slots_case(CLASS_ADMIN, 3 * FETCH_SLOTS, FETCH_MAX_ENTRIES);

    // I/O reads behind admin reads on the shared ID
    shared_id_case(0);
    shared_id_case(4);

    // Admin reads ahead of the I/O reads of the shared ID
    admin_first_case(2);
    admin_load_case(8000);

    if (error_count == 0) begin
      $display("PASS tb_mbo_sq_fetch");
    end
    $finish;
  end

endmodule
