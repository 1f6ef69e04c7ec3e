// Completion engine RAM shapes with a registered write port

module tb_mbo_cpl_ram;

  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic              clk;
  logic              rst_n;
  logic        [2:0] done;
  int unsigned       seed;

  tb_mbo_cpl_ram_case #(
      .DEPTH(1088),
      .WIDTH(11),
      .NAME ("link 1088x11")
  ) u_link (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_mbo_cpl_ram_case #(
      .DEPTH(1280),
      .WIDTH(16),
      .NAME ("head 1280x16")
  ) u_head (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_mbo_cpl_ram_case #(
      .DEPTH(1088),
      .WIDTH(122),
      .NAME ("context 1088x122")
  ) u_context (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  always #5 clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_cpl_ram: seed %0d", seed);
    $display("link 1088x11: %0d banks in %0d write groups", u_link.u_dut.g_macro.BANKS,
             u_link.u_dut.g_macro.GROUPS);
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("PASS tb_mbo_cpl_ram");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbo_cpl_ram: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_mbo_cpl_ram watchdog");
  end

endmodule
