// Host port function count checker

module mbo_host_port_count_sva
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start_valid,
    input logic [      FN_W-1:0] start_fn,
    input logic                  real_done_valid,
    input logic [      FN_W-1:0] real_done_fn,
    input logic                  internal_done_valid,
    input logic [      FN_W-1:0] internal_done_fn,
    input logic [FN_COUNT_W-1:0] fn_count           [NUM_FUNCS]
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    logic start;
    logic real_done;
    logic internal_done;

    assign start         = start_valid && (NUM_FUNCS == 1 || start_fn == FN_W'(f));
    assign real_done     = real_done_valid && (NUM_FUNCS == 1 || real_done_fn == FN_W'(f));
    assign internal_done = internal_done_valid && (NUM_FUNCS == 1 || internal_done_fn == FN_W'(f));

    // Finishes never exceed what is outstanding
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (FN_COUNT_W + 1)'(fn_count[f]) + (FN_COUNT_W + 1)'(start)
        >= (FN_COUNT_W + 1)'(real_done) + (FN_COUNT_W + 1)'(internal_done))
    else $error("outstanding count of function %0d underflows", f);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !(start && (fn_count[f] == '1)))
    else $error("outstanding count of function %0d overflows", f);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
