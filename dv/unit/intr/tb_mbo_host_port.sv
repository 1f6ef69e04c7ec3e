// Host port testbench

module tb_mbo_host_port;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic              clk;
  logic              rst_n;
  logic        [1:0] done;
  int unsigned       seed;

  tb_mbo_host_port_case #(
      .NUM_FUNCS(mbo_pkg::PF_FUNCS),
      .NAME     ("pf")
  ) u_pf (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_mbo_host_port_case #(
      .NUM_FUNCS(mbo_pkg::SRIOV_FUNCS),
      .NAME     ("sriov")
  ) u_sriov (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  always #5 clk = !clk;

  // Seed, reset and wait for both cases
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_mbo_host_port: seed %0d", seed);
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_mbo_host_port: running pf and sriov cases");
    wait (done == '1);
    $display("PASS tb_mbo_host_port");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbo_host_port: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_mbo_host_port watchdog");
  end

endmodule
