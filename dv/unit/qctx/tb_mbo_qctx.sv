// Queue context store testbench

module tb_mbo_qctx;
  import mbo_pkg::*;

  localparam int CLOCK_HALF = 870;

  logic              clk;
  logic              rst_n;
  logic        [1:0] done;
  int unsigned       seed;

  tb_mbo_qctx_case #(
      .NUM_FUNCS   (PF_FUNCS),
      .IOQ_PER_FUNC(PF_IOQ_PER_FUNC),
      .NAME        ("pf"),
      .OPS         (40000),
      .QUEUE_0     (1),
      .QUEUE_1     (2),
      .QUEUE_2     (77),
      .QUEUE_3     (128),
      .SPARE_QUEUE (3)
  ) u_pf (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed),
      .done (done[0])
  );

  tb_mbo_qctx_case #(
      .NUM_FUNCS   (SRIOV_FUNCS),
      .IOQ_PER_FUNC(SRIOV_IOQ_PER_FUNC),
      .NAME        ("sriov"),
      .OPS         (40000),
      .QUEUE_0     (10),
      .QUEUE_1     (9),
      .QUEUE_2     (150),
      .QUEUE_3     (287),
      .SPARE_QUEUE (20)
  ) u_sriov (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed + 1),
      .done (done[1])
  );

  always #(CLOCK_HALF) clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_mbo_qctx: seed %0d", seed);
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("PASS tb_mbo_qctx");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (2_000_000) @(posedge clk);
    $display("FAIL tb_mbo_qctx: watchdog expired");
    $fatal(1, "tb_mbo_qctx watchdog");
  end

endmodule
