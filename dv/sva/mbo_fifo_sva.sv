// FIFO checker

module mbo_fifo_sva #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Bound the occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_WIDTH'(DEPTH))
  else $error("count %0d exceeds DEPTH %0d", count, DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_WIDTH'(DEPTH) |-> !in_ready)
  else $error("in_ready asserted while full");

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) count != COUNT_WIDTH'(DEPTH) |-> in_ready)
  else $error("in_ready low with room left");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid)
  else $error("out_valid asserted while empty");

  a_fall_through :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> out_valid)
  else $error("out_valid low while entries are stored");

  // Track count against the handshakes
  a_count_up :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |=> count == $past(
      count
  ) + 1'b1)
  else $error("count did not increment on push");

  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !push |=> count == $past(
      count
  ) - 1'b1)
  else $error("count did not decrement on pop");

  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) push == pop |=> $stable(count))
  else $error("count changed without a net push or pop");

  // Check the output handshake
  mbo_vr_sva #(
      .WIDTH(WIDTH)
  ) u_out_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  /* verilator lint_on SYNCASYNCNET */

endmodule
