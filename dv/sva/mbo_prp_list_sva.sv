// PRP list checker

module mbo_prp_list_sva (
    input logic clk,
    input logic rst_n,
    input logic free_any,
    input logic free_idle,
    input logic release_any,
    input logic release_resident,
    input logic issue_valid,
    input logic issue_chain,
    input logic issue_within,
    input logic issue_id_free,
    input logic issue_reads_room,
    input logic beat_valid,
    input logic beat_expected,
    input logic lookup_read,
    input logic lookup_hit,
    input logic fill_write
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Free a slot only after its reads
  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n) free_any |-> free_idle)
  else $error("list slot freed with a list read outstanding");

  // Release only with the first group resident
  a_release_resident :
  assert property (@(posedge clk) disable iff (!rst_n) release_any |-> release_resident)
  else $error("list command released before its first group arrived");

  // Read no entry past the transfer
  a_issue_within :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && !issue_chain |-> issue_within)
  else $error("list read goes past the last entry the transfer needs");

  // Keep one read per ID
  a_issue_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_id_free)
  else $error("list read issued on an ID still in flight");

  a_issue_reads_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_reads_room)
  else $error("list slot read count overflows");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_expected)
  else $error("list read beat on an ID with no read in flight");

  // Serve lookups from resident banks only
  a_lookup_hit :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read |-> lookup_hit && !fill_write)
  else $error("list cache read without a resident entry or against a fill");

  /* verilator lint_on SYNCASYNCNET */

endmodule
