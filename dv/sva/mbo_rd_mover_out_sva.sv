// Read mover output checker

module mbo_rd_mover_out_sva (
    input logic clk,
    input logic rst_n,
    input logic out_push,
    input logic out_in_ready
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Keep the output FIFO from overflowing
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready)
  else $error("beat pushed with the output FIFO full");

  /* verilator lint_on SYNCASYNCNET */

endmodule
