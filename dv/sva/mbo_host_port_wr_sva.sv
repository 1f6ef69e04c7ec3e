// Host port write side checker

module mbo_host_port_wr_sva (
    input logic clk,
    input logic rst_n,
    input logic settle_valid,
    input logic fate_in_ready,
    input logic fate_valid,
    input logic wsteer_valid,
    input logic wsteer_drop,
    input logic w_move
);

  /* verilator lint_off SYNCASYNCNET */

  // The settle queue never fills, since it holds at most the steering FIFO's entries
  a_fate_room :
  assert property (@(posedge clk) disable iff (!rst_n) settle_valid |-> fate_in_ready)
  else $error("settle queue full");

  // A sent burst moves only once its AW has settled
  a_fate_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_move && wsteer_valid && !wsteer_drop |-> fate_valid)
  else $error("W beat of a sent burst before its AW settled");

  /* verilator lint_on SYNCASYNCNET */

endmodule
