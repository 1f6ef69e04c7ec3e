// Function arbitration cover points

module mbo_sq_arb_fn_cov
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = SRIOV_FUNCS
) (
    input logic clk,
    input logic rst_n,

    input logic                 grant,
    input logic [NUM_FUNCS-1:0] grant_onehot,
    input logic [NUM_FUNCS-1:0] fn_work,
    input logic [NUM_FUNCS-1:0] fn_below_limit,
    input logic [NUM_FUNCS-1:0] has_credit,
    input logic                 fn_new_round
);

  logic [NUM_FUNCS-1:0] at_limit;
  logic [     FN_W-1:0] grant_fn;

  assign at_limit = fn_work & ~fn_below_limit;

  // Encode the granted function
  always_comb begin
    grant_fn = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (grant_onehot[f]) grant_fn = grant_fn | FN_W'(f);
    end
  end

  // Per-function limit
  c_fn_at_limit: cover property (@(posedge clk) disable iff (!rst_n)
    at_limit != '0);
  c_fn_at_limit_other_granted: cover property (@(posedge clk) disable iff (!rst_n)
    at_limit != '0 && grant && (at_limit & grant_onehot) == '0);
  c_fn_limit_released: cover property (@(posedge clk) disable iff (!rst_n)
    at_limit != '0 ##1 (at_limit & $past(at_limit)) != $past(at_limit));

  // Weighted rounds
  c_new_round: cover property (@(posedge clk) disable iff (!rst_n)
    fn_new_round && fn_work != '0);
  c_credit_spent: cover property (@(posedge clk) disable iff (!rst_n)
    (fn_work & ~has_credit) != '0 && (fn_work & has_credit) != '0);
  c_two_functions_waiting: cover property (@(posedge clk) disable iff (!rst_n)
    !$onehot0(fn_work));

  // Grants to every function
  covergroup cg_fn_arb_grant @(posedge clk iff (rst_n && grant));
    cp_fn: coverpoint grant_fn {bins fn[] = {[0 : NUM_FUNCS - 1]};}
  endgroup

  cg_fn_arb_grant u_fn_arb_grant = new;

endmodule
