// PRP list checker

module mbo_prp_list_sva (
    input logic clk,
    input logic rst_n,
    input logic free_any,
    input logic free_idle,
    input logic release_any,
    input logic release_resident,
    input logic lookup_read,
    input logic lookup_hit,
    input logic fill_conflict
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Free a slot only after its reads
  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n) free_any |-> free_idle)
  else $error("list slot freed with a list read outstanding");

  // Release only with the first group resident
  a_release_resident :
  assert property (@(posedge clk) disable iff (!rst_n) release_any |-> release_resident)
  else $error("list command released before its first group arrived");

  // Serve lookups from resident banks only
  a_lookup_hit :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read |-> lookup_hit && !fill_conflict)
  else $error("list cache read without a resident entry or against a fill");

  /* verilator lint_on SYNCASYNCNET */

endmodule
