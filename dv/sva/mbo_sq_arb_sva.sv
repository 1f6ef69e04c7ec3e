// Submission arbiter checker

module mbo_sq_arb_sva
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS  = 1,
    parameter int NUM_QUEUES = 129
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            arb_qctx_claim_valid,
    input mbo_claim_req_t                                  arb_qctx_claim,
    input logic                                            qctx_arb_claim_done_valid,
    input logic           [                TAG_W-1:0]      parse_all_io_free,
    input logic           [            MAX_FUNCS-1:0][6:0] parse_all_admin_free,
    input logic                                            grant,
    input logic           [                 GQ_W-1:0]      win_gq,
    input logic           [           NUM_QUEUES-1:0]      in_flight,
    input logic           [$clog2(FETCH_SLOTS+1)-1:0]      fetch_credit,
    input logic           [                TAG_W-1:0]      io_promised_now,
    input logic           [            NUM_FUNCS-1:0][6:0] admin_promised_now,
    input logic                                            note_ready,
    input logic                                            note_valid,
    input logic           [                      8:0]      wrr_credit,
    input logic           [                      8:0]      wrr_reserved
);

  /* verilator lint_off SYNCASYNCNET */

  localparam int INDEX_W = $clog2(NUM_QUEUES);
  localparam int CREDIT_W = $clog2(FETCH_SLOTS + 1);

  // Claim request
  a_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n) arb_qctx_claim_valid |->
      arb_qctx_claim.limit >= CLAIM_W'(1) && arb_qctx_claim.limit <= CLAIM_W'(FETCH_MAX_ENTRIES))
  else $error("claim limit out of range");

  a_grant_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !in_flight[INDEX_W'(win_gq)])
  else $error("granted a queue whose claim is still in flight");

  a_grant_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> fetch_credit != '0)
  else $error("granted without a free fetch slot");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_credit <= CREDIT_W'(FETCH_SLOTS))
  else $error("fetch credit above the slot count");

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
  end

  // Weighted credit promised to claims in flight stays within the credit
  a_wrr_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) wrr_reserved <= wrr_credit)
  else $error("weighted credit over-promised");

  /* verilator lint_on SYNCASYNCNET */

endmodule
