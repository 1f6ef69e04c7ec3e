// PRP list issue checker

module mbo_prp_list_issue_sva (
    input logic clk,
    input logic rst_n,
    input logic issue_valid,
    input logic issue_chain,
    input logic issue_within,
    input logic issue_reads_room
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Read no entry past the transfer
  a_issue_within :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && !issue_chain |-> issue_within)
  else $error("list read goes past the last entry the transfer needs");

  // Keep the slot read count in range
  a_issue_reads_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_reads_room)
  else $error("list slot read count overflows");

  /* verilator lint_on SYNCASYNCNET */

endmodule
