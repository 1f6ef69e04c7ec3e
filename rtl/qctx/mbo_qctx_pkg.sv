// Queue context store definitions

package mbo_qctx_pkg;
  import mbo_pkg::*;

  // Queue bases are 4 KiB aligned, so only the page number is stored
  localparam int PAGE_SHIFT = 12;
  localparam int BASE_W = HADDR_W - PAGE_SHIFT;
  localparam int SQE_SHIFT = $clog2(SQE_BYTES);
  localparam int CQE_SHIFT = $clog2(CQE_BYTES);
  localparam int SQE_PER_PAGE_W = PAGE_SHIFT - SQE_SHIFT;
  localparam int CQE_PER_PAGE_W = PAGE_SHIFT - CQE_SHIFT;
  localparam int SQ_ADDR_LOW_W = QPTR_W - SQE_PER_PAGE_W;
  localparam int CQ_ADDR_LOW_W = QPTR_W - CQE_PER_PAGE_W;
  localparam int STATUS_FIELD_W = 4;
  localparam int CQ_DOORBELL_FLAG = 31;

  // SQ context RAM entry
  typedef struct packed {
    logic [BASE_W-1:0] base;
    logic [QPTR_W-1:0] size_m1;
    logic [QPTR_W-1:0] tail;
    logic [QPTR_W-1:0] fetch;
    logic [QPTR_W-1:0] head;
    logic [GQ_W-1:0]   cq_gq;
  } mbo_qctx_sq_ram_t;

  // SQ flags kept in flops
  typedef struct packed {
    logic valid;
    logic failed;
    logic deleting;
  } mbo_qctx_sq_flags_t;

  typedef struct packed {
    mbo_qctx_sq_flags_t flags;
    mbo_qctx_sq_ram_t   ram;
  } mbo_qctx_sq_ctx_t;

  // CQ context RAM entry
  typedef struct packed {
    logic [BASE_W-1:0] base;
    logic [QPTR_W-1:0] size_m1;
    logic [QPTR_W-1:0] tail;
    logic [QPTR_W-1:0] head;
    logic              phase;
    logic [VEC_W-1:0]  vector;
    logic              ien;
  } mbo_qctx_cq_ram_t;

  // The generation counts the creates of the CQ and stays in flops across a delete
  typedef struct packed {
    logic                valid;
    logic [CQ_GEN_W-1:0] gen;
    mbo_qctx_cq_ram_t    ram;
  } mbo_qctx_cq_ctx_t;

  // SQ pipeline operation
  typedef struct packed {
    logic [2:0]         kind;
    logic [GQ_W-1:0]    gq;
    logic [QPTR_W-1:0]  value;
    logic [CLAIM_W-1:0] count;
    logic               failed;
  } mbo_qctx_sq_op_t;

  // CQ pipeline operation
  typedef struct packed {
    logic [1:0]        kind;
    logic [GQ_W-1:0]   gq;
    logic [QPTR_W-1:0] value;
  } mbo_qctx_cq_op_t;

  // Function of a global queue index, found by comparing against constant boundaries
  function automatic logic [FN_W-1:0] queue_function(
      input logic [GQ_W-1:0] gq, input int queues_per_func, input int num_funcs);
    logic [FN_W-1:0] fn;
    fn = '0;
    for (int f = 1; f < num_funcs; f++) begin
      if (gq >= GQ_W'(f * queues_per_func)) begin
        fn = FN_W'(f);
      end
    end
    return fn;
  endfunction

  // Queue ID inside its function
  function automatic logic [QID_W-1:0] queue_id(
      input logic [GQ_W-1:0] gq, input logic [FN_W-1:0] fn, input int queues_per_func);
    logic [GQ_W-1:0] first;
    first = GQ_W'(fn * queues_per_func);
    return QID_W'(gq - first);
  endfunction

endpackage
