// Completion engine internal types

package mbo_cpl_pkg;

  import mbo_pkg::*;

  // Retire kinds
  typedef enum logic [2:0] {
    RETIRE_TAG     = 3'd0,
    RETIRE_STALE   = 3'd1,
    RETIRE_ABSENT  = 3'd2,
    RETIRE_CQE     = 3'd3,
    RETIRE_CQE_ERR = 3'd4
  } mbo_cpl_retire_kind_e;

  // Completion context kept per tag
  // The SQ index is left out, because the head read forms it from the function and queue ID,
  // and the context must fit two 64-bit macro columns.
  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic [31:0]         dw0;
    logic [31:0]         dw1;
    logic [FN_W-1:0]     fn;
    logic [EPOCH_W-1:0]  epoch;
    logic [QID_W-1:0]    qid;
    logic [15:0]         cid;
    logic [GQ_W-1:0]     cq;
    logic [CQ_GEN_W-1:0] cq_gen;
    logic                stale;
  } mbo_cpl_ctx_t;

  // Work that ends in a tag free or a record
  typedef struct packed {
    logic [2:0]       kind;
    logic [TAG_W-1:0] tag;
    logic [QID_W-1:0] qid;
    mbo_cqe_done_t    cqe;
  } mbo_cpl_retire_t;

  // Head read in flight
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FN_W-1:0]    fn;
    logic [EPOCH_W-1:0] epoch;
    logic [GQ_W-1:0]    gq;
    logic [QID_W-1:0]   qid;
    logic [GQ_W-1:0]    cq;
  } mbo_cpl_head_req_t;

  // Completion ready for its CQ list
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [FN_W-1:0]   fn;
    logic [GQ_W-1:0]   cq;
    logic [QPTR_W-1:0] sq_head;
  } mbo_cpl_append_t;

  // CQE write in flight
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [QID_W-1:0] qid;
    mbo_cqe_done_t    cqe;
  } mbo_cpl_cqe_ent_t;

endpackage
