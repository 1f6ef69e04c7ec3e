// Host port address channel checker

module mbo_host_port_addr_sva (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic send,
    input logic block,
    input logic held_valid,
    input logic held_enabled,
    input logic cancel,
    input logic settle_valid,
    input logic settle_cancel
);

  /* verilator lint_off SYNCASYNCNET */

  // Nothing is granted while an address is held
  a_no_grant_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !take)
  else $error("address granted while another is held");

  a_take_kind :
  assert property (@(posedge clk) disable iff (!rst_n) take == (send || block) && !(send && block))
  else $error("grant is neither or both of send and block");

  // Only a held address of a disabled function is cancelled
  a_cancel_held :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> held_valid && !held_enabled)
  else $error("cancel without a held address of a disabled function");

  a_settle_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) settle_cancel |-> settle_valid)
  else $error("cancel not settled");

  // A held address of a disabled function never goes on offer
  a_held_disabled_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid && !held_enabled && !cancel |=> held_valid)
  else $error("held address of a disabled function left without a cancel");

  /* verilator lint_on SYNCASYNCNET */

endmodule
