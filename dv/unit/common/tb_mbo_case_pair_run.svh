// Clock, reset and verdict of a PF and SR-IOV case pair

  // The including module must declare BENCH, WATCHDOG_CYCLES, clk, rst_n, seed and the two done
  // bits.
  localparam int CLOCK_HALF = 870;

  always #(CLOCK_HALF) clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    $display("%s: seed %0d", BENCH, seed);
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("PASS %s", BENCH);
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog expired", BENCH);
    $fatal(1, "%s watchdog", BENCH);
  end
