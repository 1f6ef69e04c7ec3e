// Round-robin arbiter testbench

module tb_mbo_rr_arb;

  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic              clk;
  logic              rst_n;
  logic        [3:0] done;
  int unsigned       seed;

  tb_mbo_rr_arb_case #(
      .N   (1),
      .NAME("n1")
  ) u_single (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_mbo_rr_arb_case #(
      .N   (4),
      .NAME("n4")
  ) u_four (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_mbo_rr_arb_case #(
      .N   (5),
      .NAME("n5")
  ) u_five (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  tb_mbo_rr_arb_case #(
      .N   (64),
      .NAME("n64")
  ) u_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  always #5 clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_rr_arb: seed %0d", seed);
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("PASS tb_mbo_rr_arb");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbo_rr_arb: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_mbo_rr_arb watchdog");
  end

endmodule
