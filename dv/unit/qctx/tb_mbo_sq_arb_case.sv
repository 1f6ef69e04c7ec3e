// Submission arbiter test case

module tb_mbo_sq_arb_case
  import mbo_pkg::*;
#(
    parameter int    NUM_FUNCS    = 1,
    parameter int    IOQ_PER_FUNC = 128,
    parameter string NAME         = "pf"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned seed,
    output logic        done
);

  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1;
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC;
  localparam int NUM_IO = NUM_FUNCS * IOQ_PER_FUNC;
  localparam longint CLAIM_LATENCY = 4;
  localparam longint SLOW_CLAIM_LATENCY = 12;
  localparam longint FN_CLAIM_LATENCY = 40;
  localparam int ADMIN_PER_FUNC = admin_tags_of(NUM_FUNCS) / NUM_FUNCS;
  localparam int CLASSES = 4;
  localparam int WAIT_BOUND = IOQ_PER_FUNC - 1;
  localparam longint SETTLE = 4;
  localparam int RETURN_LAG = 2;
  localparam bit SRIOV = NUM_FUNCS > 1;
  localparam int SLOT_CLASSES = 2;
  localparam int IO_SLOTS = 32;
  localparam int ADMIN_SLOTS = 4;
  localparam int SLOT_HOLD_GRANTS = 200;

  // DUT ports
  logic            [NUM_QUEUES-1:0]      qctx_arb_sq_ready;
  logic            [NUM_QUEUES-1:0][1:0] qctx_arb_sq_prio;
  logic                                  arb_qctx_claim_valid;
  logic                                  qctx_arb_claim_ready;
  mbo_claim_req_t                        arb_qctx_claim;
  logic                                  qctx_arb_claim_done_valid;
  mbo_claim_done_t                       qctx_arb_claim_done;
  logic                  [          1:0] fetch_arb_slot_free;
  logic                                  fetch_arb_admin_held;
  logic                                  parse_arb_entry_done_valid;
  mbo_entry_done_t                       parse_arb_entry_done;
  logic            [     TAG_W-1:0]      parse_all_io_free;
  logic            [ MAX_FUNCS-1:0][6:0] parse_all_admin_free;
  logic                                  parse_arb_free_stale;
  logic                                  cpl_arb_tag_free_valid;
  mbo_tag_free_t                         cpl_arb_tag_free;
  mbo_cc_t         [ MAX_FUNCS-1:0]      regs_all_cc;
  mbo_fn_state_t   [ MAX_FUNCS-1:0]      ctrl_all_fn_state;
  logic                                  ctrl_all_cfg_wr_valid;
  mbo_cfg_wr_t                           ctrl_all_cfg_wr;

  mbo_sq_arb #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .qctx_arb_sq_ready         (qctx_arb_sq_ready),
      .qctx_arb_sq_prio          (qctx_arb_sq_prio),
      .arb_qctx_claim_valid      (arb_qctx_claim_valid),
      .qctx_arb_claim_ready      (qctx_arb_claim_ready),
      .arb_qctx_claim            (arb_qctx_claim),
      .qctx_arb_claim_done_valid (qctx_arb_claim_done_valid),
      .qctx_arb_claim_done       (qctx_arb_claim_done),
      .fetch_arb_slot_free       (fetch_arb_slot_free),
      .fetch_arb_admin_held      (fetch_arb_admin_held),
      .parse_arb_entry_done_valid(parse_arb_entry_done_valid),
      .parse_arb_entry_done      (parse_arb_entry_done),
      .parse_all_io_free         (parse_all_io_free),
      .parse_all_admin_free      (parse_all_admin_free),
      .parse_arb_free_stale      (parse_arb_free_stale),
      .cpl_arb_tag_free_valid    (cpl_arb_tag_free_valid),
      .cpl_arb_tag_free          (cpl_arb_tag_free),
      .regs_all_cc               (regs_all_cc),
      .ctrl_all_fn_state         (ctrl_all_fn_state),
      .ctrl_all_cfg_wr_valid     (ctrl_all_cfg_wr_valid),
      .ctrl_all_cfg_wr           (ctrl_all_cfg_wr)
  );

  typedef struct {
    int     gq;
    int     limit;
    longint due;
  } pending_t;

  // Settings as firmware wrote them, as the model expects them, and the model round state
  typedef struct {
    int weight[CLASSES];
    int burst;
  } arb_set_t;

  // Environment state
  int                        entries          [NUM_QUEUES];
  bit                        in_flight        [NUM_QUEUES];
  longint                    ready_since      [NUM_QUEUES];
  int                        waited           [NUM_QUEUES];
  bit                        passed_by        [NUM_QUEUES] [NUM_QUEUES];
  pending_t                  claim_pipe       [         $];
  longint                    slot_due         [SLOT_CLASSES] [$];
  bit                        slot_held        [SLOT_CLASSES];
  longint                    admin_slot_since;
  longint                    io_slot_since;
  int                        parse_due        [         $];
  longint                    parse_time       [         $];
  int                        tag_free_due     [         $];
  longint                    tag_free_time    [         $];
  int                        io_free;
  int                        admin_free       [ NUM_FUNCS];
  int                        io_promised;
  int                        admin_promised   [ NUM_FUNCS];
  int                        slots_used       [SLOT_CLASSES];
  int                        slot_hold;
  int                        read_latency     [SLOT_CLASSES];
  int                        tag_free_min     [SLOT_CLASSES];
  int                        tag_free_span    [SLOT_CLASSES];
  int                        refill_level     [NUM_QUEUES];
  int                        class_grants     [   CLASSES];
  int                        class_entries    [   CLASSES];
  int                        grants;
  int                        fn_grants        [ NUM_FUNCS];
  int                        worst_wait;
  longint                    cycle;
  bit                        refill;
  bit                        shallow;
  longint                    claim_latency;
  bit                        check_bound;
  int                        prio_of          [NUM_QUEUES];
  bit                        refill_of        [NUM_QUEUES];
  bit                        claim_seen;
  bit                        claim_taken;
  logic     [NUM_QUEUES-1:0] ready_history    [         3];
  logic     [ NUM_FUNCS-1:0] stopped;
  logic     [ NUM_FUNCS-1:0] stopped_s1;
  logic                      claim_open_s1;

  // Class round model
  arb_set_t                  written          [ NUM_FUNCS];
  arb_set_t                  active           [ NUM_FUNCS];
  int                        credit           [ NUM_FUNCS] [   CLASSES];
  longint                    credit_since     [ NUM_FUNCS] [   CLASSES];
  int                        rounds           [ NUM_FUNCS];
  bit                        check_rounds;

  // Function round model and outstanding limits
  int                        fn_weight        [ NUM_FUNCS];
  int                        fn_limit         [ NUM_FUNCS];
  int                        fn_credit        [ NUM_FUNCS];
  int                        fn_rounds;
  bit                        check_fn_rounds;
  int                        outstanding      [ NUM_FUNCS];
  int                        worst_outstanding[ NUM_FUNCS];
  bit                        hold_tags        [ NUM_FUNCS];
  int                        held             [ NUM_FUNCS] [         $];
  int                        stale_held       [ NUM_FUNCS] [         $];
  bit                        release_stale    [ NUM_FUNCS];
  int                        late_entries     [ NUM_FUNCS] [         $];
  bit                        release_late     [ NUM_FUNCS];
  bit                        stale_pipe       [         2];
  int                        admin_grants     [ NUM_FUNCS];
  int                        admin_waited     [ NUM_FUNCS];
  int                        admin_passed     [ NUM_FUNCS];
  int                        admin_seen       [ NUM_FUNCS];
  int                        worst_admin_wait;
  int                        worst_admin_pass;
  bit                        check_admin_wait;
  bit                        check_admin_total;
  int                        admin_wait_bound [ NUM_FUNCS];
  longint                    io_tags_since;
  int                        io_returned      [RETURN_LAG];
  int                        admin_returned   [ NUM_FUNCS] [RETURN_LAG];
  longint                    admin_tags_since [ NUM_FUNCS];
  longint                    admin_ready_last [ NUM_FUNCS];

  task automatic fail(input string message);
    $display("FAIL tb_mbo_sq_arb: %s cycle %0d: %s", NAME, cycle, message);
    $fatal(1, "tb_mbo_sq_arb %s failed", NAME);
  endtask

  function automatic bit is_admin(input int gq);
    return gq % QUEUES_PER_FUNC == 0;
  endfunction

  function automatic int queue_fn(input int gq);
    return gq / QUEUES_PER_FUNC;
  endfunction

  function automatic int min_of(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int burst_entries(input int burst);
    return (burst >= 3) ? FETCH_MAX_ENTRIES : 1 << burst;
  endfunction

  // Class the spec serves a queue in: urgent for every I/O SQ under round robin
  function automatic int class_of(input int gq);
    return (regs_all_cc[queue_fn(gq)].ams == 3'd1) ? prio_of[gq] : 0;
  endfunction

  function automatic bit eligible(input int gq);
    return qctx_arb_sq_ready[gq] && !in_flight[gq] && cycle - ready_since[gq] >= SETTLE;
  endfunction

  // A function has work when an SQ is eligible and its pool has had a tag that no claim has
  // counted on for a few cycles
  // Each SQ also needs a fetch slot of its class, which the SQs of that class in every function
  // share.
  function automatic bit admin_eligible(input int fn);
    return eligible(fn * QUEUES_PER_FUNC) && cycle - admin_tags_since[fn] >= SETTLE
        && slots_used[1] < ADMIN_SLOTS && cycle - admin_slot_since >= SETTLE;
  endfunction

  // An admin SQ that can take a free admin slot is known to be grantable only while no other
  // admin SQ has been ready lately, because admin SQs that wait together are served from the
  // admin wait list in an order the bench does not follow.
  function automatic bit admin_grantable(input int fn);
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (f != fn && cycle - admin_ready_last[f] <= SETTLE) return 0;
    end
    return admin_eligible(fn);
  endfunction

  // An admin SQ waits while it is eligible and its pool has a tag, whatever the admin slots
  function automatic bit admin_waiting(input int fn);
    return eligible(fn * QUEUES_PER_FUNC) && cycle - admin_tags_since[fn] >= SETTLE;
  endfunction

  // Sum weight + 1 over the functions, the S of the admin wait bound
  function automatic int weight_total();
    int total;
    total = 0;
    for (int f = 0; f < NUM_FUNCS; f++) total += fn_weight[f] + 1;
    return total;
  endfunction

  // The I/O SQs of a function may be held while another function's admin wait has passed
  // S - (weight + 1) - 2 grants to other functions. The count here runs from the last grant of
  // the admin SQ for as long as it has entries, so it is never below the count of the wait.
  function automatic bit io_may_hold(input int fn);
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (f != fn && admin_seen[f] >= weight_total() - (fn_weight[f] + 1) - 2) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit io_eligible(input int gq);
    return eligible(gq) && cycle - io_tags_since >= SETTLE && slots_used[0] < IO_SLOTS
        && cycle - io_slot_since >= SETTLE;
  endfunction

  // Start a class round from the settings written so far
  function automatic void start_round(input int fn);
    active[fn] = written[fn];
    for (int c = 1; c < CLASSES; c++) begin
      credit[fn][c] = written[fn].weight[c] + 1;
      credit_since[fn][c] = 0;
    end
    rounds[fn]++;
  endfunction

  // Check a new claim against the spec rules when it first appears
  task automatic check_claim(input int gq, input int limit);
    int fn;
    int class_id;
    fn = queue_fn(gq);

    // Round-robin wait bound within the function and class
    // A waiting SQ may be passed over by each other SQ once, so the count of grants alone would
    // miss a rival that is served twice while others wait less.
    if (!is_admin(gq)) begin
      class_id = class_of(gq);
      for (int q = fn * QUEUES_PER_FUNC + 1; q < (fn + 1) * QUEUES_PER_FUNC; q++) begin
        if (q != gq && class_of(q) == class_id && eligible(q)) begin
          waited[q]++;
          if (check_bound && waited[q] > WAIT_BOUND) begin
            fail($sformatf("SQ %0d passed over for %0d grants", q, waited[q]));
          end
          if (check_bound && passed_by[q][gq]) begin
            fail($sformatf("SQ %0d passed over twice by SQ %0d", q, gq));
          end
          passed_by[q][gq] = 1;
        end
      end
      if (waited[gq] > worst_wait) worst_wait = waited[gq];
      waited[gq] = 0;
      for (int q = 0; q < NUM_QUEUES; q++) passed_by[gq][q] = 0;
    end

    // Claim size against the burst of the settings in use
    if (limit > burst_entries(written[fn].burst) && regs_all_cc[fn].ams == 3'd0) begin
      fail($sformatf("SQ %0d claim of %0d above AB %0d", gq, limit, written[fn].burst));
    end

    // Weighted classes take turns by priority inside a round
    if (!is_admin(gq) && class_id != 0) begin
      int expected;
      if (limit > credit[fn][class_id]) begin
        if (check_rounds) begin
          for (int c = 1; c < CLASSES; c++) begin
            if (credit[fn][c] != 0) begin
              fail($sformatf(
                   "function %0d round ended with class %0d credit %0d", fn, c, credit[fn][c]));
            end
          end
        end
        start_round(fn);
        if (limit > credit[fn][class_id]) fail("claim above the credit of a fresh round");
      end
      if (limit > burst_entries(active[fn].burst)) begin
        fail($sformatf("SQ %0d claim of %0d above AB %0d", gq, limit, active[fn].burst));
      end
      expected = min_of(burst_entries(active[fn].burst), credit[fn][class_id]);
      if (check_rounds && io_free - io_promised >= 2 * FETCH_MAX_ENTRIES && limit != expected) begin
        fail($sformatf(
             "function %0d class %0d claim %0d, expected %0d", fn, class_id, limit, expected));
      end
      if (check_rounds) begin
        for (int c = 1; c < class_id; c++) begin
          if (credit[fn][c] > 0 && cycle - credit_since[fn][c] >= SETTLE) begin
            for (int q = fn * QUEUES_PER_FUNC + 1; q < (fn + 1) * QUEUES_PER_FUNC; q++) begin
              if (class_of(q) == c && eligible(q)) begin
                fail($sformatf(
                     "class %0d granted while class %0d had credit and SQ %0d", class_id, c, q));
              end
            end
          end
        end
      end
      credit[fn][class_id] -= limit;
    end

    // Function rounds count admin and I/O grants alike
    if (SRIOV) begin
      if (fn_credit[fn] == 0) begin
        if (check_fn_rounds) begin
          for (int f = 0; f < NUM_FUNCS; f++) begin
            bit busy;
            busy = admin_grantable(f) || in_flight[f*QUEUES_PER_FUNC];
            for (int q = f * QUEUES_PER_FUNC + 1; q < (f + 1) * QUEUES_PER_FUNC; q++) begin
              if ((io_eligible(q) && !io_may_hold(f)) || in_flight[q]) busy = 1;
            end
            if (fn_credit[f] != 0 && busy) begin
              fail($sformatf("function round ended with function %0d credit %0d", f, fn_credit[f]));
            end
          end
        end
        for (int f = 0; f < NUM_FUNCS; f++) fn_credit[f] = fn_weight[f] + 1;
        fn_rounds++;
      end
      fn_credit[fn]--;
    end

    // Outstanding limit, which admin SQs are not held to
    if (SRIOV && !is_admin(gq)) begin
      outstanding[fn] += limit;
      if (outstanding[fn] > fn_limit[fn]) begin
        fail($sformatf(
             "function %0d has %0d outstanding, limit %0d", fn, outstanding[fn], fn_limit[fn]));
      end
      if (outstanding[fn] > worst_outstanding[fn]) worst_outstanding[fn] = outstanding[fn];
    end

    // Wait of every waiting admin SQ in grants to other functions
    // The count runs on while the admin fetch slots are all taken. The admin grants among them
    // are bounded for every input, all grants together where the case asks for it, because the
    // held admin class of the slot hold case has no bound.
    for (int f = 0; f < NUM_FUNCS; f++) begin
      int aq;
      aq = f * QUEUES_PER_FUNC;
      if (aq == gq) admin_seen[f] = 0;
      else if (f != fn) admin_seen[f]++;
      if (aq == gq) begin
        if (admin_waited[f] > worst_admin_wait) worst_admin_wait = admin_waited[f];
        if (admin_passed[f] > worst_admin_pass) worst_admin_pass = admin_passed[f];
        admin_waited[f] = 0;
        admin_passed[f] = 0;
      end else if (f != fn && admin_waiting(f)) begin
        admin_waited[f]++;
        if (is_admin(gq)) admin_passed[f]++;
        if (check_admin_wait && admin_passed[f] > admin_wait_bound[f] + NUM_FUNCS - 1) begin
          fail($sformatf("admin SQ of function %0d passed over by %0d admin grants", f,
                         admin_passed[f]));
        end
        if (check_admin_total && admin_waited[f] > admin_wait_bound[f]) begin
          fail($sformatf("admin SQ of function %0d passed over for %0d grants", f, admin_waited[f]
               ));
        end
      end
    end
    if (is_admin(gq)) admin_grants[fn]++;
    fn_grants[fn]++;
  endtask

  // Return one tag of a queue and drive the free towards the arbiter
  // A stale tag belongs to an enable that has ended, so it is not in the count of the current
  // one. The parser answers with the stale mark two cycles after the free.
  task automatic free_tag(input int gq, input bit stale);
    if (is_admin(gq)) begin
      admin_free[queue_fn(gq)]++;
      admin_returned[queue_fn(gq)][0]++;
    end else begin
      io_free++;
      io_returned[0]++;
      if (!stale) outstanding[queue_fn(gq)]--;
    end
    stale_pipe[0] = stale;
    cpl_arb_tag_free_valid <= 1'b1;
    cpl_arb_tag_free <= '{
        tag: is_admin(gq) ? TAG_W'(ADMIN_TAG_BASE) : TAG_W'(gq % IO_TAGS),
        fn: FN_W'(queue_fn(gq))
    };
  endtask

  // Check that no claim is granted in a cycle in which its function is stopped
  // A claim loaded at an edge was granted in the cycle before it, so the check compares it with
  // the state of that cycle.
  always_comb begin
    for (int f = 0; f < NUM_FUNCS; f++) begin
      stopped[f] = !ctrl_all_fn_state[f].ready || ctrl_all_fn_state[f].quiesce
          || ctrl_all_fn_state[f].disabling || ctrl_all_fn_state[f].resetting;
    end
  end

  always @(posedge clk) begin
    if (arb_qctx_claim_valid && !claim_open_s1
        && stopped_s1[queue_fn(int'(arb_qctx_claim.gq))]) begin
      fail($sformatf("SQ %0d granted while its function was stopped", arb_qctx_claim.gq));
    end
    stopped_s1    <= stopped;
    claim_open_s1 <= arb_qctx_claim_valid && !qctx_arb_claim_ready;
  end

  // Claim port, slots and tag pools
  task automatic step();
    int fn;
    int done_count;
    bit entry_done;
    bit entry_admin;
    bit entry_took_tag;
    int entry_fn;
    bit slot_free;
    logic [NUM_QUEUES-1:0] ready;
    logic [MAX_FUNCS-1:0][6:0] admin_free_bus;

    // A new claim must name a queue that was ready when the first level looked
    // Its tags count as promised from here on, because the grant has counted on them even while
    // the claim port holds it.
    if (arb_qctx_claim_valid && (!claim_seen || claim_taken)) begin
      int gq;
      int limit;
      int unpromised;
      gq = int'(arb_qctx_claim.gq);
      limit = int'(arb_qctx_claim.limit);
      fn = queue_fn(gq);
      if (!ready_history[1][gq] && !ready_history[2][gq]) begin
        fail($sformatf("SQ %0d granted while not ready", gq));
      end
      unpromised = is_admin(gq) ? admin_free[fn] - admin_promised[fn] : io_free - io_promised;
      if (limit < 1 || limit > min_of(FETCH_MAX_ENTRIES, unpromised)) begin
        fail($sformatf("limit %0d with %0d unpromised tags", limit, unpromised));
      end
      if (is_admin(gq)) admin_promised[fn] += limit;
      else io_promised += limit;
      check_claim(gq, limit);
    end
    claim_seen  = arb_qctx_claim_valid;
    claim_taken = arb_qctx_claim_valid && qctx_arb_claim_ready;

    // Grant taken this cycle
    if (arb_qctx_claim_valid && qctx_arb_claim_ready) begin
      int gq;
      int limit;
      gq = int'(arb_qctx_claim.gq);
      limit = int'(arb_qctx_claim.limit);
      if (in_flight[gq]) fail($sformatf("SQ %0d granted twice", gq));
      if (slots_used[is_admin(gq)] >= slot_limit(is_admin(gq))) begin
        fail($sformatf("grant to SQ %0d without a free fetch slot of its class", gq));
      end
      if (!is_admin(gq)) class_grants[prio_of[gq]]++;
      in_flight[gq] = 1;
      slots_used[is_admin(gq)]++;
      grants++;
      claim_pipe.push_back('{gq: gq, limit: limit, due: cycle + claim_latency});
    end

    // Claim results
    qctx_arb_claim_done_valid <= 1'b0;
    if (claim_pipe.size() > 0 && claim_pipe[0].due == cycle) begin
      pending_t p;
      int       class_id;
      p = claim_pipe.pop_front();
      fn = queue_fn(p.gq);
      done_count = min_of(p.limit, entries[p.gq]);
      entries[p.gq] -= done_count;
      if (!is_admin(p.gq)) class_entries[prio_of[p.gq]] += done_count;
      if (refill && refill_of[p.gq] && shallow) entries[p.gq] = 1 + $urandom % 3;
      else if (refill && refill_of[p.gq] && refill_level[p.gq] != 0) begin
        entries[p.gq] = refill_level[p.gq];
      end else if (refill && refill_of[p.gq] && entries[p.gq] < 16) entries[p.gq] += 16;
      in_flight[p.gq] = 0;
      qctx_arb_claim_done_valid <= 1'b1;
      qctx_arb_claim_done <= '{
          gq: GQ_W'(p.gq),
          limit: CLAIM_W'(p.limit),
          count: CLAIM_W'(done_count)
      };
      if (is_admin(p.gq)) begin
        admin_promised[fn] -= p.limit - done_count;
        admin_returned[fn][0] += p.limit - done_count;
      end else begin
        io_promised -= p.limit - done_count;
        io_returned[0] += p.limit - done_count;
        outstanding[fn] -= p.limit - done_count;
        class_id = class_of(p.gq);
        if (class_id != 0 && p.limit > done_count) begin
          if (credit[fn][class_id] == 0) credit_since[fn][class_id] = cycle;
          credit[fn][class_id] += p.limit - done_count;
        end
      end
      // Free the slot once its last entry reaches the parser
      // With a host read latency the entries arrive when the read is answered and drain at two
      // buffer reads each.
      if (done_count == 0) slot_due[is_admin(p.gq)].push_back(cycle + 1);
      else if (read_latency[is_admin(p.gq)] != 0) begin
        int     latency;
        longint answer;
        latency = read_latency[is_admin(p.gq)] + int'($urandom_range(10));
        answer  = cycle + longint'(latency);
        slot_due[is_admin(p.gq)].push_back(answer + 2 * longint'(done_count));
        for (int k = 0; k < done_count; k++) begin
          parse_due.push_back(p.gq);
          parse_time.push_back(answer + 2 * longint'(k) + 1);
        end
      end else begin
        slot_due[is_admin(
            p.gq
        )].push_back(
            cycle + longint'(slot_hold) + longint'($urandom % (10 * slot_hold))
        );
        for (int k = 0; k < done_count; k++) begin
          parse_due.push_back(p.gq);
          parse_time.push_back(cycle + 10 + $urandom % 100);
        end
      end
    end

    // Note when each class last had every slot taken
    // The arbiter takes the slot at the grant and sees a free a cycle after the bench, so a claim
    // that the port still holds counts, and the count is taken ahead of this cycle's frees.
    begin
      int held_class;
      held_class = (arb_qctx_claim_valid && !qctx_arb_claim_ready)
          ? int'(is_admin(int'(arb_qctx_claim.gq))) : -1;
      if (slots_used[1] + int'(held_class == 1) >= ADMIN_SLOTS) admin_slot_since = cycle;
      if (slots_used[0] + int'(held_class == 0) >= IO_SLOTS) io_slot_since = cycle;
    end

    // Slot frees, one a cycle per class, none while the class is held
    for (int c = 0; c < SLOT_CLASSES; c++) begin
      slot_free = 0;
      foreach (slot_due[c][i]) begin
        if (!slot_held[c] && slot_due[c][i] <= cycle) begin
          slot_due[c].delete(i);
          slot_free = 1;
          slots_used[c]--;
          break;
        end
      end
      fetch_arb_slot_free[c] <= slot_free;
    end

    // A held admin class has fetched entries that the parser does not take
    fetch_arb_admin_held <= slot_held[1] && slots_used[1] != 0;

    // Parsed entries take their tags, one a cycle
    // Entries of an ended enable go first and are discarded without a tag.
    entry_done = 0;
    entry_admin = 0;
    entry_fn = 0;
    entry_took_tag = 1;
    fn = -1;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (fn < 0 && release_late[f] && late_entries[f].size() > 0) fn = f;
    end
    if (fn >= 0) begin
      void'(late_entries[fn].pop_front());
      entry_done = 1;
      entry_fn = fn;
      entry_took_tag = 0;
      io_promised--;
      outstanding[fn]--;
    end else if (parse_time.size() > 0 && parse_time[0] <= cycle) begin
      int gq;
      gq = parse_due.pop_front();
      void'(parse_time.pop_front());
      entry_done  = 1;
      entry_admin = is_admin(gq);
      entry_fn    = queue_fn(gq);
      if (entry_admin) begin
        admin_free[entry_fn]--;
        admin_promised[entry_fn]--;
      end else begin
        io_free--;
        io_promised--;
      end
      if (!entry_admin && hold_tags[entry_fn]) begin
        held[entry_fn].push_back(gq);
      end else begin
        int hold;
        hold = tag_free_min[entry_admin] + int'($urandom % 32'(tag_free_span[entry_admin] + 1));
        tag_free_due.push_back(gq);
        tag_free_time.push_back(cycle + longint'(hold));
      end
    end
    parse_arb_entry_done_valid <= entry_done;
    parse_arb_entry_done <= '{admin: entry_admin, took_tag: entry_took_tag, fn: FN_W'(entry_fn)};

    // Completed tags return, one a cycle, stale ones first
    cpl_arb_tag_free_valid <= 1'b0;
    parse_arb_free_stale <= stale_pipe[1];
    stale_pipe[1] = stale_pipe[0];
    stale_pipe[0] = 1'b0;
    fn = -1;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (fn < 0 && release_stale[f] && stale_held[f].size() > 0) fn = f;
    end
    if (fn >= 0) begin
      free_tag(stale_held[fn].pop_front(), 1'b1);
    end else if (tag_free_time.size() > 0 && tag_free_time[0] <= cycle) begin
      int gq;
      gq = tag_free_due.pop_front();
      void'(tag_free_time.pop_front());
      free_tag(gq, 1'b0);
    end

    if (io_promised < 0 || io_promised > io_free) fail("I/O promise accounting broken");
    parse_all_io_free <= TAG_W'(io_free);
    admin_free_bus = '0;
    for (int f = 0; f < NUM_FUNCS; f++) admin_free_bus[f] = 7'(admin_free[f]);
    parse_all_admin_free <= admin_free_bus;

    // Note when each pool last ran out of unpromised tags
    // Tags returned in this cycle or the one before are left out, because the arbiter sees a
    // free a cycle later and a refund two cycles later than the bench.
    begin
      int recent;
      recent = 0;
      for (int k = 0; k < RETURN_LAG; k++) recent += io_returned[k];
      if (io_free - recent <= io_promised) io_tags_since = cycle + 1;
      for (int f = 0; f < NUM_FUNCS; f++) begin
        recent = 0;
        for (int k = 0; k < RETURN_LAG; k++) recent += admin_returned[f][k];
        if (admin_free[f] - recent <= admin_promised[f]) admin_tags_since[f] = cycle + 1;
      end
      for (int k = RETURN_LAG - 1; k > 0; k--) begin
        io_returned[k] = io_returned[k-1];
        for (int f = 0; f < NUM_FUNCS; f++) admin_returned[f][k] = admin_returned[f][k-1];
      end
      io_returned[0] = 0;
      for (int f = 0; f < NUM_FUNCS; f++) admin_returned[f][0] = 0;
    end

    // Queue readiness follows the claim results
    for (int f = 0; f < NUM_FUNCS; f++) begin
      int aq;
      aq = f * QUEUES_PER_FUNC;
      if (qctx_arb_sq_ready[aq] && !in_flight[aq]) admin_ready_last[f] = cycle;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ready[q] = entries[q] > 0;
      if (!(qctx_arb_sq_ready[q] && !in_flight[q])) ready_since[q] = cycle + 1;
    end
    qctx_arb_sq_ready <= ready;

    // End the count of an admin SQ that stops waiting without a grant
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (!admin_waiting(f)) begin
        admin_waited[f] = 0;
        admin_passed[f] = 0;
      end
      if (entries[f*QUEUES_PER_FUNC] == 0 && !in_flight[f*QUEUES_PER_FUNC]
          && !qctx_arb_sq_ready[f*QUEUES_PER_FUNC]) begin
        admin_seen[f] = 0;
      end
    end
    ready_history[2] = ready_history[1];
    ready_history[1] = ready_history[0];
    ready_history[0] = ready;
    qctx_arb_claim_ready <= ($urandom % 4) != 0;
    cycle++;
  endtask

  task automatic set_arb(input int fn, input int high_weight, input int medium_weight,
                         input int low_weight, input int burst);
    @(negedge clk);
    ctrl_all_cfg_wr_valid = 1'b1;
    ctrl_all_cfg_wr = '{
        target: CFG_ARB,
        fn: FN_W'(fn),
        index: '0,
        data: {8'(high_weight), 8'(medium_weight), 8'(low_weight), 5'd0, 3'(burst)}
    };
    written[fn].weight[1] = high_weight;
    written[fn].weight[2] = medium_weight;
    written[fn].weight[3] = low_weight;
    written[fn].burst = burst;
    @(negedge clk);
    ctrl_all_cfg_wr_valid = 1'b0;
  endtask

  task automatic set_fn_arb(input int fn, input int limit, input int weight);
    @(negedge clk);
    ctrl_all_cfg_wr_valid = 1'b1;
    ctrl_all_cfg_wr = '{
        target: CFG_FN_ARB,
        fn: FN_W'(fn),
        index: '0,
        data: {5'd0, 11'(limit), 8'd0, 8'(weight)}
    };
    fn_limit[fn] = limit;
    fn_weight[fn] = weight;
    @(negedge clk);
    ctrl_all_cfg_wr_valid = 1'b0;
  endtask

  // Pulse a function-level reset of every function, which reloads one grant each
  task automatic reset_functions();
    @(negedge clk);
    for (int f = 0; f < NUM_FUNCS; f++) begin
      ctrl_all_fn_state[f] = '{
          resetting: 1'b1,
          ready: 1'b0,
          disabling: 1'b1,
          quiesce: 1'b0,
          epoch: '0
      };
    end
    repeat (10) @(negedge clk);
    for (int f = 0; f < NUM_FUNCS; f++) begin
      ctrl_all_fn_state[f] = '{
          resetting: 1'b0,
          ready: 1'b1,
          disabling: 1'b0,
          quiesce: 1'b0,
          epoch: '0
      };
      written[f].burst = 3;
      for (int c = 0; c < CLASSES; c++) written[f].weight[c] = 0;
      fn_weight[f] = 0;
      fn_limit[f]  = IO_TAGS;
      fn_credit[f] = 1;
    end
  endtask

  task automatic set_mode(input bit weighted);
    for (int f = 0; f < NUM_FUNCS; f++) regs_all_cc[f].ams = weighted ? 3'd1 : 3'd0;
  endtask

  task automatic drain();
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 0;
    refill = 0;
    do
      @(negedge clk);
    while (claim_pipe.size() > 0 || slots_used[0] > 0 || slots_used[1] > 0 || parse_time.size() > 0 ||
           tag_free_time.size() > 0);
    repeat (10) @(negedge clk);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      waited[q] = 0;
      refill_of[q] = 1;
      for (int r = 0; r < NUM_QUEUES; r++) passed_by[q][r] = 0;
    end
    for (int f = 0; f < NUM_FUNCS; f++) begin
      for (int c = 1; c < CLASSES; c++) credit[f][c] = 0;
      fn_credit[f] = 0;
    end
  endtask

  task automatic set_classes();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      prio_of[q] = is_admin(q) ? 0 : 1 + (q % 3);
      qctx_arb_sq_prio[q] = 2'(prio_of[q]);
    end
  endtask

  // Serve the weighted classes until 20,000 commands and compare the shares with 8:4:2
  // A nonzero per_class leaves only that many busy SQs in each class of a function, and those
  // few queues are slowed down with a longer claim latency, so every SQ of a class is often
  // waiting on its own claim.
  task automatic run_weighted(input bit short_queues, input int burst, input int per_class);
    real   total;
    real   share [CLASSES];
    real   target[CLASSES];
    string depth;
    depth = short_queues ? "shallow" : "deep";
    if (per_class == 0) begin
      $display("tb_mbo_sq_arb: %s weighted round robin 8:4:2, AB %0d, %s queues", NAME, burst,
               depth);
    end else begin
      $display("tb_mbo_sq_arb: %s weighted round robin 8:4:2, AB %0d, %0d %s SQs per class", NAME,
               burst, per_class, depth);
    end
    for (int f = 0; f < NUM_FUNCS; f++) set_arb(f, 7, 3, 1, burst);
    shallow = short_queues;
    check_rounds = 1;
    for (int c = 0; c < CLASSES; c++) class_entries[c] = 0;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) if (!is_admin(q)) entries[q] = short_queues ? 2 : 16;

    // Keep the first few SQs of each function busy
    if (per_class != 0) begin
      claim_latency = SLOW_CLAIM_LATENCY;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!is_admin(q) && q % QUEUES_PER_FUNC > 3 * per_class) begin
          refill_of[q] = 0;
          entries[q]   = 0;
        end
      end
    end

    do @(negedge clk); while (class_entries[1] + class_entries[2] + class_entries[3] < 20000);
    drain();
    check_rounds = 0;
    shallow = 0;
    claim_latency = CLAIM_LATENCY;
    total = real'(class_entries[1] + class_entries[2] + class_entries[3]);
    target[1] = 8.0 / 14.0;
    target[2] = 4.0 / 14.0;
    target[3] = 2.0 / 14.0;
    for (int c = 1; c < CLASSES; c++) begin
      share[c] = real'(class_entries[c]) / total;
      $display("tb_mbo_sq_arb: %s class %0d share %0.4f target %0.4f", NAME, c, share[c],
               target[c]);
      if (share[c] < target[c] * 0.95 || share[c] > target[c] * 1.05) begin
        fail($sformatf("class %0d share %0.4f off its weight", c, share[c]));
      end
    end
  endtask

  // Change the settings of function 0 just after one of its rounds has started
  task automatic run_settings_change();
    int first_round;
    int change_round;
    $display("tb_mbo_sq_arb: %s settings written during traffic", NAME);
    for (int f = 0; f < NUM_FUNCS; f++) set_arb(f, 7, 3, 1, 1);
    check_rounds = 1;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) if (!is_admin(q)) entries[q] = 16;
    first_round = rounds[0];
    wait (rounds[0] >= first_round + 5);
    change_round = rounds[0];
    set_arb(0, 1, 3, 7, 0);
    if (rounds[0] != change_round) fail("round ended before the settings were written");
    wait (rounds[0] >= change_round + 6);
    drain();
    check_rounds = 0;
    if (active[0].burst != 0 || active[0].weight[3] != 7) fail("new settings never applied");
    $display("tb_mbo_sq_arb: %s old settings kept for the rest of round %0d, new from round %0d",
             NAME, change_round, change_round + 1);
  endtask

  // Share grants between the functions by their weights
  // A nonzero busy_queues keeps only that many I/O SQs of each function busy, with slow claims.
  task automatic run_function_shares(input int busy_queues);
    int  total;
    int  weight_sum;
    real share;
    real target;
    if (busy_queues == 0) $display("tb_mbo_sq_arb: %s function weighted round robin", NAME);
    else begin
      $display("tb_mbo_sq_arb: %s function weighted round robin, %0d busy SQs per function", NAME,
               busy_queues);
    end
    set_mode(0);
    reset_functions();
    weight_sum = 0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      set_arb(f, 0, 0, 0, 7);
      set_fn_arb(f, IO_TAGS, f % 4);
      weight_sum += f % 4 + 1;
      fn_grants[f] = 0;
    end
    check_fn_rounds = 1;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) if (!is_admin(q)) entries[q] = 16;

    // Leave the other SQs empty
    if (busy_queues != 0) begin
      claim_latency = FN_CLAIM_LATENCY;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!is_admin(q) && q % QUEUES_PER_FUNC > busy_queues) begin
          refill_of[q] = 0;
          entries[q]   = 0;
        end
      end
    end

    wait (fn_rounds >= 2);
    for (int f = 0; f < NUM_FUNCS; f++) fn_grants[f] = 0;
    total = fn_rounds;
    wait (fn_rounds >= total + 100);
    check_fn_rounds = 0;
    total = 0;
    for (int f = 0; f < NUM_FUNCS; f++) total += fn_grants[f];
    drain();
    claim_latency = CLAIM_LATENCY;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      share  = real'(fn_grants[f]) / real'(total);
      target = real'(f % 4 + 1) / real'(weight_sum);
      if (share < target * 0.95 || share > target * 1.05) begin
        fail($sformatf("function %0d share %0.4f target %0.4f", f, share, target));
      end
    end
    $display("tb_mbo_sq_arb: %s %0d grants over 100 function rounds, shares within 5%%", NAME,
             total);
    for (int f = 0; f < NUM_FUNCS; f++) set_fn_arb(f, IO_TAGS, 0);
  endtask

  // Hold a function's tags and fill its I/O SQs until it sits at its limit
  task automatic fill_to_limit(input int fn, input int limit);
    set_fn_arb(fn, limit, 0);
    hold_tags[fn] = 1;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) if (!is_admin(q)) entries[q] = 16;
    repeat (3000) @(negedge clk);
    if (outstanding[fn] != limit) begin
      fail($sformatf("function %0d stopped at %0d outstanding", fn, outstanding[fn]));
    end
  endtask

  // Send every held tag of a function to be freed
  task automatic free_held(input int fn);
    while (held[fn].size() > 0) begin
      tag_free_due.push_back(held[fn].pop_front());
      tag_free_time.push_back(cycle);
    end
  endtask

  // Hold the tags of one function and watch its outstanding limit
  task automatic run_function_limit();
    localparam int LIMITED = 3;
    localparam int LIMIT = 12;
    int grants_before;
    int admin_before;
    int others;
    $display("tb_mbo_sq_arb: %s outstanding limit %0d on function %0d", NAME, LIMIT, LIMITED);
    fill_to_limit(LIMITED, LIMIT);
    grants_before = fn_grants[LIMITED];
    others = fn_grants[0];
    repeat (1000) @(negedge clk);
    if (fn_grants[LIMITED] != grants_before) fail("function at its limit was granted");
    if (fn_grants[0] == others) fail("other functions stalled behind the limited one");

    // The admin SQ is not held to the limit
    admin_before = admin_grants[LIMITED];
    entries[LIMITED*QUEUES_PER_FUNC] = 4;
    repeat (1000) @(negedge clk);
    if (admin_grants[LIMITED] == admin_before) fail("admin SQ held back by the outstanding limit");
    if (fn_grants[LIMITED] - grants_before != admin_grants[LIMITED] - admin_before) begin
      fail("I/O SQ granted at the limit next to its admin SQ");
    end

    // Free the held tags and expect grants again
    hold_tags[LIMITED] = 0;
    free_held(LIMITED);
    repeat (1000) @(negedge clk);
    if (fn_grants[LIMITED] == grants_before) fail("function not granted after its tags were freed");
    drain();
    set_fn_arb(LIMITED, IO_TAGS, 0);
    $display("tb_mbo_sq_arb: %s function %0d held at %0d, resumed after frees", NAME, LIMITED,
             LIMIT);
  endtask

  // Lower the limit of a function far below the commands it has outstanding
  task automatic run_function_limit_lowered();
    localparam int LIMITED = 5;
    localparam int HELD = 40;
    int lowered;
    int grants_before;
    lowered = 2 + int'($urandom_range(8));
    $display("tb_mbo_sq_arb: %s limit of function %0d lowered from %0d outstanding to %0d", NAME,
             LIMITED, HELD, lowered);
    fill_to_limit(LIMITED, HELD);

    // Expect no I/O grant while the count is above the new limit
    set_fn_arb(LIMITED, lowered, 0);
    grants_before = fn_grants[LIMITED];
    repeat (1000) @(negedge clk);
    if (fn_grants[LIMITED] != grants_before) fail("function above its lowered limit was granted");

    // Free the held tags and expect the function to fill to the new limit only
    free_held(LIMITED);
    repeat (2000) @(negedge clk);
    if (outstanding[LIMITED] != lowered) begin
      fail($sformatf("function %0d at %0d outstanding after its frees, limit %0d", LIMITED,
                     outstanding[LIMITED], lowered));
    end
    hold_tags[LIMITED] = 0;
    free_held(LIMITED);
    drain();
    set_fn_arb(LIMITED, IO_TAGS, 0);
    $display("tb_mbo_sq_arb: %s function %0d kept below its lowered limit", NAME, LIMITED);
  endtask

  // Free tags of an ended enable while the next enable of the function sits at its limit
  task automatic run_function_reenable();
    localparam int LIMITED = 5;
    localparam int LIMIT = 12;
    int grants_before;
    int late_count;
    int stale_count;
    $display("tb_mbo_sq_arb: %s outstanding limit %0d across a re-enable of function %0d", NAME,
             LIMIT, LIMITED);
    fill_to_limit(LIMITED, LIMIT);

    // Raise the limit, then stop the function's SQs once a few claims have been applied
    set_fn_arb(LIMITED, 2 * LIMIT, 0);
    grants_before = fn_grants[LIMITED];
    for (int i = 0; i < 2000 && fn_grants[LIMITED] == grants_before; i++) @(negedge clk);
    repeat (2 * CLAIM_LATENCY) @(negedge clk);
    for (int q = LIMITED * QUEUES_PER_FUNC; q < (LIMITED + 1) * QUEUES_PER_FUNC; q++) begin
      refill_of[q] = 0;
      entries[q]   = 0;
    end
    repeat (2 * CLAIM_LATENCY) @(negedge clk);
    foreach (claim_pipe[i]) begin
      if (queue_fn(claim_pipe[i].gq) == LIMITED) fail("claim still in flight at the disable");
    end

    // Disable the function with its tags held and its last entries not yet parsed
    @(negedge clk);
    ctrl_all_fn_state[LIMITED].ready = 1'b0;
    ctrl_all_fn_state[LIMITED].disabling = 1'b1;
    for (int i = parse_due.size() - 1; i >= 0; i--) begin
      if (queue_fn(parse_due[i]) == LIMITED) begin
        late_entries[LIMITED].push_front(parse_due[i]);
        parse_due.delete(i);
        parse_time.delete(i);
      end
    end
    if (late_entries[LIMITED].size() == 0) fail("no entry left to parse at the disable");
    repeat (20) @(negedge clk);
    while (held[LIMITED].size() > 0) stale_held[LIMITED].push_back(held[LIMITED].pop_front());
    outstanding[LIMITED] = late_entries[LIMITED].size();
    set_fn_arb(LIMITED, LIMIT, 0);

    // Enable it again and let the old entries arrive behind the new grants
    ctrl_all_fn_state[LIMITED].disabling = 1'b0;
    ctrl_all_fn_state[LIMITED].ready = 1'b1;
    ctrl_all_fn_state[LIMITED].epoch = ctrl_all_fn_state[LIMITED].epoch + 1'b1;
    late_count = late_entries[LIMITED].size();
    release_late[LIMITED] = 1;

    // Fill the new enable to its limit, then return the old tags
    for (int q = LIMITED * QUEUES_PER_FUNC + 1; q < (LIMITED + 1) * QUEUES_PER_FUNC; q++) begin
      refill_of[q] = 1;
      entries[q]   = 16;
    end
    repeat (3000) @(negedge clk);
    if (outstanding[LIMITED] != LIMIT) begin
      fail($sformatf(
           "function %0d stopped at %0d outstanding after the re-enable",
           LIMITED,
           outstanding[LIMITED]
           ));
    end
    grants_before = fn_grants[LIMITED];
    stale_count = stale_held[LIMITED].size();
    release_stale[LIMITED] = 1;
    repeat (1000) @(negedge clk);
    if (stale_held[LIMITED].size() != 0) fail("old tags not all returned");
    if (fn_grants[LIMITED] != grants_before) begin
      fail($sformatf(
           "function %0d granted %0d claims for tags of the ended enable",
           LIMITED,
           fn_grants[LIMITED] - grants_before
           ));
    end

    // Free the tags of the new enable and expect grants again
    release_stale[LIMITED] = 0;
    hold_tags[LIMITED] = 0;
    free_held(LIMITED);
    repeat (1000) @(negedge clk);
    if (fn_grants[LIMITED] == grants_before) fail("function not granted after its tags were freed");
    release_late[LIMITED] = 0;
    drain();
    set_fn_arb(LIMITED, IO_TAGS, 0);
    $display("tb_mbo_sq_arb: %s function %0d kept at %0d past %0d old tags and %0d old entries",
             NAME, LIMITED, LIMIT, stale_count, late_count);
  endtask

  // Serve busy admin SQs inside the function rounds
  // The round model charges admin grants to the function credit. The I/O pool runs dry at times
  // under this load, which ends rounds early, so the shares are not compared with the weights.
  task automatic run_function_admin();
    int total;
    int weight_sum;
    int admin_total;
    longint start;
    $display("tb_mbo_sq_arb: %s admin SQs inside the function rounds", NAME);
    set_mode(0);
    reset_functions();
    weight_sum = 0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      set_arb(f, 0, 0, 0, 7);
      set_fn_arb(f, IO_TAGS, f % 4);
      weight_sum += f % 4 + 1;
      fn_grants[f] = 0;
      admin_grants[f] = 0;
      admin_waited[f] = 0;
      admin_passed[f] = 0;
    end
    worst_admin_wait = 0;
    check_fn_rounds = 1;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 16;
    wait (fn_rounds >= 2);
    for (int f = 0; f < NUM_FUNCS; f++) begin
      admin_wait_bound[f] = weight_sum - (f % 4 + 1) + NUM_FUNCS - 1;
      admin_waited[f] = 0;
      admin_passed[f] = 0;
    end
    worst_admin_wait = 0;
    worst_admin_pass = 0;
    check_admin_wait = 1;
    check_admin_total = 1;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      fn_grants[f] = 0;
      admin_grants[f] = 0;
    end
    total = fn_rounds;
    start = cycle;
    wait (fn_rounds >= total + 100);
    check_fn_rounds = 0;
    check_admin_wait = 0;
    check_admin_total = 0;
    total = 0;
    admin_total = 0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      total += fn_grants[f];
      admin_total += admin_grants[f];
      if (admin_grants[f] == 0) fail($sformatf("admin SQ of function %0d never granted", f));
    end
    drain();
    $display("tb_mbo_sq_arb: %s %0d grants in %0d cycles, %0d of them admin", NAME, total,
             cycle - start, admin_total);
    $display("tb_mbo_sq_arb: %s worst admin wait %0d grants, %0d admin (bound %0d to %0d)", NAME,
             worst_admin_wait, worst_admin_pass, weight_sum - 4 + NUM_FUNCS - 1,
             weight_sum - 1 + NUM_FUNCS - 1);
    for (int f = 0; f < NUM_FUNCS; f++) set_fn_arb(f, IO_TAGS, 0);
  endtask

  // Ring one admin entry at a time on a function while seven others keep their admin SQs full
  // Every function keeps its first I/O SQ 40 entries ahead, admin reads are answered after 455
  // to 465 cycles and I/O reads after io_latency to io_latency + 10, and the back end and
  // firmware free tags after 0 to 4 and 1 to 60 cycles, so the admin slots are nearly always
  // taken when the entry is rung. The grants to other functions are counted from the ring to the
  // admin grant, without a restart when the slots fill.
  task automatic run_admin_slots_shared(input int io_latency);
    localparam int ACTIVE = 8;
    localparam int LISTENER = ACTIVE - 1;
    localparam int RINGS = 8;
    localparam longint ADMIN_WAIT = 20000;
    int bound;
    int full;
    int most;
    int longest;
    longint start;
    $display("tb_mbo_sq_arb: %s admin SQ of function %0d rung alone beside %0d full ones, I/O reads after %0d cycles",
             NAME, LISTENER, ACTIVE - 1, io_latency);
    set_mode(0);
    reset_functions();
    bound = weight_total() - (fn_weight[LISTENER] + 1) + NUM_FUNCS - 1;
    read_latency[0] = io_latency;
    read_latency[1] = 455;
    tag_free_min[0] = 0;
    tag_free_span[0] = 4;
    tag_free_min[1] = 1;
    tag_free_span[1] = 59;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      admin_wait_bound[f] = bound;
      admin_waited[f] = 0;
      admin_passed[f] = 0;
    end
    worst_admin_wait = 0;
    worst_admin_pass = 0;
    check_fn_rounds = 1;
    check_admin_wait = 1;
    check_admin_total = 1;

    // Fill the I/O SQs and the seven admin SQs
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int fn;
      fn = queue_fn(q);
      refill_of[q] = fn < ACTIVE && (is_admin(q) ? fn != LISTENER : q % QUEUES_PER_FUNC == 1);
      refill_level[q] = refill_of[q] ? (is_admin(q) ? 16 : 40) : 0;
      entries[q] = refill_level[q];
    end
    repeat (3000) @(negedge clk);

    // Ring the listener's admin SQ at random spacing and count the grants until its own
    full = 0;
    most = 0;
    longest = 0;
    for (int i = 0; i < RINGS; i++) begin
      int     passed;
      bit     granted;
      bit     taken;
      longint wait_cycles;
      repeat (200 + $urandom % 1800) @(negedge clk);
      taken = slots_used[1] >= ADMIN_SLOTS;
      entries[LISTENER*QUEUES_PER_FUNC] = 1;
      start = cycle;
      passed = 0;
      granted = 0;
      while (!granted && cycle < start + ADMIN_WAIT) begin
        @(negedge clk);
        if (slots_used[1] >= ADMIN_SLOTS) taken = 1;
        if (arb_qctx_claim_valid && qctx_arb_claim_ready) begin
          if (int'(arb_qctx_claim.gq) == LISTENER * QUEUES_PER_FUNC) granted = 1;
          else if (queue_fn(int'(arb_qctx_claim.gq)) != LISTENER) passed++;
        end
      end
      wait_cycles = cycle - start;
      if (!granted) begin
        fail($sformatf("admin entry %0d of function %0d not granted in %0d cycles", i, LISTENER,
                       ADMIN_WAIT));
      end
      if (taken) full++;
      if (passed > most) most = passed;
      if (int'(wait_cycles) > longest) longest = int'(wait_cycles);
      $display("tb_mbo_sq_arb: %s ring %0d waited %0d grants, %0d cycles, admin slots %s", NAME,
               i, passed, wait_cycles, taken ? "taken" : "free");
      if (passed > bound) begin
        fail($sformatf("admin SQ of function %0d passed over for %0d grants, bound %0d", LISTENER,
                       passed, bound));
      end
      do @(negedge clk); while (in_flight[LISTENER*QUEUES_PER_FUNC]);
    end
    check_fn_rounds = 0;
    check_admin_wait = 0;
    check_admin_total = 0;

    // Require rings that met the admin slots all taken
    if (full == 0) fail("no ring met the admin slots all taken");
    $display("tb_mbo_sq_arb: %s %0d rings, %0d with the admin slots taken, worst %0d grants (bound %0d), %0d cycles",
             NAME, RINGS, full, most, bound, longest);
    $display("tb_mbo_sq_arb: %s worst wait of every admin SQ %0d grants, %0d admin", NAME,
             worst_admin_wait, worst_admin_pass);
    drain();
    for (int c = 0; c < SLOT_CLASSES; c++) read_latency[c] = 0;
    for (int c = 0; c < SLOT_CLASSES; c++) begin
      tag_free_min[c]  = 50;
      tag_free_span[c] = 299;
    end
    for (int q = 0; q < NUM_QUEUES; q++) refill_level[q] = 0;
  endtask

  // Shut down random functions for one to three cycles under traffic
  // The arbiter sees the state through its first level, so a function that stops is still on
  // offer in the first cycle of the stop. The claim check above fails on a grant in that cycle.
  function automatic int slot_limit(input bit admin);
    return admin ? ADMIN_SLOTS : IO_SLOTS;
  endfunction

  // Hold the fetch slots of one class and keep granting the other
  // The held class has every SQ kept stocked, so it takes all of its slots, and the other class
  // must still be granted.
  task automatic run_slot_hold(input bit held_admin);
    int other_grants;
    longint start;
    string held_name;
    held_name = held_admin ? "admin" : "I/O";
    $display("tb_mbo_sq_arb: %s %s slots held", NAME, held_name);
    slot_held[held_admin] = 1;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      refill_of[q] = 1;
      entries[q] = 16;
    end
    start = cycle;
    do @(negedge clk);
    while (slots_used[held_admin] < slot_limit(held_admin) && cycle < start + 100000);
    if (slots_used[held_admin] != slot_limit(held_admin)) begin
      fail($sformatf("held class took %0d of its %0d slots", slots_used[held_admin],
                     slot_limit(held_admin)));
    end
    other_grants = 0;
    start = cycle;
    while (other_grants < SLOT_HOLD_GRANTS && cycle < start + 100000) begin
      @(negedge clk);
      if (arb_qctx_claim_valid && qctx_arb_claim_ready
          && is_admin(int'(arb_qctx_claim.gq)) != held_admin) begin
        other_grants++;
      end
      if (slots_used[held_admin] > slot_limit(held_admin)) fail("held class past its slots");
    end
    if (other_grants < SLOT_HOLD_GRANTS) begin
      fail($sformatf("%0d grants of the other class while the %s slots were held", other_grants,
                     held_name));
    end
    $display("tb_mbo_sq_arb: %s %0d grants of the other class with %0d %s slots held", NAME,
             other_grants, slots_used[held_admin], held_name);
    slot_held[held_admin] = 0;
    drain();
  endtask

  // Ring the admin SQ of a function one entry at a time while another function fills the I/O
  // slots and they are held
  // The holder has the larger weight, so the admin SQ is often rung with its function credit
  // spent while the holder still has credit and I/O SQs that no slot can take.
  task automatic run_admin_io_slots_held();
    localparam int HOLDER = 1;
    localparam int RINGS = 8;
    localparam longint ADMIN_WAIT = 2000;
    int met;
    int longest;
    longint start;
    $display("tb_mbo_sq_arb: %s admin SQ of function 0 with the I/O slots held by function %0d",
             NAME, HOLDER);
    set_mode(0);
    reset_functions();
    for (int f = 0; f < NUM_FUNCS; f++) set_fn_arb(f, IO_TAGS, (f == HOLDER) ? 7 : 0);
    check_fn_rounds = 1;

    // Fill the I/O slots from the holder alone
    slot_held[0] = 1;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      refill_of[q] = !is_admin(q) && queue_fn(q) == HOLDER;
      entries[q]   = refill_of[q] ? 16 : 0;
    end
    start = cycle;
    do @(negedge clk); while (slots_used[0] < IO_SLOTS && cycle < start + 100000);
    if (slots_used[0] != IO_SLOTS) begin
      fail($sformatf("function %0d took %0d of the %0d I/O slots", HOLDER, slots_used[0],
                     IO_SLOTS));
    end

    // Ring the admin SQ and time each grant
    met = 0;
    longest = 0;
    for (int i = 0; i < RINGS; i++) begin
      bit spent;
      bit granted;
      spent = fn_credit[0] == 0 && fn_credit[HOLDER] != 0;
      granted = 0;
      entries[0] = 1;
      start = cycle;
      while (!granted && cycle < start + ADMIN_WAIT) begin
        @(negedge clk);
        if (arb_qctx_claim_valid && qctx_arb_claim_ready && arb_qctx_claim.gq == '0) granted = 1;
      end
      if (!granted) begin
        fail($sformatf("admin entry %0d of function 0 not granted in %0d cycles, credits %0d, %0d",
                       i, ADMIN_WAIT, fn_credit[0], fn_credit[HOLDER]));
      end
      if (spent) met++;
      if (int'(cycle - start) > longest) longest = int'(cycle - start);
      do @(negedge clk); while (in_flight[0] || entries[0] != 0);
      if (slots_used[0] != IO_SLOTS) fail("the I/O slots were freed while held");
    end
    check_fn_rounds = 0;

    // Require entries rung with the function credit spent
    if (met == 0) fail("no admin entry was rung with its function credit spent");
    $display("tb_mbo_sq_arb: %s %0d admin grants, %0d with the credit spent, longest %0d cycles",
             NAME, RINGS, met, longest);
    slot_held[0] = 0;
    drain();
    for (int f = 0; f < NUM_FUNCS; f++) set_fn_arb(f, IO_TAGS, 0);
  endtask

  task automatic run_function_stops();
    localparam int STOPS = 2000;
    int met;
    int grants_before[NUM_FUNCS];
    $display("tb_mbo_sq_arb: %s %0d shutdowns of one to three cycles under traffic", NAME, STOPS);
    set_mode(0);
    for (int f = 0; f < NUM_FUNCS; f++) grants_before[f] = fn_grants[f];
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 16;
    repeat (100) @(negedge clk);
    met = 0;
    for (int i = 0; i < STOPS; i++) begin
      logic [NUM_FUNCS-1:0] mask;
      bit                   busy;

      // Pick the functions to stop and note whether one of them has work
      mask = '0;
      for (int f = 0; f < NUM_FUNCS; f++) mask[f] = !SRIOV || ($urandom % 2 == 0);
      busy = 0;
      for (int f = 0; f < NUM_FUNCS; f++) begin
        if (mask[f] && admin_eligible(f)) busy = 1;
        for (int q = f * QUEUES_PER_FUNC + 1; q < (f + 1) * QUEUES_PER_FUNC; q++) begin
          if (mask[f] && io_eligible(q)) busy = 1;
        end
      end
      if (busy) met++;

      // Stop them, then let them run again
      for (int f = 0; f < NUM_FUNCS; f++) ctrl_all_fn_state[f].quiesce = mask[f];
      repeat (1 + $urandom % 3) @(negedge clk);
      for (int f = 0; f < NUM_FUNCS; f++) ctrl_all_fn_state[f].quiesce = 1'b0;
      repeat (2 + $urandom % 10) @(negedge clk);
    end
    drain();
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (fn_grants[f] == grants_before[f]) fail($sformatf("function %0d never granted", f));
    end
    if (met < STOPS / 2) fail($sformatf("only %0d shutdowns met a function with work", met));
    $display("tb_mbo_sq_arb: %s %0d shutdowns met a function with work, none granted", NAME, met);
  endtask

  // A function-level reset returns AB to 3
  task automatic run_function_reset();
    int big;
    $display("tb_mbo_sq_arb: %s function-level reset of the settings", NAME);
    set_mode(0);
    set_arb(0, 0, 0, 0, 0);
    refill = 1;
    for (int q = 1; q < QUEUES_PER_FUNC; q++) entries[q] = 16;
    repeat (500) @(negedge clk);
    drain();
    @(negedge clk);
    ctrl_all_fn_state[0] = '{
        resetting: 1'b1,
        ready: 1'b0,
        disabling: 1'b1,
        quiesce: 1'b0,
        epoch: '0
    };
    repeat (10) @(negedge clk);
    ctrl_all_fn_state[0] = '{
        resetting: 1'b0,
        ready: 1'b1,
        disabling: 1'b0,
        quiesce: 1'b0,
        epoch: '0
    };
    written[0].burst = 3;
    big = 0;
    refill = 1;
    for (int q = 1; q < QUEUES_PER_FUNC; q++) entries[q] = 16;
    for (int i = 0; i < 2000; i++) begin
      @(negedge clk);
      if (arb_qctx_claim_valid && int'(arb_qctx_claim.limit) == FETCH_MAX_ENTRIES) big++;
    end
    drain();
    if (big == 0) fail("AB not back at its reset value after the function reset");
  endtask

  initial begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      entries[q] = 0;
      in_flight[q] = 0;
      waited[q] = 0;
      for (int r = 0; r < NUM_QUEUES; r++) passed_by[q][r] = 0;
      prio_of[q] = 0;
      refill_of[q] = 1;
      refill_level[q] = 0;
      ready_since[q] = 0;
    end
    for (int f = 0; f < NUM_FUNCS; f++) begin
      written[f].burst = 3;
      for (int c = 0; c < CLASSES; c++) begin
        written[f].weight[c] = 0;
        credit[f][c] = 0;
      end
      active[f] = written[f];
      rounds[f] = 0;
      fn_weight[f] = 0;
      fn_limit[f] = IO_TAGS;
      fn_credit[f] = 0;
      outstanding[f] = 0;
      worst_outstanding[f] = 0;
      hold_tags[f] = 0;
      release_stale[f] = 0;
      release_late[f] = 0;
      fn_grants[f] = 0;
      admin_grants[f] = 0;
      admin_waited[f] = 0;
      admin_passed[f] = 0;
      admin_seen[f] = 0;
      admin_tags_since[f] = 0;
      admin_ready_last[f] = -100;
    end
    io_tags_since = 0;
    for (int k = 0; k < RETURN_LAG; k++) begin
      io_returned[k] = 0;
      for (int f = 0; f < NUM_FUNCS; f++) admin_returned[f][k] = 0;
    end
    stale_pipe[0] = 1'b0;
    stale_pipe[1] = 1'b0;
    worst_admin_wait = 0;
    worst_admin_pass = 0;
    check_admin_wait = 0;
    check_admin_total = 0;
    fn_rounds = 0;
    check_rounds = 0;
    check_fn_rounds = 0;
    slot_hold = 20;
    for (int c = 0; c < SLOT_CLASSES; c++) read_latency[c] = 0;
    for (int c = 0; c < SLOT_CLASSES; c++) begin
      tag_free_min[c]  = 50;
      tag_free_span[c] = 299;
    end
    claim_latency = CLAIM_LATENCY;
    qctx_arb_sq_ready = '0;
    qctx_arb_sq_prio = '0;
    qctx_arb_claim_ready = 1'b1;
    qctx_arb_claim_done_valid = 1'b0;
    qctx_arb_claim_done = '0;
    fetch_arb_slot_free = '0;
    fetch_arb_admin_held = 1'b0;
    parse_arb_entry_done_valid = 1'b0;
    parse_arb_entry_done = '0;
    io_free = IO_TAGS;
    parse_all_io_free = TAG_W'(IO_TAGS);
    parse_all_admin_free = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      admin_free[f] = ADMIN_PER_FUNC;
      admin_promised[f] = 0;
      parse_all_admin_free[f] = 7'(ADMIN_PER_FUNC);
    end
    io_promised = 0;
    cpl_arb_tag_free_valid = 1'b0;
    cpl_arb_tag_free = '0;
    parse_arb_free_stale = 1'b0;
    regs_all_cc = '0;
    ctrl_all_fn_state = '0;
    for (int f = 0; f < NUM_FUNCS; f++) ctrl_all_fn_state[f].ready = 1'b1;
    ctrl_all_cfg_wr_valid = 1'b0;
    ctrl_all_cfg_wr = '0;
    cycle = 0;
    wait (rst_n === 1'b1);
    void'($urandom(seed));
    forever begin
      @(posedge clk);
      step();
    end
  end

  initial begin
    int first_grant;
    done = 1'b0;
    check_bound = 1;
    wait (rst_n === 1'b1);

    // Round robin with every queue busy and claims of mixed sizes
    $display("tb_mbo_sq_arb: %s round robin over %0d I/O SQs, AB 1 to 3", NAME, NUM_IO);
    for (int f = 0; f < NUM_FUNCS; f++) set_arb(f, 0, 0, 0, 1 + f % 3);
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 1 + $urandom % 20;
    wait (grants >= 20 * NUM_IO);
    drain();
    $display("tb_mbo_sq_arb: %s %0d grants, worst wait %0d grants (bound %0d)", NAME, grants,
             worst_wait, WAIT_BOUND);
    if (worst_wait == 0) fail("bounded-wait check never saw a wait");

    // Keep the lower half and the last I/O SQ of every function busy
    // In the PF build that leaves one SQ alone in the upper group of 64, so the group ring must
    // not hand over at every grant.
    $display("tb_mbo_sq_arb: %s round robin with the last SQ alone in the upper half", NAME);
    first_grant = grants;
    worst_wait = 0;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int index;
      index = q % QUEUES_PER_FUNC;
      refill_of[q] = index != 0 && (index <= IOQ_PER_FUNC / 2 || index == IOQ_PER_FUNC);
      entries[q] = refill_of[q] ? 1 + $urandom % 20 : 0;
    end
    wait (grants >= first_grant + 20 * NUM_FUNCS * (IOQ_PER_FUNC / 2 + 1));
    drain();
    $display("tb_mbo_sq_arb: %s %0d grants, worst wait %0d grants (bound %0d)", NAME,
             grants - first_grant, worst_wait, WAIT_BOUND);
    for (int f = 0; f < NUM_FUNCS; f++) set_arb(f, 0, 0, 0, 3);

    // Every I/O tag in use at once
    $display("tb_mbo_sq_arb: %s holding every I/O tag", NAME);
    for (int f = 0; f < NUM_FUNCS; f++) hold_tags[f] = 1;
    for (int q = 0; q < NUM_QUEUES; q++) if (!is_admin(q)) entries[q] = 64;
    do @(negedge clk); while (io_free > 0 && cycle < 200000);
    if (io_free != 0) fail($sformatf("only %0d I/O tags were used", IO_TAGS - io_free));
    repeat (200) @(negedge clk);
    if (io_promised != 0) fail("tags promised with an empty pool");
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      hold_tags[f] = 0;
      free_held(f);
    end
    drain();
    if (io_free != IO_TAGS) fail("I/O tags not all returned");

    // Admin SQs come first
    $display("tb_mbo_sq_arb: %s admin priority", NAME);
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 8;
    @(negedge clk);
    do @(negedge clk); while (!(arb_qctx_claim_valid && qctx_arb_claim_ready));
    if (!is_admin(int'(arb_qctx_claim.gq))) fail("first grant went to an I/O SQ");
    drain();

    // Weighted round robin 8:4:2 with a quiet urgent class
    check_bound = 0;
    slot_hold   = 4;
    set_mode(1);
    set_classes();
    run_weighted(0, 0, 0);
    run_weighted(0, 2, 0);
    run_weighted(0, 7, 0);
    run_weighted(1, 3, 0);
    run_weighted(0, 0, 2);
    run_weighted(0, 0, 3);
    run_weighted(0, 7, 3);
    run_settings_change();

    // Urgent SQs starve the weighted classes, then release them
    $display("tb_mbo_sq_arb: %s urgent class", NAME);
    for (int f = 0; f < NUM_FUNCS; f++) set_arb(f, 7, 3, 1, 3);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      prio_of[q] = (!is_admin(q) && q % 2 == 1) ? 0 : 3;
      qctx_arb_sq_prio[q] = 2'(prio_of[q]);
    end
    for (int c = 0; c < CLASSES; c++) class_grants[c] = 0;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) if (!is_admin(q)) entries[q] = 16;
    repeat (3000) @(negedge clk);
    if (class_grants[0] == 0 || class_grants[3] != 0) begin
      fail($sformatf("urgent %0d grants, low %0d grants", class_grants[0], class_grants[3]));
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (prio_of[q] == 0 && !is_admin(q)) begin
        refill_of[q] = 0;
        entries[q]   = 0;
      end
    end
    repeat (500) @(negedge clk);
    if (class_grants[3] == 0) fail("low class not released after the urgent SQs drained");
    drain();
    $display("tb_mbo_sq_arb: %s urgent %0d grants with low starved, low %0d grants after", NAME,
             class_grants[0], class_grants[3]);
    set_classes();
    run_slot_hold(1'b1);
    run_slot_hold(1'b0);
    run_function_stops();

    // Function arbitration of the SR-IOV build
    if (SRIOV) begin
      run_function_shares(0);
      run_function_shares(1);
      run_function_admin();
      run_function_limit();
      run_function_limit_lowered();
      run_function_reenable();
      run_admin_io_slots_held();
      run_admin_slots_shared(455);
      run_admin_slots_shared(1);
    end
    run_function_reset();
    done = 1'b1;
  end

endmodule
