// Bench clock and reset

  logic clk;
  // The bench samples reset on the clock, the design resets asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PS) clk = ~clk;
  end
