// RAM wrapper testbench

module tb_mbo_ram;

  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic              clk;
  logic              rst_n;
  logic        [3:0] done;
  int unsigned       seed;

  tb_mbo_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(32),
      .NAME ("sp flop 64x32")
  ) u_sp_flop (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_mbo_ram_sp_case #(
      .DEPTH(1088),
      .WIDTH(96),
      .NAME ("sp macro 1088x96")
  ) u_sp_macro (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_mbo_ram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(32),
      .NAME ("1r1w flop 64x32")
  ) u_1r1w_flop (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  tb_mbo_ram_1r1w_case #(
      .DEPTH(768),
      .WIDTH(256),
      .NAME ("1r1w macro 768x256")
  ) u_1r1w_macro (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  task automatic fail(input string reason);
    $display("FAIL tb_mbo_ram: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  // Check the tiling against hand-worked choices
  task automatic check_tiling(input string name, input int shape, input int banks, input int slices,
                              input int expected_shape, input int expected_banks,
                              input int expected_slices);
    $display("%s: shape %0d, %0d banks by %0d slices", name, shape, banks, slices);
    if (shape != expected_shape || banks != expected_banks || slices != expected_slices) begin
      fail($sformatf(
           "%s tiled as shape %0d, %0dx%0d, expected shape %0d, %0dx%0d",
           name,
           shape,
           banks,
           slices,
           expected_shape,
           expected_banks,
           expected_slices
           ));
    end
  endtask

  always #5 clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_ram: seed %0d", seed);

    // fakeram7_256x32 pads 1088x96 by 18 percent in 15 macros
    check_tiling("sp 1088x96", u_sp_macro.u_dut.g_macro.SHAPE, u_sp_macro.u_dut.g_macro.BANKS,
                 u_sp_macro.u_dut.g_macro.SLICES, 3, 5, 3);
    // fakeregfile_128x64 fits 768x256 exactly in 24 macros
    check_tiling("1r1w 768x256", u_1r1w_macro.u_dut.g_macro.SHAPE, u_1r1w_macro.u_dut.g_macro.BANKS,
                 u_1r1w_macro.u_dut.g_macro.SLICES, 0, 6, 4);

    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("PASS tb_mbo_ram");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbo_ram: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_mbo_ram watchdog");
  end

endmodule
