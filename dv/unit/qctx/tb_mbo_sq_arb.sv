// Submission arbiter testbench

module tb_mbo_sq_arb;
  import mbo_pkg::*;

  localparam int CLOCK_HALF = 870;

  logic              clk;
  logic              rst_n;
  logic        [1:0] done;
  int unsigned       seed;

  tb_mbo_sq_arb_case #(
      .NUM_FUNCS   (PF_FUNCS),
      .IOQ_PER_FUNC(PF_IOQ_PER_FUNC),
      .NAME        ("pf")
  ) u_pf (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed),
      .done (done[0])
  );

  tb_mbo_sq_arb_case #(
      .NUM_FUNCS   (SRIOV_FUNCS),
      .IOQ_PER_FUNC(SRIOV_IOQ_PER_FUNC),
      .NAME        ("sriov")
  ) u_sriov (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed + 1),
      .done (done[1])
  );

  always #(CLOCK_HALF) clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_mbo_sq_arb: seed %0d", seed);
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("PASS tb_mbo_sq_arb");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (3_000_000) @(posedge clk);
    $display("FAIL tb_mbo_sq_arb: watchdog expired");
    $fatal(1, "tb_mbo_sq_arb watchdog");
  end

endmodule
