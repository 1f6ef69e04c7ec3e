// Pending-tail table checker

module mbo_regs_db_sva
  import mbo_pkg::*;
#(
    parameter  int NUM_QUEUES = 129,
    localparam int ENTRIES    = 2 * NUM_QUEUES,
    localparam int ENTRY_W    = $clog2(ENTRIES)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               lookup_valid_s2,
    input logic [ENTRY_W-1:0] lookup_entry_s2,
    input logic               update_valid_s4,
    input logic [ENTRY_W-1:0] update_entry_s4,
    input logic [ENTRIES-1:0] pending,
    input logic [ENTRIES-1:0] exists,
    input logic               qinfo_valid,
    input logic [ENTRY_W-1:0] qinfo_entry,
    input logic               drain_valid_s2,
    input logic [ENTRY_W-1:0] drain_entry_s2,
    input logic               commit_push_s3,
    input logic               commit_fifo_ready
);

  // Lookups stay in range
  a_lookup_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid_s2 |-> {1'b0, lookup_entry_s2} < (ENTRY_W + 1)'(ENTRIES))
  else $error("lookup of entry %0d outside the table", lookup_entry_s2);

  // An update follows its own lookup
  a_update_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid_s4 |-> $past(
      lookup_valid_s2, 2
  ) && (update_entry_s4 == $past(
      lookup_entry_s2, 2
  )))
  else $error("update of entry %0d without a matching lookup", update_entry_s4);

  // Only existing queues are pending
  a_pending_exists :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~exists) == '0)
  else $error("pending entry of a queue that does not exist");

  // The drain reads only pending entries
  // A delete in the cycle the drain picks its entry clears the pending bit under the drain, so
  // that entry counts if it was pending and wiped in the cycle before.
  logic [ENTRIES-1:0] pending_q;
  logic               wipe_valid_q;
  logic [ENTRY_W-1:0] wipe_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      wipe_valid_q <= 1'b0;
      wipe_entry_q <= '0;
    end else begin
      pending_q    <= pending;
      wipe_valid_q <= qinfo_valid;
      wipe_entry_q <= qinfo_entry;
    end
  end

  a_drain_pending :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid_s2 |-> pending[drain_entry_s2]
      || (pending_q[drain_entry_s2] && wipe_valid_q && wipe_entry_q == drain_entry_s2))
  else $error("drain of entry %0d that is not pending", drain_entry_s2);

  a_drain_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid_s2 && $past(
      drain_valid_s2
  ) |-> drain_entry_s2 != $past(
      drain_entry_s2
  ))
  else $error("entry %0d drained in two consecutive cycles", drain_entry_s2);

  // The commit FIFO has room for every drain
  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit_push_s3 |-> commit_fifo_ready)
  else $error("commit pushed into a full FIFO");

endmodule
