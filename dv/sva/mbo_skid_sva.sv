// Skid slice checker

module mbo_skid_sva #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  logic       push;
  logic       pop;
  logic [1:0] occupancy;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Count the entries held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else if (push != pop) begin
      occupancy <= push ? occupancy + 1'b1 : occupancy - 1'b1;
    end
  end

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 2'd2)
  else $error("more than two entries held");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == 2'd2 |-> !in_ready)
  else $error("in_ready asserted with both entries full");

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy != 2'd2 |-> in_ready)
  else $error("in_ready low with an entry free");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == '0 |-> !out_valid)
  else $error("out_valid asserted while empty");

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy != '0 |-> out_valid)
  else $error("out_valid low while an entry is held");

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
