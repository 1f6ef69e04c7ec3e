// Queue context store

module mbo_qctx
  import mbo_pkg::*;
  import mbo_qctx_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Controller
    input  logic           ctrl_qctx_op_valid,
    output logic           qctx_ctrl_op_ready,
    input  mbo_qop_t       ctrl_qctx_op,
    output logic           qctx_ctrl_op_done_valid,
    output logic     [3:0] qctx_ctrl_op_status,

    // Register block
    input  logic           regs_qctx_commit_valid,
    output logic           qctx_regs_commit_ready,
    input  mbo_db_commit_t regs_qctx_commit,
    output logic           qctx_regs_qinfo_valid,
    output mbo_qinfo_t     qctx_regs_qinfo,

    // Submission arbiter
    input  logic                                  arb_qctx_claim_valid,
    output logic                                  qctx_arb_claim_ready,
    input  mbo_claim_req_t                        arb_qctx_claim,
    output logic                                  qctx_arb_claim_done_valid,
    output mbo_claim_done_t                       qctx_arb_claim_done,
    output logic            [NUM_QUEUES-1:0]      qctx_arb_sq_ready,
    output logic            [NUM_QUEUES-1:0][1:0] qctx_arb_sq_prio,

    // Submission fetcher
    output logic        qctx_fetch_claim_valid,
    output mbo_claim_t  qctx_fetch_claim,
    input  logic        fetch_qctx_retire_valid,
    output logic        qctx_fetch_retire_ready,
    input  mbo_retire_t fetch_qctx_retire,

    // Command parser
    output logic [NUM_QUEUES-1:0] qctx_parse_sq_valid,
    output logic [NUM_QUEUES-1:0] qctx_parse_sq_deleting,
    output logic [NUM_QUEUES-1:0][GQ_W-1:0] qctx_parse_sq_cq,
    output logic [NUM_QUEUES-1:0][CQ_GEN_W-1:0] qctx_parse_cq_gen,
    input  logic                  parse_qctx_checked_valid,
    input  logic [      GQ_W-1:0] parse_qctx_checked_gq,

    // Function state
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,

    // Completion engine
    input  logic                         cpl_qctx_head_valid,
    output logic                         qctx_cpl_head_ready,
    input  logic          [    GQ_W-1:0] cpl_qctx_head_gq,
    output logic                         qctx_cpl_head_rsp_valid,
    output mbo_head_rsp_t                qctx_cpl_head_rsp,
    input  logic                         cpl_qctx_post_valid,
    output logic                         qctx_cpl_post_ready,
    input  logic          [    GQ_W-1:0] cpl_qctx_post_gq,
    input  logic          [CQ_GEN_W-1:0] cpl_qctx_post_gen,
    output logic                         qctx_cpl_post_rsp_valid,
    output mbo_post_rsp_t                qctx_cpl_post_rsp,
    output logic                         qctx_cpl_cq_head_valid,
    output logic          [    GQ_W-1:0] qctx_cpl_cq_head_gq,
    output logic                         qctx_cpl_cq_deleted_valid,
    output logic          [    GQ_W-1:0] qctx_cpl_cq_deleted_gq,

    // Error records
    output logic         qctx_err_valid,
    input  logic         err_qctx_ready,
    output mbo_err_rec_t qctx_err_record,
    output logic         qctx_err_drop
);

  localparam int ERR_FIFO_DEPTH = 4;
  localparam int DROP_COUNT_W = 16;

  logic                                           ctrl_busy;
  // verilator lint_off UNUSEDSIGNAL
  // The held request is read for its create fields only. The op and gq are read from the
  // request as it is accepted, and fn is not needed.
  mbo_qop_t                                       ctrl_op;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           ctrl_accept;
  logic                                           ctrl_sq;
  logic                                           ctrl_cq;
  logic                                           sq_finish_valid;
  logic            [                    GQ_W-1:0] sq_finish_gq;
  logic                                           sq_hold;
  logic                                           commit_sq;
  logic                                           commit_cq;
  logic                                           sq_op_valid_s0;
  mbo_qctx_sq_op_t                                sq_op_s0;
  logic                                           cq_op_valid_s0;
  mbo_qctx_cq_op_t                                cq_op_s0;

  logic                                           sq_done_valid;
  logic            [          STATUS_FIELD_W-1:0] sq_done_status;
  logic                                           cq_done_valid;
  logic            [          STATUS_FIELD_W-1:0] cq_done_status;
  logic                                           sq_qinfo_valid;
  mbo_qinfo_t                                     sq_qinfo;
  logic                                           cq_qinfo_valid;
  mbo_qinfo_t                                     cq_qinfo;
  logic                                           sq_err_valid;
  mbo_err_rec_t                                   sq_err_record;
  logic                                           cq_err_valid;
  mbo_err_rec_t                                   cq_err_record;
  logic            [              NUM_QUEUES-1:0] cq_valid;

  logic                                           err_push;
  logic                                           err_fifo_ready;
  mbo_err_rec_t                                   err_push_record;
  // verilator lint_off UNUSEDSIGNAL
  // The FIFO count and the drop count are read by the bound checker and the testbench only.
  logic            [$clog2(ERR_FIFO_DEPTH+1)-1:0] err_fifo_count;
  logic            [            DROP_COUNT_W-1:0] err_drop_count;
  // verilator lint_on UNUSEDSIGNAL

  // Accept one controller operation at a time
  // A finish belongs to the outstanding delete, so it never meets a controller operation.
  assign qctx_ctrl_op_ready = !ctrl_busy;
  assign ctrl_accept        = ctrl_qctx_op_valid && !ctrl_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_busy <= 1'b0;
    end else if (ctrl_accept) begin
      ctrl_busy <= 1'b1;
    end else if (qctx_ctrl_op_done_valid) begin
      ctrl_busy <= 1'b0;
    end
  end

  // Hold the request, because create reads its fields in S2 and S3
  always_ff @(posedge clk) begin
    if (ctrl_accept) begin
      ctrl_op <= ctrl_qctx_op;
    end
  end

  // Rank the clients
  assign ctrl_sq   = ctrl_accept && (ctrl_qctx_op.op == QOP_CREATE_SQ
      || ctrl_qctx_op.op == QOP_DELETE_SQ);
  assign ctrl_cq   = ctrl_accept && (ctrl_qctx_op.op == QOP_CREATE_CQ
      || ctrl_qctx_op.op == QOP_DELETE_CQ);
  assign commit_sq = regs_qctx_commit_valid && !regs_qctx_commit.is_cq;
  assign commit_cq = regs_qctx_commit_valid && regs_qctx_commit.is_cq;

  assign sq_hold = ctrl_sq || sq_finish_valid;
  assign qctx_fetch_retire_ready = !sq_hold;
  assign qctx_regs_commit_ready  = regs_qctx_commit.is_cq ? !ctrl_cq
      : !(sq_hold || fetch_qctx_retire_valid);
  assign qctx_cpl_head_ready = !(sq_hold || fetch_qctx_retire_valid || commit_sq);
  assign qctx_arb_claim_ready    = !(sq_hold || fetch_qctx_retire_valid || commit_sq
      || cpl_qctx_head_valid);
  assign qctx_cpl_post_ready = !(ctrl_cq || commit_cq);

  // Select the SQ operation
  always_comb begin
    sq_op_valid_s0 = 1'b1;
    sq_op_s0       = '0;
    if (sq_finish_valid) begin
      sq_op_s0.kind = SQOP_FINISH;
      sq_op_s0.gq   = sq_finish_gq;
    end else if (ctrl_sq) begin
      sq_op_s0.kind = (ctrl_qctx_op.op == QOP_CREATE_SQ) ? SQOP_CREATE : SQOP_DELETE;
      sq_op_s0.gq   = ctrl_qctx_op.gq;
    end else if (fetch_qctx_retire_valid) begin
      sq_op_s0.kind   = SQOP_RETIRE;
      sq_op_s0.gq     = fetch_qctx_retire.gq;
      sq_op_s0.count  = fetch_qctx_retire.count;
      sq_op_s0.failed = fetch_qctx_retire.failed;
    end else if (commit_sq) begin
      sq_op_s0.kind  = SQOP_TAIL;
      sq_op_s0.gq    = regs_qctx_commit.gq;
      sq_op_s0.value = regs_qctx_commit.value;
    end else if (cpl_qctx_head_valid) begin
      sq_op_s0.kind = SQOP_HEAD;
      sq_op_s0.gq   = cpl_qctx_head_gq;
    end else if (arb_qctx_claim_valid) begin
      sq_op_s0.kind  = SQOP_CLAIM;
      sq_op_s0.gq    = arb_qctx_claim.gq;
      sq_op_s0.count = arb_qctx_claim.limit;
    end else begin
      sq_op_valid_s0 = 1'b0;
    end
  end

  // Select the CQ operation
  // Take a post by default and let its valid set only cq_op_valid_s0. The completion engine
  // forms that valid late from the function state, and the op_s1 flops must not wait for it.
  assign cq_op_valid_s0 = ctrl_cq || commit_cq || cpl_qctx_post_valid;

  always_comb begin
    cq_op_s0       = '0;
    cq_op_s0.kind  = CQOP_POST;
    cq_op_s0.gq    = cpl_qctx_post_gq;
    if (ctrl_cq) begin
      cq_op_s0.kind = (ctrl_qctx_op.op == QOP_CREATE_CQ) ? CQOP_CREATE : CQOP_DELETE;
      cq_op_s0.gq   = ctrl_qctx_op.gq;
    end else if (commit_cq) begin
      cq_op_s0.kind  = CQOP_HEAD;
      cq_op_s0.gq    = regs_qctx_commit.gq;
      cq_op_s0.value = regs_qctx_commit.value;
    end
  end

  // Run both pipelines
  mbo_qctx_sq #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_sq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .op_valid_s0              (sq_op_valid_s0),
      .op_s0                    (sq_op_s0),
      .create_base              (ctrl_op.base[HADDR_W-1:PAGE_SHIFT]),
      .create_size_m1           (ctrl_op.size_m1),
      .create_cq_gq             (ctrl_op.cq_gq),
      .create_prio              (ctrl_op.prio),
      .cq_valid                 (cq_valid),
      .ctrl_all_fn_state        (ctrl_all_fn_state),
      .parse_qctx_checked_valid (parse_qctx_checked_valid),
      .parse_qctx_checked_gq    (parse_qctx_checked_gq),
      .sq_finish_valid          (sq_finish_valid),
      .sq_finish_gq             (sq_finish_gq),
      .qctx_arb_claim_done_valid(qctx_arb_claim_done_valid),
      .qctx_arb_claim_done      (qctx_arb_claim_done),
      .qctx_fetch_claim_valid   (qctx_fetch_claim_valid),
      .qctx_fetch_claim         (qctx_fetch_claim),
      .qctx_cpl_head_rsp_valid  (qctx_cpl_head_rsp_valid),
      .qctx_cpl_head_rsp        (qctx_cpl_head_rsp),
      .sq_done_valid            (sq_done_valid),
      .sq_done_status           (sq_done_status),
      .sq_qinfo_valid           (sq_qinfo_valid),
      .sq_qinfo                 (sq_qinfo),
      .sq_err_valid             (sq_err_valid),
      .sq_err_record            (sq_err_record),
      .qctx_arb_sq_ready        (qctx_arb_sq_ready),
      .qctx_arb_sq_prio         (qctx_arb_sq_prio),
      .qctx_parse_sq_valid      (qctx_parse_sq_valid),
      .qctx_parse_sq_deleting   (qctx_parse_sq_deleting),
      .qctx_parse_sq_cq         (qctx_parse_sq_cq)
  );

  mbo_qctx_cq #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_cq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .op_valid_s0              (cq_op_valid_s0),
      .op_s0                    (cq_op_s0),
      .post_gen_s0              (cpl_qctx_post_gen),
      .create_base              (ctrl_op.base[HADDR_W-1:PAGE_SHIFT]),
      .create_size_m1           (ctrl_op.size_m1),
      .create_vector            (ctrl_op.vector),
      .create_ien               (ctrl_op.ien),
      .qctx_cpl_post_rsp_valid  (qctx_cpl_post_rsp_valid),
      .qctx_cpl_post_rsp        (qctx_cpl_post_rsp),
      .qctx_cpl_cq_head_valid   (qctx_cpl_cq_head_valid),
      .qctx_cpl_cq_head_gq      (qctx_cpl_cq_head_gq),
      .qctx_cpl_cq_deleted_valid(qctx_cpl_cq_deleted_valid),
      .qctx_cpl_cq_deleted_gq   (qctx_cpl_cq_deleted_gq),
      .cq_done_valid            (cq_done_valid),
      .cq_done_status           (cq_done_status),
      .cq_qinfo_valid           (cq_qinfo_valid),
      .cq_qinfo                 (cq_qinfo),
      .cq_err_valid             (cq_err_valid),
      .cq_err_record            (cq_err_record),
      .cq_valid                 (cq_valid),
      .qctx_parse_cq_gen        (qctx_parse_cq_gen)
  );

  // Merge controller replies and queue info
  // Only one controller operation is outstanding, so the two pipelines never answer together.
  assign qctx_ctrl_op_done_valid = sq_done_valid || cq_done_valid;
  assign qctx_ctrl_op_status     = sq_done_valid ? sq_done_status : cq_done_status;
  assign qctx_regs_qinfo_valid   = sq_qinfo_valid || cq_qinfo_valid;
  assign qctx_regs_qinfo         = sq_qinfo_valid ? sq_qinfo : cq_qinfo;

  // Queue the doorbell records
  // Commits arrive one a cycle on one port, so the two pipelines never report together.
  assign err_push                = sq_err_valid || cq_err_valid;
  assign err_push_record         = sq_err_valid ? sq_err_record : cq_err_record;

  mbo_fifo #(
      .WIDTH(ERR_REC_W),
      .DEPTH(ERR_FIFO_DEPTH)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_push),
      .in_ready (err_fifo_ready),
      .in_data  (err_push_record),
      .out_valid(qctx_err_valid),
      .out_ready(err_qctx_ready),
      .out_data (qctx_err_record),
      .count    (err_fifo_count)
  );

  // Report and count records dropped on a full FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qctx_err_drop <= 1'b0;
    end else begin
      qctx_err_drop <= err_push && !err_fifo_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_drop_count <= '0;
    end else if (err_push && !err_fifo_ready && err_drop_count != '1) begin
      err_drop_count <= err_drop_count + 1'b1;
    end
  end

endmodule
