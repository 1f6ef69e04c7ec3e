// Fetcher delivery checker

module mbo_sq_fetch_fv_sva
  import mbo_pkg::*;
#(
    parameter int QUEUE_ID_W = 2,
    parameter int NUMBER_W = 4,
    parameter int WORD_W = 13,
    parameter int SLOT_COUNT_W = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sqe_pop,
    input logic                    watch_pop,
    input logic [        GQ_W-1:0] sqe_gq,
    input logic [  QUEUE_ID_W-1:0] sqe_data_gq,
    input logic [      WORD_W-1:0] low_addr,
    input logic [      WORD_W-1:0] high_addr,
    input logic [    NUMBER_W-1:0] sqe_number,
    input logic [    NUMBER_W-1:0] delivered,
    input logic [    NUMBER_W-1:0] held,
    input logic [SLOT_COUNT_W-1:0] slots_used,
    input logic                    retire_pop,
    input logic                    retire_valid,
    input logic [     CLAIM_W-1:0] retire_count,
    input logic [    NUMBER_W-1:0] unretired,
    input logic                    ar_valid,
    input logic                    ar_admin,
    input logic                    ar_on_shared,
    input logic                    ar_held,
    input logic                    shared_full,
    input logic                    shared_room,
    input logic                    admin_queued
);

  /* verilator lint_off SYNCASYNCNET */

  localparam logic [NUMBER_W-1:0] HELD_MAX = NUMBER_W'(FETCH_SLOTS * FETCH_MAX_ENTRIES);
  // Retires of two slots can wait in the fetcher after their slots are free again
  localparam logic [NUMBER_W-1:0] UNRETIRED_MAX = NUMBER_W'((FETCH_SLOTS + 2) * FETCH_MAX_ENTRIES);

  // Entry identity
  a_entry_queue :
  assert property (@(posedge clk) disable iff (!rst_n) sqe_pop |-> GQ_W'(sqe_data_gq) == sqe_gq)
  else $error("entry of queue %0d delivered as queue %0d", sqe_data_gq, sqe_gq);

  a_entry_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqe_pop |-> high_addr == low_addr + WORD_W'(HBEAT_BYTES))
  else $error("entry halves from %0h and %0h", low_addr, high_addr);

  // Ring order and count of the watched queue
  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n) watch_pop |-> sqe_number == delivered)
  else $error("entry %0d delivered where %0d was due", sqe_number, delivered);

  a_none_unclaimed :
  assert property (@(posedge clk) disable iff (!rst_n) held <= HELD_MAX)
  else $error("more entries delivered than claimed");

  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used == '0 |-> held == '0)
  else $error("%0d claimed entries missing with every slot free", held);

  // Retires of the watched queue
  a_retire_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_pop |-> retire_count != '0 && retire_count <= CLAIM_W'(FETCH_MAX_ENTRIES))
  else $error("retire of %0d entries", retire_count);

  a_none_retired_unclaimed :
  assert property (@(posedge clk) disable iff (!rst_n) unretired <= UNRETIRED_MAX)
  else $error("more entries retired than claimed");

  a_all_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      slots_used == '0 && !retire_valid |-> unretired == '0)
  else $error("%0d claimed entries never retired with every slot free", unretired);

  // Reads of the shared ID
  a_shared_id_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_on_shared |-> !shared_full)
  else $error("read offered on the shared ID with every host place of it taken");

  a_admin_id :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_admin |-> ar_on_shared)
  else $error("admin read offered off the shared ID");

  a_admin_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ar_held && admin_queued && shared_room |-> ar_valid && ar_admin)
  else $error("admin read held back while the shared ID has room and no offer waits");

  /* verilator lint_on SYNCASYNCNET */

endmodule
