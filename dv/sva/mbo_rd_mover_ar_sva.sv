// Read mover AR queue checker

module mbo_rd_mover_ar_sva
  import mbo_pkg::*;
  import mbo_rd_mover_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic [AR_COUNT_W-1:0] count,
    input logic                  rd_hport_ar_valid,
    input logic                  hport_rd_ar_ready,
    input logic                  drop_valid,
    input logic                  head_kill,
    input logic                  head_offered,
    input logic                  stop_valid,
    input logic [     TAG_W-1:0] stop_tag,
    input logic                  cut_valid,
    input logic [     TAG_W-1:0] cut_tag,
    input logic [     TAG_W-1:0] push_tag,
    input logic [     TAG_W-1:0] head_tag
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Check the occupancy
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready)
  else $error("read queued with the AR queue full");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= AR_COUNT_W'(AR_DEPTH))
  else $error("AR queue holds %0d entries", count);

  // Drop only a killed head that was never offered
  a_drop_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> count != '0 && head_kill && !head_offered && !rd_hport_ar_valid)
  else $error("AR queue dropped a head that was offered or not killed");

  // Take no new read of a tag in the cycle of its cut
  a_no_push_at_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(push_valid && cut_valid && push_tag == cut_tag))
  else $error("read of tag %0d queued in the cycle of its cut", cut_tag);

  // Offer no read of a tag once its stop has been seen
  a_no_offer_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_valid && count != '0 && head_tag == stop_tag && !drop_valid &&
      !(rd_hport_ar_valid && hport_rd_ar_ready) |=> !rd_hport_ar_valid || head_offered)
  else $error("read of stopped tag %0d offered after its stop", stop_tag);

  /* verilator lint_on SYNCASYNCNET */

endmodule
