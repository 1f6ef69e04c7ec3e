// FIFO testbench

module tb_mbo_fifo;

  logic              clk;
  logic              rst_n;
  logic        [4:0] done;
  int unsigned       seed;

  tb_mbo_fifo_case #(
      .WIDTH(8),
      .DEPTH(4),
      .NAME ("flop 8x4")
  ) u_flop_small (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_mbo_fifo_case #(
      .WIDTH(16),
      .DEPTH(5),
      .NAME ("flop 16x5")
  ) u_flop_odd (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_mbo_fifo_case #(
      .WIDTH(8),
      .DEPTH(2),
      .NAME ("flop 8x2")
  ) u_flop_minimal (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  tb_mbo_fifo_case #(
      .WIDTH(64),
      .DEPTH(100),
      .NAME ("ram 64x100")
  ) u_ram_single (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  tb_mbo_fifo_case #(
      .WIDTH(40),
      .DEPTH(300),
      .NAME ("ram 40x300")
  ) u_ram_banked (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[4])
  );

  always #5 clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_fifo: seed %0d", seed);
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("PASS tb_mbo_fifo");
    $finish;
  end

  // Stop a hung run
  initial begin
    #10ms;
    $display("FAIL tb_mbo_fifo: timeout");
    $fatal(1, "timeout");
  end

endmodule
