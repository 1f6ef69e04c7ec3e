// Read mover drain checker

module mbo_rd_mover_drain_sva
  import mbo_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             host_step,
    input logic [TAG_W-1:0] head_tag,
    input logic [TAG_W-1:0] cmd_tag
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Drain only the command that owns the head slot
  a_head_owner :
  assert property (@(posedge clk) disable iff (!rst_n) host_step |-> head_tag == cmd_tag)
  else $error("head slot of tag %0d drained for command %0d", head_tag, cmd_tag);

  /* verilator lint_on SYNCASYNCNET */

endmodule
