// Reset synchronizer testbench

module tb_mbo_rst_sync;

  localparam int WATCHDOG_CYCLES = 100_000;

  localparam int TRIALS = 200;

  logic        clk;
  logic        rst_n_in;
  logic        rst_n_out;
  int unsigned seed;
  int          edges;

  mbo_rst_sync u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  task automatic fail(input string reason);
    $display("FAIL tb_mbo_rst_sync: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  always #50 clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_rst_sync: seed %0d", seed);
    clk      = 1'b0;
    rst_n_in = 1'b0;
    #1;
    if (rst_n_out !== 1'b0) fail("output not asserted by the input reset");
    repeat (3) @(posedge clk);

    for (int trial = 0; trial < TRIALS; trial++) begin
      // Release away from the clock edge
      @(negedge clk);
      repeat ($urandom_range(1, 40)) #1;
      rst_n_in = 1'b1;

      // Count edges until the output releases
      edges = 0;
      while (rst_n_out !== 1'b1) begin
        @(posedge clk);
        #1;
        edges++;
        if (edges > 2) fail($sformatf("trial %0d: still asserted after %0d edges", trial, edges));
      end
      if (edges != 2) fail($sformatf("trial %0d: released after %0d edges", trial, edges));

      // Hold deasserted while the input stays high
      repeat ($urandom_range(1, 5)) @(posedge clk);
      #1;
      if (rst_n_out !== 1'b1) fail($sformatf("trial %0d: output dropped without reset", trial));

      // Assert between edges and expect an immediate response
      @(negedge clk);
      repeat ($urandom_range(1, 40)) #1;
      rst_n_in = 1'b0;
      #1;
      if (rst_n_out !== 1'b0) fail($sformatf("trial %0d: assertion waited for the clock", trial));

      // Keep the pulse shorter than a cycle on some trials
      if ($urandom_range(0, 1) == 1) begin
        repeat ($urandom_range(1, 3)) @(posedge clk);
        #1;
        if (rst_n_out !== 1'b0) fail($sformatf("trial %0d: released while held", trial));
      end
      if (trial % 50 == 0) $display("trial %0d of %0d", trial, TRIALS);
    end

    $display("PASS tb_mbo_rst_sync");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbo_rst_sync: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_mbo_rst_sync watchdog");
  end

endmodule
