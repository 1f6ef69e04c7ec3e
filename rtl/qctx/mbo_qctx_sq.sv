// SQ context pipeline

module mbo_qctx_sq
  import mbo_pkg::*;
  import mbo_qctx_pkg::*;
#(
    parameter  int NUM_FUNCS       = PF_FUNCS,
    parameter  int IOQ_PER_FUNC    = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES      = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Selected operation and the held controller request
    input logic                             op_valid_s0,
    input mbo_qctx_sq_op_t                  op_s0,
    input logic            [    BASE_W-1:0] create_base,
    input logic            [    QPTR_W-1:0] create_size_m1,
    input logic            [      GQ_W-1:0] create_cq_gq,
    input logic            [           1:0] create_prio,
    input logic            [NUM_QUEUES-1:0] cq_valid,

    // Function state and entries past the parser check
    // Only the disabling bits are read, and the SQ number is cut to the build's queues.
    /* verilator lint_off UNUSEDSIGNAL */
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    input logic                          parse_qctx_checked_valid,
    input logic          [     GQ_W-1:0] parse_qctx_checked_gq,
    /* verilator lint_on UNUSEDSIGNAL */

    // Finish of a delete that waited for its entries
    output logic            sq_finish_valid,
    output logic [GQ_W-1:0] sq_finish_gq,

    // Results
    output logic                                 qctx_arb_claim_done_valid,
    output mbo_claim_done_t                      qctx_arb_claim_done,
    output logic                                 qctx_fetch_claim_valid,
    output mbo_claim_t                           qctx_fetch_claim,
    output logic                                 qctx_cpl_head_rsp_valid,
    output mbo_head_rsp_t                        qctx_cpl_head_rsp,
    output logic                                 sq_done_valid,
    output logic            [STATUS_FIELD_W-1:0] sq_done_status,
    output logic                                 sq_qinfo_valid,
    output mbo_qinfo_t                           sq_qinfo,
    output logic                                 sq_err_valid,
    output mbo_err_rec_t                         sq_err_record,

    // Queue state flops
    output logic [NUM_QUEUES-1:0]           qctx_arb_sq_ready,
    output logic [NUM_QUEUES-1:0][     1:0] qctx_arb_sq_prio,
    output logic [NUM_QUEUES-1:0]           qctx_parse_sq_valid,
    output logic [NUM_QUEUES-1:0]           qctx_parse_sq_deleting,
    output logic [NUM_QUEUES-1:0][GQ_W-1:0] qctx_parse_sq_cq
);

  localparam int INDEX_W = $clog2(NUM_QUEUES);
  localparam int RAM_W = $bits(mbo_qctx_sq_ram_t);
  localparam int SIZE_W = QPTR_W + 1;
  localparam int PAGE_ROOM_W = SQE_PER_PAGE_W + 1;
  localparam logic [CLAIM_W-1:0] CLAIM_MAX = CLAIM_W'(FETCH_MAX_ENTRIES);
  localparam logic [PAGE_ROOM_W-1:0] SQE_PER_PAGE = PAGE_ROOM_W'(1 << SQE_PER_PAGE_W);

  // Carry the result to S3
  typedef struct packed {
    logic                      claim;
    logic                      head;
    logic                      done;
    logic [STATUS_FIELD_W-1:0] status;
    logic                      qinfo;
    logic                      qinfo_exists;
    logic                      prio_write;
    logic                      created;
    logic                      wait_entries;
    logic [7:0]                err_code;
    logic [CLAIM_W-1:0]        limit;
    logic [CLAIM_W-1:0]        count;
    logic [QPTR_W-1:0]         index;
    logic [SQ_ADDR_LOW_W-1:0]  addr_low;
    logic                      addr_carry;
    logic [QPTR_W-1:0]         value;
  } result_t;

  logic                                          valid_s1;
  mbo_qctx_sq_op_t                               op_s1;
  logic                                          valid_s2;
  mbo_qctx_sq_op_t                               op_s2;
  logic               [                FN_W-1:0] fn_s2;
  logic               [               QID_W-1:0] qid_s2;
  mbo_qctx_sq_ram_t                              ram_rdata_s1;
  mbo_qctx_sq_ram_t                              ram_s2;
  mbo_qctx_sq_flags_t                            flags_s2;
  mbo_qctx_sq_ctx_t                              ctx_s2;
  mbo_qctx_sq_ctx_t                              ctx_next_s2;
  result_t                                       result_s2;
  logic                                          valid_s3;
  logic               [                GQ_W-1:0] gq_s3;
  logic               [                FN_W-1:0] fn_s3;
  logic               [               QID_W-1:0] qid_s3;
  mbo_qctx_sq_ctx_t                              ctx_s3;
  result_t                                       result_s3;
  logic                                          valid_s4;
  logic               [                GQ_W-1:0] gq_s4;
  mbo_qctx_sq_ctx_t                              ctx_s4;
  mbo_qctx_sq_ctx_t                              ctx_s5;
  logic               [                FN_W-1:0] fn_s1;
  logic               [BASE_W-SQ_ADDR_LOW_W-1:0] addr_high_s3;

  logic               [          NUM_QUEUES-1:0] sq_failed;

  // Delete waiting for its entries
  logic               [          NUM_QUEUES-1:0] flight_idle;
  logic                                          entries_idle_s2;
  logic                                          fn_disabling_s2;
  logic                                          entries_done_s2;
  logic                                          pend_valid;
  logic               [             INDEX_W-1:0] pend_index;
  logic               [                FN_W-1:0] pend_fn;
  logic                                          pend_clear;
  logic                                          finish_sent;
  logic                                          done_s3;

  function automatic logic [CLAIM_W-1:0] saturate(input logic [SIZE_W-1:0] entries);
    return (entries >= SIZE_W'(FETCH_MAX_ENTRIES)) ? CLAIM_MAX : CLAIM_W'(entries);
  endfunction

  function automatic logic [CLAIM_W-1:0] smaller(input logic [CLAIM_W-1:0] a,
                                                 input logic [CLAIM_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Store the contexts
  mbo_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .re   (op_valid_s0),
      .raddr(INDEX_W'(op_s0.gq)),
      .rdata(ram_rdata_s1),
      .we   (valid_s3),
      .waddr(INDEX_W'(gq_s3)),
      .wdata(ctx_s3.ram)
  );

  // Register S0 into S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= op_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s0) begin
      op_s1 <= op_s0;
    end
  end

  // Register S1 into S2
  assign fn_s1 = queue_function(op_s1.gq, QUEUES_PER_FUNC, NUM_FUNCS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  // Flags are read one stage after the RAM. They then hold every write the RAM read missed
  // except those still in S3 and S4, which the bypass covers.
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      op_s2             <= op_s1;
      fn_s2             <= fn_s1;
      qid_s2            <= queue_id(op_s1.gq, fn_s1, QUEUES_PER_FUNC);
      ram_s2            <= ram_rdata_s1;
      flags_s2.valid    <= qctx_parse_sq_valid[INDEX_W'(op_s1.gq)];
      flags_s2.failed   <= sq_failed[INDEX_W'(op_s1.gq)];
      flags_s2.deleting <= qctx_parse_sq_deleting[INDEX_W'(op_s1.gq)];
      entries_idle_s2   <= flight_idle[INDEX_W'(op_s1.gq)];
      fn_disabling_s2   <= ctrl_all_fn_state[fn_s1].disabling;
    end
  end

  // Count the entries of each SQ up to the parser check
  mbo_qctx_sq_flight #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_flight (
      .clk          (clk),
      .rst_n        (rst_n),
      .claim_valid  (valid_s3 && result_s3.claim),
      .claim_index  (INDEX_W'(gq_s3)),
      .claim_count  (result_s3.count),
      .create_valid (valid_s3 && result_s3.created),
      .create_index (INDEX_W'(gq_s3)),
      .checked_valid(parse_qctx_checked_valid),
      .checked_index(INDEX_W'(parse_qctx_checked_gq)),
      .idle         (flight_idle)
  );

  // Let a delete finish once no entry of the SQ is left before the parser check
  // An entry checked while the SQ is deleting is reported with its tag, and one checked after
  // the delete would be discarded. Entries of a disabling function are discarded at the parser
  // anyway, so the deletes of a disable do not wait for them.
  assign entries_done_s2 = entries_idle_s2 || fn_disabling_s2;

  // Take the youngest matching write
  mbo_qctx_bypass #(
      .WIDTH($bits(mbo_qctx_sq_ctx_t))
  ) u_bypass (
      .clk        (clk),
      .valid_s1   (valid_s1),
      .gq_s1      (op_s1.gq),
      .valid_s2   (valid_s2),
      .gq_s2      (op_s2.gq),
      .valid_s3   (valid_s3),
      .gq_s3      (gq_s3),
      .valid_s4   (valid_s4),
      .gq_s4      (gq_s4),
      .read_ctx_s2({flags_s2, ram_s2}),
      .ctx_s3     (ctx_s3),
      .ctx_s4     (ctx_s4),
      .ctx_s5     (ctx_s5),
      .ctx_s2     (ctx_s2)
  );

  // Compute in S2
  always_comb begin
    logic [     SIZE_W-1:0] size;
    logic [     SIZE_W-1:0] to_tail;
    logic [     SIZE_W-1:0] to_end;
    logic [PAGE_ROOM_W-1:0] to_page;
    logic [    CLAIM_W-1:0] count;
    logic [     QPTR_W-1:0] fetch_sum;
    logic [     QPTR_W-1:0] head_sum;
    logic [       SIZE_W:0] head_over;
    logic [     QPTR_W-1:0] head_next;
    logic                   usable;
    logic                   tail_fits;
    logic [     QPTR_W-1:0] old_tail;
    logic [     QPTR_W-1:0] old_head;
    logic [     QPTR_W-1:0] new_tail;

    ctx_next_s2 = ctx_s2;
    result_s2 = '0;
    result_s2.limit = op_s2.count;
    result_s2.index = ctx_s2.ram.fetch;
    result_s2.value = op_s2.value;
    {result_s2.addr_carry, result_s2.addr_low} =
        (SQ_ADDR_LOW_W + 1)'(ctx_s2.ram.base[SQ_ADDR_LOW_W-1:0])
        + (SQ_ADDR_LOW_W + 1)'(ctx_s2.ram.fetch[QPTR_W-1:SQE_PER_PAGE_W]);

    size = SIZE_W'(ctx_s2.ram.size_m1) + 1'b1;
    usable = ctx_s2.flags.valid && !ctx_s2.flags.deleting && !ctx_s2.flags.failed;

    // Take the smallest of the four claim limits
    to_tail = (ctx_s2.ram.tail >= ctx_s2.ram.fetch)
        ? SIZE_W'(ctx_s2.ram.tail - ctx_s2.ram.fetch) : SIZE_W'(FETCH_MAX_ENTRIES);
    to_end = size - SIZE_W'(ctx_s2.ram.fetch);
    to_page = SQE_PER_PAGE - PAGE_ROOM_W'(ctx_s2.ram.fetch[SQE_PER_PAGE_W-1:0]);
    count = smaller(smaller(op_s2.count, saturate(to_tail)),
                    smaller(saturate(to_end), saturate(SIZE_W'(to_page))));
    if (!usable) begin
      count = '0;
    end
    fetch_sum = ctx_s2.ram.fetch + QPTR_W'(count);

    // Advance the consumed head in ring order
    // The wrapped sum is formed beside the plain one as head + count - size_m1 - 1, and its
    // sign picks between them, so no compare waits for the add.
    head_sum = ctx_s2.ram.head + QPTR_W'(op_s2.count);
    head_over = (SIZE_W + 1)'(ctx_s2.ram.head) + (SIZE_W + 1)'(op_s2.count)
        + ~(SIZE_W + 1)'(ctx_s2.ram.size_m1);
    head_next = head_over[SIZE_W] ? head_sum : QPTR_W'(head_over);

    // Keep the new tail inside the free stretch from the tail up to the head
    old_tail = ctx_s2.ram.tail;
    old_head = ctx_s2.ram.head;
    new_tail = op_s2.value;
    if (old_tail < old_head) begin
      tail_fits = new_tail >= old_tail && new_tail < old_head;
    end else if (old_tail > old_head) begin
      tail_fits = new_tail >= old_tail || new_tail < old_head;
    end else begin
      tail_fits = 1'b1;
    end
    tail_fits = tail_fits && new_tail <= ctx_s2.ram.size_m1;

    unique case (op_s2.kind)
      SQOP_CREATE: begin
        result_s2.done = 1'b1;
        if (ctx_s2.flags.valid) begin
          result_s2.status = FWS_QUEUE_EXISTS;
        end else if (!cq_valid[INDEX_W'(create_cq_gq)]) begin
          result_s2.status = FWS_CQ_ABSENT;
        end else begin
          result_s2.status = FWS_OK;
          result_s2.qinfo = 1'b1;
          result_s2.qinfo_exists = 1'b1;
          result_s2.prio_write = 1'b1;
          result_s2.created = 1'b1;
          ctx_next_s2.flags = '{valid: 1'b1, failed: 1'b0, deleting: 1'b0};
          ctx_next_s2.ram = '{
              base: create_base,
              size_m1: create_size_m1,
              tail: '0,
              fetch: '0,
              head: '0,
              cq_gq: create_cq_gq
          };
        end
      end

      SQOP_DELETE: begin
        if (!ctx_s2.flags.valid) begin
          result_s2.done   = 1'b1;
          result_s2.status = FWS_QUEUE_ABSENT;
        end else begin
          result_s2.qinfo = 1'b1;
          ctx_next_s2.flags.deleting = 1'b1;
          if (ctx_s2.ram.fetch == ctx_s2.ram.head && entries_done_s2) begin
            result_s2.done    = 1'b1;
            result_s2.status  = FWS_OK;
            ctx_next_s2.flags = '0;
          end else begin
            result_s2.wait_entries = 1'b1;
          end
        end
      end

      SQOP_TAIL: begin
        if (!ctx_s2.flags.valid || ctx_s2.flags.deleting) begin
          result_s2.err_code = ERR_DB_DELETED;
        end else if (!tail_fits) begin
          result_s2.err_code = ERR_DB_SQ_OVERRUN;
        end else begin
          ctx_next_s2.ram.tail = new_tail;
        end
      end

      SQOP_CLAIM: begin
        result_s2.claim       = 1'b1;
        result_s2.count       = count;
        // Wrap when the claim reaches the end, found without waiting for the fetch add
        ctx_next_s2.ram.fetch = (to_end == SIZE_W'(count)) ? '0 : fetch_sum;
      end

      SQOP_RETIRE: begin
        // Finish a waiting delete once every claim is back and its entries are checked
        if (ctx_s2.flags.valid) begin
          ctx_next_s2.ram.head = head_next;
          if (op_s2.failed) begin
            ctx_next_s2.flags.failed = 1'b1;
          end
          if (ctx_s2.flags.deleting && head_next == ctx_s2.ram.fetch && entries_done_s2) begin
            result_s2.done    = 1'b1;
            result_s2.status  = FWS_OK;
            ctx_next_s2.flags = '0;
          end
        end
      end

      SQOP_FINISH: begin
        // Finish a waiting delete whose last entry was checked after the last retire
        if (ctx_s2.flags.valid && ctx_s2.flags.deleting && ctx_s2.ram.head == ctx_s2.ram.fetch
            && entries_done_s2) begin
          result_s2.done    = 1'b1;
          result_s2.status  = FWS_OK;
          ctx_next_s2.flags = '0;
        end
      end

      SQOP_HEAD: begin
        result_s2.head = 1'b1;
      end

      default: begin
      end
    endcase
  end

  // Register S2 into S3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      gq_s3     <= op_s2.gq;
      fn_s3     <= fn_s2;
      qid_s3    <= qid_s2;
      ctx_s3    <= ctx_next_s2;
      result_s3 <= result_s2;
    end
  end

  // Track the delete that waits for its entries
  // Only one controller operation is outstanding, so one delete waits at a time. Once its
  // entries are checked or its function disables, a finish operation is sent down the pipeline
  // once. A retire that comes later finishes the delete itself.
  assign done_s3 = valid_s3 && result_s3.done;
  assign pend_clear = flight_idle[pend_index] || ctrl_all_fn_state[pend_fn].disabling;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid      <= 1'b0;
      pend_index      <= '0;
      pend_fn         <= '0;
      finish_sent     <= 1'b0;
      sq_finish_valid <= 1'b0;
    end else begin
      if (valid_s3 && result_s3.wait_entries) begin
        pend_valid <= 1'b1;
        pend_index <= INDEX_W'(gq_s3);
        pend_fn    <= fn_s3;
      end else if (done_s3) begin
        pend_valid <= 1'b0;
      end
      if (done_s3) begin
        finish_sent <= 1'b0;
      end else if (sq_finish_valid) begin
        finish_sent <= 1'b1;
      end
      sq_finish_valid <= pend_valid && !finish_sent && !sq_finish_valid && !done_s3 && pend_clear;
    end
  end

  assign sq_finish_gq = GQ_W'(pend_index);

  // Keep the last two writes
  // S5 needs no queue index of its own, because its match is taken from S4 a cycle earlier.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      gq_s4  <= gq_s3;
      ctx_s4 <= ctx_s3;
    end
    if (valid_s4) begin
      ctx_s5 <= ctx_s4;
    end
  end

  // Update the queue flops at S3
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic write;

    assign write = valid_s3 && gq_s3 == GQ_W'(q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qctx_parse_sq_valid[q]    <= 1'b0;
        qctx_parse_sq_deleting[q] <= 1'b0;
        sq_failed[q]              <= 1'b0;
        qctx_arb_sq_ready[q]      <= 1'b0;
        qctx_arb_sq_prio[q]       <= '0;
        qctx_parse_sq_cq[q]       <= '0;
      end else if (write) begin
        qctx_parse_sq_valid[q] <= ctx_s3.flags.valid;
        qctx_parse_sq_deleting[q] <= ctx_s3.flags.deleting;
        sq_failed[q] <= ctx_s3.flags.failed;
        qctx_arb_sq_ready[q]      <= ctx_s3.flags.valid && !ctx_s3.flags.failed
            && !ctx_s3.flags.deleting && ctx_s3.ram.fetch != ctx_s3.ram.tail;
        if (result_s3.prio_write) begin
          qctx_arb_sq_prio[q] <= create_prio;
          qctx_parse_sq_cq[q] <= ctx_s3.ram.cq_gq;
        end
      end
    end
  end

  // Finish the address add in S3
  assign addr_high_s3 = ctx_s3.ram.base[BASE_W-1:SQ_ADDR_LOW_W]
      + (BASE_W - SQ_ADDR_LOW_W)'(result_s3.addr_carry);

  // Register the results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qctx_arb_claim_done_valid <= 1'b0;
      qctx_fetch_claim_valid    <= 1'b0;
      qctx_cpl_head_rsp_valid   <= 1'b0;
      sq_done_valid             <= 1'b0;
      sq_qinfo_valid            <= 1'b0;
    end else begin
      qctx_arb_claim_done_valid <= valid_s3 && result_s3.claim;
      qctx_fetch_claim_valid    <= valid_s3 && result_s3.claim;
      qctx_cpl_head_rsp_valid   <= valid_s3 && result_s3.head;
      sq_done_valid             <= valid_s3 && result_s3.done;
      sq_qinfo_valid            <= valid_s3 && result_s3.qinfo;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && result_s3.claim) begin
      qctx_arb_claim_done.gq <= gq_s3;
      qctx_arb_claim_done.limit <= result_s3.limit;
      qctx_arb_claim_done.count <= result_s3.count;
      qctx_fetch_claim.gq <= gq_s3;
      qctx_fetch_claim.fn <= fn_s3;
      qctx_fetch_claim.qid <= qid_s3;
      qctx_fetch_claim.addr <= {
        addr_high_s3, result_s3.addr_low, result_s3.index[SQE_PER_PAGE_W-1:0], SQE_SHIFT'(0)
      };
      qctx_fetch_claim.index <= result_s3.index;
      qctx_fetch_claim.count <= result_s3.count;
    end
    if (valid_s3 && result_s3.head) begin
      qctx_cpl_head_rsp.valid <= ctx_s3.flags.valid;
      qctx_cpl_head_rsp.head  <= ctx_s3.ram.head;
      qctx_cpl_head_rsp.cq_gq <= ctx_s3.ram.cq_gq;
    end
    if (valid_s3 && result_s3.done) begin
      sq_done_status <= result_s3.status;
    end
    if (valid_s3 && result_s3.qinfo) begin
      sq_qinfo.is_cq   <= 1'b0;
      sq_qinfo.gq      <= gq_s3;
      sq_qinfo.exists  <= result_s3.qinfo_exists;
      sq_qinfo.size_m1 <= ctx_s3.ram.size_m1;
    end
  end

  // Report doorbell records from S3
  assign sq_err_valid = valid_s3 && result_s3.err_code != ERR_NONE;
  assign sq_err_record = '{
          code: result_s3.err_code,
          fn: fn_s3,
          qid: qid_s3,
          tag: '0,
          info: 32'(result_s3.value),
          tag_valid: 1'b0
      };

endmodule
