// Read mover request checker

module mbo_rd_mover_req_sva
  import mbo_rd_mover_pkg::*;
#(
    parameter  int SLOTS        = RD_SLOTS,
    localparam int SLOT_COUNT_W = $clog2(SLOTS + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    rd_walk_req_valid,
    input logic                    walk_rd_req_ready,
    input logic [SLOT_COUNT_W-1:0] slot_req_used,
    input logic [  AR_COUNT_W-1:0] req_inflight,
    input logic                    track_in_ready,
    input logic                    track_valid,
    input logic                    slot_req_rsp_valid_s1
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Keep the slots and the tracking FIFO from overflowing
  a_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(slot_req_used) + 32'(req_inflight) <= SLOTS)
  else $error("%0d slots used with %0d requests in flight", slot_req_used, req_inflight);

  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_walk_req_valid && walk_rd_req_ready |->
      track_in_ready)
  else $error("request issued with the tracking FIFO full");

  a_track_present :
  assert property (@(posedge clk) disable iff (!rst_n) slot_req_rsp_valid_s1 |-> track_valid)
  else $error("walker response without a request outstanding");

  /* verilator lint_on SYNCASYNCNET */

endmodule
