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
  localparam int CLAIM_LATENCY = 4;
  localparam int ADMIN_PER_FUNC = ADMIN_TAGS / NUM_FUNCS;
  localparam int CLASSES = 4;

  // DUT ports
  logic            [NUM_QUEUES-1:0]      qctx_arb_sq_ready;
  logic            [NUM_QUEUES-1:0][1:0] qctx_arb_sq_prio;
  logic                                  arb_qctx_claim_valid;
  logic                                  qctx_arb_claim_ready;
  mbo_claim_req_t                        arb_qctx_claim;
  logic                                  qctx_arb_claim_done_valid;
  mbo_claim_done_t                       qctx_arb_claim_done;
  logic                                  fetch_arb_slot_free;
  logic                                  parse_arb_entry_done_valid;
  mbo_entry_done_t                       parse_arb_entry_done;
  logic            [     TAG_W-1:0]      parse_all_io_free;
  logic            [ MAX_FUNCS-1:0][6:0] parse_all_admin_free;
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
      .parse_arb_entry_done_valid(parse_arb_entry_done_valid),
      .parse_arb_entry_done      (parse_arb_entry_done),
      .parse_all_io_free         (parse_all_io_free),
      .parse_all_admin_free      (parse_all_admin_free),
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

  // Environment state
  int                        entries       [NUM_QUEUES];
  bit                        in_flight     [NUM_QUEUES];
  int                        waited        [NUM_QUEUES];
  pending_t                  claim_pipe    [         $];
  longint                    slot_due      [         $];
  int                        parse_due     [         $];
  longint                    parse_time    [         $];
  int                        tag_free_due  [         $];
  longint                    tag_free_time [         $];
  int                        io_free;
  int                        admin_free    [ NUM_FUNCS];
  int                        io_promised;
  int                        admin_promised[ NUM_FUNCS];
  int                        slots_used;
  int                        class_grants  [   CLASSES];
  int                        class_entries [   CLASSES];
  int                        grants;
  int                        worst_wait;
  longint                    cycle;
  bit                        free_tags;
  bit                        refill;
  bit                        shallow;
  bit                        check_bound;
  int                        prio_of       [NUM_QUEUES];
  bit                        claim_seen;
  bit                        claim_taken;
  logic     [NUM_QUEUES-1:0] ready_history [         3];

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

  // Claim port, slots and tag pools
  task automatic step();
    int fn;
    int done_count;
    bit entry_done;
    bit entry_admin;
    int entry_fn;
    bit slot_free;
    logic [NUM_QUEUES-1:0] ready;
    logic [MAX_FUNCS-1:0][6:0] admin_free_bus;

    // A new claim must name a queue that was ready when the first level looked
    if (arb_qctx_claim_valid && (!claim_seen || claim_taken)) begin
      int gq;
      gq = int'(arb_qctx_claim.gq);
      if (!ready_history[1][gq] && !ready_history[2][gq]) begin
        fail($sformatf("SQ %0d granted while not ready", gq));
      end
    end
    claim_seen  = arb_qctx_claim_valid;
    claim_taken = arb_qctx_claim_valid && qctx_arb_claim_ready;

    // Grant taken this cycle
    if (arb_qctx_claim_valid && qctx_arb_claim_ready) begin
      int gq;
      int limit;
      int unpromised;
      gq    = int'(arb_qctx_claim.gq);
      limit = int'(arb_qctx_claim.limit);
      fn    = queue_fn(gq);
      unpromised = is_admin(gq) ? admin_free[fn] - admin_promised[fn] : io_free - io_promised;
      if (in_flight[gq]) fail($sformatf("SQ %0d granted twice", gq));
      if (limit < 1 || limit > min_of(FETCH_MAX_ENTRIES, unpromised)) begin
        fail($sformatf("limit %0d with %0d unpromised tags", limit, unpromised));
      end
      if (slots_used >= FETCH_SLOTS) fail("grant without a free fetch slot");
      if (check_bound && waited[gq] > NUM_IO - 1 && !is_admin(gq)) begin
        fail($sformatf("SQ %0d waited %0d grants", gq, waited[gq]));
      end
      if (!is_admin(gq)) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (q != gq && !is_admin(q) && qctx_arb_sq_ready[q] && !in_flight[q]) begin
            waited[q]++;
            if (check_bound && waited[q] > NUM_IO - 1) begin
              fail($sformatf("SQ %0d passed over for %0d grants", q, waited[q]));
            end
          end
        end
        if (waited[gq] > worst_wait) worst_wait = waited[gq];
        waited[gq] = 0;
        class_grants[prio_of[gq]]++;
      end
      in_flight[gq] = 1;
      slots_used++;
      grants++;
      if (is_admin(gq)) admin_promised[fn] += limit;
      else io_promised += limit;
      claim_pipe.push_back('{gq: gq, limit: limit, due: cycle + CLAIM_LATENCY});
    end

    // Claim results
    qctx_arb_claim_done_valid <= 1'b0;
    if (claim_pipe.size() > 0 && claim_pipe[0].due == cycle) begin
      pending_t p;
      p = claim_pipe.pop_front();
      done_count = min_of(p.limit, entries[p.gq]);
      entries[p.gq] -= done_count;
      if (!is_admin(p.gq)) class_entries[prio_of[p.gq]] += done_count;
      if (refill && shallow) entries[p.gq] = 1 + $urandom % 3;
      else if (refill && entries[p.gq] < 16) entries[p.gq] += 16;
      in_flight[p.gq] = 0;
      qctx_arb_claim_done_valid <= 1'b1;
      qctx_arb_claim_done <= '{
          gq: GQ_W'(p.gq),
          limit: CLAIM_W'(p.limit),
          count: CLAIM_W'(done_count)
      };
      if (is_admin(p.gq)) admin_promised[queue_fn(p.gq)] -= p.limit - done_count;
      else io_promised -= p.limit - done_count;
      if (done_count == 0) slot_due.push_back(cycle + 1);
      else slot_due.push_back(cycle + 20 + $urandom % 200);
      for (int k = 0; k < done_count; k++) begin
        parse_due.push_back(p.gq);
        parse_time.push_back(cycle + 10 + $urandom % 100);
      end
    end

    // Slot frees, one a cycle
    slot_free = 0;
    foreach (slot_due[i]) begin
      if (slot_due[i] <= cycle) begin
        slot_due.delete(i);
        slot_free = 1;
        slots_used--;
        break;
      end
    end
    fetch_arb_slot_free <= slot_free;

    // Parsed entries take their tags, one a cycle
    entry_done = 0;
    entry_admin = 0;
    entry_fn = 0;
    if (parse_time.size() > 0 && parse_time[0] <= cycle) begin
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
      if (free_tags) begin
        tag_free_due.push_back(gq);
        tag_free_time.push_back(cycle + 50 + $urandom % 300);
      end
    end
    parse_arb_entry_done_valid <= entry_done;
    parse_arb_entry_done <= '{admin: entry_admin, fn: FN_W'(entry_fn)};

    // Completed tags return
    if (tag_free_time.size() > 0 && tag_free_time[0] <= cycle) begin
      int gq;
      gq = tag_free_due.pop_front();
      void'(tag_free_time.pop_front());
      if (is_admin(gq)) admin_free[queue_fn(gq)]++;
      else io_free++;
    end

    if (io_promised < 0 || io_promised > io_free) fail("I/O promise accounting broken");
    parse_all_io_free <= TAG_W'(io_free);
    admin_free_bus = '0;
    for (int f = 0; f < NUM_FUNCS; f++) admin_free_bus[f] = 7'(admin_free[f]);
    parse_all_admin_free <= admin_free_bus;

    // Queue readiness follows the claim results
    for (int q = 0; q < NUM_QUEUES; q++) ready[q] = entries[q] > 0;
    qctx_arb_sq_ready <= ready;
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
    @(negedge clk);
    ctrl_all_cfg_wr_valid = 1'b0;
  endtask

  task automatic drain();
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 0;
    refill = 0;
    do
      @(negedge clk);
    while (claim_pipe.size() > 0 || slots_used > 0 || parse_time.size() > 0 ||
           tag_free_time.size() > 0);
    repeat (10) @(negedge clk);
    for (int q = 0; q < NUM_QUEUES; q++) waited[q] = 0;
  endtask

  // Serve the weighted classes until 20,000 commands and compare the shares with 8:4:2
  task automatic run_weighted(input bit short_queues);
    real total;
    real share [CLASSES];
    real target[CLASSES];
    $display("tb_mbo_sq_arb: %s weighted round robin, %s queues", NAME,
             short_queues ? "shallow" : "deep");
    shallow = short_queues;
    for (int c = 0; c < CLASSES; c++) class_entries[c] = 0;
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) if (!is_admin(q)) entries[q] = short_queues ? 2 : 16;
    do @(negedge clk); while (class_entries[1] + class_entries[2] + class_entries[3] < 20000);
    drain();
    shallow = 0;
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

  initial begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      entries[q] = 0;
      in_flight[q] = 0;
      waited[q] = 0;
      prio_of[q] = 0;
    end
    qctx_arb_sq_ready = '0;
    qctx_arb_sq_prio = '0;
    qctx_arb_claim_ready = 1'b1;
    qctx_arb_claim_done_valid = 1'b0;
    qctx_arb_claim_done = '0;
    fetch_arb_slot_free = 1'b0;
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
    done = 1'b0;
    free_tags = 1;
    check_bound = 1;
    wait (rst_n === 1'b1);

    // Round robin with every queue busy
    $display("tb_mbo_sq_arb: %s round robin over %0d I/O SQs", NAME, NUM_IO);
    refill = 1;
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 1 + $urandom % 20;
    wait (grants >= 20 * NUM_IO);
    drain();
    $display("tb_mbo_sq_arb: %s %0d grants, worst wait %0d grants (bound %0d)", NAME, grants,
             worst_wait, NUM_IO - 1);
    if (worst_wait == 0) fail("bounded-wait check never saw a wait");

    // Every I/O tag in use at once
    $display("tb_mbo_sq_arb: %s holding every I/O tag", NAME);
    free_tags = 0;
    for (int q = 0; q < NUM_QUEUES; q++) if (!is_admin(q)) entries[q] = 64;
    do @(negedge clk); while (io_free > 0 && cycle < 200000);
    if (io_free != 0) fail($sformatf("only %0d I/O tags were used", IO_TAGS - io_free));
    repeat (200) @(negedge clk);
    if (io_promised != 0) fail("tags promised with an empty pool");
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 0;
    io_free   = IO_TAGS;
    free_tags = 1;
    drain();

    // Admin SQs come first
    $display("tb_mbo_sq_arb: %s admin priority", NAME);
    for (int q = 0; q < NUM_QUEUES; q++) entries[q] = 8;
    @(negedge clk);
    do @(negedge clk); while (!(arb_qctx_claim_valid && qctx_arb_claim_ready));
    if (!is_admin(int'(arb_qctx_claim.gq))) fail("first grant went to an I/O SQ");
    drain();

    // Weighted round robin 8:4:2 with a quiet urgent class, deep and then shallow queues
    check_bound = 0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      regs_all_cc[f].ams = 3'd1;
      set_arb(f, 7, 3, 1, 3);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      prio_of[q] = is_admin(q) ? 0 : 1 + (q % 3);
      qctx_arb_sq_prio[q] = 2'(prio_of[q]);
    end
    run_weighted(0);
    run_weighted(1);

    // Urgent SQs are served strictly ahead of the weighted classes
    $display("tb_mbo_sq_arb: %s urgent class", NAME);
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
    drain();
    $display("tb_mbo_sq_arb: %s urgent %0d grants, low starved", NAME, class_grants[0]);
    done = 1'b1;
  end

endmodule
