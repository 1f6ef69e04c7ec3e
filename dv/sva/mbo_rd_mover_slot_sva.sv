// Read mover slot table checker

module mbo_rd_mover_slot_sva
  import mbo_rd_mover_pkg::*;
#(
    parameter  int SLOTS        = RD_SLOTS,
    localparam int SLOT_W       = $clog2(SLOTS),
    localparam int SLOT_COUNT_W = $clog2(SLOTS + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    r_valid_s1,
    input logic [      SLOT_W-1:0] r_slot_s1,
    input logic [       SLOTS-1:0] slot_done,
    input logic                    read_s1,
    input logic                    ar_in_ready,
    input logic [SLOT_COUNT_W-1:0] slot_used,
    input logic [      SLOT_W-1:0] head_ptr,
    input logic                    head_entry_match,
    input logic                    head_state_match,
    input logic                    head_beat_match
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Check the reads
  a_r_slot_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_s1 |-> !slot_done[r_slot_s1])
  else $error("read data for slot %0d that holds no outstanding read", r_slot_s1);

  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_s1 |-> ar_in_ready)
  else $error("read queued with the AR FIFO full");

  // Keep the registered head copy equal to the slot it stands for
  a_head_entry_copy :
  assert property (@(posedge clk) disable iff (!rst_n) slot_used != '0 |-> head_entry_match)
  else $error("head copy differs from slot %0d", head_ptr);

  a_head_state_copy :
  assert property (@(posedge clk) disable iff (!rst_n) head_state_match)
  else $error("head done or error copy differs from slot %0d", head_ptr);

  a_head_beat_copy :
  assert property (@(posedge clk) disable iff (!rst_n) head_beat_match)
  else $error("buffer read beat differs from the head entry beat");

  /* verilator lint_on SYNCASYNCNET */

endmodule
