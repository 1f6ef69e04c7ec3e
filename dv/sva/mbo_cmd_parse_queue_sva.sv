// Dispatch queue checker

module mbo_cmd_parse_queue_sva
  import mbo_pkg::*;
#(
    parameter  int DEPTH   = 6,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int SLOT_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [MAX_FUNCS-1:0][EPOCH_W-1:0] fn_epoch,
    input logic                              in_valid,
    input logic                              in_ready,
    input logic                              head_valid,
    input logic                              head_pop,
    input logic                              drain_done,
    input logic [   SLOT_W-1:0]              drain_slot,
    input logic [   SLOT_W-1:0]              read_pointer,
    input logic [    DEPTH-1:0]              slot_used,
    input logic [    DEPTH-1:0]              slot_dead,
    input logic [     FN_W-1:0]              drain_fn,
    input logic [  EPOCH_W-1:0]              drain_epoch,
    input logic [  COUNT_W-1:0]              count
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready)
  else $error("dispatch queue push without room");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) (count <= COUNT_W'(DEPTH)) && ($countones(
      slot_used
  ) == 32'(count)))
  else $error("dispatch queue holds %0d entries in %0d used slots", count, $countones(slot_used));

  a_head_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid)
  else $error("dispatch head retired while not valid");

  // A drain closes a live stale entry behind the head, once
  a_drain_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_done |-> (drain_slot != read_pointer) && slot_used[drain_slot] && !slot_dead[drain_slot])
  else $error("drain of slot %0d, which is the head, empty or already drained", drain_slot);

  a_drain_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_done |-> fn_epoch[drain_fn] != drain_epoch)
  else $error("drain of an entry of function %0d in its current epoch", drain_fn);

  a_dead_only_used :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_dead & ~slot_used) == '0)
  else $error("drained mark on an empty slot");

  /* verilator lint_on SYNCASYNCNET */

endmodule
