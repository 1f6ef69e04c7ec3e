// Error merge testbench

module tb_mbo_err_merge;

  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic              clk;
  logic              rst_n;
  logic        [2:0] done;
  int unsigned       seed;

  tb_mbo_err_merge_case #(
      .N_SRC  (4),
      .REC_W  (66),
      .DEPTH  (32),
      .TAG_BIT(0),
      .NAME   ("4 sources, tag bit 0")
  ) u_default (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_mbo_err_merge_case #(
      .N_SRC  (3),
      .REC_W  (40),
      .DEPTH  (4),
      .TAG_BIT(5),
      .NAME   ("3 sources, tag bit 5")
  ) u_shallow (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_mbo_err_merge_case #(
      .N_SRC       (3),
      .REC_W       (66),
      .DEPTH       (8),
      .TAG_BIT     (0),
      .NO_DROP_MASK(3'b010),
      .NAME        ("3 sources, source 1 never drops")
  ) u_no_drop (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  always #5 clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_err_merge: seed %0d", seed);
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("PASS tb_mbo_err_merge");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbo_err_merge: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_mbo_err_merge watchdog");
  end

endmodule
