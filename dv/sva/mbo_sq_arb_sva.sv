// Submission arbiter checker

module mbo_sq_arb_sva
  import mbo_pkg::*;
#(
    parameter  int NUM_FUNCS       = 1,
    parameter  int IOQ_PER_FUNC    = 128,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES      = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  arb_qctx_claim_valid,
    input mbo_claim_req_t                                        arb_qctx_claim,
    input logic                                                  qctx_arb_claim_done_valid,
    input mbo_claim_done_t                                       qctx_arb_claim_done,
    input logic           [                      1:0]            fetch_arb_slot_free,
    input logic                                                  fetch_arb_admin_held,
    input logic                                                  parse_arb_entry_done_valid,
    input mbo_entry_done_t                                       parse_arb_entry_done,
    input logic                                                  ctrl_all_cfg_wr_valid,
    input mbo_cfg_wr_t                                           ctrl_all_cfg_wr,
    input logic           [                TAG_W-1:0]            parse_all_io_free,
    input logic           [            MAX_FUNCS-1:0][ 6:0]      parse_all_admin_free,
    input logic           [           NUM_QUEUES-1:0]            qctx_arb_sq_ready,
    input logic           [           NUM_QUEUES-1:0][ 1:0]      qctx_arb_sq_prio,
    input mbo_cc_t        [            MAX_FUNCS-1:0]            regs_all_cc,
    input mbo_fn_state_t  [            MAX_FUNCS-1:0]            ctrl_all_fn_state,
    input logic                                                  grant,
    input logic           [                 GQ_W-1:0]            win_gq,
    input logic                                                  win_weighted,
    input logic           [                      1:0]            win_class,
    input logic           [                 FN_W-1:0]            win_fn,
    input logic           [              CLAIM_W-1:0]            win_limit,
    input logic           [           NUM_QUEUES-1:0]            in_flight,
    input logic                                                  win_admin,
    input logic           [$clog2(FETCH_SLOTS+1)-1:0]            io_slot_credit,
    input logic           [$clog2(FETCH_SLOTS+1)-1:0]            admin_slot_credit,
    input logic           [                TAG_W-1:0]            io_promised_now,
    input logic           [            NUM_FUNCS-1:0][ 6:0]      admin_promised_now,
    input logic                                                  note_ready,
    input logic                                                  note_valid,
    input logic           [            NUM_FUNCS-1:0][ 2:0][8:0] class_credit,
    input logic           [            NUM_FUNCS-1:0][10:0]      fn_outstanding,
    input logic           [            NUM_FUNCS-1:0][10:0]      fn_limit,
    input logic           [            NUM_FUNCS-1:0]            fn_underflow,
    input logic           [            NUM_FUNCS-1:0][ 8:0]      fn_entries,
    input logic           [            NUM_FUNCS-1:0]            admin_head,
    input logic           [            NUM_FUNCS-1:0]            admin_listed,
    input logic                                                  admin_waiting
);

  /* verilator lint_off SYNCASYNCNET */

  localparam int INDEX_W = $clog2(NUM_QUEUES);
  localparam int CREDIT_W = $clog2(FETCH_SLOTS + 1);
  localparam int ADMIN_SLOTS = FETCH_ADMIN_SLOTS;
  localparam int IO_SLOTS = FETCH_IO_SLOTS;
  localparam int WAIT_BOUND = IOQ_PER_FUNC - 1;
  localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int WAIT_W = $clog2(IOQ_PER_FUNC) + 1;

  // Claim request
  a_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n) arb_qctx_claim_valid |->
      arb_qctx_claim.limit >= CLAIM_W'(1) && arb_qctx_claim.limit <= CLAIM_W'(FETCH_MAX_ENTRIES))
  else $error("claim limit out of range");

  a_grant_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !in_flight[INDEX_W'(win_gq)])
  else $error("granted a queue whose claim is still in flight");

  a_grant_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> (win_admin ? admin_slot_credit : io_slot_credit) != '0)
  else $error("granted without a free fetch slot of the class");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_slot_credit <= CREDIT_W'(IO_SLOTS) && admin_slot_credit <= CREDIT_W'(ADMIN_SLOTS))
  else $error("fetch credit above the slot count of its class");

  // Grant notes follow claims in order
  a_note_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> note_ready)
  else $error("more grants in flight than fetch slots");

  a_done_has_note :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_arb_claim_done_valid |-> note_valid)
  else $error("claim done without a grant");

  // Promises never exceed the free tags, counting an entry that finishes this cycle
  a_io_promised :
  assert property (@(posedge clk) disable iff (!rst_n) io_promised_now <= parse_all_io_free)
  else $error("more I/O tags promised than free");

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    a_admin_promised :
    assert property (@(posedge clk) disable iff (!rst_n)
        admin_promised_now[f] <= parse_all_admin_free[f])
    else $error("more admin tags promised than free");

    // A lowered limit can leave the count above it, so the limit is checked at the I/O grants.
    // The grant is picked from the first level of the cycle before, so in the first cycle of a
    // new limit it may still be made against the old one.
    logic [10:0] fn_limit_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_limit_q <= '0;
      end else begin
        fn_limit_q <= fn_limit[f];
      end
    end

    a_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant && win_fn == FN_W'(f) && win_gq != GQ_W'(f * QUEUES_PER_FUNC) |->
        fn_outstanding[f] < fn_limit[f]
        || (fn_limit[f] != fn_limit_q && fn_outstanding[f] < fn_limit_q))
    else $error("function %0d granted an I/O SQ at %0d outstanding, limit %0d", f,
                fn_outstanding[f], fn_limit[f]);

    // The count is cleared while the function is disabling, so only then may it go below zero.
    // The flag is registered, so it is checked against the state of the cycle before.
    a_outstanding_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        fn_underflow[f] |-> $past(ctrl_all_fn_state[f].disabling || ctrl_all_fn_state[f].resetting))
    else $error("function %0d outstanding count below zero", f);

    a_outstanding_entries :
    assert property (@(posedge clk) disable iff (!rst_n) fn_outstanding[f] >= 11'(fn_entries[f]))
    else $error("function %0d outstanding below its entries still to be parsed", f);
  end

  // A weighted claim never takes more than its class has left
  a_class_credit :
  assert property (@(posedge clk) disable iff (!rst_n) grant && win_weighted |->
      9'(win_limit) <= class_credit[win_fn[FN_INDEX_W-1:0]][win_class-2'd1])
  else $error("weighted claim above the class credit");

  // Keep the admin wait list whole
  // Its head is one of the listed SQs, and an SQ is listed only while the list has a head.
  a_admin_list_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(admin_head) && admin_waiting == |admin_head && (admin_head & ~admin_listed) == '0
      && (admin_waiting || admin_listed == '0))
  else $error("admin wait list state broken");

  // Grant admin SQs only from the head while the list holds one
  a_admin_list_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && win_admin && admin_waiting |-> admin_head[win_fn[FN_INDEX_W-1:0]])
  else $error("admin SQ of function %0d granted past the admin wait list", win_fn);

  // Hand out the admin slots in list order
  // While an SQ is listed, every other function's admin SQ is granted at most once, because
  // one granted behind it has to join again at the back.
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_admin_order
    logic [NUM_FUNCS-1:0] passed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed <= '0;
      end else if (!admin_listed[f]) begin
        passed <= '0;
      end else if (grant && win_admin) begin
        passed[win_fn[FN_INDEX_W-1:0]] <= 1'b1;
      end
    end

    a_admin_list_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        admin_listed[f] && grant && win_admin && win_fn != FN_W'(f)
        |-> !passed[win_fn[FN_INDEX_W-1:0]])
    else $error("admin SQ of function %0d granted twice while function %0d was listed", win_fn, f);
  end

  // Bound the wait of every ready I/O SQ
  // The count holds the grants to other SQs of the function in the same class since the SQ
  // became eligible. A grant in the first cycle of eligibility was picked before the SQ could
  // compete, so counting starts a cycle later.
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_wait_fn
    logic fn_ok;
    logic fn_wrr;

    assign fn_ok = ctrl_all_fn_state[f].ready && !ctrl_all_fn_state[f].quiesce
        && !ctrl_all_fn_state[f].disabling && !ctrl_all_fn_state[f].resetting;
    assign fn_wrr = regs_all_cc[f].ams == 3'd1;

    // The pick sees the function state a cycle late, so check the grant against the state of
    // its own cycle
    a_grant_fn_ok :
    assert property (@(posedge clk) disable iff (!rst_n) grant && win_fn == FN_W'(f) |-> fn_ok)
    else $error("function %0d granted while stopped", f);

    for (genvar q = 1; q <= IOQ_PER_FUNC; q++) begin : g_wait
      localparam int GQ = f * QUEUES_PER_FUNC + q;
      logic              eligible;
      logic              eligible_before;
      logic              rival;
      logic [WAIT_W-1:0] waited;

      assign eligible = qctx_arb_sq_ready[GQ] && !in_flight[GQ] && fn_ok;
      assign rival = grant && win_gq != GQ_W'(GQ) && win_gq > GQ_W'(f * QUEUES_PER_FUNC)
          && win_gq < GQ_W'((f + 1) * QUEUES_PER_FUNC)
          && (!fn_wrr || qctx_arb_sq_prio[INDEX_W'(win_gq)] == qctx_arb_sq_prio[GQ]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eligible_before <= 1'b0;
          waited          <= '0;
        end else begin
          eligible_before <= eligible;
          if (!eligible || (grant && win_gq == GQ_W'(GQ))) begin
            waited <= '0;
          end else if (eligible_before && rival && waited != '1) begin
            waited <= waited + 1'b1;
          end
        end
      end

      a_grant_wait :
      assert property (@(posedge clk) disable iff (!rst_n) waited <= WAIT_W'(WAIT_BOUND))
      else $error("SQ %0d passed over by %0d grants", GQ, waited);
    end
  end

  // Bound the wait of every admin SQ in grants to other functions
  // The checker keeps its own weights, admin slot count, admin claims in flight and promised
  // admin tags. The count of a wait runs from the first cycle the SQ can be granted on its own
  // (ready, no claim in flight, function ok and a tag no claim counts on) to its grant, whatever
  // the admin slots do. A wait that meets the admin class held downstream (every admin slot
  // taken after 64 cycles with a fetched admin entry the parser has no room for) is not checked.
  if (NUM_FUNCS > 1) begin : g_admin_bound
    localparam int HELD_CYCLES = 64;
    localparam int COUNT_W = 16;

    logic [NUM_FUNCS-1:0][7:0] weight;
    logic [COUNT_W-1:0] weight_sum;
    logic [$clog2(ADMIN_SLOTS+1)-1:0] slots_free;
    logic [$clog2(HELD_CYCLES+1)-1:0] held_run;
    logic class_held;
    logic done_admin;
    logic [FN_INDEX_W-1:0] done_fn;

    always_comb begin
      weight_sum = '0;
      for (int f = 0; f < NUM_FUNCS; f++) weight_sum = weight_sum + COUNT_W'(weight[f]) + 1'b1;
    end

    assign done_admin = qctx_arb_claim_done_valid
        && 32'(qctx_arb_claim_done.gq) % QUEUES_PER_FUNC == 0;
    assign done_fn = FN_INDEX_W'(32'(qctx_arb_claim_done.gq) / QUEUES_PER_FUNC);
    assign class_held = slots_free == '0 && held_run == ($bits(held_run))'(HELD_CYCLES);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight     <= '0;
        slots_free <= ($bits(slots_free))'(ADMIN_SLOTS);
        held_run   <= '0;
      end else begin
        for (int f = 0; f < NUM_FUNCS; f++) begin
          if (ctrl_all_fn_state[f].resetting) begin
            weight[f] <= '0;
          end else if (ctrl_all_cfg_wr_valid && ctrl_all_cfg_wr.target == CFG_FN_ARB
                       && ctrl_all_cfg_wr.fn == FN_W'(f)) begin
            weight[f] <= ctrl_all_cfg_wr.data[7:0];
          end
        end
        slots_free <= slots_free - ($bits(slots_free))'(grant && win_admin)
            + ($bits(slots_free))'(fetch_arb_slot_free[1]);
        if (!fetch_arb_admin_held) begin
          held_run <= '0;
        end else if (held_run != ($bits(held_run))'(HELD_CYCLES)) begin
          held_run <= held_run + 1'b1;
        end
      end
    end

    for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
      localparam int AQ = f * QUEUES_PER_FUNC;
      logic               fn_ok;
      logic               busy;
      logic [        7:0] promised;
      logic [        7:0] promised_now;
      logic               waiting;
      logic               exempt;
      logic [COUNT_W-1:0] passed;
      logic [COUNT_W-1:0] bound;

      assign fn_ok = ctrl_all_fn_state[f].ready && !ctrl_all_fn_state[f].quiesce
          && !ctrl_all_fn_state[f].disabling && !ctrl_all_fn_state[f].resetting;
      assign promised_now = promised - 8'(parse_arb_entry_done_valid
          && parse_arb_entry_done.admin && parse_arb_entry_done.fn == FN_W'(f));
      assign waiting = qctx_arb_sq_ready[AQ] && !busy && fn_ok
          && 8'(parse_all_admin_free[f]) > promised_now;
      assign bound = weight_sum - COUNT_W'(weight[f]) - 1'b1 + COUNT_W'(NUM_FUNCS - 1);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy     <= 1'b0;
          promised <= '0;
          passed   <= '0;
          exempt   <= 1'b0;
        end else begin
          if (grant && win_admin && win_fn == FN_W'(f)) begin
            busy <= 1'b1;
          end else if (done_admin && done_fn == FN_INDEX_W'(f)) begin
            busy <= 1'b0;
          end
          promised <= promised_now
              + ((grant && win_admin && win_fn == FN_W'(f)) ? 8'(win_limit) : '0)
              - ((done_admin && done_fn == FN_INDEX_W'(f))
                 ? 8'(qctx_arb_claim_done.limit - qctx_arb_claim_done.count) : '0);
          if (!waiting) begin
            passed <= '0;
            exempt <= 1'b0;
          end else begin
            if (grant && win_fn != FN_W'(f) && passed != '1) passed <= passed + 1'b1;
            if (class_held) exempt <= 1'b1;
          end
        end
      end

      a_admin_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) !exempt |-> passed <= bound)
      else $error("admin SQ of function %0d passed over by %0d grants, bound %0d", f, passed,
                  bound);
    end
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
