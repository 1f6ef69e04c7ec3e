// PRP list read checker

module mbo_prp_list_read_sva (
    input logic clk,
    input logic rst_n,
    input logic issue_valid,
    input logic issue_id_free,
    input logic beat_valid,
    input logic beat_expected
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Keep one read per ID
  a_issue_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_id_free)
  else $error("list read issued on an ID still in flight");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_expected)
  else $error("list read beat on an ID with no read in flight");

  /* verilator lint_on SYNCASYNCNET */

endmodule
