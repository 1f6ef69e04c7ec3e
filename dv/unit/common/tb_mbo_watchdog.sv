// Bench watchdog

module tb_mbo_watchdog #(
    parameter string BENCH  = "tb_mbo",
    parameter int    CYCLES = 1000000
) (
    input logic clk
);

  // Stop a run that hangs
  initial begin
    repeat (CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog expired after %0d cycles", BENCH, CYCLES);
    $fatal(1, "%s watchdog", BENCH);
  end

endmodule
