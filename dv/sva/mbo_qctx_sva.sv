// Queue context store checker

module mbo_qctx_sva
  import mbo_pkg::*;
#(
    parameter  int NUM_QUEUES     = 129,
    parameter  int ERR_FIFO_DEPTH = 4,
    localparam int INDEX_W        = $clog2(NUM_QUEUES)
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           ctrl_qctx_op_valid,
    input logic                                           qctx_ctrl_op_ready,
    input logic                                           qctx_ctrl_op_done_valid,
    input logic                                           qctx_regs_qinfo_valid,
    input logic                                           qctx_arb_claim_done_valid,
    input mbo_claim_done_t                                qctx_arb_claim_done,
    input logic                                           qctx_fetch_claim_valid,
    input mbo_claim_t                                     qctx_fetch_claim,
    input logic            [              NUM_QUEUES-1:0] qctx_arb_sq_ready,
    input logic            [              NUM_QUEUES-1:0] qctx_parse_sq_valid,
    input logic            [              NUM_QUEUES-1:0] qctx_parse_sq_deleting,
    input logic                                           qctx_cpl_post_rsp_valid,
    input mbo_post_rsp_t                                  qctx_cpl_post_rsp,
    input logic                                           qctx_err_valid,
    input mbo_err_rec_t                                   qctx_err_record,
    input logic                                           ctrl_busy,
    input logic                                           sq_err_valid,
    input logic                                           cq_err_valid,
    input logic                                           err_push,
    input logic            [$clog2(ERR_FIFO_DEPTH+1)-1:0] err_fifo_count,
    input logic                                           sq_finish_valid,
    input logic                                           flight_checked,
    input logic                                           flight_checked_empty,
    input logic                                           flight_claimed,
    input logic                                           flight_claimed_full,
    input logic                                           flight_created,
    input logic            [                 INDEX_W-1:0] flight_create_index,
    input logic                                           flight_create_counted,
    input logic            [              NUM_QUEUES-1:0] flight_idle
);

  /* verilator lint_off SYNCASYNCNET */

  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_W = $clog2(PAGE_BYTES);
  localparam int COUNT_W = $clog2(ERR_FIFO_DEPTH + 1);

  logic               flight_created_q;
  logic [INDEX_W-1:0] flight_create_index_q;

  // Keep the last create for the idle check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_created_q      <= 1'b0;
      flight_create_index_q <= '0;
    end else begin
      flight_created_q      <= flight_created;
      flight_create_index_q <= flight_create_index;
    end
  end

  // Deletes waiting for their entries
  a_finish_needs_delete :
  assert property (@(posedge clk) disable iff (!rst_n) sq_finish_valid |-> ctrl_busy)
  else $error("SQ finish sent without an outstanding delete");

  a_flight_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) flight_checked |-> !flight_checked_empty)
  else $error("entry checked for an SQ with no claimed entry in flight");

  a_flight_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) flight_claimed |-> !flight_claimed_full)
  else $error("claim on an SQ whose count of entries in flight is full");

  a_flight_create_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_created_q |-> flight_idle[flight_create_index_q])
  else $error("SQ not idle in the cycle after its create");

  // Cover a create that finds entries of the queue's last life still counted
  c_flight_create_counted :
  cover property (@(posedge clk) disable iff (!rst_n) flight_created && flight_create_counted);

  // Controller replies
  a_done_needs_op :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_ctrl_op_done_valid |-> ctrl_busy)
  else $error("op_done without an outstanding controller op");

  a_qinfo_needs_op :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_regs_qinfo_valid |-> ctrl_busy)
  else $error("qinfo without an outstanding controller op");

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_ctrl_op_ready == !ctrl_busy)
  else $error("controller ready does not follow the busy flag");

  // Queue flags
  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (qctx_arb_sq_ready & ~qctx_parse_sq_valid) == '0)
  else $error("SQ ready while not valid");

  a_ready_not_deleting :
  assert property (@(posedge clk) disable iff (!rst_n)
      (qctx_arb_sq_ready & qctx_parse_sq_deleting) == '0)
  else $error("SQ ready while deleting");

  a_deleting_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (qctx_parse_sq_deleting & ~qctx_parse_sq_valid) == '0)
  else $error("SQ deleting while not valid");

  // Claim results
  a_claim_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      qctx_arb_claim_done_valid == qctx_fetch_claim_valid)
  else $error("claim results to the arbiter and the fetcher differ in timing");

  a_claim_match :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_fetch_claim_valid |->
      qctx_fetch_claim.gq == qctx_arb_claim_done.gq
      && qctx_fetch_claim.count == qctx_arb_claim_done.count)
  else $error("claim results to the arbiter and the fetcher disagree");

  a_claim_limit :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_arb_claim_done_valid |->
      qctx_arb_claim_done.count <= qctx_arb_claim_done.limit
      && qctx_arb_claim_done.count <= CLAIM_W'(FETCH_MAX_ENTRIES))
  else $error("claim count above its limit");

  a_claim_page :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_fetch_claim_valid |->
      (PAGE_W + 1)'(qctx_fetch_claim.addr[PAGE_W-1:0])
      + (PAGE_W + 1)'(qctx_fetch_claim.count) * (PAGE_W + 1)'(SQE_BYTES)
      <= (PAGE_W + 1)'(PAGE_BYTES))
  else $error("claim crosses a 4 KiB boundary");

  // Post results
  a_full_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      qctx_cpl_post_rsp_valid && qctx_cpl_post_rsp.full |-> qctx_cpl_post_rsp.valid)
  else $error("full reported for a missing CQ");

  // Doorbell records
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(sq_err_valid && cq_err_valid))
  else $error("SQ and CQ pipelines reported in one cycle");

  a_record_tagless :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_err_valid |->
      !qctx_err_record.tag_valid)
  else $error("queue record carries a tag");

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) err_fifo_count <= COUNT_W'(ERR_FIFO_DEPTH))
  else $error("record FIFO count out of range");

  // Cover a drop to show the overflow path is reached
  c_record_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_push && err_fifo_count == COUNT_W'(ERR_FIFO_DEPTH) && !ctrl_qctx_op_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule
