// Function count checker

module mbo_fn_count_sva
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int COUNT_W = 8,
    parameter int ADDS = 1,
    parameter int SUBS = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [   ADDS-1:0] add_valid,
    input logic [   FN_W-1:0] add_fn   [     ADDS],
    input logic [   SUBS-1:0] sub_valid,
    input logic [   FN_W-1:0] sub_fn   [     SUBS],
    input logic [COUNT_W-1:0] fn_count [NUM_FUNCS]
);

  // The disable iff clause samples rst_n, which the linter reports against the design's
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    logic [COUNT_W:0] adds;
    logic [COUNT_W:0] subs;

    // Count the events of this function
    always_comb begin
      adds = '0;
      subs = '0;
      for (int a = 0; a < ADDS; a++) begin
        adds = adds + (COUNT_W + 1)'(add_valid[a] && (NUM_FUNCS == 1 || add_fn[a] == FN_W'(f)));
      end
      for (int s = 0; s < SUBS; s++) begin
        subs = subs + (COUNT_W + 1)'(sub_valid[s] && (NUM_FUNCS == 1 || sub_fn[s] == FN_W'(f)));
      end
    end

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) (COUNT_W + 1)'(fn_count[f]) + adds >= subs)
    else $error("count of function %0d underflows", f);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (COUNT_W + 1)'(fn_count[f]) + adds <= (COUNT_W + 1)'({COUNT_W{1'b1}}) + subs)
    else $error("count of function %0d overflows", f);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
