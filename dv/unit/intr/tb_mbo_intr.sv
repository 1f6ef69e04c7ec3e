// Interrupt block testbench

module tb_mbo_intr;

  logic       clk;
  logic       rst_n;
  logic [1:0] done;

  tb_mbo_case_pair #(
      .BENCH          ("tb_mbo_intr"),
      .WATCHDOG_CYCLES(1_000_000)
  ) u_control (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done)
  );

  tb_mbo_intr_case #(
      .NUM_FUNCS   (mbo_pkg::PF_FUNCS),
      .IOQ_PER_FUNC(mbo_pkg::PF_IOQ_PER_FUNC),
      .NAME        ("pf")
  ) u_pf (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_mbo_intr_case #(
      .NUM_FUNCS   (mbo_pkg::SRIOV_FUNCS),
      .IOQ_PER_FUNC(mbo_pkg::SRIOV_IOQ_PER_FUNC),
      .NAME        ("sriov")
  ) u_sriov (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

endmodule
