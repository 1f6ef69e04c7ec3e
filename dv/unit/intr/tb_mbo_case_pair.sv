// Two-case bench control

module tb_mbo_case_pair #(
    parameter string BENCH           = "tb_mbo_intr",
    parameter int    WATCHDOG_CYCLES = 1000000
) (
    output logic       clk,
    output logic       rst_n,
    input  logic [1:0] done
);

  int unsigned seed;

  tb_mbo_watchdog #(
      .BENCH (BENCH),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  always #5 clk = !clk;

  // Seed, reset and wait for both cases
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("%s: seed %0d", BENCH, seed);
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    $display("%s: running pf and sriov cases", BENCH);
    wait (done == '1);
    $display("PASS %s", BENCH);
    $finish;
  end

endmodule
