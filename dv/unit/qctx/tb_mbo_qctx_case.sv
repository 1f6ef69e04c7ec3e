// Queue context store test case

module tb_mbo_qctx_case
  import mbo_pkg::*;
#(
    parameter int    NUM_FUNCS    = 1,
    parameter int    IOQ_PER_FUNC = 128,
    parameter string NAME         = "pf",
    parameter int    OPS          = 20000,
    parameter int    QUEUE_0      = 1,
    parameter int    QUEUE_1      = 2,
    parameter int    QUEUE_2      = 77,
    parameter int    QUEUE_3      = 128,
    parameter int    SPARE_QUEUE  = 3
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned seed,
    output logic        done
);

  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1;
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC;
  localparam int LATENCY = 4;
  localparam int RING = 8;
  localparam int ERR_FIFO_DEPTH = 4;
  localparam int MAX_ENTRIES = 512;
  localparam int SQE_PER_PAGE = 4096 / SQE_BYTES;
  localparam int TEST_QUEUES = 4;
  localparam int SIZE_CHOICES = 7;

  // Client numbers
  localparam int C_CTRL = 0;
  localparam int C_COMMIT = 1;
  localparam int C_CLAIM = 2;
  localparam int C_RETIRE = 3;
  localparam int C_HEAD = 4;
  localparam int C_POST = 5;
  localparam int CLIENTS = 6;

  // Finish of a waiting delete, sent by the store itself
  localparam int C_FINISH = CLIENTS;

  // Coverage events
  localparam int V_SQ_OVERRUN = 0;
  localparam int V_SQ_DELETED = 1;
  localparam int V_CQ_OVERRUN = 2;
  localparam int V_CQ_DELETED = 3;
  localparam int V_EXISTS = 4;
  localparam int V_ABSENT = 5;
  localparam int V_CQ_ABSENT = 6;
  localparam int V_LATE_DELETE = 7;
  localparam int V_FULL = 8;
  localparam int V_DROP = 9;
  localparam int V_PAGE_SPLIT = 10;
  localparam int V_RING_SPLIT = 11;
  localparam int V_PHASE_FLIP = 12;
  localparam int V_BYPASS_3 = 13;
  localparam int V_BYPASS_4 = 14;
  localparam int V_BYPASS_5 = 15;
  localparam int V_FAILED = 16;
  localparam int V_FINISH = 17;
  localparam int V_CREATE_CHECK = 18;
  localparam int V_STALE_CREATE = 19;
  localparam int EVENTS = 20;

  typedef struct {
    bit              valid;
    bit              failed;
    bit              deleting;
    longint unsigned base;
    int              size_m1;
    int              tail;
    int              fetch;
    int              head;
    int              cq_gq;
    int              prio;
  } sq_model_t;

  typedef struct {
    bit              valid;
    longint unsigned base;
    int              size_m1;
    int              tail;
    int              head;
    bit              phase;
    int              vector;
    bit              ien;
  } cq_model_t;

  // Expected port activity of one cycle
  typedef struct {
    bit              claim;
    bit              claim_fields;
    mbo_claim_done_t claim_done;
    mbo_claim_t      fetch_claim;
    bit              head;
    bit              head_fields;
    mbo_head_rsp_t   head_rsp;
    bit              post;
    bit              post_fields;
    mbo_post_rsp_t   post_rsp;
    bit              cq_head;
    int              cq_head_gq;
    bit              cq_deleted;
    int              cq_deleted_gq;
    bit              op_done;
    int              status;
    bit              qinfo;
    mbo_qinfo_t      qinfo_data;
    bit              flags;
    int              flags_gq;
    bit              flag_valid;
    bit              flag_deleting;
    bit              flag_ready;
    int              flag_prio;
    bit              err;
    mbo_err_rec_t    err_record;
  } expect_t;

  // One client request
  typedef struct {
    mbo_qop_t       qop;
    mbo_db_commit_t commit;
    mbo_claim_req_t claim;
    int             gq;
    int             count;
    bit             failed;
    bit             from_front;
    longint         not_before;
    int             id;
  } request_t;

  typedef struct {
    int gq;
    int count;
    int index;
    int life;
    bit visible;
  } claim_note_t;

  // Queue context store under test
  `include "dv/unit/common/tb_mbo_qctx_cpl_wires.svh"
  `include "dv/unit/common/tb_mbo_qctx_dut.svh"

  // Reference state
  sq_model_t       sq               [  NUM_QUEUES];
  cq_model_t       cq               [  NUM_QUEUES];
  int              cq_gen           [  NUM_QUEUES];
  bit              published        [  NUM_QUEUES] [MAX_ENTRIES];
  bit              vis_valid        [  NUM_QUEUES];
  bit              vis_deleting     [  NUM_QUEUES];
  bit              vis_ready        [  NUM_QUEUES];
  int              vis_prio         [  NUM_QUEUES];
  expect_t         expect_ring      [        RING];
  expect_t         err_ring         [        RING];
  mbo_err_rec_t    err_model        [           $];
  int              drops;
  bit              drop_pulse_due;
  int              drop_pulses;
  int              cq_delete_pulses;
  claim_note_t     claims           [           $];

  // Entries on their way to the parser check and the delete that waits for them
  // Only entries of an SQ's present life count for its delete. Those of earlier lives, left by
  // the deletes of a disable, are kept apart.
  int              flight           [  NUM_QUEUES];
  int              flight_prev      [  NUM_QUEUES];
  int              flight_stale     [  NUM_QUEUES];
  int              life             [  NUM_QUEUES];
  int              check_queue      [           $];
  int              check_life       [           $];
  int              checked_life;
  int              disable_toggles;
  bit              checks_hold;
  bit              checks_steady;
  longint          last_check_cycle;
  bit              pend_on;
  int              pend_gq;
  longint          pend_from;
  longint          pend_until;
  bit              finish_sent;
  bit              finish_now;

  // Stimulus state
  request_t        script           [     CLIENTS] [          $];
  bit              busy             [     CLIENTS];
  request_t        current          [     CLIENTS];
  bit              ctrl_waiting;
  bit              random_on;
  int              err_mode;
  longint          cycle;
  longint          accepted;
  longint          accept_cycle     [int];
  int              next_id;
  int              events           [      EVENTS];
  int              kind_count       [     CLIENTS];
  int              test_queue       [ TEST_QUEUES];
  int              size_choice      [SIZE_CHOICES];
  longint unsigned base_choice      [           4];
  mbo_claim_done_t last_claim;
  mbo_post_rsp_t   last_post;

  // Report a failure and stop
  task automatic fail(input string message);
    $display("FAIL tb_mbo_qctx: %s cycle %0d: %s", NAME, cycle, message);
    $fatal(1, "tb_mbo_qctx %s failed", NAME);
  endtask

  function automatic int modulo(input int value, input int size);
    return ((value % size) + size) % size;
  endfunction

  function automatic int min_of(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int queue_fn(input int gq);
    return gq / QUEUES_PER_FUNC;
  endfunction

  // A delete may finish once its entries are checked or its function disables
  function automatic bit entries_done(input int gq);
    return flight[gq] == 0 || qctx_fn_state[queue_fn(gq)].disabling;
  endfunction

  function automatic int random_below(input int limit);
    return int'($urandom % limit);
  endfunction

  // Claimed entries not yet checked, which the fetcher's slots bound in the block
  function automatic int entries_in_flight();
    int total;
    total = 0;
    foreach (flight[q]) total += flight[q] + flight_stale[q];
    return total;
  endfunction

  function automatic int random_queue();
    if (random_below(10) == 0) return SPARE_QUEUE;
    return test_queue[random_below(TEST_QUEUES)];
  endfunction

  function automatic mbo_err_rec_t record(input int code, input int gq, input int info);
    mbo_err_rec_t r;
    r.code      = 8'(code);
    r.fn        = FN_W'(queue_fn(gq));
    r.qid       = QID_W'(gq % QUEUES_PER_FUNC);
    r.tag       = '0;
    r.info      = 32'(info);
    r.tag_valid = 1'b0;
    return r;
  endfunction

  // Apply one SQ operation in accept order
  task automatic apply_sq(input int client, input request_t request, inout expect_t e,
                          inout expect_t err);
    int gq;
    int size;
    gq   = request.gq;
    size = sq[gq].size_m1 + 1;
    case (client)
      C_CTRL: begin
        if (request.qop.op == QOP_CREATE_SQ) begin
          e.op_done = 1;
          if (sq[gq].valid) begin
            e.status = int'(FWS_QUEUE_EXISTS);
            events[V_EXISTS]++;
          end else if (!cq[request.qop.cq_gq].valid) begin
            e.status = int'(FWS_CQ_ABSENT);
            events[V_CQ_ABSENT]++;
          end else begin
            e.status = int'(FWS_OK);
            sq[gq] = '{
                valid: 1,
                failed: 0,
                deleting: 0,
                base: request.qop.base,
                size_m1: int'(request.qop.size_m1),
                tail: 0,
                fetch: 0,
                head: 0,
                cq_gq: int'(request.qop.cq_gq),
                prio: int'(request.qop.prio)
            };
            for (int i = 0; i < MAX_ENTRIES; i++) published[gq][i] = 0;
            if (flight[gq] + flight_stale[gq] != 0) events[V_STALE_CREATE]++;
            flight_stale[gq] += flight[gq];
            flight[gq] = 0;
            life[gq]++;
            e.qinfo = 1;
            e.qinfo_data = '{
                is_cq: 1'b0,
                gq: GQ_W'(gq),
                exists: 1'b1,
                size_m1: request.qop.size_m1
            };
          end
        end else begin
          if (!sq[gq].valid) begin
            e.op_done = 1;
            e.status  = int'(FWS_QUEUE_ABSENT);
            events[V_ABSENT]++;
          end else begin
            sq[gq].deleting = 1;
            e.qinfo = 1;
            e.qinfo_data = '{is_cq: 1'b0, gq: GQ_W'(gq), exists: 1'b0, size_m1: '0};
            if (sq[gq].fetch == sq[gq].head && entries_done(gq)) begin
              sq[gq].valid    = 0;
              sq[gq].deleting = 0;
              e.op_done = 1;
              e.status  = int'(FWS_OK);
            end else begin
              pend_on    = 1;
              pend_gq    = gq;
              pend_from  = cycle + 4;
              pend_until = 64'sh7FFF_FFFF_FFFF_FFFF;
            end
          end
        end
      end

      C_COMMIT: begin
        int used;
        int added;
        int value;
        value = int'(request.commit.value);
        if (!sq[gq].valid || sq[gq].deleting) begin
          err.err = 1;
          err.err_record = record(int'(ERR_DB_DELETED), gq, value);
          events[V_SQ_DELETED]++;
        end else begin
          used  = modulo(sq[gq].tail - sq[gq].head, size);
          added = modulo(value - sq[gq].tail, size);
          if (value > sq[gq].size_m1 || added > size - 1 - used) begin
            err.err = 1;
            err.err_record = record(int'(ERR_DB_SQ_OVERRUN), gq, value);
            events[V_SQ_OVERRUN]++;
          end else begin
            for (int k = 0; k < added; k++) published[gq][modulo(sq[gq].tail+k, size)] = 1;
            sq[gq].tail = value;
          end
        end
      end

      C_CLAIM: begin
        int count;
        int limit;
        limit = int'(request.claim.limit);
        count = 0;
        if (sq[gq].valid && !sq[gq].deleting && !sq[gq].failed) begin
          count = min_of(limit, modulo(sq[gq].tail - sq[gq].fetch, size));
          count = min_of(count, size - sq[gq].fetch);
          count = min_of(count, SQE_PER_PAGE - sq[gq].fetch % SQE_PER_PAGE);
          if (count < limit && count == SQE_PER_PAGE - sq[gq].fetch % SQE_PER_PAGE
              && count < modulo(
                  sq[gq].tail - sq[gq].fetch, size
              ))
            events[V_PAGE_SPLIT]++;
          if (count < limit && count == size - sq[gq].fetch && count < modulo(
                  sq[gq].tail - sq[gq].fetch, size
              ))
            events[V_RING_SPLIT]++;
        end
        e.claim = 1;
        e.claim_fields = sq[gq].valid;
        e.claim_done = '{gq: GQ_W'(gq), limit: CLAIM_W'(limit), count: CLAIM_W'(count)};
        e.fetch_claim.gq = GQ_W'(gq);
        e.fetch_claim.fn = FN_W'(queue_fn(gq));
        e.fetch_claim.qid = QID_W'(gq % QUEUES_PER_FUNC);
        e.fetch_claim.addr = sq[gq].base + 64'(sq[gq].fetch) * SQE_BYTES;
        e.fetch_claim.index = QPTR_W'(sq[gq].fetch);
        e.fetch_claim.count = CLAIM_W'(count);
        if (count > 0) begin
          flight[gq] += count;
          claims.push_back('{gq: gq, count: count, index: sq[gq].fetch, life: life[gq],
                           visible: 0});
          sq[gq].fetch = modulo(sq[gq].fetch + count, size);
        end
      end

      C_RETIRE: begin
        if (sq[gq].valid) begin
          int outstanding;
          outstanding = modulo(sq[gq].fetch - sq[gq].head, size);
          if (request.count > outstanding) begin
            fail($sformatf("retire of %0d passes the fetch pointer of SQ %0d", request.count, gq));
          end
          sq[gq].head = modulo(sq[gq].head + request.count, size);
          if (request.failed) begin
            sq[gq].failed = 1;
            events[V_FAILED]++;
          end
          if (sq[gq].deleting && sq[gq].head == sq[gq].fetch && entries_done(gq)) begin
            sq[gq].valid    = 0;
            sq[gq].deleting = 0;
            e.op_done = 1;
            e.status  = int'(FWS_OK);
            events[V_LATE_DELETE]++;
            pend_until = cycle + 4;
          end
        end
      end

      C_FINISH: begin
        if (sq[gq].valid && sq[gq].deleting && sq[gq].head == sq[gq].fetch && entries_done(gq))
        begin
          sq[gq].valid    = 0;
          sq[gq].deleting = 0;
          e.op_done = 1;
          e.status  = int'(FWS_OK);
          events[V_FINISH]++;
          pend_until = cycle + 4;
        end
      end

      default: begin
        e.head = 1;
        e.head_fields = sq[gq].valid;
        e.head_rsp = '{
            valid: sq[gq].valid,
            head: QPTR_W'(sq[gq].head),
            cq_gq: GQ_W'(sq[gq].cq_gq)
        };
      end
    endcase

    // Queue flops after the operation
    e.flags = 1;
    e.flags_gq = gq;
    e.flag_valid = sq[gq].valid;
    e.flag_deleting = sq[gq].deleting;
    e.flag_ready    = sq[gq].valid && !sq[gq].failed && !sq[gq].deleting
        && sq[gq].fetch != sq[gq].tail;
    e.flag_prio = sq[gq].prio;
  endtask

  // Apply one CQ operation in accept order
  task automatic apply_cq(input int client, input request_t request, inout expect_t e,
                          inout expect_t err);
    int gq;
    int size;
    gq   = request.gq;
    size = cq[gq].size_m1 + 1;
    case (client)
      C_CTRL: begin
        e.op_done = 1;
        if (request.qop.op == QOP_CREATE_CQ) begin
          if (cq[gq].valid) begin
            e.status = int'(FWS_QUEUE_EXISTS);
            events[V_EXISTS]++;
          end else begin
            e.status = int'(FWS_OK);
            cq_gen[gq] = (cq_gen[gq] + 1) % (1 << CQ_GEN_W);
            cq[gq] = '{
                valid: 1,
                base: request.qop.base,
                size_m1: int'(request.qop.size_m1),
                tail: 0,
                head: 0,
                phase: 1,
                vector: int'(request.qop.vector),
                ien: request.qop.ien
            };
            e.qinfo = 1;
            e.qinfo_data = '{
                is_cq: 1'b1,
                gq: GQ_W'(gq),
                exists: 1'b1,
                size_m1: request.qop.size_m1
            };
          end
        end else begin
          if (!cq[gq].valid) begin
            e.status = int'(FWS_QUEUE_ABSENT);
            events[V_ABSENT]++;
          end else begin
            e.status = int'(FWS_OK);
            cq[gq].valid = 0;
            e.cq_deleted = 1;
            e.cq_deleted_gq = gq;
            e.qinfo = 1;
            e.qinfo_data = '{is_cq: 1'b1, gq: GQ_W'(gq), exists: 1'b0, size_m1: '0};
          end
        end
      end

      C_COMMIT: begin
        int value;
        value = int'(request.commit.value);
        if (!cq[gq].valid) begin
          err.err = 1;
          err.err_record = record(int'(ERR_DB_DELETED), gq, value | (1 << 31));
          events[V_CQ_DELETED]++;
        end else if (value > cq[gq].size_m1 || modulo(
                value - cq[gq].head, size
            ) > modulo(
                cq[gq].tail - cq[gq].head, size
            )) begin
          err.err = 1;
          err.err_record = record(int'(ERR_DB_CQ_OVERRUN), gq, value | (1 << 31));
          events[V_CQ_OVERRUN]++;
        end else begin
          cq[gq].head = value;
          e.cq_head = 1;
          e.cq_head_gq = gq;
        end
      end

      default: begin
        e.post = 1;
        e.post_fields = 0;
        e.post_rsp = '0;
        // A post carries the generation of the CQ it was bound to
        e.post_rsp.valid = cq[gq].valid && cq_gen[gq] == int'(cpl_qctx_post_gen);
        if (e.post_rsp.valid) begin
          if (modulo(cq[gq].tail + 1, size) == cq[gq].head) begin
            e.post_rsp.full = 1'b1;
            events[V_FULL]++;
          end else begin
            e.post_fields = 1;
            e.post_rsp.addr = cq[gq].base + 64'(cq[gq].tail) * CQE_BYTES;
            e.post_rsp.phase = cq[gq].phase;
            e.post_rsp.vector = VEC_W'(cq[gq].vector);
            e.post_rsp.ien = cq[gq].ien;
            cq[gq].tail = modulo(cq[gq].tail + 1, size);
            if (cq[gq].tail == 0) begin
              cq[gq].phase = !cq[gq].phase;
              events[V_PHASE_FLIP]++;
            end
          end
        end
      end
    endcase
  endtask

  // Compare the ports of this cycle with the expected activity
  task automatic check_outputs(input expect_t e);
    if (qctx_arb_claim_done_valid !== e.claim || qctx_fetch_claim_valid !== e.claim) begin
      fail($sformatf(
           "claim result valid %0b/%0b, expected %0b",
           qctx_arb_claim_done_valid,
           qctx_fetch_claim_valid,
           e.claim
           ));
    end
    if (e.claim) begin
      if (qctx_arb_claim_done !== e.claim_done) begin
        fail($sformatf("claim done %p, expected %p", qctx_arb_claim_done, e.claim_done));
      end
      if (qctx_fetch_claim.gq !== e.fetch_claim.gq || qctx_fetch_claim.fn !== e.fetch_claim.fn
          || qctx_fetch_claim.qid !== e.fetch_claim.qid
          || qctx_fetch_claim.count !== e.fetch_claim.count) begin
        fail($sformatf("fetch claim %p, expected %p", qctx_fetch_claim, e.fetch_claim));
      end
      if (e.claim_fields && (qctx_fetch_claim.addr !== e.fetch_claim.addr
                             || qctx_fetch_claim.index !== e.fetch_claim.index)) begin
        fail($sformatf(
             "fetch claim address %h index %0d, expected %h index %0d",
             qctx_fetch_claim.addr,
             qctx_fetch_claim.index,
             e.fetch_claim.addr,
             e.fetch_claim.index
             ));
      end
      last_claim = qctx_arb_claim_done;
    end

    if (qctx_cpl_head_rsp_valid !== e.head) begin
      fail($sformatf("head response valid %0b, expected %0b", qctx_cpl_head_rsp_valid, e.head));
    end
    if (e.head && (qctx_cpl_head_rsp.valid !== e.head_rsp.valid
                   || (e.head_fields && qctx_cpl_head_rsp !== e.head_rsp))) begin
      fail($sformatf("head response %p, expected %p", qctx_cpl_head_rsp, e.head_rsp));
    end

    if (qctx_cpl_post_rsp_valid !== e.post) begin
      fail($sformatf("post response valid %0b, expected %0b", qctx_cpl_post_rsp_valid, e.post));
    end
    if (e.post) begin
      if (qctx_cpl_post_rsp.valid !== e.post_rsp.valid
          || (e.post_rsp.valid && qctx_cpl_post_rsp.full !== e.post_rsp.full)
          || (e.post_fields && qctx_cpl_post_rsp !== e.post_rsp)) begin
        fail($sformatf("post response %p, expected %p", qctx_cpl_post_rsp, e.post_rsp));
      end
      last_post = qctx_cpl_post_rsp;
    end

    if (qctx_cpl_cq_head_valid !== e.cq_head
        || (e.cq_head && qctx_cpl_cq_head_gq !== GQ_W'(e.cq_head_gq))) begin
      fail($sformatf(
           "CQ head pulse %0b gq %0d, expected %0b gq %0d",
           qctx_cpl_cq_head_valid,
           qctx_cpl_cq_head_gq,
           e.cq_head,
           e.cq_head_gq
           ));
    end

    if (qctx_cpl_cq_deleted_valid !== e.cq_deleted
        || (e.cq_deleted && qctx_cpl_cq_deleted_gq !== GQ_W'(e.cq_deleted_gq))) begin
      fail($sformatf(
           "CQ deleted pulse %0b gq %0d, expected %0b gq %0d",
           qctx_cpl_cq_deleted_valid,
           qctx_cpl_cq_deleted_gq,
           e.cq_deleted,
           e.cq_deleted_gq
           ));
    end

    if (qctx_ctrl_op_done_valid !== e.op_done
        || (e.op_done && qctx_ctrl_op_status !== 4'(e.status))) begin
      fail($sformatf(
           "op done %0b status %0d, expected %0b status %0d",
           qctx_ctrl_op_done_valid,
           qctx_ctrl_op_status,
           e.op_done,
           e.status
           ));
    end
    if (e.op_done) begin
      ctrl_waiting = 0;
    end

    if (qctx_regs_qinfo_valid !== e.qinfo) begin
      fail($sformatf("qinfo valid %0b, expected %0b", qctx_regs_qinfo_valid, e.qinfo));
    end
    if (e.qinfo && (qctx_regs_qinfo.is_cq !== e.qinfo_data.is_cq
                    || qctx_regs_qinfo.gq !== e.qinfo_data.gq
                    || qctx_regs_qinfo.exists !== e.qinfo_data.exists
                    || (e.qinfo_data.exists
                        && qctx_regs_qinfo.size_m1 !== e.qinfo_data.size_m1))) begin
      fail($sformatf("qinfo %p, expected %p", qctx_regs_qinfo, e.qinfo_data));
    end
  endtask

  // Mark a visible claim and check every entry was published and not yet claimed
  task automatic observe_claim(input expect_t e);
    int gq;
    int size;
    if (!e.claim || e.claim_done.count == 0) return;
    gq   = int'(e.claim_done.gq);
    size = sq[gq].size_m1 + 1;
    foreach (claims[i]) begin
      if (!claims[i].visible) begin
        if (claims[i].gq != gq || claims[i].count != int'(e.claim_done.count)) begin
          fail("claim results out of accept order");
        end
        claims[i].visible = 1;
        for (int k = 0; k < claims[i].count; k++) begin
          check_queue.push_back(gq);
          check_life.push_back(claims[i].life);
        end
        for (int k = 0; k < claims[i].count; k++) begin
          int entry;
          entry = modulo(claims[i].index + k, size);
          if (!published[gq][entry]) begin
            fail($sformatf("SQ %0d entry %0d claimed twice or before its tail commit", gq, entry));
          end
          published[gq][entry] = 0;
        end
        break;
      end
    end
  endtask

  // Compare the queue flops with the model delayed by the pipeline
  task automatic check_flags();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (qctx_parse_sq_valid[q] !== vis_valid[q] || qctx_parse_sq_deleting[q] !== vis_deleting[q]
          || qctx_arb_sq_ready[q] !== vis_ready[q]
          || (vis_valid[q] && qctx_arb_sq_prio[q] !== 2'(vis_prio[q]))) begin
        fail($sformatf(
             "SQ %0d flops valid %0b deleting %0b ready %0b prio %0d, expected %0b %0b %0b %0d",
             q,
             qctx_parse_sq_valid[q],
             qctx_parse_sq_deleting[q],
             qctx_arb_sq_ready[q],
             qctx_arb_sq_prio[q],
             vis_valid[q],
             vis_deleting[q],
             vis_ready[q],
             vis_prio[q]
             ));
      end
    end
  endtask

  // Record FIFO of depth four with drop on full
  task automatic step_err_fifo(input expect_t err);
    int held;
    held = err_model.size();
    if (qctx_err_drop !== drop_pulse_due) begin
      fail($sformatf("drop pulse %0b, expected %0b", qctx_err_drop, drop_pulse_due));
    end
    if (qctx_err_drop) drop_pulses++;
    drop_pulse_due = 1'b0;
    if (qctx_err_valid !== (held > 0)) begin
      fail($sformatf("record valid %0b with %0d records expected", qctx_err_valid, held));
    end
    if (qctx_err_valid && err_qctx_ready) begin
      if (qctx_err_record !== err_model[0]) begin
        fail($sformatf("record %p, expected %p", qctx_err_record, err_model[0]));
      end
      void'(err_model.pop_front());
    end
    if (err.err) begin
      if (held < ERR_FIFO_DEPTH) begin
        err_model.push_back(err.err_record);
      end else begin
        drops++;
        drop_pulse_due = 1'b1;
        events[V_DROP]++;
      end
    end
  endtask

  // Expected readiness from the client priorities
  task automatic check_ready();
    bit ctrl_sq;
    bit ctrl_cq;
    bit commit_sq;
    bit commit_cq;
    bit go;
    bit sq_hold;
    go = ctrl_qctx_op_valid && qctx_ctrl_op_ready;
    if (u_qctx.sq_finish_valid !== finish_now) begin
      fail($sformatf("SQ finish %0b, expected %0b", u_qctx.sq_finish_valid, finish_now));
    end
    if (qctx_ctrl_op_ready !== !(ctrl_waiting || finish_now)) begin
      fail("controller ready while an op is outstanding");
    end
    ctrl_sq   = go && (ctrl_qctx_op.op == QOP_CREATE_SQ || ctrl_qctx_op.op == QOP_DELETE_SQ);
    sq_hold   = ctrl_sq || finish_now;
    ctrl_cq   = go && !ctrl_sq;
    commit_sq = regs_qctx_commit_valid && !regs_qctx_commit.is_cq;
    commit_cq = regs_qctx_commit_valid && regs_qctx_commit.is_cq;
    if (fetch_qctx_retire_valid && qctx_fetch_retire_ready !== !sq_hold) begin
      fail("retire priority");
    end
    if (regs_qctx_commit_valid && qctx_regs_commit_ready !== (regs_qctx_commit.is_cq ? !ctrl_cq
        : !(sq_hold || fetch_qctx_retire_valid))) begin
      fail("commit priority");
    end
    if (cpl_qctx_head_valid && qctx_cpl_head_ready !== !(sq_hold || fetch_qctx_retire_valid
        || commit_sq)) begin
      fail("head read priority");
    end
    if (arb_qctx_claim_valid && qctx_arb_claim_ready !== !(sq_hold || fetch_qctx_retire_valid
        || commit_sq || cpl_qctx_head_valid)) begin
      fail("claim priority");
    end
    if (cpl_qctx_post_valid && qctx_cpl_post_ready !== !(ctrl_cq || commit_cq)) begin
      fail("post priority");
    end
  endtask

  int     last_sq_accept [NUM_QUEUES];
  int     last_cq_accept [NUM_QUEUES];
  longint quiet_after;
  bit     auto_retire;
  bit     taken          [   CLIENTS];
  int     cq_head_pulses;
  longint op_done_cycle;

  // Count how close two operations on one queue came
  task automatic note_bypass(input bit is_cq, input int gq);
    int distance;
    distance = int'(cycle) - (is_cq ? last_cq_accept[gq] : last_sq_accept[gq]);
    if (distance >= 1 && distance <= 3) events[V_BYPASS_3+distance-1]++;
    if (is_cq) last_cq_accept[gq] = int'(cycle);
    else last_sq_accept[gq] = int'(cycle);
  endtask

  // Apply this cycle's accepted operations to the model
  task automatic take_accepts();
    expect_t e;
    expect_t err;
    int      slot;
    int      err_slot;
    int      sq_ops;
    int      cq_ops;
    bit      pend_now;
    bit      done_now;
    bit      clear_now;
    bit      finish_next;
    slot            = int'((cycle + longint'(LATENCY)) % longint'(RING));
    err_slot        = int'((cycle + longint'(LATENCY) - 1) % longint'(RING));
    e               = expect_ring[slot];
    err             = err_ring[err_slot];
    sq_ops          = 0;
    cq_ops          = 0;
    taken[C_CTRL]   = ctrl_qctx_op_valid && qctx_ctrl_op_ready;
    taken[C_COMMIT] = regs_qctx_commit_valid && qctx_regs_commit_ready;
    taken[C_CLAIM]  = arb_qctx_claim_valid && qctx_arb_claim_ready;
    taken[C_RETIRE] = fetch_qctx_retire_valid && qctx_fetch_retire_ready;
    taken[C_HEAD]   = cpl_qctx_head_valid && qctx_cpl_head_ready;
    taken[C_POST]   = cpl_qctx_post_valid && qctx_cpl_post_ready;

    // The waiting delete's state as the store sees it in this cycle
    // Its entry counts trail the checked pulses by two cycles.
    pend_now  = pend_on && cycle >= pend_from && cycle < pend_until;
    done_now  = pend_on && cycle == pend_until - 1;
    clear_now = flight_prev[pend_gq] == 0 || qctx_fn_state[queue_fn(pend_gq)].disabling;
    flight_prev = flight;

    // A finish takes the SQ pipeline ahead of every client
    if (finish_now) begin
      request_t r;
      r = blank();
      r.gq = pend_gq;
      accepted++;
      quiet_after = cycle + longint'(LATENCY) + 1;
      sq_ops++;
      apply_sq(C_FINISH, r, e, err);
    end

    for (int c = 0; c < CLIENTS; c++) begin
      bit is_cq;
      if (!taken[c]) continue;
      kind_count[c]++;
      accepted++;
      accept_cycle[current[c].id] = cycle;
      quiet_after = cycle + longint'(LATENCY) + 1;
      case (c)
        C_CTRL:   is_cq = current[c].qop.op == QOP_CREATE_CQ || current[c].qop.op == QOP_DELETE_CQ;
        C_COMMIT: is_cq = current[c].commit.is_cq;
        C_POST:   is_cq = 1;
        default:  is_cq = 0;
      endcase
      if (c == C_CTRL) ctrl_waiting = 1;
      note_bypass(is_cq, current[c].gq);
      if (is_cq) begin
        cq_ops++;
        apply_cq(c, current[c], e, err);
      end else begin
        sq_ops++;
        apply_sq(c, current[c], e, err);
      end
    end
    if (sq_ops > 1 || cq_ops > 1) fail("more than one operation accepted by one pipeline");
    expect_ring[slot]  = e;
    err_ring[err_slot] = err;

    // Count the checked entries after this cycle's operations, which sampled the counts before
    if (parse_qctx_checked_valid) begin
      int gq;
      gq = int'(parse_qctx_checked_gq);
      if (checked_life == life[gq]) begin
        if (flight[gq] == 0) fail("checked entry of an SQ with none claimed");
        flight[gq]--;
      end else begin
        if (flight_stale[gq] == 0) fail("checked entry of an earlier life of an SQ with none left");
        flight_stale[gq]--;
      end
      last_check_cycle = cycle;
    end

    // Note a create that meets a check of its own SQ in the count
    if (u_qctx.u_sq.u_flight.create_valid && u_qctx.u_sq.u_flight.checked_valid_q
        && u_qctx.u_sq.u_flight.create_index == u_qctx.u_sq.u_flight.checked_index_q) begin
      events[V_CREATE_CHECK]++;
    end

    // Send a finish once the waiting delete's entries are checked
    finish_next = pend_now && !finish_sent && !finish_now && !done_now && clear_now;
    finish_sent = done_now ? 0 : (finish_sent || finish_now);
    finish_now  = finish_next;
  endtask

  // Random requests
  function automatic request_t blank();
    request_t r;
    r.qop        = '0;
    r.commit     = '0;
    r.claim      = '0;
    r.gq         = 0;
    r.count      = 0;
    r.failed     = 0;
    r.from_front = 0;
    r.not_before = 0;
    r.id         = next_id;
    next_id++;
    return r;
  endfunction

  function automatic mbo_qop_t create_op(input bit is_cq, input int gq);
    mbo_qop_t op;
    op         = '0;
    op.op      = is_cq ? QOP_CREATE_CQ : QOP_CREATE_SQ;
    op.gq      = GQ_W'(gq);
    op.fn      = FN_W'(queue_fn(gq));
    op.base    = base_choice[random_below(4)];
    op.size_m1 = QPTR_W'(size_choice[random_below(SIZE_CHOICES)] - 1);
    op.cq_gq   = GQ_W'(test_queue[random_below(TEST_QUEUES)]);
    op.vector  = VEC_W'(random_below(NUM_QUEUES));
    op.ien     = 1'($urandom);
    op.prio    = 2'($urandom);
    return op;
  endfunction

  function automatic bit make_random(input int c, output request_t r);
    r = blank();
    case (c)
      C_CTRL: begin
        bit is_cq;
        bit exists;
        if (ctrl_waiting || random_below(1000) >= 5) return 0;
        r.gq   = test_queue[random_below(TEST_QUEUES)];
        is_cq  = 1'($urandom);
        exists = is_cq ? cq[r.gq].valid : sq[r.gq].valid;
        r.qop  = create_op(is_cq, r.gq);
        if (exists ? random_below(2) != 0 : random_below(8) == 0) begin
          r.qop.op = is_cq ? QOP_DELETE_CQ : QOP_DELETE_SQ;
        end
      end
      C_COMMIT: begin
        int size;
        int value;
        if (random_below(100) >= 30) return 0;
        r.gq = random_queue();
        r.commit.is_cq = 1'($urandom);
        r.commit.gq = GQ_W'(r.gq);
        if (r.commit.is_cq) begin
          size = cq[r.gq].size_m1 + 1;
          if (!cq[r.gq].valid) value = random_below(4);
          else if (random_below(10) < 7)
            value = modulo(
                cq[r.gq].head + random_below(modulo(cq[r.gq].tail - cq[r.gq].head, size) + 1), size
            );
          else value = random_below(size);
        end else begin
          size = sq[r.gq].size_m1 + 1;
          if (!sq[r.gq].valid) value = random_below(4);
          else if (random_below(20) < 14)
            value = modulo(
                sq[r.gq].tail + random_below(
                    size - modulo(sq[r.gq].tail - sq[r.gq].head, size)
                ),
                size
            );
          else if (random_below(20) < 19) value = random_below(size);
          else value = size + random_below(4);
        end
        r.commit.value = QPTR_W'(value);
      end
      C_CLAIM: begin
        if (random_below(100) >= 40) return 0;
        if (entries_in_flight() + FETCH_MAX_ENTRIES > FETCH_SLOTS * FETCH_MAX_ENTRIES) return 0;
        r.gq = random_queue();
        r.claim.gq = GQ_W'(r.gq);
        r.claim.limit = CLAIM_W'(1 + random_below(FETCH_MAX_ENTRIES));
      end
      C_RETIRE: begin
        if (random_below(2) != 0) return 0;
        r.from_front = 1;
        r.failed = random_below(300) == 0;
      end
      C_HEAD: begin
        if (random_below(100) >= 20) return 0;
        r.gq = random_queue();
      end
      default: begin
        if (random_below(100) >= 25) return 0;
        r.gq = random_queue();
      end
    endcase
    return 1;
  endfunction

  // Retires take the oldest claim whose result was seen, as the fetcher does
  function automatic bit resolve_retire(inout request_t r);
    if (!r.from_front) return 1;
    if (claims.size() == 0 || !claims[0].visible) return 0;
    r.gq    = claims[0].gq;
    r.count = claims[0].count;
    void'(claims.pop_front());
    return 1;
  endfunction

  // Choose the requests of the next cycle
  task automatic drive();
    for (int c = 0; c < CLIENTS; c++) begin
      request_t r;
      if (taken[c]) busy[c] = 0;
      if (busy[c]) continue;
      if (script[c].size() > 0) begin
        if (script[c][0].not_before <= cycle + 1) begin
          r = script[c][0];
          if (resolve_retire(r)) begin
            void'(script[c].pop_front());
            current[c] = r;
            busy[c] = 1;
          end
        end
      end else if (random_on || (c == C_RETIRE && auto_retire)) begin
        if (make_random(c, r) && resolve_retire(r)) begin
          current[c] = r;
          busy[c] = 1;
        end
      end
    end

    ctrl_qctx_op_valid <= busy[C_CTRL];
    ctrl_qctx_op <= current[C_CTRL].qop;
    regs_qctx_commit_valid <= busy[C_COMMIT];
    regs_qctx_commit <= current[C_COMMIT].commit;
    arb_qctx_claim_valid <= busy[C_CLAIM];
    arb_qctx_claim <= current[C_CLAIM].claim;
    fetch_qctx_retire_valid <= busy[C_RETIRE];
    fetch_qctx_retire <= '{
        gq: GQ_W'(current[C_RETIRE].gq),
        count: CLAIM_W'(current[C_RETIRE].count),
        failed: current[C_RETIRE].failed
    };
    cpl_qctx_head_valid <= busy[C_HEAD];
    cpl_qctx_head_gq <= GQ_W'(current[C_HEAD].gq);
    cpl_qctx_post_valid <= busy[C_POST];
    cpl_qctx_post_gq <= GQ_W'(current[C_POST].gq);
    cpl_qctx_post_gen <= CQ_GEN_W'(cq_gen[current[C_POST].gq]);

    // Entries reach the parser check in claim order
    parse_qctx_checked_valid <= 1'b0;
    if (!checks_hold && check_queue.size() > 0 && (checks_steady || random_below(2) == 0)) begin
      parse_qctx_checked_valid <= 1'b1;
      parse_qctx_checked_gq    <= GQ_W'(check_queue.pop_front());
      checked_life = check_life.pop_front();
    end

    // Vary the record drain to reach the drop path
    if (cycle % 256 == 0) err_mode = random_on ? random_below(3) : 0;
    case (err_mode)
      0: err_qctx_ready <= 1'b1;
      1: err_qctx_ready <= random_below(2) == 0;
      default: err_qctx_ready <= random_below(20) == 0;
    endcase
  endtask

  // One clock of the engine
  task automatic step();
    expect_t e;
    expect_t zero;
    int      slot;
    zero = '{default: 0};
    slot = int'(cycle % longint'(RING));

    check_ready();
    e = expect_ring[slot];
    check_outputs(e);
    observe_claim(e);
    if (e.cq_head) cq_head_pulses++;
    if (e.cq_deleted) cq_delete_pulses++;
    if (e.op_done) op_done_cycle = cycle;
    if (e.flags) begin
      vis_valid[e.flags_gq]    = e.flag_valid;
      vis_deleting[e.flags_gq] = e.flag_deleting;
      vis_ready[e.flags_gq]    = e.flag_ready;
      vis_prio[e.flags_gq]     = e.flag_prio;
    end
    expect_ring[slot] = zero;
    check_flags();

    step_err_fifo(err_ring[slot]);
    err_ring[slot] = zero;

    take_accepts();
    drive();
    cycle++;
  endtask

  // Script helpers for the directed cases
  function automatic int push_request(input int c, input request_t r);
    script[c].push_back(r);
    return r.id;
  endfunction

  function automatic int push_ctrl(input mbo_qop_e op, input int gq, input int size,
                                   input longint unsigned base, input int cq_gq);
    request_t r;
    r = blank();
    r.gq = gq;
    r.qop = '0;
    r.qop.op = op;
    r.qop.gq = GQ_W'(gq);
    r.qop.fn = FN_W'(queue_fn(gq));
    r.qop.base = base;
    r.qop.size_m1 = QPTR_W'(size - 1);
    r.qop.cq_gq = GQ_W'(cq_gq);
    r.qop.vector = VEC_W'(gq);
    r.qop.ien = 1'b1;
    r.qop.prio = 2'(gq);
    return push_request(C_CTRL, r);
  endfunction

  function automatic int push_commit(input bit is_cq, input int gq, input int value,
                                     input longint not_before);
    request_t r;
    r = blank();
    r.gq = gq;
    r.commit = '{is_cq: is_cq, gq: GQ_W'(gq), value: QPTR_W'(value)};
    r.not_before = not_before;
    return push_request(C_COMMIT, r);
  endfunction

  function automatic int push_claim(input int gq, input int limit, input longint not_before);
    request_t r;
    r = blank();
    r.gq = gq;
    r.claim = '{gq: GQ_W'(gq), limit: CLAIM_W'(limit)};
    r.not_before = not_before;
    return push_request(C_CLAIM, r);
  endfunction

  function automatic int push_retire(input longint not_before);
    request_t r;
    r = blank();
    r.from_front = 1;
    r.not_before = not_before;
    return push_request(C_RETIRE, r);
  endfunction

  function automatic int push_simple(input int c, input int gq, input longint not_before);
    request_t r;
    r = blank();
    r.gq = gq;
    r.not_before = not_before;
    return push_request(c, r);
  endfunction

  // Wait until every client is idle and every result has been seen
  task automatic wait_quiet(input bit with_ctrl);
    bit idle;
    do begin
      @(negedge clk);
      idle = (!with_ctrl || !ctrl_waiting) && cycle > quiet_after + 1;
      for (int c = 0; c < CLIENTS; c++) begin
        if (c != C_CTRL || with_ctrl) idle = idle && !busy[c] && script[c].size() == 0;
      end
    end while (!idle);
  endtask

  task automatic wait_idle();
    wait_quiet(1);
  endtask

  task automatic expect_gap(input string what, input int first, input int second, input int gap);
    if (accept_cycle[second] - accept_cycle[first] != gap) begin
      fail($sformatf(
           "%s: accepts at %0d and %0d, wanted a gap of %0d",
           what,
           accept_cycle[first],
           accept_cycle[second],
           gap
           ));
    end
  endtask

  // Tail commit then claim in the next cycle
  task automatic directed_tail_claim(input int q);
    int commit_id;
    int claim_id;
    void'(push_ctrl(QOP_CREATE_CQ, q, 16, 64'h0000_0000_0004_0000, q));
    void'(push_ctrl(QOP_CREATE_SQ, q, 16, 64'h0000_0000_FFFF_F000, q));
    wait_idle();
    commit_id = push_commit(0, q, 5, cycle + 2);
    claim_id  = push_claim(q, 8, cycle + 2);
    wait_idle();
    expect_gap("tail then claim", commit_id, claim_id, 1);
    if (last_claim.count != 5) fail($sformatf("claim after tail got %0d", last_claim.count));
    $display("tb_mbo_qctx: %s directed tail commit then claim passed", NAME);
  endtask

  // Claim, retire and claim on consecutive cycles
  task automatic directed_claim_retire_claim(input int q);
    int first_id;
    int retire_id;
    int second_id;
    void'(push_commit(0, q, 12, cycle + 1));
    wait_idle();
    first_id  = push_claim(q, 2, cycle + 2);
    retire_id = push_retire(cycle + 3);
    second_id = push_claim(q, 8, cycle + 4);
    wait_idle();
    expect_gap("claim then retire", first_id, retire_id, 1);
    expect_gap("retire then claim", retire_id, second_id, 1);
    if (last_claim.count != 5) fail($sformatf("second claim got %0d", last_claim.count));
    void'(push_simple(C_HEAD, q, cycle + 1));
    wait_idle();
    $display("tb_mbo_qctx: %s directed claim, retire, claim passed", NAME);
  endtask

  // Delete while claims are outstanding, and right behind a claim
  task automatic directed_delete(input int q);
    int delete_id;
    int claim_id;
    int commit_id;
    int retire_id;
    delete_id = push_ctrl(QOP_DELETE_SQ, q, 16, 0, q);
    claim_id  = push_claim(q, 8, cycle + 3);
    commit_id = push_commit(0, q, 13, cycle + 3);
    wait_quiet(0);
    expect_gap("commit then claim on a deleting SQ", commit_id, claim_id, 1);
    if (!ctrl_waiting || !vis_valid[q]) fail("delete finished with claims outstanding");
    if (!vis_deleting[q] || qctx_arb_sq_ready[q]) fail("deleting SQ not marked");
    if (last_claim.count != 0) fail("claim on a deleting SQ returned entries");
    wait_checked();
    void'(push_retire(cycle + 1));
    retire_id = push_retire(cycle + 1);
    wait_idle();
    if (op_done_cycle != accept_cycle[retire_id] + LATENCY) begin
      fail("delete did not finish at the last retire");
    end
    if (vis_valid[q]) fail("SQ still valid after its delete finished");

    // Delete one cycle behind a claim
    void'(push_ctrl(QOP_CREATE_SQ, q, 3, 64'h0000_00FF_FFFF_F000, q));
    wait_idle();
    void'(push_commit(0, q, 2, cycle + 1));
    wait_idle();
    claim_id = push_claim(q, 8, cycle + 2);
    delete_id = push_ctrl(QOP_DELETE_SQ, q, 3, 0, q);
    script[C_CTRL][$].not_before = cycle + 3;
    wait_quiet(0);
    expect_gap("claim then delete", claim_id, delete_id, 1);
    if (last_claim.count != 2 || !ctrl_waiting) fail("delete behind a claim finished early");
    retire_id = push_retire(cycle + 1);
    wait_idle();
    if (vis_valid[q]) fail("SQ still valid after its delete finished");
    $display("tb_mbo_qctx: %s directed delete during claims passed", NAME);
  endtask

  // Wait until every claimed entry has passed the parser check
  task automatic wait_checked();
    while (check_queue.size() != 0 || parse_qctx_checked_valid) @(negedge clk);
    repeat (3) @(negedge clk);
  endtask

  // Claim entries of an SQ, hold them at the parser and delete the SQ under a disable
  // The deletes of a disable do not wait, so the entries stay counted after the SQ is gone.
  task automatic leave_entries_behind_disable(input int q, input int entries);
    int fn;
    fn = queue_fn(q);
    checks_hold = 1'b1;
    void'(push_commit(0, q, entries, cycle + 1));
    void'(push_claim(q, 8, cycle + 3));
    wait_quiet(0);
    qctx_fn_state[fn].disabling = 1'b1;
    repeat (4) @(negedge clk);
    void'(push_ctrl(QOP_DELETE_SQ, q, 16, 0, q));
    void'(push_retire(cycle + 4));
    wait_idle();
    repeat (4) @(negedge clk);
    qctx_fn_state[fn].disabling = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // Delete whose entries are still ahead of the parser check at the last retire
  // The delete must keep the SQ deleting, so those entries are reported with their tags, and
  // finish after the last of them. The deletes of a disabling function do not wait for them.
  task automatic directed_delete_checks(input int q, input int cq_gq);
    int delete_id;
    int retire_id;
    void'(push_ctrl(QOP_CREATE_SQ, q, 16, 64'h0000_0000_0020_0000, cq_gq));
    wait_idle();
    wait_checked();
    checks_hold = 1'b1;
    void'(push_commit(0, q, 6, cycle + 1));
    void'(push_claim(q, 8, cycle + 3));
    wait_quiet(0);
    delete_id = push_ctrl(QOP_DELETE_SQ, q, 16, 0, q);
    retire_id = push_retire(cycle + 4);
    wait_quiet(0);
    repeat (20) @(negedge clk);
    if (check_queue.size() != 6) fail($sformatf("%0d entries waiting, expected 6", check_queue.size()));
    if (!ctrl_waiting || !vis_valid[q] || !vis_deleting[q]) begin
      fail("delete finished with entries ahead of the parser check");
    end
    checks_hold = 1'b0;
    wait_idle();
    if (vis_valid[q]) fail("SQ still valid after its delete finished");
    if (op_done_cycle <= last_check_cycle) fail("delete finished before its last entry was checked");
    $display("tb_mbo_qctx: %s directed delete after the last checked entry passed", NAME);

    // A disabling function does not wait for its entries
    void'(push_ctrl(QOP_CREATE_SQ, q, 16, 64'h0000_0000_0020_0000, cq_gq));
    wait_idle();
    checks_hold = 1'b1;
    void'(push_commit(0, q, 3, cycle + 1));
    void'(push_claim(q, 8, cycle + 3));
    wait_quiet(0);
    qctx_fn_state[queue_fn(q)].disabling = 1'b1;
    repeat (4) @(negedge clk);
    delete_id = push_ctrl(QOP_DELETE_SQ, q, 16, 0, q);
    retire_id = push_retire(cycle + 4);
    wait_idle();
    if (vis_valid[q]) fail("SQ of a disabling function still valid after its delete");
    if (check_queue.size() != 3) fail("delete of a disabling function waited for its entries");
    repeat (4) @(negedge clk);
    qctx_fn_state[queue_fn(q)].disabling = 1'b0;
    checks_hold = 1'b0;
    wait_checked();
    $display("tb_mbo_qctx: %s directed delete during a disable passed", NAME);
  endtask

  // Delete of an SQ created again while entries of its last life wait for the parser check
  // The deletes of a disable leave those entries counted. A new SQ of the same index must not
  // wait for them, but must still wait for its own.
  task automatic directed_delete_recreate(input int q, input int cq_gq);
    int waiting;
    void'(push_ctrl(QOP_CREATE_SQ, q, 16, 64'h0000_0000_0030_0000, cq_gq));
    wait_idle();
    wait_checked();

    // Hold five entries of the first life at the parser
    leave_entries_behind_disable(q, 5);
    if (vis_valid[q]) fail("SQ of a disabling function still valid after its delete");

    // Create it again and delete it with nothing claimed
    void'(push_ctrl(QOP_CREATE_SQ, q, 16, 64'h0000_0000_0030_0000, cq_gq));
    wait_idle();
    void'(push_ctrl(QOP_DELETE_SQ, q, 16, 0, q));
    wait_idle();
    if (vis_valid[q]) fail("delete of a new SQ waited for entries of its last life");
    if (check_queue.size() != 5)
      fail($sformatf("%0d entries waiting, expected 5", check_queue.size()));
    $display("tb_mbo_qctx: %s directed delete of a new SQ with nothing claimed passed", NAME);

    // Leave three entries of a second life behind another disable
    void'(push_ctrl(QOP_CREATE_SQ, q, 16, 64'h0000_0000_0030_0000, cq_gq));
    wait_idle();
    leave_entries_behind_disable(q, 3);

    // Claim four entries in a third life, so its delete waits for exactly those
    void'(push_ctrl(QOP_CREATE_SQ, q, 16, 64'h0000_0000_0030_0000, cq_gq));
    wait_idle();
    void'(push_commit(0, q, 4, cycle + 1));
    void'(push_claim(q, 8, cycle + 3));
    wait_quiet(0);
    void'(push_ctrl(QOP_DELETE_SQ, q, 16, 0, q));
    void'(push_retire(cycle + 4));
    wait_quiet(0);
    repeat (20) @(negedge clk);
    if (check_queue.size() != 12)
      fail($sformatf("%0d entries waiting, expected 12", check_queue.size()));
    if (!ctrl_waiting || !vis_valid[q] || !vis_deleting[q]) begin
      fail("delete of a new SQ finished with its own entries ahead of the parser check");
    end

    // Release the checks one a cycle, the eight stale entries first
    checks_steady = 1'b1;
    checks_hold   = 1'b0;
    wait_idle();
    if (vis_valid[q]) fail("SQ still valid after its delete finished");
    if (op_done_cycle <= last_check_cycle)
      fail("delete finished before its last entry was checked");
    $display("tb_mbo_qctx: %s directed delete behind entries of two earlier lives passed", NAME);

    // Create while stale entries are checked, every cycle of the drain
    checks_steady = 1'b0;
    wait_checked();
    for (int round = 0; round < 4; round++) begin
      void'(push_ctrl(QOP_CREATE_SQ, q, 16, 64'h0000_0000_0030_0000, cq_gq));
      wait_idle();
      leave_entries_behind_disable(q, 8);
      checks_steady = 1'b1;
      checks_hold   = 1'b0;
      repeat (round) @(negedge clk);
      void'(push_ctrl(QOP_CREATE_SQ, q, 16, 64'h0000_0000_0030_0000, cq_gq));
      wait_idle();
      waiting = check_queue.size();
      void'(push_ctrl(QOP_DELETE_SQ, q, 16, 0, q));
      wait_idle();
      if (vis_valid[q])
        fail("delete of a new SQ created during the checks of its last life waited");
      checks_steady = 1'b0;
      wait_checked();
    end
    $display(
        "tb_mbo_qctx: %s directed create during the checks of its last life passed, %0d left at the last delete",
        NAME, waiting);
  endtask

  // Head commit against post on one CQ
  task automatic directed_head_post(input int q);
    int commit_id;
    int post_id;
    int pulses;
    void'(push_ctrl(QOP_CREATE_CQ, q, 3, 64'h0000_0000_0001_0000, q));
    wait_idle();
    void'(push_simple(C_POST, q, cycle + 1));
    void'(push_simple(C_POST, q, cycle + 1));
    void'(push_simple(C_POST, q, cycle + 1));
    wait_idle();
    if (!last_post.full) fail("third post on a CQ of three entries was not full");

    // Same cycle: the commit wins and the post sees the freed slot
    commit_id = push_commit(1, q, 1, cycle + 2);
    post_id   = push_simple(C_POST, q, cycle + 2);
    wait_idle();
    expect_gap("head commit and post together", commit_id, post_id, 1);
    if (last_post.full) fail("post behind a head commit still saw a full CQ");

    // Consecutive: the commit needs the tail moved by the post just before it
    void'(push_commit(1, q, 0, cycle + 1));
    wait_idle();
    pulses    = cq_head_pulses;
    post_id   = push_simple(C_POST, q, cycle + 2);
    commit_id = push_commit(1, q, 1, cycle + 3);
    wait_idle();
    expect_gap("post then head commit", post_id, commit_id, 1);
    if (cq_head_pulses != pulses + 1) fail("head commit behind a post was rejected");
    $display("tb_mbo_qctx: %s directed head commit against post passed", NAME);
  endtask

  // Delete every test queue
  task automatic clear_queues();
    for (int i = 0; i < TEST_QUEUES; i++) begin
      void'(push_ctrl(QOP_DELETE_SQ, test_queue[i], 2, 0, 0));
      void'(push_ctrl(QOP_DELETE_CQ, test_queue[i], 2, 0, 0));
    end
    wait_idle();
  endtask

  // Engine
  initial begin
    expect_t zero;
    zero = '{default: 0};
    done = 1'b0;
    test_queue = '{QUEUE_0, QUEUE_1, QUEUE_2, QUEUE_3};
    size_choice = '{2, 3, 5, 16, 70, 100, 300};
    base_choice = '{
        64'h0000_0000_0010_0000,
        64'h0000_0000_FFFF_F000,
        64'h0000_00FF_FFFF_E000,
        64'h1234_5678_9ABC_D000
    };
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sq[q] = '{
          valid: 0,
          failed: 0,
          deleting: 0,
          base: 0,
          size_m1: 1,
          tail: 0,
          fetch: 0,
          head: 0,
          cq_gq: 0,
          prio: 0
      };
      cq_gen[q] = 0;
      cq[q] = '{
          valid: 0,
          base: 0,
          size_m1: 1,
          tail: 0,
          head: 0,
          phase: 1,
          vector: 0,
          ien: 0
      };
      last_sq_accept[q] = -100;
      last_cq_accept[q] = -100;
    end
    for (int i = 0; i < RING; i++) begin
      expect_ring[i] = zero;
      err_ring[i]    = zero;
    end
    ctrl_qctx_op_valid      = 1'b0;
    ctrl_qctx_op            = '0;
    regs_qctx_commit_valid  = 1'b0;
    regs_qctx_commit        = '0;
    arb_qctx_claim_valid    = 1'b0;
    arb_qctx_claim          = '0;
    fetch_qctx_retire_valid = 1'b0;
    fetch_qctx_retire       = '0;
    cpl_qctx_head_valid     = 1'b0;
    cpl_qctx_head_gq        = '0;
    cpl_qctx_post_valid     = 1'b0;
    cpl_qctx_post_gq        = '0;
    cpl_qctx_post_gen       = '0;
    err_qctx_ready          = 1'b1;
    parse_qctx_checked_valid = 1'b0;
    parse_qctx_checked_gq   = '0;
    qctx_fn_state           = '0;
    checks_hold             = 1'b0;
    checks_steady           = 1'b0;
    checked_life            = 0;
    disable_toggles         = 0;
    last_check_cycle        = 0;
    pend_on                 = 0;
    pend_gq                 = 0;
    pend_from               = 0;
    pend_until              = 0;
    finish_sent             = 0;
    finish_now              = 0;
    foreach (flight[q]) begin
      flight[q]       = 0;
      flight_stale[q] = 0;
      life[q]         = 0;
    end
    flight_prev = flight;
    wait (rst_n === 1'b1);
    void'($urandom(seed));
    forever begin
      @(posedge clk);
      step();
    end
  end

  // Test sequence
  initial begin
    longint next_report;
    wait (rst_n === 1'b1);
    $display("tb_mbo_qctx: %s random phase, %0d operations", NAME, OPS);
    random_on   = 1;
    auto_retire = 1;
    next_report = OPS / 4;
    while (accepted < OPS) begin
      @(negedge clk);
      if (accepted >= next_report) begin
        $display("tb_mbo_qctx: %s %0d operations, %0d records dropped", NAME, accepted, drops);
        next_report += OPS / 4;
      end

      // Disable or enable a test queue's function now and then
      // Toggle only with no controller operation chosen or outstanding, so no delete is waiting
      // and every later delete meets the new state in the model and in the store alike.
      if (!ctrl_waiting && !busy[C_CTRL] && random_below(400) == 0) begin
        int fn;
        fn = queue_fn(test_queue[random_below(TEST_QUEUES)]);
        qctx_fn_state[fn].disabling = !qctx_fn_state[fn].disabling;
        disable_toggles++;
      end

      // Hold the parser checks now and then, so deletes of a disable leave entries behind
      if (random_below(300) == 0) checks_hold = !checks_hold;
    end

    // Release the parser checks before waiting for the controller
    // A delete can be waiting for entries held at the parser, and it answers only once they pass.
    checks_hold = 1'b0;
    while (ctrl_waiting || busy[C_CTRL]) @(negedge clk);
    qctx_fn_state = '0;
    random_on     = 0;
    wait_idle();
    do @(negedge clk); while (claims.size() > 0 || busy[C_RETIRE]);
    wait_idle();
    wait_checked();
    auto_retire = 0;
    clear_queues();
    $display(
        "tb_mbo_qctx: %s random phase done after %0d cycles, %0d disable toggles, %0d creates with stale entries",
        NAME, cycle, disable_toggles, events[V_STALE_CREATE]);

    directed_tail_claim(test_queue[0]);
    directed_claim_retire_claim(test_queue[0]);
    directed_delete(test_queue[0]);
    directed_delete_checks(test_queue[2], test_queue[0]);
    directed_delete_recreate(test_queue[3], test_queue[0]);
    directed_head_post(test_queue[1]);
    clear_queues();

    // Every path must have been reached
    for (int v = 0; v < EVENTS; v++) begin
      if (events[v] == 0) fail($sformatf("coverage event %0d never reached", v));
    end
    if (u_qctx.err_drop_count != 16'(drops)) begin
      fail($sformatf("drop count %0d, expected %0d", u_qctx.err_drop_count, drops));
    end
    if (drop_pulses != drops) fail($sformatf("%0d drop pulses for %0d drops", drop_pulses, drops));
    if (cq_delete_pulses == 0) fail("no CQ delete pulse seen");
    $display("tb_mbo_qctx: %s %0d drop pulses, %0d CQ delete pulses", NAME, drop_pulses,
             cq_delete_pulses);
    if (err_model.size() != 0 || qctx_err_valid) fail("records left in the FIFO");
    $display("tb_mbo_qctx: %s ops ctrl %0d commit %0d claim %0d retire %0d head %0d post %0d",
             NAME, kind_count[C_CTRL], kind_count[C_COMMIT], kind_count[C_CLAIM],
             kind_count[C_RETIRE], kind_count[C_HEAD], kind_count[C_POST]);
    $display(
        "tb_mbo_qctx: %s overrun SQ %0d CQ %0d, deleted SQ %0d CQ %0d, full %0d, drops %0d, late deletes %0d, finished after the checks %0d",
        NAME, events[V_SQ_OVERRUN], events[V_CQ_OVERRUN], events[V_SQ_DELETED],
        events[V_CQ_DELETED], events[V_FULL], drops, events[V_LATE_DELETE], events[V_FINISH]);
    $display(
        "tb_mbo_qctx: %s same-queue distance 1/2/3: %0d/%0d/%0d, page splits %0d, ring splits %0d",
        NAME, events[V_BYPASS_3], events[V_BYPASS_4], events[V_BYPASS_5], events[V_PAGE_SPLIT],
        events[V_RING_SPLIT]);
    done = 1'b1;
  end

endmodule
